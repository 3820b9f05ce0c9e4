module erh_sync_cordic #(
    parameter VECTORING = 1,
    parameter WIDTH = 14,
    parameter ITERATIONS = 14,
    parameter STEPS = 2,
    parameter TAG_WIDTH = 1
) (
    clk,
    rst_n,
    cordic_valid_in,
    cordic_tag_in,
    cordic_x_in,
    cordic_y_in,
    cordic_angle_in,
    cordic_valid_out,
    cordic_tag_out,
    cordic_x_out,
    cordic_y_out,
    cordic_angle_out
);

  // the shared include file defines more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire cordic_valid_in;
  input wire [TAG_WIDTH-1:0] cordic_tag_in;
  input wire [WIDTH-1:0] cordic_x_in;
  input wire [WIDTH-1:0] cordic_y_in;
  input wire [ERH_SYNC_ANGLE_WIDTH-1:0] cordic_angle_in;
  output wire cordic_valid_out;
  output wire [TAG_WIDTH-1:0] cordic_tag_out;
  output wire [WIDTH+1:0] cordic_x_out;
  output wire [WIDTH+1:0] cordic_y_out;
  output wire [ERH_SYNC_ANGLE_WIDTH-1:0] cordic_angle_out;

  localparam DATA_WIDTH = WIDTH + 2;
  localparam STAGES = ITERATIONS / STEPS;

  // atan(2^-i) with a full turn at 2^16
  function [15:0] cordic_atan;
    input integer index;
    begin
      case (index)
        0: cordic_atan = 16'd8192;
        1: cordic_atan = 16'd4836;
        2: cordic_atan = 16'd2555;
        3: cordic_atan = 16'd1297;
        4: cordic_atan = 16'd651;
        5: cordic_atan = 16'd326;
        6: cordic_atan = 16'd163;
        7: cordic_atan = 16'd81;
        8: cordic_atan = 16'd41;
        9: cordic_atan = 16'd20;
        10: cordic_atan = 16'd10;
        11: cordic_atan = 16'd5;
        12: cordic_atan = 16'd3;
        13: cordic_atan = 16'd1;
        default: cordic_atan = 16'd1;
      endcase
    end
  endfunction

  reg                         cordic_valid_s[0:STAGES];
  reg        [ TAG_WIDTH-1:0] cordic_tag_s  [0:STAGES];
  reg signed [DATA_WIDTH-1:0] cordic_x_s    [0:STAGES];
  reg signed [DATA_WIDTH-1:0] cordic_y_s    [0:STAGES];
  reg        [          15:0] cordic_z_s    [0:STAGES];

  wire       [DATA_WIDTH-1:0] cordic_x_wide;
  wire       [DATA_WIDTH-1:0] cordic_y_wide;
  wire                        cordic_flip;

  assign cordic_x_wide = {{2{cordic_x_in[WIDTH-1]}}, cordic_x_in};
  assign cordic_y_wide = {{2{cordic_y_in[WIDTH-1]}}, cordic_y_in};

  // half-turn pre-rotation so that the iterations see |angle| <= 90 degrees
  generate
    if (VECTORING != 0) begin : g_vector_flip
      assign cordic_flip = cordic_x_in[WIDTH-1];
    end else begin : g_rotate_flip
      assign cordic_flip = cordic_angle_in[15] ^ cordic_angle_in[14];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_valid_s[0] <= 1'b0;
    end else begin
      cordic_valid_s[0] <= cordic_valid_in;
    end
  end

  always @(posedge clk) begin
    cordic_tag_s[0] <= cordic_tag_in;
    cordic_x_s[0]   <= cordic_flip ? -cordic_x_wide : cordic_x_wide;
    cordic_y_s[0]   <= cordic_flip ? -cordic_y_wide : cordic_y_wide;
    if (VECTORING != 0) begin
      cordic_z_s[0] <= cordic_flip ? 16'h8000 : 16'h0000;
    end else begin
      cordic_z_s[0] <= cordic_flip ? cordic_angle_in + 16'h8000 : cordic_angle_in;
    end
  end

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire signed [DATA_WIDTH-1:0] x_mid;
      wire signed [DATA_WIDTH-1:0] y_mid;
      wire        [          15:0] z_mid;
      wire signed [DATA_WIDTH-1:0] x_next;
      wire signed [DATA_WIDTH-1:0] y_next;
      wire        [          15:0] z_next;
      wire                         turn_first;

      // turn_* set means rotate counter-clockwise
      assign turn_first = (VECTORING != 0) ? cordic_y_s[stage][DATA_WIDTH-1] : ~cordic_z_s[stage][15];
      assign x_mid = turn_first ? cordic_x_s[stage] - ($signed(
          cordic_y_s[stage]
      ) >>> (STEPS * stage)) : cordic_x_s[stage] + ($signed(
          cordic_y_s[stage]
      ) >>> (STEPS * stage));
      assign y_mid = turn_first ? cordic_y_s[stage] + ($signed(
          cordic_x_s[stage]
      ) >>> (STEPS * stage)) : cordic_y_s[stage] - ($signed(
          cordic_x_s[stage]
      ) >>> (STEPS * stage));
      assign z_mid = turn_first ? cordic_z_s[stage] - cordic_atan(
          STEPS * stage
      ) : cordic_z_s[stage] + cordic_atan(
          STEPS * stage
      );

      // a stage of one iteration registers after the first step
      if (STEPS == 1) begin : g_one_step
        assign x_next = x_mid;
        assign y_next = y_mid;
        assign z_next = z_mid;
      end else begin : g_two_steps
        wire turn_second;

        assign turn_second = (VECTORING != 0) ? y_mid[DATA_WIDTH-1] : ~z_mid[15];
        assign x_next = turn_second ? x_mid - ($signed(
            y_mid
        ) >>> (2 * stage + 1)) : x_mid + ($signed(
            y_mid
        ) >>> (2 * stage + 1));
        assign y_next = turn_second ? y_mid + ($signed(
            x_mid
        ) >>> (2 * stage + 1)) : y_mid - ($signed(
            x_mid
        ) >>> (2 * stage + 1));
        assign z_next = turn_second ? z_mid - cordic_atan(2 * stage + 1) : z_mid + cordic_atan(2 * stage + 1);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cordic_valid_s[stage+1] <= 1'b0;
        end else begin
          cordic_valid_s[stage+1] <= cordic_valid_s[stage];
        end
      end

      always @(posedge clk) begin
        cordic_tag_s[stage+1] <= cordic_tag_s[stage];
        cordic_x_s[stage+1]   <= x_next;
        cordic_y_s[stage+1]   <= y_next;
        cordic_z_s[stage+1]   <= z_next;
      end
    end
  endgenerate

  // vectoring: x is the magnitude times 1.6468, angle the input angle
  // rotating: x and y are the input turned by the angle, times 1.6468
  assign cordic_valid_out = cordic_valid_s[STAGES];
  assign cordic_tag_out = cordic_tag_s[STAGES];
  assign cordic_x_out = cordic_x_s[STAGES];
  assign cordic_y_out = cordic_y_s[STAGES];
  assign cordic_angle_out = cordic_z_s[STAGES];

endmodule
