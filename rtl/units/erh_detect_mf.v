module erh_detect_mf (
    clk,
    rst_n,
    ing_valid,
    ing_i,
    ing_q,
    ing_time,
    ing_last,
    det_mf_valid,
    det_mf_i,
    det_mf_q,
    det_mf_time,
    det_mf_last
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_rrc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ing_valid;
  input wire [ERH_SAMPLE_WIDTH-1:0] ing_i;
  input wire [ERH_SAMPLE_WIDTH-1:0] ing_q;
  input wire [ERH_TIME_WIDTH-1:0] ing_time;
  input wire ing_last;
  output reg det_mf_valid;
  output reg [ERH_MF_WIDTH-1:0] det_mf_i;
  output reg [ERH_MF_WIDTH-1:0] det_mf_q;
  output reg [ERH_TIME_WIDTH-1:0] det_mf_time;
  output reg det_mf_last;

  localparam TAPS = ERH_RRC_TAPS;
  localparam CENTRE = (ERH_RRC_TAPS - 1) / 2;
  localparam SW = ERH_SAMPLE_WIDTH;
  localparam CW = ERH_RRC_COEFF_WIDTH;
  localparam PRE_WIDTH = SW + 1;
  localparam PROD_WIDTH = PRE_WIDTH + CW;
  localparam ACC_WIDTH = PROD_WIDTH + 4;
  localparam SHIFT = 9;
  localparam OUT_MAX = (1 << (ERH_MF_WIDTH - 1)) - 1;
  localparam LANES = 4;
  localparam VIEW = 4 * LANES;

  // the newest sample is folded as it comes in, so the line holds one tap fewer
  reg [(TAPS-1)*SW-1:0] det_mf_line_i;
  reg [(TAPS-1)*SW-1:0] det_mf_line_q;
  reg [CENTRE:0] det_mf_line_last;
  reg [31:0] det_mf_newest_time;
  reg [16:0] det_mf_time_low;
  reg [3:0] det_mf_fill;
  reg det_mf_primed_s1;
  reg [6:1] det_mf_stage;

  reg signed [PROD_WIDTH-1:0] det_mf_prod_i_s2[0:LANES-1];
  reg signed [PROD_WIDTH-1:0] det_mf_prod_q_s2[0:LANES-1];
  reg signed [ACC_WIDTH-1:0] det_mf_acc_i;
  reg signed [ACC_WIDTH-1:0] det_mf_acc_q;
  reg det_mf_primed_s6;
  reg [31:0] det_mf_time_s6;
  reg det_mf_last_s6;

  // folded taps of the four groups, loaded with each sample and moved down one group per clock,
  // so that every lane multiplies from a fixed place
  wire [TAPS*SW-1:0] det_mf_next_i = {det_mf_line_i, ing_i};
  wire [TAPS*SW-1:0] det_mf_next_q = {det_mf_line_q, ing_q};
  wire [VIEW*PRE_WIDTH-1:0] det_mf_fold_i;
  wire [VIEW*PRE_WIDTH-1:0] det_mf_fold_q;
  reg [VIEW*PRE_WIDTH-1:0] det_mf_view_i;
  reg [VIEW*PRE_WIDTH-1:0] det_mf_view_q;

  genvar fold;
  generate
    for (fold = 0; fold < VIEW; fold = fold + 1) begin : g_fold
      if (fold < CENTRE) begin : g_pair
        wire signed [SW-1:0] near_i = det_mf_next_i[fold*SW+:SW];
        wire signed [SW-1:0] near_q = det_mf_next_q[fold*SW+:SW];
        wire signed [SW-1:0] far_i = det_mf_next_i[(TAPS-1-fold)*SW+:SW];
        wire signed [SW-1:0] far_q = det_mf_next_q[(TAPS-1-fold)*SW+:SW];
        assign det_mf_fold_i[fold*PRE_WIDTH+:PRE_WIDTH] = {near_i[SW-1], near_i} + {far_i[SW-1], far_i};
        assign det_mf_fold_q[fold*PRE_WIDTH+:PRE_WIDTH] = {near_q[SW-1], near_q} + {far_q[SW-1], far_q};
      end else if (fold == CENTRE) begin : g_centre
        wire signed [SW-1:0] near_i = det_mf_next_i[fold*SW+:SW];
        wire signed [SW-1:0] near_q = det_mf_next_q[fold*SW+:SW];
        assign det_mf_fold_i[fold*PRE_WIDTH+:PRE_WIDTH] = {near_i[SW-1], near_i};
        assign det_mf_fold_q[fold*PRE_WIDTH+:PRE_WIDTH] = {near_q[SW-1], near_q};
      end else begin : g_none
        assign det_mf_fold_i[fold*PRE_WIDTH+:PRE_WIDTH] = {PRE_WIDTH{1'b0}};
        assign det_mf_fold_q[fold*PRE_WIDTH+:PRE_WIDTH] = {PRE_WIDTH{1'b0}};
      end
    end
  endgenerate

  // delay line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_mf_line_i <= {(TAPS - 1) * SW{1'b0}};
      det_mf_line_q <= {(TAPS - 1) * SW{1'b0}};
      det_mf_line_last <= {(CENTRE + 1) {1'b0}};
      det_mf_newest_time <= 32'd0;
      det_mf_fill <= 4'd0;
      det_mf_primed_s1 <= 1'b0;
    end else if (ing_valid) begin
      det_mf_line_i <= det_mf_next_i[(TAPS-1)*SW-1:0];
      det_mf_line_q <= det_mf_next_q[(TAPS-1)*SW-1:0];
      det_mf_line_last <= {det_mf_line_last[CENTRE-1:0], ing_last};
      det_mf_newest_time <= ing_time;
      det_mf_primed_s1 <= ({28'd0, det_mf_fill} == CENTRE);
      if ({28'd0, det_mf_fill} != CENTRE) det_mf_fill <= det_mf_fill + 4'd1;
    end
  end

  // folded view
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_mf_view_i <= {VIEW * PRE_WIDTH{1'b0}};
      det_mf_view_q <= {VIEW * PRE_WIDTH{1'b0}};
    end else if (ing_valid) begin
      det_mf_view_i <= det_mf_fold_i;
      det_mf_view_q <= det_mf_fold_q;
    end else if (det_mf_stage[1] | det_mf_stage[2] | det_mf_stage[3]) begin
      det_mf_view_i <= {{LANES * PRE_WIDTH{1'b0}}, det_mf_view_i[VIEW*PRE_WIDTH-1:LANES*PRE_WIDTH]};
      det_mf_view_q <= {{LANES * PRE_WIDTH{1'b0}}, det_mf_view_q[VIEW*PRE_WIDTH-1:LANES*PRE_WIDTH]};
    end
  end

  // phase sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_mf_stage <= 6'd0;
    end else begin
      det_mf_stage <= {det_mf_stage[5:1], ing_valid};
    end
  end

  // symmetric taps, four per clock
  // Each lane multiplies by the constant coefficient of the group in hand. Every multiplier has
  // its own group register, kept apart by the keep attribute, because one shared select drove
  // too many gates.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam signed [CW-1:0] COEFF0 = ERH_RRC_COEFF[lane*CW+:CW];
      localparam signed [CW-1:0] COEFF1 = ERH_RRC_COEFF[(LANES+lane)*CW+:CW];
      localparam signed [CW-1:0] COEFF2 = ERH_RRC_COEFF[(2*LANES+lane)*CW+:CW];
      localparam signed [CW-1:0] COEFF3 = ERH_RRC_COEFF[(3*LANES+lane)*CW+:CW];

      wire signed [PRE_WIDTH-1:0] pre_i = det_mf_view_i[lane*PRE_WIDTH+:PRE_WIDTH];
      wire signed [PRE_WIDTH-1:0] pre_q = det_mf_view_q[lane*PRE_WIDTH+:PRE_WIDTH];
      (* keep *) reg [1:0] det_mf_group_i;
      (* keep *) reg [1:0] det_mf_group_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          det_mf_group_i <= 2'd3;
          det_mf_group_q <= 2'd3;
        end else if (ing_valid) begin
          det_mf_group_i <= 2'd0;
          det_mf_group_q <= 2'd0;
        end else if (det_mf_stage[1] | det_mf_stage[2] | det_mf_stage[3]) begin
          det_mf_group_i <= det_mf_group_i + 2'd1;
          det_mf_group_q <= det_mf_group_q + 2'd1;
        end
      end

      always @(posedge clk) begin
        case (det_mf_group_i)
          2'd0: det_mf_prod_i_s2[lane] <= pre_i * COEFF0;
          2'd1: det_mf_prod_i_s2[lane] <= pre_i * COEFF1;
          2'd2: det_mf_prod_i_s2[lane] <= pre_i * COEFF2;
          default: det_mf_prod_i_s2[lane] <= pre_i * COEFF3;
        endcase
        case (det_mf_group_q)
          2'd0: det_mf_prod_q_s2[lane] <= pre_q * COEFF0;
          2'd1: det_mf_prod_q_s2[lane] <= pre_q * COEFF1;
          2'd2: det_mf_prod_q_s2[lane] <= pre_q * COEFF2;
          default: det_mf_prod_q_s2[lane] <= pre_q * COEFF3;
        endcase
      end
    end
  endgenerate

  // accumulate the four groups
  function signed [ACC_WIDTH-1:0] widen;
    input signed [PROD_WIDTH-1:0] value;
    begin
      widen = {{(ACC_WIDTH - PROD_WIDTH) {value[PROD_WIDTH-1]}}, value};
    end
  endfunction

  wire signed [ACC_WIDTH-1:0] det_mf_sum_i = widen(
      det_mf_prod_i_s2[0]
  ) + widen(
      det_mf_prod_i_s2[1]
  ) + widen(
      det_mf_prod_i_s2[2]
  ) + widen(
      det_mf_prod_i_s2[3]
  );
  wire signed [ACC_WIDTH-1:0] det_mf_sum_q = widen(
      det_mf_prod_q_s2[0]
  ) + widen(
      det_mf_prod_q_s2[1]
  ) + widen(
      det_mf_prod_q_s2[2]
  ) + widen(
      det_mf_prod_q_s2[3]
  );

  // the centre tap's time is formed in two halves, the lower one a clock ahead
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_mf_time_low <= 17'd0;
    end else if (det_mf_stage[1]) begin
      det_mf_time_low <= {1'b0, det_mf_newest_time[15:0]} - CENTRE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_mf_acc_i <= {ACC_WIDTH{1'b0}};
      det_mf_acc_q <= {ACC_WIDTH{1'b0}};
      det_mf_primed_s6 <= 1'b0;
      det_mf_time_s6 <= 32'd0;
      det_mf_last_s6 <= 1'b0;
    end else begin
      if (det_mf_stage[2]) begin
        det_mf_acc_i <= det_mf_sum_i;
        det_mf_acc_q <= det_mf_sum_q;
        det_mf_primed_s6 <= det_mf_primed_s1;
        det_mf_time_s6 <= {
          det_mf_newest_time[31:16] - {15'd0, det_mf_time_low[16]}, det_mf_time_low[15:0]
        };
        det_mf_last_s6 <= det_mf_line_last[CENTRE];
      end else if (det_mf_stage[3] | det_mf_stage[4] | det_mf_stage[5]) begin
        det_mf_acc_i <= det_mf_acc_i + det_mf_sum_i;
        det_mf_acc_q <= det_mf_acc_q + det_mf_sum_q;
      end
    end
  end

  // round, saturate, output
  function [ERH_MF_WIDTH-1:0] round_saturate;
    input signed [ACC_WIDTH-1:0] value;
    reg signed [ACC_WIDTH-1:0] rounded;
    begin
      rounded = (value + (1 <<< (SHIFT - 1))) >>> SHIFT;
      if (rounded > OUT_MAX) round_saturate = OUT_MAX[ERH_MF_WIDTH-1:0];
      else if (rounded < -OUT_MAX) round_saturate = -OUT_MAX[ERH_MF_WIDTH-1:0];
      else round_saturate = rounded[ERH_MF_WIDTH-1:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_mf_valid <= 1'b0;
      det_mf_i <= {ERH_MF_WIDTH{1'b0}};
      det_mf_q <= {ERH_MF_WIDTH{1'b0}};
      det_mf_time <= 32'd0;
      det_mf_last <= 1'b0;
    end else begin
      det_mf_valid <= det_mf_stage[6] & det_mf_primed_s6;
      if (det_mf_stage[6]) begin
        det_mf_i <= round_saturate(det_mf_acc_i);
        det_mf_q <= round_saturate(det_mf_acc_q);
        det_mf_time <= det_mf_time_s6;
        det_mf_last <= det_mf_last_s6;
      end
    end
  end

endmodule
