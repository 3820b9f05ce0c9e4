module erh_sync_farrow (
    clk,
    rst_n,
    far_issue,
    far_strobe_in,
    far_symbol_in,
    far_mu_in,
    far_win_i_in,
    far_win_q_in,
    far_valid_out,
    far_strobe_out,
    far_sym_valid,
    far_symbol_out,
    far_y_i,
    far_y_q,
    far_busy
);

  // the shared include file defines more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire far_issue;
  input wire far_strobe_in;
  input wire [ERH_SYNC_INDEX_WIDTH-1:0] far_symbol_in;
  input wire [ERH_SYNC_MU_WIDTH-1:0] far_mu_in;
  input wire [4*ERH_SYNC_WIN_WIDTH-1:0] far_win_i_in;
  input wire [4*ERH_SYNC_WIN_WIDTH-1:0] far_win_q_in;
  output wire far_valid_out;
  output wire far_strobe_out;
  output reg far_sym_valid;
  output wire [ERH_SYNC_INDEX_WIDTH-1:0] far_symbol_out;
  output wire [ERH_SYNC_INTERP_WIDTH-1:0] far_y_i;
  output wire [ERH_SYNC_INTERP_WIDTH-1:0] far_y_q;
  output wire far_busy;

  localparam XW = 13;
  localparam YW = 14;
  localparam MU_WIDTH = 12;
  localparam COEFF_WIDTH = 18;
  localparam FARROW_LATENCY = 8;
  localparam [15:0] SIXTH = 16'd10923;

  reg [XW-1:0] far_win_i[0:3];
  reg [XW-1:0] far_win_q[0:3];

  integer win_index;
  always @(*) begin
    for (win_index = 0; win_index < 4; win_index = win_index + 1) begin
      far_win_i[win_index] = far_win_i_in[win_index*XW+:XW];
      far_win_q[win_index] = far_win_q_in[win_index*XW+:XW];
    end
  end

  // stage 1, coefficients times six
  reg                                    far_valid   [1:FARROW_LATENCY];
  reg                                    far_strobe  [1:FARROW_LATENCY];
  reg         [                    15:0] far_symbol  [1:FARROW_LATENCY];
  reg         [            MU_WIDTH-1:0] far_mu      [             1:5];
  reg signed  [                  XW-1:0] far_centre_i[             1:7];
  reg signed  [                  XW-1:0] far_centre_q[             1:7];
  reg signed  [         COEFF_WIDTH-1:0] far_c1_i_s1;
  reg signed  [         COEFF_WIDTH-1:0] far_c1_q_s1;
  reg signed  [         COEFF_WIDTH-1:0] far_c2_i_s1;
  reg signed  [         COEFF_WIDTH-1:0] far_c2_q_s1;
  reg signed  [         COEFF_WIDTH-1:0] far_c3_i_s1;
  reg signed  [         COEFF_WIDTH-1:0] far_c3_q_s1;
  reg signed  [         COEFF_WIDTH-1:0] far_c1_i_s2;
  reg signed  [         COEFF_WIDTH-1:0] far_c1_q_s2;
  reg signed  [         COEFF_WIDTH-1:0] far_c2_i_s2;
  reg signed  [         COEFF_WIDTH-1:0] far_c2_q_s2;
  reg signed  [         COEFF_WIDTH-1:0] far_c1_i_s3;
  reg signed  [         COEFF_WIDTH-1:0] far_c1_q_s3;
  reg signed  [         COEFF_WIDTH-1:0] far_c1_i_s4;
  reg signed  [         COEFF_WIDTH-1:0] far_c1_q_s4;
  // each horner product drops its fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [  COEFF_WIDTH+MU_WIDTH:0] far_p3_i_s2;
  reg signed  [  COEFF_WIDTH+MU_WIDTH:0] far_p3_q_s2;
  reg signed  [           COEFF_WIDTH:0] far_a2_i_s3;
  reg signed  [           COEFF_WIDTH:0] far_a2_q_s3;
  reg signed  [COEFF_WIDTH+MU_WIDTH+1:0] far_p2_i_s4;
  reg signed  [COEFF_WIDTH+MU_WIDTH+1:0] far_p2_q_s4;
  reg signed  [         COEFF_WIDTH+1:0] far_a1_i_s5;
  reg signed  [         COEFF_WIDTH+1:0] far_a1_q_s5;
  reg signed  [COEFF_WIDTH+MU_WIDTH+2:0] far_p1_i_s6;
  reg signed  [COEFF_WIDTH+MU_WIDTH+2:0] far_p1_q_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [        COEFF_WIDTH+23:0] far_q_i_s7;
  reg signed  [        COEFF_WIDTH+23:0] far_q_q_s7;
  reg signed  [                  YW-1:0] far_y_i_s8;
  reg signed  [                  YW-1:0] far_y_q_s8;

  wire signed [         COEFF_WIDTH-1:0] far_xm_i;
  wire signed [         COEFF_WIDTH-1:0] far_x0_i;
  wire signed [         COEFF_WIDTH-1:0] far_x1_i;
  wire signed [         COEFF_WIDTH-1:0] far_x2_i;
  wire signed [         COEFF_WIDTH-1:0] far_xm_q;
  wire signed [         COEFF_WIDTH-1:0] far_x0_q;
  wire signed [         COEFF_WIDTH-1:0] far_x1_q;
  wire signed [         COEFF_WIDTH-1:0] far_x2_q;
  wire signed [              MU_WIDTH:0] far_mu_s2;
  wire signed [              MU_WIDTH:0] far_mu_s4;
  wire signed [              MU_WIDTH:0] far_mu_s6;
  wire signed [         COEFF_WIDTH+6:0] far_q_i_s6;
  wire signed [         COEFF_WIDTH+6:0] far_q_q_s6;
  wire signed [         COEFF_WIDTH+4:0] far_y_i_sum;
  wire signed [         COEFF_WIDTH+4:0] far_y_q_sum;

  assign far_xm_i = {{(COEFF_WIDTH - XW) {far_win_i[0][XW-1]}}, far_win_i[0]};
  assign far_x0_i = {{(COEFF_WIDTH - XW) {far_win_i[1][XW-1]}}, far_win_i[1]};
  assign far_x1_i = {{(COEFF_WIDTH - XW) {far_win_i[2][XW-1]}}, far_win_i[2]};
  assign far_x2_i = {{(COEFF_WIDTH - XW) {far_win_i[3][XW-1]}}, far_win_i[3]};
  assign far_xm_q = {{(COEFF_WIDTH - XW) {far_win_q[0][XW-1]}}, far_win_q[0]};
  assign far_x0_q = {{(COEFF_WIDTH - XW) {far_win_q[1][XW-1]}}, far_win_q[1]};
  assign far_x1_q = {{(COEFF_WIDTH - XW) {far_win_q[2][XW-1]}}, far_win_q[2]};
  assign far_x2_q = {{(COEFF_WIDTH - XW) {far_win_q[3][XW-1]}}, far_win_q[3]};
  assign far_mu_s2 = {1'b0, far_mu[1]};
  assign far_mu_s4 = {1'b0, far_mu[3]};
  assign far_mu_s6 = {1'b0, far_mu[5]};
  assign far_q_i_s6 = far_p1_i_s6[COEFF_WIDTH+MU_WIDTH+2:MU_WIDTH-4];
  assign far_q_q_s6 = far_p1_q_s6[COEFF_WIDTH+MU_WIDTH+2:MU_WIDTH-4];
  assign far_y_i_sum = {{(COEFF_WIDTH + 5 - XW) {far_centre_i[7][XW-1]}}, far_centre_i[7]} + {far_q_i_s7[COEFF_WIDTH+23], far_q_i_s7[COEFF_WIDTH+23:20]};
  assign far_y_q_sum = {{(COEFF_WIDTH + 5 - XW) {far_centre_q[7][XW-1]}}, far_centre_q[7]} + {far_q_q_s7[COEFF_WIDTH+23], far_q_q_s7[COEFF_WIDTH+23:20]};

  function [YW-1:0] erh_sat_y;
    input [COEFF_WIDTH+4:0] value;
    begin
      if (!value[COEFF_WIDTH+4] && (value[COEFF_WIDTH+3:YW-1] != {(COEFF_WIDTH + 5 - YW) {1'b0}})) begin
        erh_sat_y = {1'b0, {(YW - 1) {1'b1}}};
      end else if (value[COEFF_WIDTH+4] && (value[COEFF_WIDTH+3:YW-1] != {(COEFF_WIDTH + 5 - YW) {1'b1}})) begin
        erh_sat_y = {1'b1, {(YW - 1) {1'b0}}};
      end else begin
        erh_sat_y = value[YW-1:0];
      end
    end
  endfunction

  integer far_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (far_index = 1; far_index <= FARROW_LATENCY; far_index = far_index + 1) begin
        far_valid[far_index] <= 1'b0;
      end
    end else begin
      far_valid[1] <= far_issue;
      for (far_index = 2; far_index <= FARROW_LATENCY; far_index = far_index + 1) begin
        far_valid[far_index] <= far_valid[far_index-1];
      end
    end
  end

  always @(posedge clk) begin
    far_strobe[1] <= far_strobe_in;
    far_symbol[1] <= far_symbol_in;
    far_mu[1] <= far_mu_in;
    far_centre_i[1] <= far_win_i[1];
    far_centre_q[1] <= far_win_q[1];
    for (far_index = 2; far_index <= FARROW_LATENCY; far_index = far_index + 1) begin
      far_strobe[far_index] <= far_strobe[far_index-1];
      far_symbol[far_index] <= far_symbol[far_index-1];
    end
    for (far_index = 2; far_index <= 5; far_index = far_index + 1) begin
      far_mu[far_index] <= far_mu[far_index-1];
    end
    for (far_index = 2; far_index <= 7; far_index = far_index + 1) begin
      far_centre_i[far_index] <= far_centre_i[far_index-1];
      far_centre_q[far_index] <= far_centre_q[far_index-1];
    end

    far_c1_i_s1 <= -(far_xm_i <<< 1) - (far_x0_i <<< 1) - far_x0_i + (far_x1_i <<< 2) + (far_x1_i <<< 1) - far_x2_i;
    far_c1_q_s1 <= -(far_xm_q <<< 1) - (far_x0_q <<< 1) - far_x0_q + (far_x1_q <<< 2) + (far_x1_q <<< 1) - far_x2_q;
    far_c2_i_s1 <= (far_xm_i <<< 1) + far_xm_i - (far_x0_i <<< 2) - (far_x0_i <<< 1) + (far_x1_i <<< 1) + far_x1_i;
    far_c2_q_s1 <= (far_xm_q <<< 1) + far_xm_q - (far_x0_q <<< 2) - (far_x0_q <<< 1) + (far_x1_q <<< 1) + far_x1_q;
    far_c3_i_s1 <= -far_xm_i + (far_x0_i <<< 1) + far_x0_i - (far_x1_i <<< 1) - far_x1_i + far_x2_i;
    far_c3_q_s1 <= -far_xm_q + (far_x0_q <<< 1) + far_x0_q - (far_x1_q <<< 1) - far_x1_q + far_x2_q;

    // horner steps, each product registered before its add
    far_p3_i_s2 <= far_c3_i_s1 * far_mu_s2;
    far_p3_q_s2 <= far_c3_q_s1 * far_mu_s2;
    far_c2_i_s2 <= far_c2_i_s1;
    far_c2_q_s2 <= far_c2_q_s1;
    far_c1_i_s2 <= far_c1_i_s1;
    far_c1_q_s2 <= far_c1_q_s1;

    far_a2_i_s3 <= far_p3_i_s2[COEFF_WIDTH+MU_WIDTH:MU_WIDTH] + {far_c2_i_s2[COEFF_WIDTH-1], far_c2_i_s2};
    far_a2_q_s3 <= far_p3_q_s2[COEFF_WIDTH+MU_WIDTH:MU_WIDTH] + {far_c2_q_s2[COEFF_WIDTH-1], far_c2_q_s2};
    far_c1_i_s3 <= far_c1_i_s2;
    far_c1_q_s3 <= far_c1_q_s2;

    far_p2_i_s4 <= far_a2_i_s3 * far_mu_s4;
    far_p2_q_s4 <= far_a2_q_s3 * far_mu_s4;
    far_c1_i_s4 <= far_c1_i_s3;
    far_c1_q_s4 <= far_c1_q_s3;

    far_a1_i_s5 <= far_p2_i_s4[COEFF_WIDTH+MU_WIDTH+1:MU_WIDTH] + {{2{far_c1_i_s4[COEFF_WIDTH-1]}}, far_c1_i_s4};
    far_a1_q_s5 <= far_p2_q_s4[COEFF_WIDTH+MU_WIDTH+1:MU_WIDTH] + {{2{far_c1_q_s4[COEFF_WIDTH-1]}}, far_c1_q_s4};

    far_p1_i_s6 <= far_a1_i_s5 * far_mu_s6;
    far_p1_q_s6 <= far_a1_q_s5 * far_mu_s6;

    // divide by six, the product keeps four fraction bits of the horner result
    far_q_i_s7  <= far_q_i_s6 * $signed({1'b0, SIXTH});
    far_q_q_s7  <= far_q_q_s6 * $signed({1'b0, SIXTH});

    far_y_i_s8  <= erh_sat_y(far_y_i_sum);
    far_y_q_s8  <= erh_sat_y(far_y_q_sum);
  end

  // a symbol strobe as a register of its own, for a port of the timing loop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_sym_valid <= 1'b0;
    end else begin
      far_sym_valid <= far_valid[FARROW_LATENCY-1] && far_strobe[FARROW_LATENCY-1];
    end
  end

  assign far_valid_out = far_valid[FARROW_LATENCY];
  assign far_strobe_out = far_strobe[FARROW_LATENCY];
  assign far_symbol_out = far_symbol[FARROW_LATENCY];
  assign far_y_i = far_y_i_s8;
  assign far_y_q = far_y_q_s8;
  assign far_busy = far_valid[1] | far_valid[2] | far_valid[3] | far_valid[4] | far_valid[5] | far_valid[6] |
                    far_valid[7] | far_valid[8];

endmodule
