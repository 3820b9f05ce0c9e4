module erh_snr (
    clk,
    rst_n,
    sync_sym_valid,
    sync_sym_i,
    sync_sym_q,
    sync_sym_kind,
    sync_sym_first,
    sync_sym_last,
    sync_sym_abort,
    sync_desc,
    cfg_fade_level,
    cfg_fade_flag,
    cfg_ring_ratio,
    cfg_snr_ref,
    det_ref,
    det_ref_age,
    det_ref_ready,
    snr_sym_valid,
    snr_sym_i,
    snr_sym_q,
    snr_sym_kind,
    snr_sym_first,
    snr_sym_last,
    snr_sym_abort,
    snr_sym_erase,
    snr_desc,
    snr_amp_ref,
    snr_llr_scale
);

  /* verilator lint_off UNUSEDPARAM */
  // the shared include files define constants for every unit
  `include "erh_defs.vh"
  `include "erh_air.vh"
  `include "erh_modcod.vh"
  `include "erh_regmap.vh"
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
  /* verilator lint_off UNUSEDSIGNAL */
  // the unit fills in the estimate fields itself
  input wire [ERH_DESC_WIDTH-1:0] sync_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire [ERH_FADE_LEVEL_WIDTH-1:0] cfg_fade_level;
  input wire [ERH_FADE_FLAG_WIDTH-1:0] cfg_fade_flag;
  input wire [ERH_RING_RATIO_WIDTH-1:0] cfg_ring_ratio;
  input wire [ERH_SNR_REF_WIDTH-1:0] cfg_snr_ref;
  input wire [ERH_REF_WIDTH-1:0] det_ref;
  input wire [ERH_REF_AGE_WIDTH-1:0] det_ref_age;
  input wire det_ref_ready;

  output reg snr_sym_valid;
  output reg [ERH_SYM_WIDTH-1:0] snr_sym_i;
  output reg [ERH_SYM_WIDTH-1:0] snr_sym_q;
  output reg [ERH_SYM_KIND_WIDTH-1:0] snr_sym_kind;
  output reg snr_sym_first;
  output reg snr_sym_last;
  output reg snr_sym_abort;
  output reg snr_sym_erase;
  output reg [ERH_DESC_WIDTH-1:0] snr_desc;
  output reg [ERH_AMP_REF_WIDTH-1:0] snr_amp_ref;
  output reg [ERH_LLR_SCALE_WIDTH-1:0] snr_llr_scale;

  localparam DELAY_DEPTH = 128;
  localparam DELAY_PTR_WIDTH = 7;
  localparam STAMP_WIDTH = 8;
  localparam TAP_DELAY = 176;
  localparam OUT_DELAY = 240;
  localparam [STAMP_WIDTH-1:0] TAP_LATENCY = TAP_DELAY;
  localparam [STAMP_WIDTH-1:0] OUT_LATENCY = OUT_DELAY;

  // delay line entry
  localparam ENTRY_I_LSB = 0;
  localparam ENTRY_Q_LSB = ENTRY_I_LSB + ERH_SYM_WIDTH;
  localparam ENTRY_KIND_LSB = ENTRY_Q_LSB + ERH_SYM_WIDTH;
  localparam ENTRY_FIRST_BIT = ENTRY_KIND_LSB + ERH_SYM_KIND_WIDTH;
  localparam ENTRY_LAST_BIT = ENTRY_FIRST_BIT + 1;
  localparam ENTRY_VALID_BIT = ENTRY_LAST_BIT + 1;
  localparam ENTRY_ABORT_BIT = ENTRY_VALID_BIT + 1;
  localparam ENTRY_WIDTH = ENTRY_ABORT_BIT + 1;

  // descriptor slots
  // A burst cut before its uw is one symbol and an abort four clocks later, so first symbols can come five
  // clocks apart. A slot stays taken until its burst's last entry has left the output.
  localparam ABORTED_BURST_CLOCKS = 5;
  localparam DESC_SLOTS = (OUT_DELAY + ABORTED_BURST_CLOCKS - 1) / ABORTED_BURST_CLOCKS + 1;
  localparam SLOT_WIDTH = $clog2(DESC_SLOTS);
  localparam LAST_SLOT_INDEX = DESC_SLOTS - 1;
  localparam [SLOT_WIDTH-1:0] SLOT_LAST = LAST_SLOT_INDEX[SLOT_WIDTH-1:0];
  // the fields the unit fills in lie above ESN0_LSB and are not kept
  localparam SLOT_DESC_WIDTH = ERH_DESC_ESN0_LSB;

  localparam [ERH_RADIUS_WIDTH-1:0] RADIUS_ONE = 16'h4000;

  // the noise gain index is the top of the timing fraction
  localparam TIMING_FRACTION_WIDTH = 12;
  localparam MU_INDEX_LSB = ERH_DESC_TIMING_LSB + TIMING_FRACTION_WIDTH - ERH_SNR_MU_INDEX_WIDTH;

  // ring geometry
  wire ring_ready;
  wire [ERH_RADIUS_WIDTH-1:0] ring_r1;
  wire [ERH_RADIUS_WIDTH-1:0] ring_r2;
  wire [ERH_RADIUS_WIDTH-1:0] ring_kurt_root;

  erh_demap_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ring_ratio(cfg_ring_ratio),
      .ring_ready(ring_ready),
      .ring_r1(ring_r1),
      .ring_r2(ring_r2),
      .ring_kurt_root(ring_kurt_root)
  );

  // delay line with a tap for the decision-directed path
  reg [ENTRY_WIDTH-1:0] snr_delay_entry[0:DELAY_DEPTH-1];
  reg [STAMP_WIDTH-1:0] snr_delay_stamp[0:DELAY_DEPTH-1];
  reg snr_delay_erase[0:DELAY_DEPTH-1];
  reg [DELAY_PTR_WIDTH:0] snr_wr_ptr;
  reg [DELAY_PTR_WIDTH:0] snr_tap_ptr;
  reg [DELAY_PTR_WIDTH:0] snr_out_ptr;
  reg [STAMP_WIDTH-1:0] snr_now;

  wire snr_in_push = sync_sym_valid || sync_sym_abort;
  wire [ENTRY_WIDTH-1:0] snr_in_entry = {
    sync_sym_abort && !sync_sym_valid,
    sync_sym_valid,
    sync_sym_last,
    sync_sym_first,
    sync_sym_kind,
    sync_sym_q,
    sync_sym_i
  };

  wire [DELAY_PTR_WIDTH-1:0] snr_tap_index = snr_tap_ptr[DELAY_PTR_WIDTH-1:0];
  wire [DELAY_PTR_WIDTH-1:0] snr_out_index = snr_out_ptr[DELAY_PTR_WIDTH-1:0];
  wire snr_tap_pop = (snr_tap_ptr != snr_wr_ptr) && (snr_now - snr_delay_stamp[snr_tap_index] == TAP_LATENCY);
  wire snr_out_pop = (snr_out_ptr != snr_wr_ptr) && (snr_now - snr_delay_stamp[snr_out_index] == OUT_LATENCY);
  wire [ENTRY_WIDTH-1:0] snr_tap_entry = snr_delay_entry[snr_tap_index];
  wire [ENTRY_WIDTH-1:0] snr_out_entry = snr_delay_entry[snr_out_index];

  // erase decisions land while the symbol is still ahead of the tap
  wire ers_dec_valid;
  wire ers_dec_erase;
  wire [DELAY_PTR_WIDTH:0] ers_dec_ptr;
  wire [DELAY_PTR_WIDTH:0] ers_dec_ahead = ers_dec_ptr - snr_tap_ptr;
  wire [DELAY_PTR_WIDTH:0] ers_line_fill = snr_wr_ptr - snr_tap_ptr;
  wire ers_dec_in_line = ers_dec_ahead < ers_line_fill;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  wire snr_erase_late = ers_dec_valid && !ers_dec_in_line;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (snr_in_push) begin
      snr_delay_entry[snr_wr_ptr[DELAY_PTR_WIDTH-1:0]] <= snr_in_entry;
      snr_delay_stamp[snr_wr_ptr[DELAY_PTR_WIDTH-1:0]] <= snr_now;
      snr_delay_erase[snr_wr_ptr[DELAY_PTR_WIDTH-1:0]] <= 1'b0;
    end
    if (ers_dec_valid && ers_dec_erase && ers_dec_in_line) begin
      snr_delay_erase[ers_dec_ptr[DELAY_PTR_WIDTH-1:0]] <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_wr_ptr <= {(DELAY_PTR_WIDTH + 1) {1'b0}};
      snr_tap_ptr <= {(DELAY_PTR_WIDTH + 1) {1'b0}};
      snr_out_ptr <= {(DELAY_PTR_WIDTH + 1) {1'b0}};
      snr_now <= {STAMP_WIDTH{1'b0}};
    end else begin
      snr_now <= snr_now + 1'b1;
      if (snr_in_push) snr_wr_ptr <= snr_wr_ptr + 1'b1;
      if (snr_tap_pop) snr_tap_ptr <= snr_tap_ptr + 1'b1;
      if (snr_out_pop) snr_out_ptr <= snr_out_ptr + 1'b1;
    end
  end

  // per-burst descriptors, written at the first symbol and read at the tap and at the output
  reg [SLOT_DESC_WIDTH-1:0] snr_desc_slot[0:DESC_SLOTS-1];
  reg [SLOT_WIDTH-1:0] snr_in_slot;
  reg [SLOT_WIDTH-1:0] snr_tap_slot;
  reg [SLOT_WIDTH-1:0] snr_out_slot_next;

  function [SLOT_WIDTH-1:0] slot_after;
    input [SLOT_WIDTH-1:0] slot;
    begin
      slot_after = (slot == SLOT_LAST) ? {SLOT_WIDTH{1'b0}} : slot + 1'b1;
    end
  endfunction

  wire snr_slot_write = sync_sym_valid && sync_sym_first;
  wire [SLOT_WIDTH-1:0] snr_in_slot_next = slot_after(snr_in_slot);
  wire [SLOT_WIDTH-1:0] snr_in_slot_now = snr_slot_write ? snr_in_slot_next : snr_in_slot;

  always @(posedge clk) begin
    if (snr_slot_write) begin
      snr_desc_slot[snr_in_slot_next] <= sync_desc[SLOT_DESC_WIDTH-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_in_slot <= SLOT_LAST;
    end else if (snr_slot_write) begin
      snr_in_slot <= snr_in_slot_next;
    end
  end

  // per-burst context
  reg [ERH_CONST_WIDTH-1:0] snr_in_const;
  reg [ERH_RADIUS_WIDTH-1:0] snr_in_r1;
  reg [ERH_RADIUS_WIDTH-1:0] snr_in_r2;
  reg [ERH_RADIUS_WIDTH-1:0] snr_in_kurt_root;
  reg [ERH_REF_WIDTH-1:0] snr_in_ref;
  reg [ERH_REF_AGE_WIDTH-1:0] snr_in_ref_age;
  reg snr_in_ref_ready;
  reg [ERH_SNR_MU_INDEX_WIDTH-1:0] snr_in_mu_index;

  // noise reference and timing fraction of the burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_in_ref <= {ERH_REF_WIDTH{1'b0}};
      snr_in_ref_age <= {ERH_REF_AGE_WIDTH{1'b0}};
      snr_in_ref_ready <= 1'b0;
      snr_in_mu_index <= {ERH_SNR_MU_INDEX_WIDTH{1'b0}};
    end else if (sync_sym_valid && sync_sym_first) begin
      snr_in_ref <= det_ref;
      snr_in_ref_age <= det_ref_age;
      snr_in_ref_ready <= det_ref_ready;
      snr_in_mu_index <= sync_desc[MU_INDEX_LSB+:ERH_SNR_MU_INDEX_WIDTH];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_in_const <= ERH_CONST_QPSK;
      snr_in_r1 <= RADIUS_ONE;
      snr_in_r2 <= RADIUS_ONE;
      snr_in_kurt_root <= RADIUS_ONE;
    end else if (sync_sym_valid) begin
      if (sync_sym_first) begin
        snr_in_const <= erh_modcod_const(sync_desc[ERH_DESC_MODCOD_LSB+:ERH_MODCOD_WIDTH]);
        if (ring_ready) begin
          snr_in_r1 <= ring_r1;
          snr_in_r2 <= ring_r2;
          snr_in_kurt_root <= ring_kurt_root;
        end
      end
    end
  end

  // known-symbol statistics, data-aided totals and the uw's thresholds
  wire snr_valid_s2;
  wire snr_first_s2;
  wire snr_last_s2;
  wire [ERH_SYM_KIND_WIDTH-1:0] snr_kind_s2;
  wire [ERH_SNR_POWER_WIDTH-1:0] snr_power_s2;
  wire [DELAY_PTR_WIDTH:0] snr_ptr_s2;
  wire snr_block_valid_b;
  wire snr_block_uw_b;
  wire signed [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_ci_b;
  wire [ERH_SNR_BLOCK_SQUARE_WIDTH-1:0] snr_block_ci_sq_b;
  wire [ERH_SNR_BLOCK_COH_WIDTH-1:0] snr_block_coh_b;
  wire snr_block_valid_r;
  wire snr_block_uw_r;
  wire snr_block_faded_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // the flag takes the fade threshold over 2^17
  wire [ERH_SNR_THRESHOLD_WIDTH-1:0] snr_fade_threshold;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ERH_SNR_LIMIT_WIDTH-1:0] uw_noise;
  wire uw_pipe;
  wire uw_sum_pipe;
  wire signed [ERH_SNR_CORR_WIDTH-1:0] snr_da_corr;
  wire [ERH_SNR_ENERGY_WIDTH-1:0] snr_da_energy;
  wire [ERH_SNR_COUNT_WIDTH-1:0] snr_da_count;
  wire [ERH_SNR_COUNT_WIDTH-1:0] snr_da_dof;
  wire snr_ref_start;

  erh_snr_known #(
      .DELAY_PTR_WIDTH(DELAY_PTR_WIDTH)
  ) u_known (
      .clk(clk),
      .rst_n(rst_n),
      .sync_sym_valid(sync_sym_valid),
      .sync_sym_i(sync_sym_i),
      .sync_sym_q(sync_sym_q),
      .sync_sym_kind(sync_sym_kind),
      .sync_sym_first(sync_sym_first),
      .sync_sym_last(sync_sym_last),
      .sync_sym_abort(sync_sym_abort),
      .snr_wr_ptr(snr_wr_ptr),
      .cfg_fade_level(cfg_fade_level),
      .snr_valid_s2(snr_valid_s2),
      .snr_first_s2(snr_first_s2),
      .snr_last_s2(snr_last_s2),
      .snr_kind_s2(snr_kind_s2),
      .snr_power_s2(snr_power_s2),
      .snr_ptr_s2(snr_ptr_s2),
      .snr_block_valid_b(snr_block_valid_b),
      .snr_block_uw_b(snr_block_uw_b),
      .snr_block_ci_b(snr_block_ci_b),
      .snr_block_ci_sq_b(snr_block_ci_sq_b),
      .snr_block_coh_b(snr_block_coh_b),
      .snr_block_valid_r(snr_block_valid_r),
      .snr_block_uw_r(snr_block_uw_r),
      .snr_block_faded_r(snr_block_faded_r),
      .snr_fade_threshold(snr_fade_threshold),
      .uw_noise(uw_noise),
      .uw_pipe(uw_pipe),
      .uw_sum_pipe(uw_sum_pipe),
      .snr_da_corr(snr_da_corr),
      .snr_da_energy(snr_da_energy),
      .snr_da_count(snr_da_count),
      .snr_da_dof(snr_da_dof),
      .snr_ref_start(snr_ref_start)
  );


  // payload power squared over two clocks
  localparam M4_OPERAND_WIDTH = ERH_SNR_POWER_WIDTH / 2;
  localparam M4_PRODUCT_WIDTH = ERH_SNR_POWER_WIDTH + M4_OPERAND_WIDTH;
  localparam M4_DEPTH = 3;

  reg [ERH_SNR_POWER_WIDTH-1:0] snr_m4_power;
  reg [M4_OPERAND_WIDTH-1:0] snr_m4_operand;
  reg [M4_PRODUCT_WIDTH-1:0] snr_m4_low;
  reg [M4_PRODUCT_WIDTH-1:0] snr_m4_high;
  reg [M4_DEPTH-1:0] snr_m4_pipe;
  reg snr_m4_last;

  wire snr_pay_s2 = snr_valid_s2 && (snr_kind_s2 == ERH_SYM_PAYLOAD);
  wire [M4_PRODUCT_WIDTH-1:0] snr_m4_product = {{M4_OPERAND_WIDTH{1'b0}}, snr_m4_power} *
      {{ERH_SNR_POWER_WIDTH{1'b0}}, snr_m4_operand};
  wire [ERH_SNR_SQUARE_WIDTH-1:0] snr_m4_square = {snr_m4_high, {M4_OPERAND_WIDTH{1'b0}}} +
      {{M4_OPERAND_WIDTH{1'b0}}, snr_m4_low};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_m4_pipe <= {M4_DEPTH{1'b0}};
    end else begin
      snr_m4_pipe <= {snr_m4_pipe[1:0], snr_pay_s2};
    end
  end

  always @(posedge clk) begin
    if (snr_pay_s2) begin
      snr_m4_power <= snr_power_s2;
      snr_m4_operand <= snr_power_s2[M4_OPERAND_WIDTH-1:0];
      snr_m4_last <= snr_last_s2;
    end
    if (snr_m4_pipe[0]) snr_m4_operand <= snr_m4_power[M4_OPERAND_WIDTH+:M4_OPERAND_WIDTH];
    if (snr_m4_pipe[0]) snr_m4_low <= snr_m4_product;
    if (snr_m4_pipe[1]) snr_m4_high <= snr_m4_product;
  end


  // fade flag
  wire flg_fade;

  erh_snr_flag u_flag (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_fade_flag(cfg_fade_flag),
      .snr_block_valid_b(snr_block_valid_b),
      .snr_block_uw_b(snr_block_uw_b),
      .snr_block_ci_b(snr_block_ci_b),
      .snr_block_ci_sq_b(snr_block_ci_sq_b),
      .snr_block_coh_b(snr_block_coh_b),
      .snr_block_valid_r(snr_block_valid_r),
      .snr_block_uw_r(snr_block_uw_r),
      .snr_block_faded_r(snr_block_faded_r),
      .uw_pipe(uw_pipe),
      .uw_sum_pipe(uw_sum_pipe),
      .uw_fade_level(snr_fade_threshold[ERH_SNR_LEVEL_SHIFT+:ERH_SNR_LEVEL_WIDTH]),
      .uw_noise(uw_noise),
      .snr_m4_mid(snr_m4_pipe[1]),
      .snr_m4_done(snr_m4_pipe[2]),
      .snr_m4_power(snr_m4_power),
      .snr_m4_last(snr_m4_last),
      .flg_fade(flg_fade)
  );


  // fade erasure decision
  wire [ERH_SNR_POWER_WIDTH-1:0] ers_dec_power;
  wire [ERH_SNR_SQUARE_WIDTH-1:0] ers_dec_square;
  wire ers_dec_first;
  wire ers_dec_last;

  erh_snr_erase #(
      .DELAY_PTR_WIDTH(DELAY_PTR_WIDTH)
  ) u_erase (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_snr_ref(cfg_snr_ref),
      .snr_uw_done(uw_sum_pipe),
      .snr_uw_noise(uw_noise),
      .snr_uw_signal(snr_block_coh_b[ERH_SNR_ES16_SHIFT+:ERH_SNR_SIGNAL_WIDTH]),
      .snr_valid_s2(snr_valid_s2),
      .snr_first_s2(snr_first_s2),
      .snr_last_s2(snr_last_s2),
      .snr_pay_s2(snr_pay_s2),
      .snr_ptr_s2(snr_ptr_s2),
      .snr_m4_done(snr_m4_pipe[2]),
      .snr_m4_power(snr_m4_power),
      .snr_m4_square(snr_m4_square),
      .ers_dec_valid(ers_dec_valid),
      .ers_dec_erase(ers_dec_erase),
      .ers_dec_ptr(ers_dec_ptr),
      .ers_dec_power(ers_dec_power),
      .ers_dec_square(ers_dec_square),
      .ers_dec_first(ers_dec_first),
      .ers_dec_last(ers_dec_last)
  );

  // payload moments, addends registered first
  reg acc_valid;
  reg acc_first;
  reg acc_last;
  reg acc_kept;
  reg [ERH_SNR_POWER_WIDTH-1:0] acc_power;
  reg [ERH_SNR_POWER_WIDTH-1:0] acc_power_all;
  reg [ERH_SNR_SQUARE_WIDTH-1:0] acc_square;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid <= 1'b0;
    end else begin
      acc_valid <= ers_dec_valid;
    end
  end

  always @(posedge clk) begin
    if (ers_dec_valid) begin
      acc_first <= ers_dec_first;
      acc_last <= ers_dec_last;
      acc_kept <= !ers_dec_erase;
      acc_power <= ers_dec_erase ? {ERH_SNR_POWER_WIDTH{1'b0}} : ers_dec_power;
      acc_power_all <= ers_dec_power;
      acc_square <= ers_dec_square;
    end
  end

  reg [ERH_SNR_SUM2_WIDTH-1:0] snr_pay_sum2;
  reg [ERH_SNR_PAY_COUNT_WIDTH-1:0] snr_pay_count;
  reg [ERH_SNR_SUM4_WIDTH-1:0] snr_pay_sum4;
  reg [ERH_SNR_SUM2_WIDTH-1:0] snr_all_sum2;
  reg [ERH_SNR_PAY_COUNT_WIDTH-1:0] snr_all_count;

  localparam SUM2_PAD = ERH_SNR_SUM2_WIDTH - ERH_SNR_POWER_WIDTH;
  localparam SUM4_PAD = ERH_SNR_SUM4_WIDTH - ERH_SNR_SQUARE_WIDTH;
  localparam [ERH_SNR_PAY_COUNT_WIDTH-1:0] COUNT_ONE = 1;

  wire [ERH_SNR_SUM2_WIDTH-1:0] snr_pay_sum2_next = (acc_first ? {ERH_SNR_SUM2_WIDTH{1'b0}} : snr_pay_sum2) +
      {{SUM2_PAD{1'b0}}, acc_power};
  wire [ERH_SNR_PAY_COUNT_WIDTH-1:0] snr_pay_count_next = (acc_first ?
      {ERH_SNR_PAY_COUNT_WIDTH{1'b0}} : snr_pay_count) + {{(ERH_SNR_PAY_COUNT_WIDTH - 1) {1'b0}}, acc_kept};
  wire [ERH_SNR_SUM4_WIDTH-1:0] snr_pay_sum4_next = (acc_first ? {ERH_SNR_SUM4_WIDTH{1'b0}} : snr_pay_sum4) +
      {{SUM4_PAD{1'b0}}, acc_square};
  wire [ERH_SNR_SUM2_WIDTH-1:0] snr_all_sum2_next = (acc_first ? {ERH_SNR_SUM2_WIDTH{1'b0}} : snr_all_sum2) +
      {{SUM2_PAD{1'b0}}, acc_power_all};
  wire [ERH_SNR_PAY_COUNT_WIDTH-1:0] snr_all_count_next = (acc_first ?
      {ERH_SNR_PAY_COUNT_WIDTH{1'b0}} : snr_all_count) + COUNT_ONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_pay_sum2  <= {ERH_SNR_SUM2_WIDTH{1'b0}};
      snr_pay_count <= {ERH_SNR_PAY_COUNT_WIDTH{1'b0}};
      snr_pay_sum4  <= {ERH_SNR_SUM4_WIDTH{1'b0}};
      snr_all_sum2  <= {ERH_SNR_SUM2_WIDTH{1'b0}};
      snr_all_count <= {ERH_SNR_PAY_COUNT_WIDTH{1'b0}};
    end else if (acc_valid) begin
      snr_pay_sum2  <= snr_pay_sum2_next;
      snr_pay_count <= snr_pay_count_next;
      snr_pay_sum4  <= snr_pay_sum4_next;
      snr_all_sum2  <= snr_all_sum2_next;
      snr_all_count <= snr_all_count_next;
    end
  end

  // burst snapshot for the final estimate
  reg signed [ERH_SNR_CORR_WIDTH-1:0] fin_da_corr;
  reg [ERH_SNR_ENERGY_WIDTH-1:0] fin_da_energy;
  reg [ERH_SNR_COUNT_WIDTH-1:0] fin_da_count;
  reg [ERH_SNR_COUNT_WIDTH-1:0] fin_da_dof;
  reg [ERH_SNR_SUM2_WIDTH-1:0] fin_pay_sum2;
  reg [ERH_SNR_SUM4_WIDTH-1:0] fin_pay_sum4;
  reg [ERH_SNR_PAY_COUNT_WIDTH-1:0] fin_pay_count;
  reg [ERH_SNR_SUM2_WIDTH-1:0] fin_all_sum2;
  reg [ERH_SNR_PAY_COUNT_WIDTH-1:0] fin_all_count;
  reg [ERH_CONST_WIDTH-1:0] fin_const;
  reg [ERH_RADIUS_WIDTH-1:0] fin_kurt_root;
  reg fin_fade;
  reg [SLOT_WIDTH-1:0] fin_slot;
  reg [SLOT_WIDTH-1:0] snr_last_slot;
  reg [ERH_CONST_WIDTH-1:0] snr_last_const;
  reg [ERH_RADIUS_WIDTH-1:0] snr_last_kurt_root;
  reg [ERH_REF_WIDTH-1:0] snr_last_ref;
  reg [ERH_REF_AGE_WIDTH-1:0] snr_last_ref_age;
  reg snr_last_ref_ready;
  reg [ERH_SNR_MU_INDEX_WIDTH-1:0] snr_last_mu_index;
  reg [ERH_REF_WIDTH-1:0] fin_ref;
  reg [ERH_REF_AGE_WIDTH-1:0] fin_ref_age;
  reg fin_ref_ready;
  reg [ERH_SNR_MU_INDEX_WIDTH-1:0] fin_mu_index;

  // burst state is taken at the last symbol, because the next burst can start before the snapshot and overwrite it
  always @(posedge clk) begin
    if (sync_sym_valid && sync_sym_last) begin
      snr_last_slot <= snr_in_slot_now;
      snr_last_const <= snr_in_const;
      snr_last_kurt_root <= (snr_in_const == ERH_CONST_16APSK) ? snr_in_kurt_root : RADIUS_ONE;
      snr_last_ref <= sync_sym_first ? det_ref : snr_in_ref;
      snr_last_ref_age <= sync_sym_first ? det_ref_age : snr_in_ref_age;
      snr_last_ref_ready <= sync_sym_first ? det_ref_ready : snr_in_ref_ready;
      snr_last_mu_index <= sync_sym_first ?
          sync_desc[MU_INDEX_LSB+:ERH_SNR_MU_INDEX_WIDTH] : snr_in_mu_index;
    end
    if (acc_valid && acc_last) begin
      fin_da_corr <= snr_da_corr;
      fin_da_energy <= snr_da_energy;
      fin_da_count <= snr_da_count;
      fin_da_dof <= snr_da_dof;
      fin_pay_sum2 <= snr_pay_sum2_next;
      fin_pay_sum4 <= snr_pay_sum4_next;
      fin_pay_count <= snr_pay_count_next;
      fin_all_sum2 <= snr_all_sum2_next;
      fin_all_count <= snr_all_count_next;
      fin_const <= snr_last_const;
      fin_kurt_root <= snr_last_kurt_root;
      fin_fade <= flg_fade;
      fin_slot <= snr_last_slot;
      fin_ref <= snr_last_ref;
      fin_ref_age <= snr_last_ref_age;
      fin_ref_ready <= snr_last_ref_ready;
      fin_mu_index <= snr_last_mu_index;
    end
  end

  // calc carries the low bit of the slot with its result
  wire fin_tag = fin_slot[0];

  // decision-directed residual on the tap
  wire tap_valid = snr_tap_pop && snr_tap_entry[ENTRY_VALID_BIT];
  wire tap_abort = snr_tap_pop && snr_tap_entry[ENTRY_ABORT_BIT];
  wire tap_first = snr_tap_entry[ENTRY_FIRST_BIT];

  // an index past the last slot is never formed, and reading zero there keeps the netlist defined
  wire [ERH_MODCOD_WIDTH-1:0] tap_modcod = (snr_tap_slot > SLOT_LAST) ? {ERH_MODCOD_WIDTH{1'b0}} :
      snr_desc_slot[snr_tap_slot][ERH_DESC_MODCOD_LSB+:ERH_MODCOD_WIDTH];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_tap_slot <= {SLOT_WIDTH{1'b0}};
    end else if (tap_valid && tap_first) begin
      snr_tap_slot <= slot_after(snr_tap_slot);
    end
  end

  wire tap_dd_done;
  wire signed [ERH_SNR_DD_WIDTH-1:0] tap_dd_total;

  wire [ERH_AMP_REF_WIDTH-1:0] ref_amp;
  wire [ERH_LLR_SCALE_WIDTH-1:0] ref_scale;
  wire [ERH_SNR_GAIN_WIDTH-1:0] ref_gain_outer;
  wire [ERH_SNR_GAIN_WIDTH-1:0] ref_gain_inner;
  wire [ERH_SNR_GAIN_ENERGY_WIDTH-1:0] ref_energy_outer;
  wire [ERH_SNR_GAIN_ENERGY_WIDTH-1:0] ref_energy_inner;

  erh_snr_tap u_tap (
      .clk(clk),
      .rst_n(rst_n),
      .tap_valid(tap_valid),
      .tap_abort(tap_abort),
      .tap_first(tap_first),
      .tap_last(snr_tap_entry[ENTRY_LAST_BIT]),
      .tap_erase(snr_delay_erase[snr_tap_index]),
      .tap_kind(snr_tap_entry[ENTRY_KIND_LSB+:ERH_SYM_KIND_WIDTH]),
      .tap_i(snr_tap_entry[ENTRY_I_LSB+:ERH_SYM_WIDTH]),
      .tap_q(snr_tap_entry[ENTRY_Q_LSB+:ERH_SYM_WIDTH]),
      .tap_modcod(tap_modcod),
      .ref_gain_outer(ref_gain_outer),
      .ref_gain_inner(ref_gain_inner),
      .ref_energy_outer(ref_energy_outer),
      .ref_energy_inner(ref_energy_inner),
      .tap_dd_done(tap_dd_done),
      .tap_dd_final(tap_dd_total)
  );

  // reference and final Es/N0 programs
  wire calc_esn0_valid;
  wire signed [ERH_ESN0_WIDTH-1:0] calc_esn0;
  wire calc_esn0_fade;
  wire calc_esn0_ref;
  wire calc_esn0_tag;

  erh_snr_calc u_calc (
      .clk(clk),
      .rst_n(rst_n),
      .calc_ref_start(snr_ref_start),
      .calc_final_start(tap_dd_done),
      .snr_da_corr(snr_da_corr),
      .snr_da_energy(snr_da_energy),
      .snr_da_count(snr_da_count),
      .snr_da_dof(snr_da_dof),
      .snr_in_const(snr_in_const),
      .snr_in_r1(snr_in_r1),
      .snr_in_r2(snr_in_r2),
      .fin_da_corr(fin_da_corr),
      .fin_da_energy(fin_da_energy),
      .fin_da_count(fin_da_count),
      .fin_da_dof(fin_da_dof),
      .fin_pay_sum2(fin_pay_sum2),
      .fin_pay_sum4(fin_pay_sum4),
      .fin_pay_count(fin_pay_count),
      .fin_all_sum2(fin_all_sum2),
      .fin_all_count(fin_all_count),
      .fin_const(fin_const),
      .fin_kurt_root(fin_kurt_root),
      .fin_fade(fin_fade),
      .fin_tag(fin_tag),
      .fin_ref(fin_ref),
      .fin_ref_age(fin_ref_age),
      .fin_ref_ready(fin_ref_ready),
      .fin_mu_index(fin_mu_index),
      .cfg_snr_ref(cfg_snr_ref),
      .tap_dd_total(tap_dd_total),
      .ref_amp(ref_amp),
      .ref_scale(ref_scale),
      .ref_gain_outer(ref_gain_outer),
      .ref_gain_inner(ref_gain_inner),
      .ref_energy_outer(ref_energy_outer),
      .ref_energy_inner(ref_energy_inner),
      .calc_esn0_valid(calc_esn0_valid),
      .calc_esn0(calc_esn0),
      .calc_esn0_fade(calc_esn0_fade),
      .calc_esn0_ref(calc_esn0_ref),
      .calc_esn0_tag(calc_esn0_tag)
  );

  // output side
  wire out_valid = snr_out_pop && snr_out_entry[ENTRY_VALID_BIT];
  wire out_abort = snr_out_pop && snr_out_entry[ENTRY_ABORT_BIT];
  wire out_first = snr_out_entry[ENTRY_FIRST_BIT];
  wire [ERH_SYM_KIND_WIDTH-1:0] out_kind = snr_out_entry[ENTRY_KIND_LSB+:ERH_SYM_KIND_WIDTH];
  reg out_prev_known;
  reg [SLOT_WIDTH-1:0] out_slot;

  wire [SLOT_DESC_WIDTH-1:0] out_slot_desc = (snr_out_slot_next > SLOT_LAST) ? {SLOT_DESC_WIDTH{1'b0}} :
      snr_desc_slot[snr_out_slot_next];
  wire out_esn0_here = {fin_slot[SLOT_WIDTH-1:1], calc_esn0_tag} == out_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_sym_valid <= 1'b0;
      snr_sym_i <= {ERH_SYM_WIDTH{1'b0}};
      snr_sym_q <= {ERH_SYM_WIDTH{1'b0}};
      snr_sym_kind <= {ERH_SYM_KIND_WIDTH{1'b0}};
      snr_sym_first <= 1'b0;
      snr_sym_last <= 1'b0;
      snr_sym_abort <= 1'b0;
      snr_sym_erase <= 1'b0;
      snr_desc <= {ERH_DESC_WIDTH{1'b0}};
      snr_amp_ref <= {ERH_AMP_REF_WIDTH{1'b0}};
      snr_llr_scale <= {ERH_LLR_SCALE_WIDTH{1'b0}};
      out_prev_known <= 1'b0;
      out_slot <= SLOT_LAST;
      snr_out_slot_next <= {SLOT_WIDTH{1'b0}};
    end else begin
      snr_sym_valid <= out_valid;
      snr_sym_abort <= out_abort;
      snr_sym_erase <= out_valid && (out_kind == ERH_SYM_PAYLOAD) && snr_delay_erase[snr_out_index];
      if (out_valid) begin
        snr_sym_i <= snr_out_entry[ENTRY_I_LSB+:ERH_SYM_WIDTH];
        snr_sym_q <= snr_out_entry[ENTRY_Q_LSB+:ERH_SYM_WIDTH];
        snr_sym_kind <= out_kind;
        snr_sym_first <= out_first;
        snr_sym_last <= snr_out_entry[ENTRY_LAST_BIT];
        out_prev_known <= (out_kind != ERH_SYM_PAYLOAD);
        if (out_kind == ERH_SYM_PAYLOAD && out_prev_known) begin
          snr_amp_ref   <= ref_amp;
          snr_llr_scale <= ref_scale;
        end
        if (out_first) begin
          out_slot <= snr_out_slot_next;
          snr_out_slot_next <= slot_after(snr_out_slot_next);
          snr_desc <= {{(ERH_DESC_WIDTH - SLOT_DESC_WIDTH) {1'b0}}, out_slot_desc};
        end
      end else begin
        snr_sym_first <= 1'b0;
        snr_sym_last  <= 1'b0;
      end
      if (out_abort) out_prev_known <= 1'b0;
      if (calc_esn0_valid && out_esn0_here) begin
        snr_desc[ERH_DESC_ESN0_LSB+:ERH_ESN0_WIDTH] <= calc_esn0;
        snr_desc[ERH_DESC_FADE_BIT] <= calc_esn0_fade;
        snr_desc[ERH_DESC_ESN0_REF_BIT] <= calc_esn0_ref;
      end
    end
  end

endmodule
