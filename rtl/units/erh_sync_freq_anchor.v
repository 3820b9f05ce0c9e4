module erh_sync_freq_anchor (
    clk,
    rst_n,
    an_start,
    an_delta,
    an_theta,
    an_blocks,
    an_pilot_angles,
    an_pilot_faded,
    an_job_valid,
    an_job_last,
    an_job_pilot_start,
    an_job_payload_start,
    an_job_slope,
    an_done,
    an_loop_phase,
    an_loop_freq
);

  // the shared include file defines more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire an_start;
  input wire [ERH_SYNC_ACC_WIDTH-1:0] an_delta;
  input wire [ERH_SYNC_ANGLE_WIDTH-1:0] an_theta;
  input wire [ERH_SYNC_HOLD_WIDTH-1:0] an_blocks;
  input wire [4*ERH_SYNC_ANGLE_WIDTH-1:0] an_pilot_angles;
  input wire [3:0] an_pilot_faded;
  output reg an_job_valid;
  output reg an_job_last;
  output reg [ERH_SYNC_ACC_WIDTH-1:0] an_job_pilot_start;
  output reg [ERH_SYNC_ACC_WIDTH-1:0] an_job_payload_start;
  output reg [ERH_SYNC_ACC_WIDTH-1:0] an_job_slope;
  output reg an_done;
  output reg [ERH_SYNC_ACC_WIDTH-1:0] an_loop_phase;
  output reg [ERH_SYNC_ACC_WIDTH-1:0] an_loop_freq;

  localparam PW = ERH_SYNC_ACC_WIDTH;
  localparam AW = ERH_SYNC_ANGLE_WIDTH;
  // round(2^24 / 292) from the uw centre to the first pilot, round(2^24 / 264) between pilots
  localparam [15:0] INV_FIRST = 16'd57456;
  localparam [15:0] INV_PERIOD = 16'd63550;

  localparam STATE_WIDTH = 3;
  localparam [STATE_WIDTH-1:0] AN_IDLE = 3'd0;
  localparam [STATE_WIDTH-1:0] AN_LINE = 3'd1;
  localparam [STATE_WIDTH-1:0] AN_ANCHOR = 3'd2;
  localparam [STATE_WIDTH-1:0] AN_RESIDUAL = 3'd3;
  localparam [STATE_WIDTH-1:0] AN_PRODUCT = 3'd4;
  localparam [STATE_WIDTH-1:0] AN_SLOPE = 3'd5;
  localparam [STATE_WIDTH-1:0] AN_JOB = 3'd6;
  localparam [STATE_WIDTH-1:0] AN_SETTLE = 3'd7;

  // distance of a pilot centre from the uw centre in symbols
  function [11:0] an_pilot_distance;
    input [1:0] block;
    begin
      case (block)
        2'd0: an_pilot_distance = 12'd292;
        2'd1: an_pilot_distance = 12'd556;
        2'd2: an_pilot_distance = 12'd820;
        default: an_pilot_distance = 12'd1084;
      endcase
    end
  endfunction

  reg         [STATE_WIDTH-1:0] an_state;
  reg         [         PW-1:0] an_delta_r;
  reg         [         PW-1:0] an_theta_r;
  reg         [            2:0] an_blocks_r;
  reg         [            1:0] an_block;
  reg         [         PW-1:0] an_line_product;
  reg         [         PW-1:0] an_line;
  reg         [         PW-1:0] an_residual;
  reg         [         PW-1:0] an_residual_prev;
  reg         [         PW-1:0] an_anchor_prev;
  reg signed  [           PW:0] an_residual_step;
  // the slope keeps bits 40:24 of the product, the line the angle modulo a turn
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [           40:0] an_slope_product;
  wire signed [           35:0] an_line_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [         PW-1:0] an_sigma;
  reg         [         PW-1:0] an_anchor;
  wire        [         AW-1:0] an_pilot_angle;
  wire        [         AW-1:0] an_residual_angle;
  wire                          an_block_faded;
  wire        [           15:0] an_inverse;
  wire        [         PW-1:0] an_sigma_half;
  wire                          an_last_block;

  assign an_line_full = $signed(an_delta_r) * $signed(an_pilot_distance(an_block));
  assign an_pilot_angle = an_pilot_angles[an_block*AW+:AW];
  assign an_residual_angle = an_pilot_angle - an_line[PW-1:8];
  assign an_block_faded = an_pilot_faded[an_block];
  assign an_inverse = (an_block == 2'd0) ? INV_FIRST : INV_PERIOD;
  assign an_sigma_half = {an_sigma[PW-1], an_sigma[PW-1:1]};
  assign an_last_block = ({1'b0, an_block} == an_blocks_r - 3'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      an_state <= AN_IDLE;
      an_delta_r <= {PW{1'b0}};
      an_theta_r <= {PW{1'b0}};
      an_blocks_r <= 3'd0;
      an_block <= 2'd0;
      an_line_product <= {PW{1'b0}};
      an_line <= {PW{1'b0}};
      an_residual <= {PW{1'b0}};
      an_residual_prev <= {PW{1'b0}};
      an_anchor_prev <= {PW{1'b0}};
      an_residual_step <= {(PW + 1) {1'b0}};
      an_slope_product <= 41'sd0;
      an_sigma <= {PW{1'b0}};
      an_anchor <= {PW{1'b0}};
      an_job_valid <= 1'b0;
      an_job_last <= 1'b0;
      an_job_pilot_start <= {PW{1'b0}};
      an_job_payload_start <= {PW{1'b0}};
      an_job_slope <= {PW{1'b0}};
      an_done <= 1'b0;
      an_loop_phase <= {PW{1'b0}};
      an_loop_freq <= {PW{1'b0}};
    end else begin
      an_job_valid <= 1'b0;
      an_done <= 1'b0;
      case (an_state)
        AN_IDLE: begin
          if (an_start) begin
            an_delta_r <= an_delta;
            an_theta_r <= {an_theta, 8'd0};
            an_anchor_prev <= {an_theta, 8'd0};
            an_blocks_r <= an_blocks;
            an_residual_prev <= {PW{1'b0}};
            an_block <= 2'd0;
            an_state <= AN_LINE;
          end
        end

        AN_LINE: begin
          an_line_product <= an_line_full[PW-1:0];
          an_state <= AN_ANCHOR;
        end

        AN_ANCHOR: begin
          an_line  <= an_theta_r + an_line_product;
          an_state <= AN_RESIDUAL;
        end

        AN_RESIDUAL: begin
          // a faded block keeps the previous residual and adds no slope
          an_residual <= an_block_faded ? an_residual_prev : {an_residual_angle, 8'd0};
          an_residual_step <= an_block_faded ? {(PW + 1) {1'b0}} : $signed(
              {an_residual_angle[AW-1], an_residual_angle, 8'd0}
          ) - $signed(
              {an_residual_prev[PW-1], an_residual_prev}
          );
          an_state <= AN_PRODUCT;
        end

        AN_PRODUCT: begin
          an_slope_product <= an_residual_step * $signed({1'b0, an_inverse});
          an_anchor <= an_line + an_residual;
          an_state <= AN_SLOPE;
        end

        AN_SLOPE: begin
          an_sigma <= an_delta_r + {{7{an_slope_product[40]}}, an_slope_product[40:24]};
          an_state <= AN_JOB;
        end

        AN_JOB: begin
          an_job_valid <= 1'b1;
          an_job_last <= an_last_block;
          an_job_slope <= an_sigma;
          an_job_pilot_start <= an_anchor - {an_sigma[PW-2:0], 1'b0} - an_sigma - an_sigma_half;
          an_job_payload_start <= (an_block == 2'd0) ? an_anchor_prev + {an_sigma[PW-6:0], 5'd0} + an_sigma_half :
                                                       an_anchor_prev + {an_sigma[PW-3:0], 2'd0} + an_sigma_half;
          an_anchor_prev <= an_anchor;
          an_residual_prev <= an_residual;
          if (an_last_block) begin
            an_state <= AN_SETTLE;
          end else begin
            an_block <= an_block + 2'd1;
            an_state <= AN_LINE;
          end
        end

        // the phase stage queues the last payload job before it takes the loop state
        default: begin
          an_done <= 1'b1;
          an_loop_phase <= an_anchor + {an_sigma[PW-3:0], 2'd0} + an_sigma_half;
          an_loop_freq <= an_sigma;
          an_state <= AN_IDLE;
        end
      endcase
    end
  end

endmodule
