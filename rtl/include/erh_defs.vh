// shared widths, codes and bus field positions
// include inside a module body

// input and front end
localparam ERH_SAMPLE_WIDTH = 12;
localparam ERH_TIME_WIDTH = 32;
localparam ERH_MF_WIDTH = 12;
localparam ERH_SYM_WIDTH = 12;
localparam ERH_PHASE_WIDTH = 12;
localparam ERH_CLOCKS_PER_SAMPLE = 4;
localparam ERH_SAMPLES_PER_SYMBOL = 2;
localparam ERH_INPUT_FIFO_DEPTH = 8;
localparam ERH_SAMPLE_BUS_WIDTH = 2 * ERH_SAMPLE_WIDTH;
localparam ERH_GAIN_WIDTH = 12;
localparam [ERH_GAIN_WIDTH-1:0] ERH_AGC_GAIN_RESET = 256;
localparam ERH_AGC_HOLD_LEAD = 192;

// detector
localparam ERH_FLOOR_WIDTH = 24;
localparam ERH_REF_WIDTH = 26;
localparam ERH_REF_AGE_WIDTH = 12;
localparam ERH_CORR_DIFF_WIDTH = 16;
localparam ERH_CORR_ENERGY_WIDTH = 30;
localparam ERH_CORR_HALF_WIDTH = 29;
localparam ERH_CORR_WINDOW_WIDTH = 28;
localparam ERH_CORR_POWER_WIDTH = 2 * ERH_MF_WIDTH;

// air interface framing
localparam ERH_UW_SYMBOLS = 64;
localparam ERH_PILOT_SYMBOLS = 8;
localparam ERH_PILOT_PERIOD = 256;
localparam ERH_RRC_TAPS = 25;
localparam ERH_FILTER_TAIL = 16;
localparam ERH_TAIL_BITS = 12;

// plan ring
localparam ERH_RING_DEPTH = 64;
localparam ERH_SLOT_WIDTH = 6;
localparam ERH_RING_PTR_WIDTH = 7;
localparam ERH_APLEN_WIDTH = 16;
localparam ERH_APERTURE_MAX = 2048;
localparam ERH_KBITS_WIDTH = 16;
localparam ERH_TERMINAL_WIDTH = 16;
localparam ERH_MODCOD_WIDTH = 4;
localparam ERH_MODCOD_COUNT = 12;
localparam ERH_SIZE_WIDTH = 5;
localparam ERH_SIZE_COUNT = 32;
localparam ERH_BLEN_WIDTH = 16;
localparam ERH_ENTRY_WORD_WIDTH = 2;

// outcome codes
localparam ERH_OUTCOME_WIDTH = 3;
localparam [2:0] ERH_OUTCOME_DECODED = 3'd0;
localparam [2:0] ERH_OUTCOME_CRC_FAILED = 3'd1;
localparam [2:0] ERH_OUTCOME_NOT_DETECTED = 3'd2;
localparam [2:0] ERH_OUTCOME_TRUNCATED = 3'd3;
localparam [2:0] ERH_OUTCOME_DROPPED = 3'd4;
localparam [2:0] ERH_OUTCOME_REJECTED = 3'd5;
// internal only: detected burst held in a bank, final outcome set by erh_out
localparam [2:0] ERH_OUTCOME_BANKED = 3'd7;

// reject reasons
localparam ERH_REASON_WIDTH = 4;
localparam [3:0] ERH_REASON_NONE = 4'd0;
localparam [3:0] ERH_REASON_MODCOD = 4'd1;
localparam [3:0] ERH_REASON_SIZE_UNLISTED = 4'd2;
localparam [3:0] ERH_REASON_SIZE_ABOVE_MAX = 4'd3;
localparam [3:0] ERH_REASON_APLEN_ZERO = 4'd4;
localparam [3:0] ERH_REASON_APLEN_LONG = 4'd5;
localparam [3:0] ERH_REASON_ORDER = 4'd6;
localparam [3:0] ERH_REASON_LATE = 4'd7;

// symbol kinds on the demodulator stream
localparam [1:0] ERH_SYM_UW = 2'd0;
localparam [1:0] ERH_SYM_PILOT = 2'd1;
localparam [1:0] ERH_SYM_PAYLOAD = 2'd2;

// constellations
localparam [1:0] ERH_CONST_QPSK = 2'd0;
localparam [1:0] ERH_CONST_8PSK = 2'd1;
localparam [1:0] ERH_CONST_16APSK = 2'd2;

// LLR banks
localparam ERH_BANKS = 3;
localparam ERH_BANK_WIDTH = 2;
localparam [1:0] ERH_BANK_FREE = 2'd0;
localparam [1:0] ERH_BANK_FILLING = 2'd1;
localparam [1:0] ERH_BANK_FULL = 2'd2;
localparam [1:0] ERH_BANK_DECODING = 2'd3;
localparam ERH_BANK_STATE_WIDTH = ERH_BANKS * ERH_BANK_WIDTH;

