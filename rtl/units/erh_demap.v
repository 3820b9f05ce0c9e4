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
  localparam PROJ_WIDTH = 17;
  localparam GAIN_WIDTH = 15;
  localparam PROD_WIDTH = 32;
  localparam METRIC_WIDTH = 34;
  localparam DELTA_WIDTH = 35;
  localparam SCALED_WIDTH = 44;
  localparam POINTS = 16;
  localparam QUARTER = 4;
  localparam [15:0] COEF_K45 = 16'd23170;
  localparam [15:0] COEF_C15 = 16'd31651;
  localparam [15:0] COEF_S15 = 16'd8481;
  localparam [15:0] RADIUS_ONE = 16'h4000;
  localparam [METRIC_WIDTH-1:0] METRIC_MAX = {1'b0, {(METRIC_WIDTH - 1) {1'b1}}};
  localparam signed [LLR_WIDTH-1:0] LLR_MAX = {1'b0, {(LLR_WIDTH - 1) {1'b1}}};
  localparam signed [LLR_WIDTH-1:0] LLR_MIN = -LLR_MAX;

  // ring geometry, held per burst
  wire ring_ready;
  wire [15:0] ring_r1;
  wire [15:0] ring_r2;
  /* verilator lint_off UNUSEDSIGNAL */
  // the kurtosis root serves the snr unit only
  wire [15:0] ring_kurt_root;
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

  reg [15:0] demap_r1_held;
  reg [15:0] demap_r2_held;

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
  reg signed [11:0] demap_i_s0;
  reg signed [11:0] demap_q_s0;
  reg [1:0] demap_const_s0;
  reg [11:0] demap_amp_s0;
  reg [11:0] demap_scale_s0;
  reg [15:0] demap_r1_s0;
  reg [15:0] demap_r2_s0;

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

  // descriptor of the payload in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_desc <= {ERH_DESC_WIDTH{1'b0}};
    end else if (demap_in_payload) begin
      demap_desc <= snr_desc;
    end
  end

  // projection products, registered before they are rounded
  wire signed [12:0] demap_sum_s0 = {demap_i_s0[11], demap_i_s0} + {demap_q_s0[11], demap_q_s0};
  wire signed [12:0] demap_diff_s0 = {demap_i_s0[11], demap_i_s0} - {demap_q_s0[11], demap_q_s0};

  reg signed [29:0] demap_uk_s1;
  reg signed [29:0] demap_vk_s1;
  reg signed [28:0] demap_ic_s1;
  reg signed [28:0] demap_is_s1;
  reg signed [28:0] demap_qc_s1;
  reg signed [28:0] demap_qs_s1;
  reg signed [11:0] demap_i_s1;
  reg signed [11:0] demap_q_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  // the gain rounding keeps bits 27:11
  reg [27:0] demap_g_outer_full_s1;
  reg [27:0] demap_g_inner_full_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1:0] demap_const_s1;
  reg [11:0] demap_scale_s1;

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
      demap_g_outer_full_s1 <= {16'd0, demap_amp_s0} *
          {12'd0, (demap_const_s0 == ERH_CONST_16APSK) ? demap_r2_s0 : RADIUS_ONE};
      demap_g_inner_full_s1 <= {16'd0, demap_amp_s0} * {12'd0, demap_r1_s0};
      demap_const_s1 <= demap_const_s0;
      demap_scale_s1 <= demap_scale_s0;
    end
  end

  // a 12-bit symbol projects to at most 2896, so the top bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [PROJ_WIDTH-1:0] round_proj;
    input signed [29:0] value;
    reg signed [29:0] rounded;
    begin
      rounded = (value + 30'sd1024) >>> 11;
      round_proj = rounded[PROJ_WIDTH-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [29:0] demap_a_full = demap_ic_s1 + demap_qs_s1;
  wire signed [29:0] demap_b_full = demap_is_s1 + demap_qc_s1;
  wire signed [29:0] demap_c_full = demap_ic_s1 - demap_qs_s1;
  wire signed [29:0] demap_d_full = demap_is_s1 - demap_qc_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  // the rounding keeps bits 15:1 of each sum
  wire [16:0] demap_g_outer_round = demap_g_outer_full_s1[27:11] + 17'd1;
  wire [16:0] demap_g_inner_round = demap_g_inner_full_s1[27:11] + 17'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  // unit-circle projections in sixteenths of an lsb, radius gains in eighths
  reg signed [PROJ_WIDTH-1:0] demap_pu_s2;
  reg signed [PROJ_WIDTH-1:0] demap_pv_s2;
  reg [GAIN_WIDTH-1:0] demap_g_outer_s2;
  reg [GAIN_WIDTH-1:0] demap_g_inner_s2;
  reg [1:0] demap_const_s2;
  reg [11:0] demap_scale_s2;

  always @(posedge clk) begin
    if (demap_pipe[1]) begin
      demap_pu_s2 <= round_proj(demap_uk_s1);
      demap_pv_s2 <= round_proj(demap_vk_s1);
      demap_g_outer_s2 <= demap_g_outer_round[15:1];
      demap_g_inner_s2 <= demap_g_inner_round[15:1];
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
      demap_mul_proj[0] <= (demap_const_s1 == ERH_CONST_16APSK) ? round_proj(demap_a_full) : {demap_i_s1[11], demap_i_s1, 4'd0};
      demap_mul_proj[1] <= (demap_const_s1 == ERH_CONST_16APSK) ? round_proj(demap_b_full) : {demap_q_s1[11], demap_q_s1, 4'd0};
      demap_mul_proj[2] <= round_proj(demap_c_full);
      demap_mul_proj[3] <= round_proj(demap_d_full);
      demap_mul_gain_a <= demap_g_outer_round[15:1];
      demap_mul_gain_b <= demap_g_outer_round[15:1];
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
  reg [1:0] demap_const_s3;
  reg [11:0] demap_scale_s3;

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
  reg [POINTS*4-1:0] demap_label_next;

  always @(*) begin
    demap_metric_next = {POINTS{METRIC_MAX}};
    demap_label_next  = {POINTS * 4{1'b0}};
    case (demap_const_s3)
      ERH_CONST_QPSK: begin
        demap_metric_next[0*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_u_s3, 1'b0);
        demap_metric_next[1*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_v_s3, 1'b1);
        demap_metric_next[2*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_u_s3, 1'b1);
        demap_metric_next[3*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s3, demap_prod_v_s3, 1'b0);
        demap_label_next[15:0] = {4'b0010, 4'b0011, 4'b0001, 4'b0000};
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
        demap_label_next[31:0] = {4'b0001, 4'b0101, 4'b0111, 4'b0011, 4'b0010, 4'b0110, 4'b0100, 4'b0000};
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
  reg [POINTS*4-1:0] demap_label_s4;
  reg [11:0] demap_scale_s4;
  reg [2:0] demap_count_s4;

  always @(posedge clk) begin
    if (demap_pipe[4]) begin
      demap_metric_s4 <= demap_metric_next;
      demap_label_s4  <= demap_label_next;
      demap_scale_s4  <= demap_scale_s3;
      demap_count_s4  <= (demap_const_s3 == ERH_CONST_QPSK) ? 3'd2 : (demap_const_s3 == ERH_CONST_8PSK) ? 3'd3 : 3'd4;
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

  localparam TREES = 8;
  localparam PAIRS = POINTS / 2;

  reg [POINTS*METRIC_WIDTH-1:0] demap_metric_s5;
  reg [POINTS*4-1:0] demap_label_s5;
  reg [PAIRS*METRIC_WIDTH-1:0] demap_pair_min_s5;
  reg [QUARTER*METRIC_WIDTH-1:0] demap_quarter_s6[0:TREES-1];
  reg [2*METRIC_WIDTH-1:0] demap_half_s7[0:TREES-1];
  reg [METRIC_WIDTH-1:0] demap_min_s8[0:TREES-1];
  reg signed [DELTA_WIDTH-1:0] demap_delta_s9[0:3];
  reg [11:0] demap_scale_s7;
  reg [2:0] demap_count_s7;
  reg [4:0] demap_exponent_s9;
  reg [2:0] demap_count_s9;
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
        member[0] = demap_label_s5[(2*pair)*4+tree/2] == tree[0];
        member[1] = demap_label_s5[(2*pair+1)*4+tree/2] == tree[0];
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
      for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
        demap_delta_s9[bit_index] <= $signed({demap_min_s8[2*bit_index+1][METRIC_WIDTH-1], demap_min_s8[2*bit_index+1]}) -
            $signed({demap_min_s8[2*bit_index][METRIC_WIDTH-1], demap_min_s8[2*bit_index]});
      end
      demap_exponent_s9 <= demap_scale_s7[11:7];
      demap_count_s9 <= demap_count_s7;
    end
  end

  // Scaling of every bit at once, then round and saturate. The mantissa 128 + f is split as
  // 16 (8 + f[6:4]) + f[3:0], and the two products are summed with the rounding half.
  localparam PART_WIDTH = DELTA_WIDTH + 5;

  reg signed [PART_WIDTH-1:0] demap_part_high_s10[0:3];
  reg signed [PART_WIDTH-1:0] demap_part_low_s10[0:3];
  reg signed [SCALED_WIDTH-1:0] demap_half_s10;
  reg [5:0] demap_shift_s10;
  reg [2:0] demap_count_s10;
  reg signed [SCALED_WIDTH-1:0] demap_biased_s11[0:3];
  reg [5:0] demap_shift_s11;
  reg [2:0] demap_count_s11;

  // Each bit has its own copy of f, held apart by the keep attribute, because one register
  // drove every partial product of the four bits.
  genvar scaled_bit;
  generate
    for (scaled_bit = 0; scaled_bit < 4; scaled_bit = scaled_bit + 1) begin : g_scale
      (* keep *) reg [6:0] demap_fraction_s9;

      always @(posedge clk) begin
        if (demap_pipe[9]) demap_fraction_s9 <= demap_scale_s7[6:0];
        if (demap_pipe[10]) begin
          demap_part_high_s10[scaled_bit] <= demap_delta_s9[scaled_bit] * $signed({2'b01, demap_fraction_s9[6:4]});
          demap_part_low_s10[scaled_bit] <= demap_delta_s9[scaled_bit] * $signed({1'b0, demap_fraction_s9[3:0]});
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (demap_pipe[10]) begin
      demap_half_s10 <= $signed({{(SCALED_WIDTH - 1) {1'b0}}, 1'b1}) <<< ({1'b0, demap_exponent_s9} + 6'd12);
      demap_shift_s10 <= {1'b0, demap_exponent_s9} + 6'd13;
      demap_count_s10 <= demap_count_s9;
    end
    if (demap_pipe[11]) begin
      for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
        demap_biased_s11[bit_index] <= $signed({demap_part_high_s10[bit_index], 4'd0})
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
  reg signed [SCALED_WIDTH-1:0] demap_shifted_s12[0:3];
  reg [2:0] demap_count_s12;

  always @(posedge clk) begin
    if (demap_pipe[12]) begin
      for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
        demap_shifted_s12[bit_index] <= demap_biased_s11[bit_index] >>> demap_shift_s11;
      end
      demap_count_s12 <= demap_count_s11;
    end
  end

  reg [ERH_SYMBOL_BITS_MAX*LLR_WIDTH-1:0] demap_llr_next;

  always @(*) begin
    for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
      demap_llr_next[bit_index*LLR_WIDTH+:LLR_WIDTH] = saturate(demap_shifted_s12[bit_index]);
    end
    if (demap_count_s12 != 3'd4) demap_llr_next[3*LLR_WIDTH+:LLR_WIDTH] = {LLR_WIDTH{1'b0}};
    if (demap_count_s12 == 3'd2) demap_llr_next[2*LLR_WIDTH+:LLR_WIDTH] = {LLR_WIDTH{1'b0}};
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
