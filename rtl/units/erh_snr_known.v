module erh_snr_known #(
    parameter DELAY_PTR_WIDTH = 7
) (
    clk,
    rst_n,
    sync_sym_valid,
    sync_sym_i,
    sync_sym_q,
    sync_sym_kind,
    sync_sym_first,
    sync_sym_last,
    sync_sym_abort,
    snr_wr_ptr,
    cfg_fade_level,
    snr_valid_s2,
    snr_first_s2,
    snr_last_s2,
    snr_kind_s2,
    snr_power_s2,
    snr_ptr_s2,
    snr_block_valid_b,
    snr_block_uw_b,
    snr_block_ci_b,
    snr_block_ci_sq_b,
    snr_block_coh_b,
    snr_block_valid_r,
    snr_block_uw_r,
    snr_block_faded_r,
    snr_fade_threshold,
    uw_noise,
    uw_pipe,
    uw_sum_pipe,
    snr_da_corr,
    snr_da_energy,
    snr_da_count,
    snr_da_dof,
    snr_ref_start
);

  /* verilator lint_off UNUSEDPARAM */
  // the shared include files define constants for every unit
  `include "erh_defs.vh"
  `include "erh_air.vh"
  `include "erh_snr.vh"
  `include "erh_snr_block.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire sync_sym_valid;
  input wire [ERH_SYM_WIDTH-1:0] sync_sym_i;
  input wire [ERH_SYM_WIDTH-1:0] sync_sym_q;
  input wire [ERH_SYM_KIND_WIDTH-1:0] sync_sym_kind;
  input wire sync_sym_first;
  input wire sync_sym_last;
  input wire sync_sym_abort;
  input wire [DELAY_PTR_WIDTH:0] snr_wr_ptr;
  input wire [ERH_FADE_LEVEL_WIDTH-1:0] cfg_fade_level;

  output reg snr_valid_s2;
  output reg snr_first_s2;
  output reg snr_last_s2;
  output reg [ERH_SYM_KIND_WIDTH-1:0] snr_kind_s2;
  output reg [ERH_SNR_POWER_WIDTH-1:0] snr_power_s2;
  output reg [DELAY_PTR_WIDTH:0] snr_ptr_s2;
  output reg snr_block_valid_b;
  output reg snr_block_uw_b;
  output reg signed [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_ci_b;
  output reg [ERH_SNR_BLOCK_SQUARE_WIDTH-1:0] snr_block_ci_sq_b;
  output reg [ERH_SNR_BLOCK_COH_WIDTH-1:0] snr_block_coh_b;
  output reg snr_block_valid_r;
  output reg snr_block_uw_r;
  output reg snr_block_faded_r;
  output reg [ERH_SNR_THRESHOLD_WIDTH-1:0] snr_fade_threshold;
  output reg [ERH_SNR_LIMIT_WIDTH-1:0] uw_noise;
  output reg uw_pipe;
  output reg uw_sum_pipe;
  output reg signed [ERH_SNR_CORR_WIDTH-1:0] snr_da_corr;
  output reg [ERH_SNR_ENERGY_WIDTH-1:0] snr_da_energy;
  output reg [ERH_SNR_COUNT_WIDTH-1:0] snr_da_count;
  output reg [ERH_SNR_COUNT_WIDTH-1:0] snr_da_dof;
  output reg snr_ref_start;

  // input registers, because the block is laid out as a hard block
  reg snr_valid_s0;
  reg [ERH_SYM_WIDTH-1:0] snr_i_s0;
  reg [ERH_SYM_WIDTH-1:0] snr_q_s0;
  reg [ERH_SYM_KIND_WIDTH-1:0] snr_kind_s0;
  reg snr_first_s0;
  reg snr_last_s0;
  reg snr_abort_s0;
  reg [DELAY_PTR_WIDTH:0] snr_ptr_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_valid_s0 <= 1'b0;
      snr_abort_s0 <= 1'b0;
    end else begin
      snr_valid_s0 <= sync_sym_valid;
      snr_abort_s0 <= sync_sym_abort;
    end
  end

  always @(posedge clk) begin
    snr_i_s0 <= sync_sym_i;
    snr_q_s0 <= sync_sym_q;
    snr_kind_s0 <= sync_sym_kind;
    snr_first_s0 <= sync_sym_first;
    snr_last_s0 <= sync_sym_last;
    snr_ptr_s0 <= snr_wr_ptr;
  end

  // known symbol sequence
  localparam UW_INDEX_WIDTH = $clog2(ERH_UW_SYMBOLS);
  localparam PILOT_INDEX_WIDTH = $clog2(ERH_PILOT_SYMBOLS);
  localparam UW_LAST = ERH_UW_SYMBOLS - 1;
  localparam PILOT_LAST = ERH_PILOT_SYMBOLS - 1;
  localparam [UW_INDEX_WIDTH-1:0] UW_INDEX_LAST = UW_LAST[UW_INDEX_WIDTH-1:0];
  localparam [UW_INDEX_WIDTH-1:0] PILOT_INDEX_LAST = PILOT_LAST[UW_INDEX_WIDTH-1:0];

  reg [UW_INDEX_WIDTH-1:0] snr_uw_index;
  reg [PILOT_INDEX_WIDTH-1:0] snr_pilot_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_uw_index <= {UW_INDEX_WIDTH{1'b0}};
      snr_pilot_index <= {PILOT_INDEX_WIDTH{1'b0}};
    end else if (snr_valid_s0) begin
      if (snr_first_s0) begin
        snr_uw_index <= {{(UW_INDEX_WIDTH - 1) {1'b0}}, snr_kind_s0 == ERH_SYM_UW};
      end else if (snr_kind_s0 == ERH_SYM_UW) begin
        snr_uw_index <= snr_uw_index + 1'b1;
      end
      snr_pilot_index <= (snr_kind_s0 == ERH_SYM_PILOT && !snr_first_s0) ?
          snr_pilot_index + 1'b1 : {PILOT_INDEX_WIDTH{1'b0}};
    end else if (snr_abort_s0) begin
      snr_uw_index <= {UW_INDEX_WIDTH{1'b0}};
      snr_pilot_index <= {PILOT_INDEX_WIDTH{1'b0}};
    end
  end

  wire [UW_INDEX_WIDTH-1:0] snr_known_index = (snr_kind_s0 == ERH_SYM_UW && !snr_first_s0) ? snr_uw_index :
      (snr_kind_s0 == ERH_SYM_UW) ? {UW_INDEX_WIDTH{1'b0}} :
      {{(UW_INDEX_WIDTH - PILOT_INDEX_WIDTH) {1'b0}}, snr_pilot_index};
  wire snr_known_bit_i = (snr_kind_s0 == ERH_SYM_UW) ? ERH_UW_BITS[{snr_known_index, 1'b0}] :
      ERH_PILOT_BITS[{snr_known_index[PILOT_INDEX_WIDTH-1:0], 1'b0}];
  wire snr_known_bit_q = (snr_kind_s0 == ERH_SYM_UW) ? ERH_UW_BITS[{snr_known_index, 1'b1}] :
      ERH_PILOT_BITS[{snr_known_index[PILOT_INDEX_WIDTH-1:0], 1'b1}];
  wire snr_block_end = (snr_kind_s0 == ERH_SYM_UW) ? (snr_known_index == UW_INDEX_LAST) :
      (snr_known_index == PILOT_INDEX_LAST);

  // input stage
  reg snr_valid_s1;
  reg snr_first_s1;
  reg snr_last_s1;
  reg [ERH_SYM_KIND_WIDTH-1:0] snr_kind_s1;
  reg signed [ERH_SYM_WIDTH-1:0] snr_i_s1;
  reg signed [ERH_SYM_WIDTH-1:0] snr_q_s1;
  reg snr_bit_i_s1;
  reg snr_bit_q_s1;
  reg snr_block_end_s1;
  reg [DELAY_PTR_WIDTH:0] snr_ptr_s1;
  reg [ERH_SNR_POWER_WIDTH-1:0] snr_i_sq_s1;
  reg [ERH_SNR_POWER_WIDTH-1:0] snr_q_sq_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_valid_s1 <= 1'b0;
    end else begin
      snr_valid_s1 <= snr_valid_s0;
    end
  end

  always @(posedge clk) begin
    if (snr_valid_s0) begin
      snr_first_s1 <= snr_first_s0;
      snr_last_s1 <= snr_last_s0;
      snr_kind_s1 <= snr_kind_s0;
      snr_i_s1 <= snr_i_s0;
      snr_q_s1 <= snr_q_s0;
      snr_i_sq_s1 <= $signed(snr_i_s0) * $signed(snr_i_s0);
      snr_q_sq_s1 <= $signed(snr_q_s0) * $signed(snr_q_s0);
      snr_bit_i_s1 <= snr_known_bit_i;
      snr_bit_q_s1 <= snr_known_bit_q;
      snr_block_end_s1 <= snr_block_end && (snr_kind_s0 != ERH_SYM_PAYLOAD);
      snr_ptr_s1 <= snr_ptr_s0;
    end
  end

  // power and known-symbol correlation
  localparam SIGNED_WIDTH = ERH_SYM_WIDTH + 1;

  wire signed [SIGNED_WIDTH-1:0] snr_i_ext = {snr_i_s1[ERH_SYM_WIDTH-1], snr_i_s1};
  wire signed [SIGNED_WIDTH-1:0] snr_q_ext = {snr_q_s1[ERH_SYM_WIDTH-1], snr_q_s1};
  wire signed [SIGNED_WIDTH-1:0] snr_i_signed = snr_bit_i_s1 ? -snr_i_ext : snr_i_ext;
  wire signed [SIGNED_WIDTH-1:0] snr_q_signed = snr_bit_q_s1 ? -snr_q_ext : snr_q_ext;
  wire signed [SIGNED_WIDTH-1:0] snr_q_cross = snr_bit_i_s1 ? -snr_q_ext : snr_q_ext;
  wire signed [SIGNED_WIDTH-1:0] snr_i_cross = snr_bit_q_s1 ? -snr_i_ext : snr_i_ext;

  reg snr_block_end_s2;
  reg snr_block_restart_s2;
  reg signed [ERH_SNR_TERM_WIDTH-1:0] snr_corr_i_s2;
  reg signed [ERH_SNR_TERM_WIDTH-1:0] snr_corr_q_s2;

  // Keep a copy for the inside of every output that the block also reads, so that each output
  // register drives its pin alone. Inside loads on an output register push the clock-to-output
  // time of the timing model past the hard block's output delay.
  (* keep *) reg snr_valid_read_s2;
  (* keep *) reg [ERH_SYM_KIND_WIDTH-1:0] snr_kind_read_s2;
  (* keep *) reg [ERH_SNR_POWER_WIDTH-1:0] snr_power_read_s2;

  wire [ERH_SNR_POWER_WIDTH-1:0] snr_power_s1 = snr_i_sq_s1 + snr_q_sq_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_valid_s2 <= 1'b0;
      snr_valid_read_s2 <= 1'b0;
    end else begin
      snr_valid_s2 <= snr_valid_s1;
      snr_valid_read_s2 <= snr_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (snr_valid_s1) begin
      snr_first_s2 <= snr_first_s1;
      snr_last_s2 <= snr_last_s1;
      snr_kind_s2 <= snr_kind_s1;
      snr_kind_read_s2 <= snr_kind_s1;
      snr_block_end_s2 <= snr_block_end_s1;
      snr_block_restart_s2 <= (snr_kind_s1 == ERH_SYM_UW) && snr_first_s1;
      snr_power_s2 <= snr_power_s1;
      snr_power_read_s2 <= snr_power_s1;
      snr_corr_i_s2 <= snr_i_signed + snr_q_signed;
      snr_corr_q_s2 <= snr_q_cross - snr_i_cross;
      snr_ptr_s2 <= snr_ptr_s1;
    end
  end

  // block accumulators
  localparam SUM_GROWTH = ERH_SNR_BLOCK_SUM_WIDTH - ERH_SNR_TERM_WIDTH;
  localparam POWER_GROWTH = ERH_SNR_BLOCK_POWER_WIDTH - ERH_SNR_POWER_WIDTH;

  reg signed [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_ci;
  reg signed [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_cq;
  reg [ERH_SNR_BLOCK_POWER_WIDTH-1:0] snr_block_power;
  reg snr_block_new;
  wire signed [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_ci_next = (snr_block_restart_s2 || snr_block_new ?
      {ERH_SNR_BLOCK_SUM_WIDTH{1'b0}} : snr_block_ci) +
      {{SUM_GROWTH{snr_corr_i_s2[ERH_SNR_TERM_WIDTH-1]}}, snr_corr_i_s2};
  wire signed [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_cq_next = (snr_block_restart_s2 || snr_block_new ?
      {ERH_SNR_BLOCK_SUM_WIDTH{1'b0}} : snr_block_cq) +
      {{SUM_GROWTH{snr_corr_q_s2[ERH_SNR_TERM_WIDTH-1]}}, snr_corr_q_s2};
  wire [ERH_SNR_BLOCK_POWER_WIDTH-1:0] snr_block_power_next = (snr_block_restart_s2 || snr_block_new ?
      {ERH_SNR_BLOCK_POWER_WIDTH{1'b0}} : snr_block_power) + {{POWER_GROWTH{1'b0}}, snr_power_read_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_block_ci <= {ERH_SNR_BLOCK_SUM_WIDTH{1'b0}};
      snr_block_cq <= {ERH_SNR_BLOCK_SUM_WIDTH{1'b0}};
      snr_block_power <= {ERH_SNR_BLOCK_POWER_WIDTH{1'b0}};
      snr_block_new <= 1'b1;
    end else if (snr_valid_read_s2) begin
      if (snr_kind_read_s2 != ERH_SYM_PAYLOAD) begin
        snr_block_ci <= snr_block_ci_next;
        snr_block_cq <= snr_block_cq_next;
        snr_block_power <= snr_block_power_next;
        snr_block_new <= snr_block_end_s2;
      end else begin
        snr_block_new <= 1'b1;
      end
    end
  end

  // block energy at the block end, squares registered before their sum
  reg snr_block_valid_s3;
  reg snr_block_uw_s3;
  // each square is formed from a low and a high part of its multiplier
  localparam SQUARE_SPLIT = 11;
  localparam SQUARE_HIGH_WIDTH = ERH_SNR_BLOCK_SUM_WIDTH - SQUARE_SPLIT;
  localparam SQUARE_LOW_PRODUCT_WIDTH = ERH_SNR_BLOCK_SUM_WIDTH + SQUARE_SPLIT;
  localparam SQUARE_HIGH_PRODUCT_WIDTH = ERH_SNR_BLOCK_SUM_WIDTH + SQUARE_HIGH_WIDTH;

  reg signed [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_ci_s3;
  reg [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_ci_abs_s3;
  reg [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_cq_abs_s3;
  reg [ERH_SNR_BLOCK_POWER_WIDTH-1:0] snr_block_power_s3;
  reg snr_block_valid_s4;
  reg snr_block_uw_s4;
  reg signed [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_ci_s4;
  reg [ERH_SNR_BLOCK_POWER_WIDTH-1:0] snr_block_power_s4;
  reg [SQUARE_LOW_PRODUCT_WIDTH-1:0] snr_block_ci_low_s4;
  reg [SQUARE_HIGH_PRODUCT_WIDTH-1:0] snr_block_ci_high_s4;
  reg [SQUARE_LOW_PRODUCT_WIDTH-1:0] snr_block_cq_low_s4;
  reg [SQUARE_HIGH_PRODUCT_WIDTH-1:0] snr_block_cq_high_s4;
  reg [ERH_SNR_BLOCK_POWER_WIDTH-1:0] snr_block_power_b;
  (* keep *) reg snr_block_valid_read_b;
  (* keep *) reg snr_block_uw_read_b;
  (* keep *) reg signed [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_ci_read_b;
  (* keep *) reg [ERH_SNR_BLOCK_SQUARE_WIDTH-1:0] snr_block_ci_sq_read_b;
  (* keep *) reg [ERH_SNR_BLOCK_COH_WIDTH-1:0] snr_block_coh_read_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_block_valid_s3 <= 1'b0;
      snr_block_valid_s4 <= 1'b0;
      snr_block_valid_b <= 1'b0;
      snr_block_valid_read_b <= 1'b0;
    end else begin
      snr_block_valid_s3 <= snr_valid_read_s2 && snr_block_end_s2;
      snr_block_valid_s4 <= snr_block_valid_s3;
      snr_block_valid_b <= snr_block_valid_s4;
      snr_block_valid_read_b <= snr_block_valid_s4;
    end
  end

  // squares from two partial products each
  localparam SUM_SIGN = ERH_SNR_BLOCK_SUM_WIDTH - 1;

  wire [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_ci_abs = snr_block_ci_next[SUM_SIGN] ?
      {ERH_SNR_BLOCK_SUM_WIDTH{1'b0}} - snr_block_ci_next : snr_block_ci_next;
  wire [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_cq_abs = snr_block_cq_next[SUM_SIGN] ?
      {ERH_SNR_BLOCK_SUM_WIDTH{1'b0}} - snr_block_cq_next : snr_block_cq_next;
  wire [ERH_SNR_BLOCK_SQUARE_WIDTH-1:0] snr_block_ci_sq = {snr_block_ci_high_s4, {SQUARE_SPLIT{1'b0}}} +
      {{SQUARE_HIGH_WIDTH{1'b0}}, snr_block_ci_low_s4};
  wire [ERH_SNR_BLOCK_SQUARE_WIDTH-1:0] snr_block_cq_sq = {snr_block_cq_high_s4, {SQUARE_SPLIT{1'b0}}} +
      {{SQUARE_HIGH_WIDTH{1'b0}}, snr_block_cq_low_s4};
  /* verilator lint_off UNUSEDSIGNAL */
  // the two squares never carry into the top bit of their sum
  wire [ERH_SNR_BLOCK_SQUARE_WIDTH-1:0] snr_block_coh_sum = snr_block_ci_sq + snr_block_cq_sq;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (snr_valid_read_s2 && snr_block_end_s2) begin
      snr_block_uw_s3 <= (snr_kind_read_s2 == ERH_SYM_UW);
      snr_block_ci_s3 <= snr_block_ci_next;
      snr_block_ci_abs_s3 <= snr_block_ci_abs;
      snr_block_cq_abs_s3 <= snr_block_cq_abs;
      snr_block_power_s3 <= snr_block_power_next;
    end
    if (snr_block_valid_s3) begin
      snr_block_uw_s4 <= snr_block_uw_s3;
      snr_block_ci_s4 <= snr_block_ci_s3;
      snr_block_power_s4 <= snr_block_power_s3;
      snr_block_ci_low_s4 <= snr_block_ci_abs_s3 * snr_block_ci_abs_s3[SQUARE_SPLIT-1:0];
      snr_block_ci_high_s4 <= snr_block_ci_abs_s3 * snr_block_ci_abs_s3[SUM_SIGN:SQUARE_SPLIT];
      snr_block_cq_low_s4 <= snr_block_cq_abs_s3 * snr_block_cq_abs_s3[SQUARE_SPLIT-1:0];
      snr_block_cq_high_s4 <= snr_block_cq_abs_s3 * snr_block_cq_abs_s3[SUM_SIGN:SQUARE_SPLIT];
    end
    if (snr_block_valid_s4) begin
      snr_block_uw_b <= snr_block_uw_s4;
      snr_block_uw_read_b <= snr_block_uw_s4;
      snr_block_ci_b <= snr_block_ci_s4;
      snr_block_ci_read_b <= snr_block_ci_s4;
      snr_block_power_b <= snr_block_power_s4;
      snr_block_coh_b <= snr_block_coh_sum[ERH_SNR_BLOCK_COH_WIDTH-1:0];
      snr_block_coh_read_b <= snr_block_coh_sum[ERH_SNR_BLOCK_COH_WIDTH-1:0];
      snr_block_ci_sq_b <= snr_block_ci_sq;
      snr_block_ci_sq_read_b <= snr_block_ci_sq;
    end
  end

  reg [ERH_FADE_LEVEL_WIDTH-1:0] snr_fade_level;

  // the register value is static, so the extra stage only shortens the path from the register file
  always @(posedge clk) snr_fade_level <= cfg_fade_level;

  // burst thresholds from the uw, products registered before every add
  localparam RECIPROCAL_WIDTH = 16;
  localparam [RECIPROCAL_WIDTH-1:0] UW_NOISE_RECIPROCAL = 16'd33288;
  localparam NOISE_SHIFT = 24;
  localparam [ERH_SNR_LIMIT_WIDTH-1:0] LIMIT_MAX = {ERH_SNR_LIMIT_WIDTH{1'b1}};

  // E is 128 P - Q, and the uw's Q is at most 2 (64 2^12)^2
  localparam ENERGY_SHIFT = 7;
  localparam UW_COH_WIDTH = 2 * ($clog2(ERH_UW_SYMBOLS) + ERH_SYM_WIDTH) + 2;
  localparam NOISE_POWER_WIDTH = ERH_SNR_BLOCK_POWER_WIDTH + RECIPROCAL_WIDTH;
  localparam NOISE_PRODUCT_WIDTH = UW_COH_WIDTH + RECIPROCAL_WIDTH;
  localparam NOISE_FULL_WIDTH = NOISE_PRODUCT_WIDTH + ENERGY_SHIFT;
  localparam NOISE_TOP = NOISE_SHIFT + ERH_SNR_LIMIT_WIDTH;

  // F in two products of four level bits each
  localparam LEVEL_PART_WIDTH = ERH_FADE_LEVEL_WIDTH / 2;
  localparam FADE_PART_WIDTH = ERH_SNR_BLOCK_COH_WIDTH + LEVEL_PART_WIDTH;

  reg [NOISE_POWER_WIDTH-1:0] uw_noise_power;
  reg [NOISE_PRODUCT_WIDTH-1:0] uw_noise_coh;
  /* verilator lint_off UNUSEDSIGNAL */
  // products of which the scaling keeps the upper bits
  reg [FADE_PART_WIDTH-1:0] snr_fade_part_low;
  reg [FADE_PART_WIDTH-1:0] snr_fade_part_high;
  /* verilator lint_on UNUSEDSIGNAL */
  (* keep *) reg uw_read_pipe;
  (* keep *) reg [ERH_SNR_THRESHOLD_WIDTH-1:0] snr_fade_threshold_read;

  wire snr_uw_block = snr_block_valid_read_b && snr_block_uw_read_b;
  /* verilator lint_off UNUSEDSIGNAL */
  // the scaling keeps the upper bits
  wire [NOISE_FULL_WIDTH-1:0] uw_noise_full = {{ENERGY_SHIFT{1'b0}}, uw_noise_power, {ENERGY_SHIFT{1'b0}}} -
      {{ENERGY_SHIFT{1'b0}}, uw_noise_coh};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ERH_SNR_THRESHOLD_WIDTH-1:0] snr_fade_threshold_next = {snr_fade_part_high, {LEVEL_PART_WIDTH{1'b0}}} +
      {{LEVEL_PART_WIDTH{1'b0}}, snr_fade_part_low};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uw_pipe <= 1'b0;
      uw_read_pipe <= 1'b0;
      uw_sum_pipe <= 1'b0;
    end else begin
      uw_pipe <= snr_uw_block;
      uw_read_pipe <= snr_uw_block;
      uw_sum_pipe <= uw_read_pipe;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_fade_threshold <= {ERH_SNR_THRESHOLD_WIDTH{1'b0}};
      snr_fade_threshold_read <= {ERH_SNR_THRESHOLD_WIDTH{1'b0}};
      snr_fade_part_low <= {FADE_PART_WIDTH{1'b0}};
      snr_fade_part_high <= {FADE_PART_WIDTH{1'b0}};
      uw_noise_power <= {NOISE_POWER_WIDTH{1'b0}};
      uw_noise_coh <= {NOISE_PRODUCT_WIDTH{1'b0}};
      uw_noise <= {ERH_SNR_LIMIT_WIDTH{1'b0}};
    end else begin
      if (snr_uw_block) begin
        snr_fade_part_low <= snr_block_coh_read_b * snr_fade_level[0+:LEVEL_PART_WIDTH];
        snr_fade_part_high <= snr_block_coh_read_b * snr_fade_level[LEVEL_PART_WIDTH+:LEVEL_PART_WIDTH];
        uw_noise_power <= snr_block_power_b * UW_NOISE_RECIPROCAL;
        uw_noise_coh <= snr_block_coh_read_b[UW_COH_WIDTH-1:0] * UW_NOISE_RECIPROCAL;
      end
      // the threshold is first needed by the pilot block after the uw, so its sum can wait a clock
      if (uw_read_pipe) begin
        snr_fade_threshold <= snr_fade_threshold_next;
        snr_fade_threshold_read <= snr_fade_threshold_next;
        uw_noise <= (|uw_noise_full[NOISE_FULL_WIDTH-1:NOISE_TOP]) ? LIMIT_MAX :
            uw_noise_full[NOISE_SHIFT+:ERH_SNR_LIMIT_WIDTH];
      end
    end
  end

  // pilot acceptance on the in-phase sum, which carries no noise bias, and data-aided totals
  // a pilot block's Q counts eight times, the uw's once
  localparam PILOT_SHIFT = $clog2(ERH_UW_SYMBOLS / ERH_PILOT_SYMBOLS);
  localparam RESIDUAL_POWER_PAD = ERH_SNR_ENERGY_WIDTH - ERH_SNR_BLOCK_POWER_WIDTH - ENERGY_SHIFT;
  localparam RESIDUAL_COH_PAD = ERH_SNR_ENERGY_WIDTH - ERH_SNR_BLOCK_COH_WIDTH;

  reg signed [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_ci_r;
  reg [ERH_SNR_ENERGY_WIDTH-1:0] snr_block_residual_r;
  (* keep *) reg snr_block_valid_read_r;
  (* keep *) reg snr_block_uw_read_r;
  (* keep *) reg snr_block_faded_read_r;

  wire [ERH_SNR_ENERGY_WIDTH-1:0] snr_block_residual = snr_block_uw_read_b ?
      {{RESIDUAL_POWER_PAD{1'b0}}, snr_block_power_b, {ENERGY_SHIFT{1'b0}}} -
      {{RESIDUAL_COH_PAD{1'b0}}, snr_block_coh_read_b} :
      {{RESIDUAL_POWER_PAD{1'b0}}, snr_block_power_b, {ENERGY_SHIFT{1'b0}}} -
      {{(RESIDUAL_COH_PAD - PILOT_SHIFT) {1'b0}}, snr_block_coh_read_b, {PILOT_SHIFT{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_block_valid_r <= 1'b0;
      snr_block_valid_read_r <= 1'b0;
    end else begin
      snr_block_valid_r <= snr_block_valid_read_b;
      snr_block_valid_read_r <= snr_block_valid_read_b;
    end
  end

  wire snr_block_ci_not_positive = snr_block_ci_read_b <= $signed({ERH_SNR_BLOCK_SUM_WIDTH{1'b0}});
  wire snr_block_ci_below_threshold = {snr_block_ci_sq_read_b, {ERH_SNR_FADE_TEST_SHIFT{1'b0}}} <
      {{ERH_SNR_FADE_TEST_PAD{1'b0}}, snr_fade_threshold_read};
  wire snr_block_faded = !snr_block_uw_read_b && (snr_block_ci_not_positive || snr_block_ci_below_threshold);

  always @(posedge clk) begin
    if (snr_block_valid_read_b) begin
      snr_block_uw_r <= snr_block_uw_read_b;
      snr_block_uw_read_r <= snr_block_uw_read_b;
      snr_block_faded_r <= snr_block_faded;
      snr_block_faded_read_r <= snr_block_faded;
      snr_block_ci_r <= snr_block_ci_read_b;
      snr_block_residual_r <= snr_block_residual;
    end
  end


  // data-aided totals: n and v grow by the symbols of each block and by one less
  localparam [ERH_SNR_COUNT_WIDTH-1:0] UW_COUNT = ERH_UW_SYMBOLS[ERH_SNR_COUNT_WIDTH-1:0];
  localparam [ERH_SNR_COUNT_WIDTH-1:0] PILOT_COUNT = ERH_PILOT_SYMBOLS[ERH_SNR_COUNT_WIDTH-1:0];
  localparam CORR_GROWTH = ERH_SNR_CORR_WIDTH - ERH_SNR_BLOCK_SUM_WIDTH;

  (* keep *) reg signed [ERH_SNR_CORR_WIDTH-1:0] snr_da_corr_read;
  (* keep *) reg [ERH_SNR_ENERGY_WIDTH-1:0] snr_da_energy_read;
  (* keep *) reg [ERH_SNR_COUNT_WIDTH-1:0] snr_da_count_read;
  (* keep *) reg [ERH_SNR_COUNT_WIDTH-1:0] snr_da_dof_read;

  wire snr_da_load = snr_block_valid_read_r && (snr_block_uw_read_r || !snr_block_faded_read_r);
  wire signed [ERH_SNR_CORR_WIDTH-1:0] snr_da_block_corr = {
    {CORR_GROWTH{snr_block_ci_r[SUM_SIGN]}}, snr_block_ci_r
  };
  wire signed [ERH_SNR_CORR_WIDTH-1:0] snr_da_corr_next = snr_block_uw_read_r ? snr_da_block_corr :
      snr_da_corr_read + snr_da_block_corr;
  wire [ERH_SNR_ENERGY_WIDTH-1:0] snr_da_energy_next = snr_block_uw_read_r ? snr_block_residual_r :
      snr_da_energy_read + snr_block_residual_r;
  wire [ERH_SNR_COUNT_WIDTH-1:0] snr_da_count_next = snr_block_uw_read_r ? UW_COUNT :
      snr_da_count_read + PILOT_COUNT;
  wire [ERH_SNR_COUNT_WIDTH-1:0] snr_da_dof_next = snr_block_uw_read_r ? UW_COUNT - 1'b1 :
      snr_da_dof_read + PILOT_COUNT - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_da_corr <= {ERH_SNR_CORR_WIDTH{1'b0}};
      snr_da_energy <= {ERH_SNR_ENERGY_WIDTH{1'b0}};
      snr_da_count <= {ERH_SNR_COUNT_WIDTH{1'b0}};
      snr_da_dof <= {ERH_SNR_COUNT_WIDTH{1'b0}};
      snr_da_corr_read <= {ERH_SNR_CORR_WIDTH{1'b0}};
      snr_da_energy_read <= {ERH_SNR_ENERGY_WIDTH{1'b0}};
      snr_da_count_read <= {ERH_SNR_COUNT_WIDTH{1'b0}};
      snr_da_dof_read <= {ERH_SNR_COUNT_WIDTH{1'b0}};
      snr_ref_start <= 1'b0;
    end else begin
      snr_ref_start <= snr_da_load;
      if (snr_da_load) begin
        snr_da_corr <= snr_da_corr_next;
        snr_da_energy <= snr_da_energy_next;
        snr_da_count <= snr_da_count_next;
        snr_da_dof <= snr_da_dof_next;
        snr_da_corr_read <= snr_da_corr_next;
        snr_da_energy_read <= snr_da_energy_next;
        snr_da_count_read <= snr_da_count_next;
        snr_da_dof_read <= snr_da_dof_next;
      end
    end
  end

endmodule
