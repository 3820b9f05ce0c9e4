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
    input integer step;
    begin
      case (step)
        0: arctan = 16'd8192;
        1: arctan = 16'd4836;
        2: arctan = 16'd2555;
        3: arctan = 16'd1297;
        4: arctan = 16'd651;
        5: arctan = 16'd326;
        6: arctan = 16'd163;
        7: arctan = 16'd81;
        8: arctan = 16'd41;
        9: arctan = 16'd20;
        10: arctan = 16'd10;
        11: arctan = 16'd5;
        12: arctan = 16'd3;
        default: arctan = 16'd1;
      endcase
    end
  endfunction

  // The step is held one-hot, so the shifts and the angle table are and-or selects and no
  // decoded step count drives the whole shifter.
  reg det_cordic_busy;
  reg [STEPS:0] det_cordic_step;
  reg signed [XY_WIDTH-1:0] det_cordic_xr;
  reg signed [XY_WIDTH-1:0] det_cordic_yr;
  reg [Z_WIDTH-1:0] det_cordic_z;

  wire signed [XY_WIDTH-1:0] det_cordic_x_in = {{(XY_WIDTH - 16) {det_cordic_x[15]}}, det_cordic_x};
  wire signed [XY_WIDTH-1:0] det_cordic_y_in = {{(XY_WIDTH - 16) {det_cordic_y[15]}}, det_cordic_y};
  reg signed [XY_WIDTH-1:0] det_cordic_x_shift;
  reg signed [XY_WIDTH-1:0] det_cordic_y_shift;
  reg [Z_WIDTH-1:0] det_cordic_angle;
  wire [STEPS*XY_WIDTH-1:0] det_cordic_x_tap;
  wire [STEPS*XY_WIDTH-1:0] det_cordic_y_tap;
  integer step;

  genvar tap;
  generate
    for (tap = 0; tap < STEPS; tap = tap + 1) begin : g_tap
      assign det_cordic_x_tap[tap*XY_WIDTH+:XY_WIDTH] = det_cordic_xr >>> tap;
      assign det_cordic_y_tap[tap*XY_WIDTH+:XY_WIDTH] = det_cordic_yr >>> tap;
    end
  endgenerate

  always @(*) begin
    det_cordic_x_shift = {XY_WIDTH{1'b0}};
    det_cordic_y_shift = {XY_WIDTH{1'b0}};
    det_cordic_angle = {Z_WIDTH{1'b0}};
    for (step = 0; step < STEPS; step = step + 1) begin
      det_cordic_x_shift = det_cordic_x_shift | ({XY_WIDTH{det_cordic_step[step]}} & det_cordic_x_tap[step*XY_WIDTH+:XY_WIDTH]);
      det_cordic_y_shift = det_cordic_y_shift | ({XY_WIDTH{det_cordic_step[step]}} & det_cordic_y_tap[step*XY_WIDTH+:XY_WIDTH]);
      det_cordic_angle = det_cordic_angle | ({Z_WIDTH{det_cordic_step[step]}} & arctan(step));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_cordic_busy <= 1'b0;
      det_cordic_step <= {(STEPS + 1) {1'b0}};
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
        det_cordic_step <= {{STEPS{1'b0}}, 1'b1};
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
        if (det_cordic_step[STEPS]) begin
          det_cordic_busy  <= 1'b0;
          det_cordic_done  <= 1'b1;
          det_cordic_phase <= det_cordic_z[Z_WIDTH-1:4] + {11'd0, det_cordic_z[3]};
        end else begin
          det_cordic_step <= {det_cordic_step[STEPS-1:0], 1'b0};
          if (det_cordic_yr >= 0) begin
            det_cordic_xr <= det_cordic_xr + det_cordic_y_shift;
            det_cordic_yr <= det_cordic_yr - det_cordic_x_shift;
            det_cordic_z  <= det_cordic_z + det_cordic_angle;
          end else begin
            det_cordic_xr <= det_cordic_xr - det_cordic_y_shift;
            det_cordic_yr <= det_cordic_yr + det_cordic_x_shift;
            det_cordic_z  <= det_cordic_z - det_cordic_angle;
          end
        end
      end
    end
  end

endmodule
