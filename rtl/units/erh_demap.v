module erh_demap (
    clk,
    rst_n,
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
    snr_llr_scale,
    cfg_ring_ratio,
    demap_llr_valid,
    demap_llr_data,
    demap_llr_count,
    demap_llr_first,
    demap_llr_last,
    demap_llr_abort,
    demap_desc
);

  parameter LLR_WIDTH = 6;

  /* verilator lint_off UNUSEDPARAM */
  // the shared include files define constants for every unit
  `include "erh_defs.vh"
  `include "erh_air.vh"
  `include "erh_modcod.vh"
  `include "erh_snr.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire snr_sym_valid;
  input wire [ERH_SYM_WIDTH-1:0] snr_sym_i;
  input wire [ERH_SYM_WIDTH-1:0] snr_sym_q;
  input wire [ERH_SYM_KIND_WIDTH-1:0] snr_sym_kind;
  input wire snr_sym_first;
  input wire snr_sym_last;
  input wire snr_sym_abort;
  input wire snr_sym_erase;
  input wire [ERH_DESC_WIDTH-1:0] snr_desc;
  input wire [ERH_AMP_REF_WIDTH-1:0] snr_amp_ref;
  input wire [ERH_LLR_SCALE_WIDTH-1:0] snr_llr_scale;

  input wire [ERH_RING_RATIO_WIDTH-1:0] cfg_ring_ratio;

  output reg demap_llr_valid;
  output reg [ERH_SYMBOL_BITS_MAX*LLR_WIDTH-1:0] demap_llr_data;
  output reg [ERH_LLR_COUNT_WIDTH-1:0] demap_llr_count;
  output reg demap_llr_first;
  output reg demap_llr_last;
  output reg demap_llr_abort;
  output reg [ERH_DESC_WIDTH-1:0] demap_desc;

  localparam PIPE_DEPTH = 14;

  // Bursts cut before their UW can start every five clocks. Burst b + n may take the queue entry
  // of burst b only if 1 + 5 (n - 1) > PIPE_DEPTH, so that no read of b meets the write of b + n.
  localparam BURST_SPACING = 5;
  localparam BURSTS_IN_FLIGHT = (PIPE_DEPTH + BURST_SPACING - 1) / BURST_SPACING + 1;
  localparam TAG_WIDTH = $clog2(BURSTS_IN_FLIGHT);
  localparam DESC_ENTRIES = 1 << TAG_WIDTH;
  localparam SYM_WIDTH = ERH_SYM_WIDTH;
  localparam AMP_WIDTH = ERH_AMP_REF_WIDTH;
  localparam SCALE_WIDTH = ERH_LLR_SCALE_WIDTH;
  localparam RADIUS_WIDTH = ERH_RADIUS_WIDTH;
  localparam CONST_WIDTH = ERH_CONST_WIDTH;
  localparam COUNT_WIDTH = ERH_LLR_COUNT_WIDTH;
  localparam BITS = ERH_SYMBOL_BITS_MAX;
  localparam LABEL_WIDTH = BITS;

  // rotations by 45 and 15 degrees, coefficients in U1.15
  localparam COEF_WIDTH = 16;
  localparam COEF_FRAC = 15;
  localparam SUM_WIDTH = SYM_WIDTH + 1;
  localparam ROT_WIDTH = SUM_WIDTH + COEF_WIDTH + 1;
  localparam ROT_SYM_WIDTH = SYM_WIDTH + COEF_WIDTH + 1;
  localparam PROJ_FRAC = 4;
  localparam PROJ_SHIFT = COEF_FRAC - PROJ_FRAC;
  localparam PROJ_WIDTH = SYM_WIDTH + PROJ_FRAC + 1;

  // radius gains
  localparam GAIN_WIDTH = 15;
  localparam GAIN_FULL_WIDTH = AMP_WIDTH + RADIUS_WIDTH;
  localparam GAIN_ROUND_LSB = GAIN_FULL_WIDTH - GAIN_WIDTH - 2;
  localparam GAIN_ROUND_WIDTH = GAIN_FULL_WIDTH - GAIN_ROUND_LSB;

  // metrics in 1/64 lsb^2 and their scaling
  localparam PROD_WIDTH = 32;
  localparam METRIC_WIDTH = 34;
  localparam METRIC_FRAC = 6;
  localparam DELTA_WIDTH = METRIC_WIDTH + 1;
  localparam SCALED_WIDTH = 44;
  localparam FRACTION_WIDTH = 7;
  localparam FRACTION_LOW = 4;
  localparam EXPONENT_WIDTH = SCALE_WIDTH - FRACTION_WIDTH;
  localparam SHIFT_WIDTH = EXPONENT_WIDTH + 1;
  localparam [SHIFT_WIDTH-1:0] SHIFT_BASE = FRACTION_WIDTH + METRIC_FRAC;
  localparam [SHIFT_WIDTH-1:0] SHIFT_HALF = SHIFT_BASE - 1;

  localparam POINTS = 16;
  localparam POINTS_QPSK = 4;
  localparam POINTS_8PSK = 8;
  localparam QUARTER = 4;
  localparam [COUNT_WIDTH-1:0] BITS_QPSK = 2;
  localparam [COUNT_WIDTH-1:0] BITS_8PSK = 3;
  localparam [COUNT_WIDTH-1:0] BITS_16APSK = 4;
  localparam [COEF_WIDTH-1:0] COEF_K45 = 16'd23170;
  localparam [COEF_WIDTH-1:0] COEF_C15 = 16'd31651;
  localparam [COEF_WIDTH-1:0] COEF_S15 = 16'd8481;
  localparam [RADIUS_WIDTH-1:0] RADIUS_ONE = {2'b01, {(RADIUS_WIDTH - 2) {1'b0}}};
  localparam [METRIC_WIDTH-1:0] METRIC_MAX = {1'b0, {(METRIC_WIDTH - 1) {1'b1}}};
  localparam signed [LLR_WIDTH-1:0] LLR_MAX = {1'b0, {(LLR_WIDTH - 1) {1'b1}}};
  localparam signed [LLR_WIDTH-1:0] LLR_MIN = -LLR_MAX;

  // ring geometry, held per burst
  wire ring_ready;
  wire [RADIUS_WIDTH-1:0] ring_r1;
  wire [RADIUS_WIDTH-1:0] ring_r2;
  /* verilator lint_off UNUSEDSIGNAL */
  // the kurtosis root serves the snr unit only
  wire [RADIUS_WIDTH-1:0] ring_kurt_root;
  /* verilator lint_on UNUSEDSIGNAL */

  erh_demap_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ring_ratio(cfg_ring_ratio),
      .ring_ready(ring_ready),
      .ring_r1(ring_r1),
      .ring_r2(ring_r2),
      .ring_kurt_root(ring_kurt_root)
  );

  reg [RADIUS_WIDTH-1:0] demap_r1_held;
  reg [RADIUS_WIDTH-1:0] demap_r2_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_r1_held <= RADIUS_ONE;
      demap_r2_held <= RADIUS_ONE;
    end else if (snr_sym_valid && snr_sym_first && ring_ready) begin
      demap_r1_held <= ring_r1;
      demap_r2_held <= ring_r2;
    end
  end

  // stage valid and flag pipes
  wire demap_in_payload = snr_sym_valid && (snr_sym_kind == ERH_SYM_PAYLOAD);
  reg [PIPE_DEPTH-1:0] demap_pipe;
  reg [PIPE_DEPTH-1:0] demap_abort_pipe;
  reg [PIPE_DEPTH-1:0] demap_first_pipe;
  reg [PIPE_DEPTH-1:0] demap_last_pipe;
  reg demap_seen_payload;
  reg [PIPE_DEPTH-1:0] demap_erase_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_pipe <= {PIPE_DEPTH{1'b0}};
      demap_abort_pipe <= {PIPE_DEPTH{1'b0}};
      demap_first_pipe <= {PIPE_DEPTH{1'b0}};
      demap_last_pipe <= {PIPE_DEPTH{1'b0}};
      demap_erase_pipe <= {PIPE_DEPTH{1'b0}};
      demap_seen_payload <= 1'b0;
    end else begin
      demap_erase_pipe <= {demap_erase_pipe[PIPE_DEPTH-2:0], demap_in_payload && snr_sym_erase};
      demap_pipe <= {demap_pipe[PIPE_DEPTH-2:0], demap_in_payload};
      demap_abort_pipe <= {demap_abort_pipe[PIPE_DEPTH-2:0], snr_sym_abort};
      demap_first_pipe <= {demap_first_pipe[PIPE_DEPTH-2:0], demap_in_payload && !demap_seen_payload};
      demap_last_pipe <= {demap_last_pipe[PIPE_DEPTH-2:0], demap_in_payload && snr_sym_last};
      if (snr_sym_abort || (snr_sym_valid && snr_sym_last)) begin
        demap_seen_payload <= 1'b0;
      end else if (demap_in_payload) begin
        demap_seen_payload <= 1'b1;
      end
    end
  end

  // input capture
  reg signed [SYM_WIDTH-1:0] demap_i_s0;
  reg signed [SYM_WIDTH-1:0] demap_q_s0;
  reg [CONST_WIDTH-1:0] demap_const_s0;
  reg [AMP_WIDTH-1:0] demap_amp_s0;
  reg [SCALE_WIDTH-1:0] demap_scale_s0;
  reg [RADIUS_WIDTH-1:0] demap_r1_s0;
  reg [RADIUS_WIDTH-1:0] demap_r2_s0;

  always @(posedge clk) begin
    if (demap_in_payload) begin
      demap_i_s0 <= snr_sym_i;
      demap_q_s0 <= snr_sym_q;
      demap_const_s0 <= erh_modcod_const(snr_desc[ERH_DESC_MODCOD_LSB+:ERH_MODCOD_WIDTH]);
      demap_amp_s0 <= snr_amp_ref;
      demap_scale_s0 <= snr_llr_scale;
      demap_r1_s0 <= (snr_sym_first && ring_ready) ? ring_r1 : demap_r1_held;
      demap_r2_s0 <= (snr_sym_first && ring_ready) ? ring_r2 : demap_r2_held;
    end
  end

  // burst tags and descriptor queue
  // Every payload symbol rewrites its own burst's entry, because the SNR unit writes Es/N0 and the
  // fade bit into the descriptor while the burst is still passing.
  reg [TAG_WIDTH-1:0] demap_tag;
  reg [PIPE_DEPTH*TAG_WIDTH-1:0] demap_tag_pipe;
  reg [ERH_DESC_WIDTH-1:0] demap_desc_queue[0:DESC_ENTRIES-1];
  wire demap_in_first = demap_in_payload && !demap_seen_payload;
  wire [TAG_WIDTH-1:0] demap_tag_in = demap_in_first ? demap_tag + 1'b1 : demap_tag;
  wire [TAG_WIDTH-1:0] demap_tag_out = demap_tag_pipe[(PIPE_DEPTH-1)*TAG_WIDTH+:TAG_WIDTH];
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_tag <= {TAG_WIDTH{1'b0}};
      demap_tag_pipe <= {PIPE_DEPTH * TAG_WIDTH{1'b0}};
      for (entry = 0; entry < DESC_ENTRIES; entry = entry + 1) begin
        demap_desc_queue[entry] <= {ERH_DESC_WIDTH{1'b0}};
      end
    end else begin
      demap_tag_pipe <= {demap_tag_pipe[(PIPE_DEPTH-1)*TAG_WIDTH-1:0], demap_tag_in};
      if (demap_in_payload) begin
        demap_tag <= demap_tag_in;
        demap_desc_queue[demap_tag_in] <= snr_desc;
      end
    end
  end

  // descriptor of the burst leaving
  // A payload symbol of the same burst entering in this clock is passed straight through, as the
  // queue entry only takes it at the clock edge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_desc <= {ERH_DESC_WIDTH{1'b0}};
    end else if (demap_pipe[PIPE_DEPTH-1] || demap_abort_pipe[PIPE_DEPTH-1]) begin
      if (demap_in_payload && (demap_tag_in == demap_tag_out)) begin
        demap_desc <= snr_desc;
      end else begin
        demap_desc <= demap_desc_queue[demap_tag_out];
      end
    end
  end

  // projection products, registered before they are rounded
  wire signed [SUM_WIDTH-1:0] demap_sum_s0 = {demap_i_s0[SYM_WIDTH-1], demap_i_s0}
      + {demap_q_s0[SYM_WIDTH-1], demap_q_s0};
  wire signed [SUM_WIDTH-1:0] demap_diff_s0 = {demap_i_s0[SYM_WIDTH-1], demap_i_s0}
      - {demap_q_s0[SYM_WIDTH-1], demap_q_s0};

  reg signed [ROT_WIDTH-1:0] demap_uk_s1;
  reg signed [ROT_WIDTH-1:0] demap_vk_s1;
  reg signed [ROT_SYM_WIDTH-1:0] demap_ic_s1;
  reg signed [ROT_SYM_WIDTH-1:0] demap_is_s1;
  reg signed [ROT_SYM_WIDTH-1:0] demap_qc_s1;
  reg signed [ROT_SYM_WIDTH-1:0] demap_qs_s1;
  reg signed [SYM_WIDTH-1:0] demap_i_s1;
  reg signed [SYM_WIDTH-1:0] demap_q_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  // the gain rounding keeps bits 27:11
  reg [GAIN_FULL_WIDTH-1:0] demap_g_outer_full_s1;
  reg [GAIN_FULL_WIDTH-1:0] demap_g_inner_full_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CONST_WIDTH-1:0] demap_const_s1;
  reg [SCALE_WIDTH-1:0] demap_scale_s1;

  always @(posedge clk) begin
    if (demap_pipe[0]) begin
      demap_uk_s1 <= demap_sum_s0 * $signed({1'b0, COEF_K45});
      demap_vk_s1 <= demap_diff_s0 * $signed({1'b0, COEF_K45});
      demap_ic_s1 <= demap_i_s0 * $signed({1'b0, COEF_C15});
      demap_is_s1 <= demap_i_s0 * $signed({1'b0, COEF_S15});
      demap_qc_s1 <= demap_q_s0 * $signed({1'b0, COEF_C15});
      demap_qs_s1 <= demap_q_s0 * $signed({1'b0, COEF_S15});
      demap_i_s1 <= demap_i_s0;
      demap_q_s1 <= demap_q_s0;
      demap_g_outer_full_s1 <= {{RADIUS_WIDTH{1'b0}}, demap_amp_s0} *
          {{AMP_WIDTH{1'b0}}, (demap_const_s0 == ERH_CONST_16APSK) ? demap_r2_s0 : RADIUS_ONE};
      demap_g_inner_full_s1 <= {{RADIUS_WIDTH{1'b0}}, demap_amp_s0}
          * {{AMP_WIDTH{1'b0}}, demap_r1_s0};
      demap_const_s1 <= demap_const_s0;
      demap_scale_s1 <= demap_scale_s0;
    end
  end

  localparam signed [ROT_WIDTH-1:0] PROJ_HALF = 1 <<< (PROJ_SHIFT - 1);

  // a 12-bit symbol projects to at most 2896, so the top bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [PROJ_WIDTH-1:0] round_proj;
    input signed [ROT_WIDTH-1:0] value;
    reg signed [ROT_WIDTH-1:0] rounded;
    begin
      rounded = (value + PROJ_HALF) >>> PROJ_SHIFT;
      round_proj = rounded[PROJ_WIDTH-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [ROT_WIDTH-1:0] demap_a_full = demap_ic_s1 + demap_qs_s1;
  wire signed [ROT_WIDTH-1:0] demap_b_full = demap_is_s1 + demap_qc_s1;
  wire signed [ROT_WIDTH-1:0] demap_c_full = demap_ic_s1 - demap_qs_s1;
  wire signed [ROT_WIDTH-1:0] demap_d_full = demap_is_s1 - demap_qc_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  // the rounding keeps bits 15:1 of each sum
  wire [GAIN_ROUND_WIDTH-1:0] demap_g_outer_round =
      demap_g_outer_full_s1[GAIN_FULL_WIDTH-1:GAIN_ROUND_LSB] + 1'b1;
  wire [GAIN_ROUND_WIDTH-1:0] demap_g_inner_round =
      demap_g_inner_full_s1[GAIN_FULL_WIDTH-1:GAIN_ROUND_LSB] + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  // unit-circle projections in sixteenths of an lsb, radius gains in eighths
  reg signed [PROJ_WIDTH-1:0] demap_pu_s2;
  reg signed [PROJ_WIDTH-1:0] demap_pv_s2;
  reg [GAIN_WIDTH-1:0] demap_g_outer_s2;
  reg [GAIN_WIDTH-1:0] demap_g_inner_s2;
  reg [CONST_WIDTH-1:0] demap_const_s2;
  reg [SCALE_WIDTH-1:0] demap_scale_s2;

  always @(posedge clk) begin
    if (demap_pipe[1]) begin
      demap_pu_s2 <= round_proj(demap_uk_s1);
      demap_pv_s2 <= round_proj(demap_vk_s1);
      demap_g_outer_s2 <= demap_g_outer_round[GAIN_WIDTH:1];
      demap_g_inner_s2 <= demap_g_inner_round[GAIN_WIDTH:1];
      demap_const_s2 <= demap_const_s1;
      demap_scale_s2 <= demap_scale_s1;
    end
  end

  // four multipliers and a squarer over two clocks, operands registered for each
  reg signed [PROJ_WIDTH-1:0] demap_mul_proj[0:3];
  reg [GAIN_WIDTH-1:0] demap_mul_gain_a;
  reg [GAIN_WIDTH-1:0] demap_mul_gain_b;

  always @(posedge clk) begin
    if (demap_pipe[1]) begin
      demap_mul_proj[0] <= (demap_const_s1 == ERH_CONST_16APSK) ? round_proj(demap_a_full)
          : {demap_i_s1[SYM_WIDTH-1], demap_i_s1, {PROJ_FRAC{1'b0}}};
      demap_mul_proj[1] <= (demap_const_s1 == ERH_CONST_16APSK) ? round_proj(demap_b_full)
          : {demap_q_s1[SYM_WIDTH-1], demap_q_s1, {PROJ_FRAC{1'b0}}};
      demap_mul_proj[2] <= round_proj(demap_c_full);
      demap_mul_proj[3] <= round_proj(demap_d_full);
      demap_mul_gain_a <= demap_g_outer_round[GAIN_WIDTH:1];
      demap_mul_gain_b <= demap_g_outer_round[GAIN_WIDTH:1];
    end else if (demap_pipe[2]) begin
      demap_mul_proj[0] <= demap_pu_s2;
      demap_mul_proj[1] <= demap_pv_s2;
      demap_mul_proj[2] <= demap_pu_s2;
      demap_mul_proj[3] <= demap_pv_s2;
      demap_mul_gain_a <= demap_g_outer_s2;
      demap_mul_gain_b <= demap_g_inner_s2;
    end
  end

  wire signed [PROD_WIDTH-1:0] demap_mul_0 = $signed({1'b0, demap_mul_gain_a}) * demap_mul_proj[0];
  wire signed [PROD_WIDTH-1:0] demap_mul_1 = $signed({1'b0, demap_mul_gain_a}) * demap_mul_proj[1];
  wire signed [PROD_WIDTH-1:0] demap_mul_2 = $signed({1'b0, demap_mul_gain_b}) * demap_mul_proj[2];
  wire signed [PROD_WIDTH-1:0] demap_mul_3 = $signed({1'b0, demap_mul_gain_b}) * demap_mul_proj[3];
  wire [2*GAIN_WIDTH-1:0] demap_mul_sq = demap_mul_gain_b * demap_mul_gain_b;

  reg signed [PROD_WIDTH-1:0] demap_prod_a_s3;
  reg signed [PROD_WIDTH-1:0] demap_prod_b_s3;
  reg signed [PROD_WIDTH-1:0] demap_prod_c_s3;
  reg signed [PROD_WIDTH-1:0] demap_prod_d_s3;
  reg signed [PROD_WIDTH-1:0] demap_prod_u_s3;
  reg signed [PROD_WIDTH-1:0] demap_prod_v_s3;
  reg signed [PROD_WIDTH-1:0] demap_prod_iu_s3;
  reg signed [PROD_WIDTH-1:0] demap_prod_iv_s3;
  reg [2*GAIN_WIDTH-1:0] demap_energy_outer_s3;
  reg [2*GAIN_WIDTH-1:0] demap_energy_inner_s3;
  reg [CONST_WIDTH-1:0] demap_const_s3;
  reg [SCALE_WIDTH-1:0] demap_scale_s3;

  always @(posedge clk) begin
    if (demap_pipe[2]) begin
      demap_prod_a_s3 <= demap_mul_0;
      demap_prod_b_s3 <= demap_mul_1;
      demap_prod_c_s3 <= demap_mul_2;
      demap_prod_d_s3 <= demap_mul_3;
      demap_energy_outer_s3 <= demap_mul_sq;
    end
    if (demap_pipe[3]) begin
      demap_prod_u_s3 <= demap_mul_0;
      demap_prod_v_s3 <= demap_mul_1;
      demap_prod_iu_s3 <= demap_mul_2;
      demap_prod_iv_s3 <= demap_mul_3;
      demap_energy_inner_s3 <= demap_mul_sq;
      demap_const_s3 <= demap_const_s2;
      demap_scale_s3 <= demap_scale_s2;
    end
  end

  // point metrics, 1/64 lsb^2 with |r|^2 left out
  function [METRIC_WIDTH-1:0] metric;
    input [2*GAIN_WIDTH-1:0] energy;
    input signed [PROD_WIDTH-1:0] product;
    input negate;
    begin
      if (negate) begin
        metric = $signed({{(METRIC_WIDTH - 2 * GAIN_WIDTH) {1'b0}}, energy}) +
            {{(METRIC_WIDTH - PROD_WIDTH) {product[PROD_WIDTH-1]}}, product};
      end else begin
        metric = $signed({{(METRIC_WIDTH - 2 * GAIN_WIDTH) {1'b0}}, energy}) -
            {{(METRIC_WIDTH - PROD_WIDTH) {product[PROD_WIDTH-1]}}, product};
      end
    end
  endfunction

  reg [POINTS*METRIC_WIDTH-1:0] demap_metric_next;
  reg [POINTS*LABEL_WIDTH-1:0] demap_label_next;

  always @(*) begin
    demap_metric_next = {POINTS{METRIC_MAX}};
    demap_label_next  = {POINTS * LABEL_WIDTH{1'b0}};
    case (demap_const_s3)
      ERH_CONST_QPSK: begin
        demap_metric_next[0*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_u_s3, 1'b0);
        demap_metric_next[1*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_v_s3, 1'b1);
        demap_metric_next[2*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_u_s3, 1'b1);
        demap_metric_next[3*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_v_s3, 1'b0);
        demap_label_next[0+:POINTS_QPSK*LABEL_WIDTH] = {4'b0010, 4'b0011, 4'b0001, 4'b0000};
      end
      ERH_CONST_8PSK: begin
        demap_metric_next[0*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_a_s3, 1'b0);
        demap_metric_next[1*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_u_s3, 1'b0);
        demap_metric_next[2*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_b_s3, 1'b0);
        demap_metric_next[3*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_v_s3, 1'b1);
        demap_metric_next[4*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_a_s3, 1'b1);
        demap_metric_next[5*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_u_s3, 1'b1);
        demap_metric_next[6*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_b_s3, 1'b1);
        demap_metric_next[7*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_v_s3, 1'b0);
        // labels are b2 b1 b0 from the gray map 000 001 011 010 110 111 101 100
        demap_label_next[0+:POINTS_8PSK*LABEL_WIDTH] = {4'b0001, 4'b0101, 4'b0111, 4'b0011, 4'b0010, 4'b0110, 4'b0100, 4'b0000};
      end
      default: begin
        demap_metric_next[0*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_inner_s3, demap_prod_iu_s3, 1'b0);
        demap_metric_next[1*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_inner_s3, demap_prod_iv_s3, 1'b1);
        demap_metric_next[2*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_inner_s3, demap_prod_iu_s3, 1'b1);
        demap_metric_next[3*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_inner_s3, demap_prod_iv_s3, 1'b0);
        demap_metric_next[4*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_a_s3, 1'b0);
        demap_metric_next[5*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_u_s3, 1'b0);
        demap_metric_next[6*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_b_s3, 1'b0);
        demap_metric_next[7*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_d_s3, 1'b1);
        demap_metric_next[8*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_v_s3, 1'b1);
        demap_metric_next[9*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_c_s3, 1'b1);
        demap_metric_next[10*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_a_s3, 1'b1);
        demap_metric_next[11*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_u_s3, 1'b1);
        demap_metric_next[12*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_b_s3, 1'b1);
        demap_metric_next[13*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_d_s3, 1'b0);
        demap_metric_next[14*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_v_s3, 1'b0);
        demap_metric_next[15*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_c_s3, 1'b0);
        // labels are b3 b2 b1 b0: inner ring at 45, 135, 225, 315 degrees, then outer from 15 degrees
        demap_label_next = {
          4'b1001,
          4'b1000,
          4'b1010,
          4'b1110,
          4'b1100,
          4'b1101,
          4'b0101,
          4'b0100,
          4'b0110,
          4'b0010,
          4'b0000,
          4'b0001,
          4'b1011,
          4'b1111,
          4'b0111,
          4'b0011
        };
      end
    endcase
  end

  reg [POINTS*METRIC_WIDTH-1:0] demap_metric_s4;
  reg [POINTS*LABEL_WIDTH-1:0] demap_label_s4;
  reg [SCALE_WIDTH-1:0] demap_scale_s4;
  reg [COUNT_WIDTH-1:0] demap_count_s4;

  always @(posedge clk) begin
    if (demap_pipe[4]) begin
      demap_metric_s4 <= demap_metric_next;
      demap_label_s4  <= demap_label_next;
      demap_scale_s4  <= demap_scale_s3;
      demap_count_s4  <= (demap_const_s3 == ERH_CONST_QPSK) ? BITS_QPSK
          : (demap_const_s3 == ERH_CONST_8PSK) ? BITS_8PSK : BITS_16APSK;
    end
  end

  // per-bit minimum trees, one level a clock
  function [METRIC_WIDTH-1:0] smaller;
    input [METRIC_WIDTH-1:0] left;
    input [METRIC_WIDTH-1:0] right;
    begin
      smaller = ($signed(right) < $signed(left)) ? right : left;
    end
  endfunction

  // The first level is shared by every tree: a pair counts as its minimum when both points
  // carry the tree's bit value, as one point when only that one does, and as METRIC_MAX when
  // neither does. The label decode is thus off the compare path.
  function [METRIC_WIDTH-1:0] pair_entry;
    input [2*METRIC_WIDTH-1:0] pair;
    input [METRIC_WIDTH-1:0] pair_min;
    input [1:0] member;
    begin
      case (member)
        2'b11: pair_entry = pair_min;
        2'b01: pair_entry = pair[0+:METRIC_WIDTH];
        2'b10: pair_entry = pair[METRIC_WIDTH+:METRIC_WIDTH];
        default: pair_entry = METRIC_MAX;
      endcase
    end
  endfunction

  localparam TREES = 2 * BITS;
  localparam PAIRS = POINTS / 2;

  reg [POINTS*METRIC_WIDTH-1:0] demap_metric_s5;
  reg [POINTS*LABEL_WIDTH-1:0] demap_label_s5;
  reg [PAIRS*METRIC_WIDTH-1:0] demap_pair_min_s5;
  reg [QUARTER*METRIC_WIDTH-1:0] demap_quarter_s6[0:TREES-1];
  reg [2*METRIC_WIDTH-1:0] demap_half_s7[0:TREES-1];
  reg [METRIC_WIDTH-1:0] demap_min_s8[0:TREES-1];
  reg signed [DELTA_WIDTH-1:0] demap_delta_s9[0:BITS-1];
  reg [SCALE_WIDTH-1:0] demap_scale_s7;
  reg [COUNT_WIDTH-1:0] demap_count_s7;
  reg [EXPONENT_WIDTH-1:0] demap_exponent_s9;
  reg [COUNT_WIDTH-1:0] demap_count_s9;
  integer bit_index;
  integer tree;
  integer pair;
  integer quarter;
  reg [1:0] member;
  reg [PAIRS*METRIC_WIDTH-1:0] demap_entries[0:TREES-1];

  // tree 2 j + v holds the points whose bit j is v
  always @(*) begin
    for (tree = 0; tree < TREES; tree = tree + 1) begin
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        member[0] = demap_label_s5[(2*pair)*LABEL_WIDTH+tree/2] == tree[0];
        member[1] = demap_label_s5[(2*pair+1)*LABEL_WIDTH+tree/2] == tree[0];
        demap_entries[tree][pair*METRIC_WIDTH+:METRIC_WIDTH] = pair_entry(
            demap_metric_s5[(2*pair)*METRIC_WIDTH+:2*METRIC_WIDTH],
            demap_pair_min_s5[pair*METRIC_WIDTH+:METRIC_WIDTH],
            member);
      end
    end
  end

  always @(posedge clk) begin
    if (demap_pipe[5]) begin
      demap_metric_s5 <= demap_metric_s4;
      demap_label_s5  <= demap_label_s4;
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        demap_pair_min_s5[pair*METRIC_WIDTH+:METRIC_WIDTH] <=
            smaller(demap_metric_s4[(2*pair)*METRIC_WIDTH+:METRIC_WIDTH],
                    demap_metric_s4[(2*pair+1)*METRIC_WIDTH+:METRIC_WIDTH]);
      end
    end
    if (demap_pipe[6]) begin
      for (tree = 0; tree < TREES; tree = tree + 1) begin
        for (quarter = 0; quarter < QUARTER; quarter = quarter + 1) begin
          demap_quarter_s6[tree][quarter*METRIC_WIDTH+:METRIC_WIDTH] <=
              smaller(demap_entries[tree][(2*quarter)*METRIC_WIDTH+:METRIC_WIDTH],
                      demap_entries[tree][(2*quarter+1)*METRIC_WIDTH+:METRIC_WIDTH]);
        end
      end
    end
    if (demap_pipe[7]) begin
      for (tree = 0; tree < TREES; tree = tree + 1) begin
        demap_half_s7[tree] <= {
          smaller(demap_quarter_s6[tree][2*METRIC_WIDTH+:METRIC_WIDTH], demap_quarter_s6[tree][3*METRIC_WIDTH+:METRIC_WIDTH]),
          smaller(demap_quarter_s6[tree][0+:METRIC_WIDTH], demap_quarter_s6[tree][METRIC_WIDTH+:METRIC_WIDTH])
        };
      end
      demap_scale_s7 <= demap_scale_s4;
      demap_count_s7 <= demap_count_s4;
    end
    if (demap_pipe[8]) begin
      for (tree = 0; tree < TREES; tree = tree + 1) begin
        demap_min_s8[tree] <= smaller(demap_half_s7[tree][0+:METRIC_WIDTH], demap_half_s7[tree][METRIC_WIDTH+:METRIC_WIDTH]);
      end
    end
    if (demap_pipe[9]) begin
      for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
        demap_delta_s9[bit_index] <= $signed({demap_min_s8[2*bit_index+1][METRIC_WIDTH-1], demap_min_s8[2*bit_index+1]}) -
            $signed({demap_min_s8[2*bit_index][METRIC_WIDTH-1], demap_min_s8[2*bit_index]});
      end
      demap_exponent_s9 <= demap_scale_s7[FRACTION_WIDTH+:EXPONENT_WIDTH];
      demap_count_s9 <= demap_count_s7;
    end
  end

  // Scaling of every bit at once, then round and saturate. The mantissa 128 + f is split as
  // 16 (8 + f[6:4]) + f[3:0], and the two products are summed with the rounding half.
  localparam PART_WIDTH = DELTA_WIDTH + FRACTION_WIDTH - FRACTION_LOW + 2;

  reg signed [PART_WIDTH-1:0] demap_part_high_s10[0:BITS-1];
  reg signed [PART_WIDTH-1:0] demap_part_low_s10[0:BITS-1];
  reg signed [SCALED_WIDTH-1:0] demap_half_s10;
  reg [SHIFT_WIDTH-1:0] demap_shift_s10;
  reg [COUNT_WIDTH-1:0] demap_count_s10;
  reg signed [SCALED_WIDTH-1:0] demap_biased_s11[0:BITS-1];
  reg [SHIFT_WIDTH-1:0] demap_shift_s11;
  reg [COUNT_WIDTH-1:0] demap_count_s11;

  // Each bit has its own copy of f, held apart by the keep attribute, because one register
  // drove every partial product of the four bits.
  genvar scaled_bit;
  generate
    for (scaled_bit = 0; scaled_bit < BITS; scaled_bit = scaled_bit + 1) begin : g_scale
      (* keep *) reg [FRACTION_WIDTH-1:0] demap_fraction_s9;

      always @(posedge clk) begin
        if (demap_pipe[9]) demap_fraction_s9 <= demap_scale_s7[0+:FRACTION_WIDTH];
        if (demap_pipe[10]) begin
          demap_part_high_s10[scaled_bit] <= demap_delta_s9[scaled_bit]
              * $signed({2'b01, demap_fraction_s9[FRACTION_WIDTH-1:FRACTION_LOW]});
          demap_part_low_s10[scaled_bit] <= demap_delta_s9[scaled_bit]
              * $signed({1'b0, demap_fraction_s9[FRACTION_LOW-1:0]});
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (demap_pipe[10]) begin
      demap_half_s10 <= $signed({{(SCALED_WIDTH - 1) {1'b0}}, 1'b1})
          <<< ({1'b0, demap_exponent_s9} + SHIFT_HALF);
      demap_shift_s10 <= {1'b0, demap_exponent_s9} + SHIFT_BASE;
      demap_count_s10 <= demap_count_s9;
    end
    if (demap_pipe[11]) begin
      for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
        demap_biased_s11[bit_index] <= $signed({demap_part_high_s10[bit_index], {FRACTION_LOW{1'b0}}})
            + $signed({{(SCALED_WIDTH - PART_WIDTH) {demap_part_low_s10[bit_index][PART_WIDTH-1]}}, demap_part_low_s10[bit_index]})
            + demap_half_s10;
      end
      demap_shift_s11 <= demap_shift_s10;
      demap_count_s11 <= demap_count_s10;
    end
  end

  function signed [LLR_WIDTH-1:0] saturate;
    input signed [SCALED_WIDTH-1:0] value;
    begin
      if (value > $signed({{(SCALED_WIDTH - LLR_WIDTH) {1'b0}}, LLR_MAX})) saturate = LLR_MAX;
      else if (value < $signed({{(SCALED_WIDTH - LLR_WIDTH) {1'b1}}, LLR_MIN})) saturate = LLR_MIN;
      else saturate = value[LLR_WIDTH-1:0];
    end
  endfunction

  // the shift and the saturation take a clock each
  reg signed [SCALED_WIDTH-1:0] demap_shifted_s12[0:BITS-1];
  reg [COUNT_WIDTH-1:0] demap_count_s12;

  always @(posedge clk) begin
    if (demap_pipe[12]) begin
      for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
        demap_shifted_s12[bit_index] <= demap_biased_s11[bit_index] >>> demap_shift_s11;
      end
      demap_count_s12 <= demap_count_s11;
    end
  end

  reg [ERH_SYMBOL_BITS_MAX*LLR_WIDTH-1:0] demap_llr_next;

  always @(*) begin
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
      demap_llr_next[bit_index*LLR_WIDTH+:LLR_WIDTH] = saturate(demap_shifted_s12[bit_index]);
    end
    if (demap_count_s12 != BITS_16APSK)
      demap_llr_next[BITS_8PSK*LLR_WIDTH+:LLR_WIDTH] = {LLR_WIDTH{1'b0}};
    if (demap_count_s12 == BITS_QPSK)
      demap_llr_next[BITS_QPSK*LLR_WIDTH+:LLR_WIDTH] = {LLR_WIDTH{1'b0}};
    if (demap_erase_pipe[13]) demap_llr_next = {ERH_SYMBOL_BITS_MAX * LLR_WIDTH{1'b0}};
  end

  // output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_llr_valid <= 1'b0;
      demap_llr_data  <= {ERH_SYMBOL_BITS_MAX * LLR_WIDTH{1'b0}};
      demap_llr_count <= {ERH_LLR_COUNT_WIDTH{1'b0}};
      demap_llr_first <= 1'b0;
      demap_llr_last  <= 1'b0;
      demap_llr_abort <= 1'b0;
    end else begin
      demap_llr_valid <= demap_pipe[13];
      demap_llr_abort <= demap_abort_pipe[13];
      if (demap_pipe[13]) begin
        demap_llr_data  <= demap_llr_next;
        demap_llr_count <= demap_count_s12;
        demap_llr_first <= demap_first_pipe[13];
        demap_llr_last  <= demap_last_pipe[13];
      end else begin
        demap_llr_first <= 1'b0;
        demap_llr_last  <= 1'b0;
      end
    end
  end

endmodule
