// widths of the known-symbol blocks inside the snr estimator
// include inside a module body, after erh_defs.vh and erh_snr.vh

// a known symbol adds x s_i + y s_q, and a block sum keeps one guard bit above the 64 terms of the uw
localparam ERH_SNR_TERM_WIDTH = ERH_SYM_WIDTH + 2;
localparam ERH_SNR_BLOCK_SUM_WIDTH = ERH_SNR_TERM_WIDTH + $clog2(ERH_UW_SYMBOLS) + 1;
localparam ERH_SNR_BLOCK_POWER_WIDTH = ERH_SNR_POWER_WIDTH + $clog2(ERH_UW_SYMBOLS) + 1;
localparam ERH_SNR_BLOCK_SQUARE_WIDTH = 2 * ERH_SNR_BLOCK_SUM_WIDTH;

// the sum of the two squares never reaches the top bit of a square
localparam ERH_SNR_BLOCK_COH_WIDTH = ERH_SNR_BLOCK_SQUARE_WIDTH - 1;
localparam ERH_SNR_THRESHOLD_WIDTH = ERH_SNR_BLOCK_COH_WIDTH + ERH_FADE_LEVEL_WIDTH;

// Es16 is Q over 2^9, and Q times a level with 8 fraction bits is over 2^17 in the units of N0q
localparam ERH_SNR_ES16_SHIFT = 9;
localparam ERH_SNR_LEVEL_SHIFT = ERH_SNR_ES16_SHIFT + ERH_FADE_LEVEL_WIDTH;
localparam ERH_SNR_LEVEL_WIDTH = ERH_SNR_THRESHOLD_WIDTH - ERH_SNR_LEVEL_SHIFT;

// a pilot block is faded or low when Ci^2 2^14 falls below its threshold
localparam ERH_SNR_FADE_TEST_SHIFT = 14;
localparam ERH_SNR_FADE_TEST_PAD = ERH_SNR_BLOCK_SQUARE_WIDTH + ERH_SNR_FADE_TEST_SHIFT - ERH_SNR_THRESHOLD_WIDTH;