// llr transfer and decoder
localparam ERH_SYMBOL_BITS_MAX = 4;
localparam ERH_LLR_COUNT_WIDTH = 3;
localparam ERH_PARITY_STREAMS = 2;
localparam ERH_TAIL_INDEX_WIDTH = 4;
localparam ERH_TRELLIS_STATES = 8;
localparam ERH_MAXSTAR_CORR_WIDTH = 3;
localparam ERH_HALF_ITER_WIDTH = 6;

// configuration fields
localparam ERH_AGC_TARGET_WIDTH = 16;
localparam ERH_AGC_SHIFT_WIDTH = 4;
localparam ERH_DC_SHIFT_WIDTH = 4;
localparam ERH_DET_K_WIDTH = 16;
localparam ERH_FLOOR_SHIFT_WIDTH = 4;
localparam ERH_FLOOR_GATE_WIDTH = 8;
localparam ERH_DET_ENERGY_WIDTH = 8;
localparam ERH_SYNC_TIMING_WIDTH = 16;
localparam ERH_SYNC_PHASE_WIDTH = 16;
localparam ERH_FADE_LEVEL_WIDTH = 8;
localparam ERH_FADE_FLAG_WIDTH = 22;
localparam ERH_FREQ_PILOTS_WIDTH = 48;
localparam ERH_RING_RATIO_WIDTH = 8;
localparam ERH_SNR_REF_WIDTH = 28;
localparam ERH_REF_AGE_FULL_WIDTH = 12;
localparam ERH_REF_AGE_SHIFT_WIDTH = 4;
localparam ERH_EXT_SCALE_WIDTH = 5;
localparam ERH_ITER_CAP_WIDTH = 5;
localparam ERH_THRESH_WIDTH = 16;
localparam ERH_MARGIN_TABLE_ENTRIES = 16;
localparam ERH_MARGIN_TABLE_WIDTH = 5;

// report measurement widths
localparam ERH_METRIC_WIDTH = 32;
localparam ERH_FREQ_WIDTH = 16;
localparam ERH_TIMING_WIDTH = 16;
localparam ERH_ESN0_WIDTH = 16;
localparam ERH_ITER_WIDTH = 8;
localparam ERH_REPORT_BEATS = 4;

// burst descriptor carried from erh_sync down to erh_out
localparam ERH_DESC_SLOT_LSB = 0;
localparam ERH_DESC_MODCOD_LSB = 6;
localparam ERH_DESC_SIZE_LSB = 10;
localparam ERH_DESC_BANK_LSB = 15;
localparam ERH_DESC_FREQ_LSB = 17;
localparam ERH_DESC_TIMING_LSB = 33;
localparam ERH_DESC_ESN0_LSB = 49;
localparam ERH_DESC_FADE_BIT = 65;
localparam ERH_DESC_ESN0_REF_BIT = 66;
localparam ERH_DESC_WIDTH = 67;

// report record passed from erh_plan to erh_out
localparam ERH_REC_START_LSB = 0;
localparam ERH_REC_APLEN_LSB = 32;
localparam ERH_REC_TERMINAL_LSB = 48;
localparam ERH_REC_KBITS_LSB = 64;
localparam ERH_REC_MODCOD_LSB = 80;
localparam ERH_REC_SLOT_LSB = 84;
localparam ERH_REC_OUTCOME_LSB = 90;
localparam ERH_REC_REASON_LSB = 93;
localparam ERH_REC_UW_TIME_LSB = 97;
localparam ERH_REC_METRIC_LSB = 129;
localparam ERH_REC_WIDTH = 161;

// output stream
localparam ERH_AXIS_DATA_WIDTH = 64;
localparam ERH_AXIS_KEEP_WIDTH = ERH_AXIS_DATA_WIDTH / 8;
localparam ERH_AXIS_USER_WIDTH = 1;

// report packet, four 64-bit beats with tuser[0] set
// beat 0
localparam ERH_RPT0_START_LSB = 0;
localparam ERH_RPT0_APLEN_LSB = 32;
localparam ERH_RPT0_TERMINAL_LSB = 48;
// beat 1
localparam ERH_RPT1_KBITS_LSB = 0;
localparam ERH_RPT1_MODCOD_LSB = 16;
localparam ERH_RPT1_SLOT_LSB = 20;
localparam ERH_RPT1_OUTCOME_LSB = 26;
localparam ERH_RPT1_REASON_LSB = 29;
localparam ERH_RPT1_CRC_OK_BIT = 33;
localparam ERH_RPT1_FADE_BIT = 34;
localparam ERH_RPT1_ESN0_REF_BIT = 35;
localparam ERH_RPT1_ITER_LSB = 40;
localparam ERH_RPT1_ESN0_LSB = 48;
// beat 2
localparam ERH_RPT2_UW_TIME_LSB = 0;
localparam ERH_RPT2_METRIC_LSB = 32;
// beat 3
localparam ERH_RPT3_FREQ_LSB = 0;
localparam ERH_RPT3_TIMING_LSB = 16;
