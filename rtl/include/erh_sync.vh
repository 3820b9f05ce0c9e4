// synchronizer internals
// include inside a module body

// angles: 16 bits a turn at the cordics, 24 bits in the loop and release accumulators
localparam ERH_SYNC_ANGLE_WIDTH = 16;
localparam ERH_SYNC_ACC_WIDTH = 24;

// interpolated symbols, uw segment and pilot sums, fourth-power terms
localparam ERH_SYNC_INTERP_WIDTH = 14;
localparam ERH_SYNC_GAIN_WIDTH = 18;
localparam ERH_SYNC_MAG_WIDTH = ERH_SYNC_GAIN_WIDTH + 2;
localparam ERH_SYNC_TERM_WIDTH = 16;
localparam ERH_SYNC_TERM_ADDR_WIDTH = 6;
localparam ERH_SYNC_INDEX_WIDTH = 16;
localparam ERH_SYNC_SEGMENT_WIDTH = 3;
localparam ERH_SYNC_PILOT_INDEX_WIDTH = 3;

// symbol buffer of 2,048 words, its use counted to 2,048 inclusive
localparam ERH_SYNC_BUFFER_ADDR_WIDTH = 11;
localparam ERH_SYNC_BUFFER_USED_WIDTH = 12;
localparam ERH_SYNC_JOB_WIDTH = 2 * ERH_SYNC_BUFFER_ADDR_WIDTH + 2 * ERH_SYNC_ACC_WIDTH + 6;

// pilot blocks held before the frequency choice, 0 to 4
localparam ERH_SYNC_HOLD_WIDTH = 3;
localparam ERH_SYNC_HOLD_FIELD_WIDTH = 4;

// control, timing and descriptor fields
localparam ERH_SYNC_KIND_WIDTH = 2;
localparam ERH_SYNC_CONST_WIDTH = 2;
localparam ERH_SYNC_TAG_WIDTH = 2;
localparam ERH_SYNC_LOG_WIDTH = 6;
localparam ERH_SYNC_OFFSET_WIDTH = 16;
localparam ERH_SYNC_SAMPLE_ADDR_WIDTH = 12;
localparam ERH_SYNC_MU_WIDTH = 12;
localparam ERH_SYNC_WIN_WIDTH = 13;
localparam ERH_SYNC_ERR_WIDTH = 16;

// descriptors of the bursts on their way out, one slot per tag
localparam ERH_SYNC_DESC_SLOTS = 1 << ERH_SYNC_TAG_WIDTH;
