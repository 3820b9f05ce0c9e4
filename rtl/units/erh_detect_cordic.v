module erh_detect_cordic (
    clk,
    rst_n,
    det_cordic_start,
    det_cordic_x,
    det_cordic_y,
    det_cordic_done,
    det_cordic_phase
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire det_cordic_start;
  input wire [ERH_CORR_DIFF_WIDTH-1:0] det_cordic_x;
  input wire [ERH_CORR_DIFF_WIDTH-1:0] det_cordic_y;
  output reg det_cordic_done;
  output reg [ERH_PHASE_WIDTH-1:0] det_cordic_phase;

  localparam STEPS = 14;
  localparam XY_WIDTH = 19;
  localparam Z_WIDTH = 16;
  localparam [Z_WIDTH-1:0] HALF_TURN = 16'h8000;

  function [Z_WIDTH-1:0] arctan;
    input [3:0] step;
    begin
      case (step)
        4'd0: arctan = 16'd8192;
        4'd1: arctan = 16'd4836;
        4'd2: arctan = 16'd2555;
        4'd3: arctan = 16'd1297;
        4'd4: arctan = 16'd651;
        4'd5: arctan = 16'd326;
        4'd6: arctan = 16'd163;
        4'd7: arctan = 16'd81;
        4'd8: arctan = 16'd41;
        4'd9: arctan = 16'd20;
        4'd10: arctan = 16'd10;
        4'd11: arctan = 16'd5;
        4'd12: arctan = 16'd3;
        default: arctan = 16'd1;
      endcase
    end
  endfunction

  reg det_cordic_busy;
  reg [3:0] det_cordic_step;
  reg signed [XY_WIDTH-1:0] det_cordic_xr;
  reg signed [XY_WIDTH-1:0] det_cordic_yr;
  reg [Z_WIDTH-1:0] det_cordic_z;

  wire signed [XY_WIDTH-1:0] det_cordic_x_in = {{(XY_WIDTH - 16) {det_cordic_x[15]}}, det_cordic_x};
  wire signed [XY_WIDTH-1:0] det_cordic_y_in = {{(XY_WIDTH - 16) {det_cordic_y[15]}}, det_cordic_y};
  wire signed [XY_WIDTH-1:0] det_cordic_x_shift = det_cordic_xr >>> det_cordic_step;
  wire signed [XY_WIDTH-1:0] det_cordic_y_shift = det_cordic_yr >>> det_cordic_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_cordic_busy <= 1'b0;
      det_cordic_step <= 4'd0;
      det_cordic_xr <= {XY_WIDTH{1'b0}};
      det_cordic_yr <= {XY_WIDTH{1'b0}};
      det_cordic_z <= {Z_WIDTH{1'b0}};
      det_cordic_done <= 1'b0;
      det_cordic_phase <= 12'd0;
    end else begin
      det_cordic_done <= 1'b0;

      // fold into the right half plane
      if (det_cordic_start) begin
        det_cordic_busy <= 1'b1;
        det_cordic_step <= 4'd0;
        if (det_cordic_x_in < 0) begin
          det_cordic_xr <= -det_cordic_x_in;
          det_cordic_yr <= -det_cordic_y_in;
          det_cordic_z  <= HALF_TURN;
        end else begin
          det_cordic_xr <= det_cordic_x_in;
          det_cordic_yr <= det_cordic_y_in;
          det_cordic_z  <= {Z_WIDTH{1'b0}};
        end
      end else if (det_cordic_busy) begin
        if (det_cordic_step == STEPS) begin
          det_cordic_busy  <= 1'b0;
          det_cordic_done  <= 1'b1;
          det_cordic_phase <= det_cordic_z[Z_WIDTH-1:4] + {11'd0, det_cordic_z[3]};
        end else begin
          det_cordic_step <= det_cordic_step + 4'd1;
          if (det_cordic_yr >= 0) begin
            det_cordic_xr <= det_cordic_xr + det_cordic_y_shift;
            det_cordic_yr <= det_cordic_yr - det_cordic_x_shift;
            det_cordic_z  <= det_cordic_z + arctan(det_cordic_step);
          end else begin
            det_cordic_xr <= det_cordic_xr - det_cordic_y_shift;
            det_cordic_yr <= det_cordic_yr + det_cordic_x_shift;
            det_cordic_z  <= det_cordic_z - arctan(det_cordic_step);
          end
        end
      end
    end
  end

endmodule
