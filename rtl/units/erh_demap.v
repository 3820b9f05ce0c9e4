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

  localparam PIPE_DEPTH = 12;
  localparam PROJ_WIDTH = 17;
  localparam GAIN_WIDTH = 15;
  localparam PROD_WIDTH = 32;
  localparam METRIC_WIDTH = 34;
  localparam DELTA_WIDTH = 35;
  localparam SCALED_WIDTH = 44;
  localparam POINTS = 16;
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

  // unit-circle projections, sixteenths of an lsb
  wire signed [12:0] demap_sum_s0 = {demap_i_s0[11], demap_i_s0} + {demap_q_s0[11], demap_q_s0};
  wire signed [12:0] demap_diff_s0 = {demap_i_s0[11], demap_i_s0} - {demap_q_s0[11], demap_q_s0};
  wire signed [29:0] demap_u_full = demap_sum_s0 * $signed({1'b0, COEF_K45});
  wire signed [29:0] demap_v_full = demap_diff_s0 * $signed({1'b0, COEF_K45});
  wire signed [28:0] demap_ic_full = demap_i_s0 * $signed({1'b0, COEF_C15});
  wire signed [28:0] demap_is_full = demap_i_s0 * $signed({1'b0, COEF_S15});
  wire signed [28:0] demap_qc_full = demap_q_s0 * $signed({1'b0, COEF_C15});
  wire signed [28:0] demap_qs_full = demap_q_s0 * $signed({1'b0, COEF_S15});
  wire signed [29:0] demap_a_full = demap_ic_full + demap_qs_full;
  wire signed [29:0] demap_b_full = demap_is_full + demap_qc_full;
  wire signed [29:0] demap_c_full = demap_ic_full - demap_qs_full;
  wire signed [29:0] demap_d_full = demap_is_full - demap_qc_full;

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

  // radius gains, eighths of an lsb
  /* verilator lint_off UNUSEDSIGNAL */
  // full-width products whose low or high bits are dropped by the rounding below
  wire [27:0] demap_g_outer_full = {16'd0, demap_amp_s0} * {12'd0, (demap_const_s0 == ERH_CONST_16APSK) ? demap_r2_s0 : RADIUS_ONE};
  wire [27:0] demap_g_inner_full = {16'd0, demap_amp_s0} * {12'd0, demap_r1_s0};
  wire [16:0] demap_g_outer_round = demap_g_outer_full[27:11] + 17'd1;
  wire [16:0] demap_g_inner_round = demap_g_inner_full[27:11] + 17'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [PROJ_WIDTH-1:0] demap_pi_s1;
  reg signed [PROJ_WIDTH-1:0] demap_pq_s1;
  reg signed [PROJ_WIDTH-1:0] demap_pu_s1;
  reg signed [PROJ_WIDTH-1:0] demap_pv_s1;
  reg signed [PROJ_WIDTH-1:0] demap_pa_s1;
  reg signed [PROJ_WIDTH-1:0] demap_pb_s1;
  reg signed [PROJ_WIDTH-1:0] demap_pc_s1;
  reg signed [PROJ_WIDTH-1:0] demap_pd_s1;
  reg [GAIN_WIDTH-1:0] demap_g_outer_s1;
  reg [GAIN_WIDTH-1:0] demap_g_inner_s1;
  reg [1:0] demap_const_s1;
  reg [11:0] demap_scale_s1;

  always @(posedge clk) begin
    if (demap_pipe[0]) begin
      demap_pi_s1 <= {demap_i_s0[11], demap_i_s0, 4'd0};
      demap_pq_s1 <= {demap_q_s0[11], demap_q_s0, 4'd0};
      demap_pu_s1 <= round_proj(demap_u_full);
      demap_pv_s1 <= round_proj(demap_v_full);
      demap_pa_s1 <= round_proj(demap_a_full);
      demap_pb_s1 <= round_proj(demap_b_full);
      demap_pc_s1 <= round_proj(demap_c_full);
      demap_pd_s1 <= round_proj(demap_d_full);
      demap_g_outer_s1 <= demap_g_outer_round[15:1];
      demap_g_inner_s1 <= demap_g_inner_round[15:1];
      demap_const_s1 <= demap_const_s0;
      demap_scale_s1 <= demap_scale_s0;
    end
  end

  // shared multipliers over four clocks
  reg signed [PROJ_WIDTH-1:0] demap_mul_a_proj;
  reg signed [PROJ_WIDTH-1:0] demap_mul_b_proj;
  reg [GAIN_WIDTH-1:0] demap_mul_gain;
  reg [GAIN_WIDTH-1:0] demap_sq_gain;

  always @(*) begin
    demap_mul_gain = demap_g_outer_s1;
    demap_sq_gain = demap_g_outer_s1;
    demap_mul_a_proj = demap_pu_s1;
    demap_mul_b_proj = demap_pv_s1;
    if (demap_pipe[1]) begin
      demap_mul_a_proj = (demap_const_s1 == ERH_CONST_16APSK) ? demap_pa_s1 : demap_pi_s1;
      demap_mul_b_proj = (demap_const_s1 == ERH_CONST_16APSK) ? demap_pb_s1 : demap_pq_s1;
    end else if (demap_pipe[2]) begin
      demap_mul_a_proj = demap_pc_s1;
      demap_mul_b_proj = demap_pd_s1;
      demap_sq_gain = demap_g_inner_s1;
    end else if (demap_pipe[4]) begin
      demap_mul_gain = demap_g_inner_s1;
    end
  end

  wire signed [PROD_WIDTH-1:0] demap_mul_a = $signed({1'b0, demap_mul_gain}) * demap_mul_a_proj;
  wire signed [PROD_WIDTH-1:0] demap_mul_b = $signed({1'b0, demap_mul_gain}) * demap_mul_b_proj;
  wire [2*GAIN_WIDTH-1:0] demap_mul_sq = demap_sq_gain * demap_sq_gain;

  reg signed [PROD_WIDTH-1:0] demap_prod_a_s2;
  reg signed [PROD_WIDTH-1:0] demap_prod_b_s2;
  reg signed [PROD_WIDTH-1:0] demap_prod_c_s2;
  reg signed [PROD_WIDTH-1:0] demap_prod_d_s2;
  reg signed [PROD_WIDTH-1:0] demap_prod_u_s2;
  reg signed [PROD_WIDTH-1:0] demap_prod_v_s2;
  reg signed [PROD_WIDTH-1:0] demap_prod_iu_s2;
  reg signed [PROD_WIDTH-1:0] demap_prod_iv_s2;
  reg [2*GAIN_WIDTH-1:0] demap_energy_outer_s2;
  reg [2*GAIN_WIDTH-1:0] demap_energy_inner_s2;

  always @(posedge clk) begin
    if (demap_pipe[1]) begin
      demap_prod_a_s2 <= demap_mul_a;
      demap_prod_b_s2 <= demap_mul_b;
      demap_energy_outer_s2 <= demap_mul_sq;
    end
    if (demap_pipe[2]) begin
      demap_prod_c_s2 <= demap_mul_a;
      demap_prod_d_s2 <= demap_mul_b;
      demap_energy_inner_s2 <= demap_mul_sq;
    end
    if (demap_pipe[3]) begin
      demap_prod_u_s2 <= demap_mul_a;
      demap_prod_v_s2 <= demap_mul_b;
    end
    if (demap_pipe[4]) begin
      demap_prod_iu_s2 <= demap_mul_a;
      demap_prod_iv_s2 <= demap_mul_b;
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

  reg [POINTS*METRIC_WIDTH-1:0] demap_metric_s3;
  reg [POINTS*4-1:0] demap_label_s3;

  reg [POINTS*METRIC_WIDTH-1:0] demap_metric_next;
  reg [POINTS*4-1:0] demap_label_next;

  always @(*) begin
    demap_metric_next = {POINTS{METRIC_MAX}};
    demap_label_next  = {POINTS * 4{1'b0}};
    case (demap_const_s1)
      ERH_CONST_QPSK: begin
        demap_metric_next[0*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_u_s2, 1'b0);
        demap_metric_next[1*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_v_s2, 1'b1);
        demap_metric_next[2*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_u_s2, 1'b1);
        demap_metric_next[3*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_v_s2, 1'b0);
        demap_label_next[15:0] = {4'b0010, 4'b0011, 4'b0001, 4'b0000};
      end
      ERH_CONST_8PSK: begin
        demap_metric_next[0*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_a_s2, 1'b0);
        demap_metric_next[1*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_u_s2, 1'b0);
        demap_metric_next[2*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_b_s2, 1'b0);
        demap_metric_next[3*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_v_s2, 1'b1);
        demap_metric_next[4*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_a_s2, 1'b1);
        demap_metric_next[5*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_u_s2, 1'b1);
        demap_metric_next[6*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_b_s2, 1'b1);
        demap_metric_next[7*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_v_s2, 1'b0);
        // labels are b2 b1 b0 from the gray map 000 001 011 010 110 111 101 100
        demap_label_next[31:0] = {4'b0001, 4'b0101, 4'b0111, 4'b0011, 4'b0010, 4'b0110, 4'b0100, 4'b0000};
      end
      default: begin
        demap_metric_next[0*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_inner_s2, demap_prod_iu_s2, 1'b0);
        demap_metric_next[1*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_inner_s2, demap_prod_iv_s2, 1'b1);
        demap_metric_next[2*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_inner_s2, demap_prod_iu_s2, 1'b1);
        demap_metric_next[3*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_inner_s2, demap_prod_iv_s2, 1'b0);
        demap_metric_next[4*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_a_s2, 1'b0);
        demap_metric_next[5*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_u_s2, 1'b0);
        demap_metric_next[6*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_b_s2, 1'b0);
        demap_metric_next[7*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_d_s2, 1'b1);
        demap_metric_next[8*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_v_s2, 1'b1);
        demap_metric_next[9*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_c_s2, 1'b1);
        demap_metric_next[10*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_a_s2, 1'b1);
        demap_metric_next[11*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_u_s2, 1'b1);
        demap_metric_next[12*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_b_s2, 1'b1);
        demap_metric_next[13*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_d_s2, 1'b0);
        demap_metric_next[14*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_v_s2, 1'b0);
        demap_metric_next[15*METRIC_WIDTH+:METRIC_WIDTH] = metric(demap_energy_outer_s2, demap_prod_c_s2, 1'b0);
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

  reg [11:0] demap_scale_s3;
  reg [ 2:0] demap_count_s3;

  always @(posedge clk) begin
    if (demap_pipe[5]) begin
      demap_metric_s3 <= demap_metric_next;
      demap_label_s3  <= demap_label_next;
      demap_scale_s3  <= demap_scale_s1;
      demap_count_s3  <= (demap_const_s1 == ERH_CONST_QPSK) ? 3'd2 : (demap_const_s1 == ERH_CONST_8PSK) ? 3'd3 : 3'd4;
    end
  end

  // per-bit minimum trees
  function [METRIC_WIDTH-1:0] smaller;
    input [METRIC_WIDTH-1:0] left;
    input [METRIC_WIDTH-1:0] right;
    begin
      smaller = ($signed(right) < $signed(left)) ? right : left;
    end
  endfunction

  function [METRIC_WIDTH-1:0] min_tree;
    input [POINTS*METRIC_WIDTH-1:0] metrics;
    input [POINTS*4-1:0] labels;
    input [1:0] bit_index;
    input bit_value;
    reg [POINTS*METRIC_WIDTH-1:0] level;
    integer point;
    integer width;
    begin
      for (point = 0; point < POINTS; point = point + 1) begin
        level[point*METRIC_WIDTH+:METRIC_WIDTH] =
            (labels[point*4+{30'd0, bit_index}] == bit_value) ? metrics[point*METRIC_WIDTH+:METRIC_WIDTH] : METRIC_MAX;
      end
      for (width = POINTS / 2; width >= 1; width = width / 2) begin
        for (point = 0; point < width; point = point + 1) begin
          level[point*METRIC_WIDTH+:METRIC_WIDTH] =
              smaller(level[(2*point)*METRIC_WIDTH+:METRIC_WIDTH], level[(2*point+1)*METRIC_WIDTH+:METRIC_WIDTH]);
        end
      end
      min_tree = level[METRIC_WIDTH-1:0];
    end
  endfunction

  reg signed [DELTA_WIDTH-1:0] demap_delta_s4[0:3];
  reg [11:0] demap_scale_s4;
  reg [2:0] demap_count_s4;
  integer bit_index;

  always @(posedge clk) begin
    if (demap_pipe[6]) begin
      for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
        demap_delta_s4[bit_index] <= $signed(
            {min_tree(
                demap_metric_s3, demap_label_s3, bit_index[1:0], 1'b1
            ) [METRIC_WIDTH-1], min_tree(
                demap_metric_s3, demap_label_s3, bit_index[1:0], 1'b1
            )}
        ) - $signed(
            {min_tree(
                demap_metric_s3, demap_label_s3, bit_index[1:0], 1'b0
            ) [METRIC_WIDTH-1], min_tree(
                demap_metric_s3, demap_label_s3, bit_index[1:0], 1'b0
            )}
        );
      end
      demap_scale_s4 <= demap_scale_s3;
      demap_count_s4 <= demap_count_s3;
    end
  end

  // scaling over four clocks, then round and saturate
  reg [1:0] demap_scale_sel;
  always @(*) begin
    demap_scale_sel = 2'd0;
    if (demap_pipe[8]) demap_scale_sel = 2'd1;
    if (demap_pipe[9]) demap_scale_sel = 2'd2;
    if (demap_pipe[10]) demap_scale_sel = 2'd3;
  end

  wire [8:0] demap_mantissa = {2'b01, demap_scale_s4[6:0]};
  wire [5:0] demap_shift = {1'b0, demap_scale_s4[11:7]} + 6'd13;
  wire signed [SCALED_WIDTH-1:0] demap_scaled = demap_delta_s4[demap_scale_sel] * $signed(demap_mantissa);

  reg signed [SCALED_WIDTH-1:0] demap_scaled_s5;
  reg [5:0] demap_shift_s5;
  reg demap_scaled_valid_s5;
  reg [1:0] demap_scaled_bit_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_scaled_valid_s5 <= 1'b0;
      demap_scaled_bit_s5   <= 2'd0;
    end else begin
      demap_scaled_valid_s5 <= |demap_pipe[10:7];
      demap_scaled_bit_s5   <= demap_scale_sel;
    end
  end

  always @(posedge clk) begin
    if (|demap_pipe[10:7]) begin
      demap_scaled_s5 <= demap_scaled;
      demap_shift_s5  <= demap_shift;
    end
  end

  wire signed [SCALED_WIDTH-1:0] demap_half = $signed({{(SCALED_WIDTH - 1) {1'b0}}, 1'b1}) <<< (demap_shift_s5 - 6'd1);
  wire signed [SCALED_WIDTH-1:0] demap_rounded = (demap_scaled_s5 + demap_half) >>> demap_shift_s5;
  wire signed [LLR_WIDTH-1:0] demap_llr_next = (demap_rounded > $signed(
      {{(SCALED_WIDTH - LLR_WIDTH) {1'b0}}, LLR_MAX}
  )) ? LLR_MAX : (demap_rounded < $signed(
      {{(SCALED_WIDTH - LLR_WIDTH) {1'b1}}, LLR_MIN}
  )) ? LLR_MIN : demap_rounded[LLR_WIDTH-1:0];

  reg [4*LLR_WIDTH-1:0] demap_llr_work;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_llr_work <= {4 * LLR_WIDTH{1'b0}};
    end else if (demap_scaled_valid_s5) begin
      demap_llr_work[demap_scaled_bit_s5*LLR_WIDTH+:LLR_WIDTH] <= demap_llr_next;
    end
  end

  // output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_llr_valid <= 1'b0;
      demap_llr_data  <= {4 * LLR_WIDTH{1'b0}};
      demap_llr_count <= 3'd0;
      demap_llr_first <= 1'b0;
      demap_llr_last  <= 1'b0;
      demap_llr_abort <= 1'b0;
    end else begin
      demap_llr_valid <= demap_pipe[11];
      demap_llr_abort <= demap_abort_pipe[11];
      if (demap_pipe[11]) begin
        demap_llr_data <= demap_llr_work;
        demap_llr_data[3*LLR_WIDTH+:LLR_WIDTH] <= (demap_count_s4 == 3'd4) ? demap_llr_next : {LLR_WIDTH{1'b0}};
        if (demap_count_s4 == 3'd2) begin
          demap_llr_data[2*LLR_WIDTH+:LLR_WIDTH] <= {LLR_WIDTH{1'b0}};
        end
        if (demap_erase_pipe[11]) begin
          demap_llr_data <= {4 * LLR_WIDTH{1'b0}};
        end
        demap_llr_count <= demap_count_s4;
        demap_llr_first <= demap_first_pipe[11];
        demap_llr_last  <= demap_last_pipe[11];
      end else begin
        demap_llr_first <= 1'b0;
        demap_llr_last  <= 1'b0;
      end
    end
  end

endmodule
