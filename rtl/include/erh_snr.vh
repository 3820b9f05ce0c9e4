// widths inside the snr estimator and the demapper
// include inside a module body

localparam ERH_SYM_KIND_WIDTH = 2;
localparam ERH_CONST_WIDTH = 2;
localparam ERH_AMP_REF_WIDTH = 12;
localparam ERH_LLR_SCALE_WIDTH = 12;
localparam ERH_RADIUS_WIDTH = 16;
localparam ERH_SNR_POWER_WIDTH = 24;
localparam ERH_SNR_SQUARE_WIDTH = 48;
localparam ERH_SNR_LOG_IN_WIDTH = 64;
localparam ERH_SNR_LOG_WIDTH = 18;
localparam ERH_SNR_EXP_IN_WIDTH = 20;
localparam ERH_SNR_EXP_INT_WIDTH = 8;
localparam ERH_SNR_MANT_WIDTH = 17;
localparam ERH_SNR_CORR_WIDTH = 27;
localparam ERH_SNR_ENERGY_WIDTH = 48;
localparam ERH_SNR_COUNT_WIDTH = 10;
localparam ERH_SNR_SUM2_WIDTH = 37;
localparam ERH_SNR_SUM4_WIDTH = 60;
localparam ERH_SNR_PAY_COUNT_WIDTH = 14;
localparam ERH_SNR_GAIN_WIDTH = 15;
localparam ERH_SNR_GAIN_ENERGY_WIDTH = 30;
localparam ERH_SNR_DD_WIDTH = 48;
localparam ERH_SNR_MU_INDEX_WIDTH = 6;
localparam ERH_SNR_LIMIT_WIDTH = 30;
localparam ERH_SNR_SIGNAL_WIDTH = 32;
localparam ERH_SNR_ERASE_WINDOW = 24;
localparam ERH_SNR_WINDOW_SUM_WIDTH = 33;
localparam ERH_SNR_ERASE_LIMIT_WIDTH = 40;

// payload power squared in two parts
localparam ERH_SNR_POWER_HALF_WIDTH = ERH_SNR_POWER_WIDTH / 2;
localparam ERH_SNR_SQUARE_PART_WIDTH = ERH_SNR_POWER_WIDTH + ERH_SNR_POWER_HALF_WIDTH;
