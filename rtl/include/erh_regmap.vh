// register map, byte addresses on the AXI4-Lite port
// include inside a module body

localparam ERH_AXIL_ADDR_WIDTH = 12;
localparam ERH_AXIL_DATA_WIDTH = 32;
localparam ERH_AXIL_STRB_WIDTH = ERH_AXIL_DATA_WIDTH / 8;
localparam ERH_AXIL_PROT_WIDTH = 3;
localparam ERH_AXIL_RESP_WIDTH = 2;

// identification and control
localparam [11:0] ERH_REG_ID = 12'h000;
localparam [11:0] ERH_REG_BUILD = 12'h004;
localparam [11:0] ERH_REG_CTRL = 12'h008;
localparam [11:0] ERH_REG_STATUS = 12'h00c;
localparam [11:0] ERH_REG_IRQ_STATUS = 12'h010;
localparam [11:0] ERH_REG_IRQ_ENABLE = 12'h014;
localparam [11:0] ERH_REG_PLAN_PROD = 12'h018;
localparam [11:0] ERH_REG_PLAN_CONS = 12'h01c;

// front end
localparam [11:0] ERH_REG_AGC_TARGET = 12'h020;
localparam [11:0] ERH_REG_AGC_CTRL = 12'h024;
localparam [11:0] ERH_REG_DC_CTRL = 12'h028;
localparam [11:0] ERH_REG_FLOOR_INIT = 12'h030;
localparam [11:0] ERH_REG_DET_K = 12'h034;
localparam [11:0] ERH_REG_FLOOR_CTRL = 12'h038;
localparam [11:0] ERH_REG_FLOOR_GATE = 12'h03c;
localparam [11:0] ERH_REG_DET_ENERGY = 12'h040;

// demodulator and decoder
localparam [11:0] ERH_REG_FADE_LEVEL = 12'h044;
// fade flag fields above LEVEL in 7:0: PILOT 15:8, WINDOW_LEVEL 23:16, WINDOW 29:24
localparam ERH_FADE_FLAG_LSB = 8;
localparam ERH_FADE_PILOT_LSB = 0;
localparam ERH_FADE_WINDOW_LEVEL_LSB = 8;
localparam ERH_FADE_WINDOW_LSB = 16;
localparam ERH_FADE_WINDOW_WIDTH = 6;
localparam [11:0] ERH_REG_RING_RATIO = 12'h048;
localparam [11:0] ERH_REG_EXT_SCALE = 12'h04c;
localparam [11:0] ERH_REG_ITER_CAP = 12'h050;
localparam ERH_ITER_CAP_STOP_BIT = 8;
localparam [11:0] ERH_REG_SYNC_TIMING = 12'h054;
localparam [11:0] ERH_REG_SYNC_PHASE = 12'h058;
localparam [11:0] ERH_REG_SNR_REF = 12'h068;
localparam ERH_SNR_REF_ENABLE_BIT = 16;
localparam ERH_SNR_REF_ERASE_BIT = 17;
localparam ERH_SNR_REF_NOISE_LSB = 18;
localparam ERH_SNR_REF_SIGNAL_LSB = 23;
localparam ERH_SNR_REF_MARGIN_WIDTH = 5;

// pilot blocks held before the frequency choice, four bits per modcod, 0 to 7 then 8 to 11
localparam [11:0] ERH_REG_FREQ_PILOTS0 = 12'h060;
localparam [11:0] ERH_REG_FREQ_PILOTS1 = 12'h064;
localparam [31:0] ERH_FREQ_PILOTS0_RESET = 32'h0004_4444;
localparam [15:0] ERH_FREQ_PILOTS1_RESET = 16'h0000;

// modcod thresholds, 12 words, and the snr-margin table, 16 words
localparam [11:0] ERH_REG_MODCOD_THRESH = 12'h080;
localparam [11:0] ERH_REG_MARGIN_TABLE = 12'h0c0;

// counters, a write clears
localparam [11:0] ERH_REG_CNT_OVERRUN = 12'h100;
localparam [11:0] ERH_REG_CNT_SATURATION = 12'h104;
localparam [11:0] ERH_REG_CNT_DETECTED = 12'h108;
localparam [11:0] ERH_REG_CNT_NOT_DETECTED = 12'h10c;
localparam [11:0] ERH_REG_CNT_DECODED = 12'h110;
localparam [11:0] ERH_REG_CNT_CRC_FAILED = 12'h114;
localparam [11:0] ERH_REG_CNT_TRUNCATED = 12'h118;
localparam [11:0] ERH_REG_CNT_DROPPED = 12'h11c;
localparam [11:0] ERH_REG_CNT_REJECTED = 12'h120;

// live status
localparam [11:0] ERH_REG_SAMPLE_TIME = 12'h140;
localparam [11:0] ERH_REG_FLOOR = 12'h144;
localparam [11:0] ERH_REG_AGC_GAIN = 12'h148;

// plan entries, 64 entries of 16 bytes
localparam [11:0] ERH_REG_PLAN_BASE = 12'h400;
localparam [3:0] ERH_PLAN_WORD_START = 4'h0;
localparam [3:0] ERH_PLAN_WORD_APLEN = 4'h4;
localparam [3:0] ERH_PLAN_WORD_FORMAT = 4'h8;
localparam [3:0] ERH_PLAN_WORD_TERMINAL = 4'hc;

// interrupt causes
localparam ERH_IRQ_REPORT = 0;
localparam ERH_IRQ_OVERRUN = 1;
localparam ERH_IRQ_DROPPED = 2;
localparam ERH_IRQ_REJECTED = 3;
localparam ERH_IRQ_CRC_FAILED = 4;
localparam ERH_IRQ_RING_EMPTY = 5;
localparam ERH_IRQ_WIDTH = 6;
