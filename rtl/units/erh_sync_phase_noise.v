module erh_sync_phase_noise (
    clk,
    rst_n,
    nz_clear,
    nz_sym_valid,
    nz_sym_i,
    nz_sym_q,
    nz_segment_valid,
    nz_segment_i,
    nz_segment_q,
    nz_floor
);

  // the shared include file defines more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam YW = ERH_SYNC_INTERP_WIDTH;
  localparam GW = ERH_SYNC_GAIN_WIDTH;
  localparam HALF = GW / 2;
  localparam PW = 2 * YW + 7;
  localparam CW = 2 * GW + 4;
  localparam NW = PW + 4;
  localparam XW = NW + 12;
  localparam FW = XW - 8;

  input wire clk;
  input wire rst_n;
  input wire nz_clear;
  input wire nz_sym_valid;
  input wire [YW-1:0] nz_sym_i;
  input wire [YW-1:0] nz_sym_q;
  input wire nz_segment_valid;
  input wire [GW-1:0] nz_segment_i;
  input wire [GW-1:0] nz_segment_q;
  output reg [FW-1:0] nz_floor;

  // symbol squares
  reg            nz_sym_valid_s1;
  reg [2*YW-1:0] nz_square_i_s1;
  reg [2*YW-1:0] nz_square_q_s1;
  reg [  PW-1:0] nz_power;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nz_sym_valid_s1 <= 1'b0;
      nz_square_i_s1 <= {(2 * YW) {1'b0}};
      nz_square_q_s1 <= {(2 * YW) {1'b0}};
      nz_power <= {PW{1'b0}};
    end else begin
      nz_sym_valid_s1 <= nz_sym_valid && !nz_clear;
      nz_square_i_s1  <= $signed(nz_sym_i) * $signed(nz_sym_i);
      nz_square_q_s1  <= $signed(nz_sym_q) * $signed(nz_sym_q);
      if (nz_clear) begin
        nz_power <= {PW{1'b0}};
      end else if (nz_sym_valid_s1) begin
        nz_power <= nz_power + {7'd0, nz_square_i_s1} + {7'd0, nz_square_q_s1};
      end
    end
  end

  // segment squares in two halves of the multiplier
  reg                      nz_segment_valid_s1;
  reg signed [     GW-1:0] nz_segment_i_s1;
  reg signed [     GW-1:0] nz_segment_q_s1;
  reg                      nz_segment_valid_s2;
  reg signed [  GW+HALF:0] nz_low_i_s2;
  reg signed [  GW+HALF:0] nz_low_q_s2;
  reg signed [GW+HALF-1:0] nz_high_i_s2;
  reg signed [GW+HALF-1:0] nz_high_q_s2;
  reg                      nz_segment_valid_s3;
  reg        [   2*GW-1:0] nz_square_s3;
  reg        [     CW-1:0] nz_coherent;
  wire       [   2*GW-1:0] nz_full_i;
  wire       [   2*GW-1:0] nz_full_q;

  // a square stays below 2^35, so the halves are added in 36 bits
  assign nz_full_i = {{(HALF - 1) {nz_low_i_s2[GW+HALF]}}, nz_low_i_s2} + {nz_high_i_s2, {HALF{1'b0}}};
  assign nz_full_q = {{(HALF - 1) {nz_low_q_s2[GW+HALF]}}, nz_low_q_s2} + {nz_high_q_s2, {HALF{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nz_segment_valid_s1 <= 1'b0;
      nz_segment_i_s1 <= {GW{1'b0}};
      nz_segment_q_s1 <= {GW{1'b0}};
      nz_segment_valid_s2 <= 1'b0;
      nz_low_i_s2 <= {(GW + HALF + 1) {1'b0}};
      nz_low_q_s2 <= {(GW + HALF + 1) {1'b0}};
      nz_high_i_s2 <= {(GW + HALF) {1'b0}};
      nz_high_q_s2 <= {(GW + HALF) {1'b0}};
      nz_segment_valid_s3 <= 1'b0;
      nz_square_s3 <= {(2 * GW) {1'b0}};
      nz_coherent <= {CW{1'b0}};
    end else begin
      nz_segment_valid_s1 <= nz_segment_valid && !nz_clear;
      nz_segment_i_s1 <= nz_segment_i;
      nz_segment_q_s1 <= nz_segment_q;
      nz_segment_valid_s2 <= nz_segment_valid_s1 && !nz_clear;
      nz_low_i_s2 <= nz_segment_i_s1 * $signed({1'b0, nz_segment_i_s1[HALF-1:0]});
      nz_low_q_s2 <= nz_segment_q_s1 * $signed({1'b0, nz_segment_q_s1[HALF-1:0]});
      nz_high_i_s2 <= nz_segment_i_s1 * $signed(nz_segment_i_s1[GW-1:HALF]);
      nz_high_q_s2 <= nz_segment_q_s1 * $signed(nz_segment_q_s1[GW-1:HALF]);
      nz_segment_valid_s3 <= nz_segment_valid_s2 && !nz_clear;
      nz_square_s3 <= nz_full_i + nz_full_q;
      if (nz_clear) begin
        nz_coherent <= {CW{1'b0}};
      end else if (nz_segment_valid_s3) begin
        nz_coherent <= nz_coherent + {4'd0, nz_square_s3};
      end
    end
  end

  // floor = ((16 P - C) x 3174) >> 8, with 16 P - C taken as zero when negative
  localparam [11:0] NOISE_SCALE = 12'd3174;

  reg  [NW-1:0] nz_excess;
  reg  [NW+5:0] nz_partial_high;
  reg  [NW+5:0] nz_partial_low;
  wire [  NW:0] nz_difference;
  // the floor keeps bits XW-1:8 of the product
  /* verilator lint_off UNUSEDSIGNAL */
  wire [XW-1:0] nz_product;
  /* verilator lint_on UNUSEDSIGNAL */

  // the coherent sum is exactly as wide as the difference
  assign nz_difference = {1'b0, nz_power, 4'd0} - nz_coherent;
  assign nz_product = {nz_partial_high, 6'd0} + {6'd0, nz_partial_low};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nz_excess <= {NW{1'b0}};
      nz_partial_high <= {(NW + 6) {1'b0}};
      nz_partial_low <= {(NW + 6) {1'b0}};
      nz_floor <= {FW{1'b0}};
    end else begin
      nz_excess <= nz_difference[NW] ? {NW{1'b0}} : nz_difference[NW-1:0];
      nz_partial_high <= nz_excess * NOISE_SCALE[11:6];
      nz_partial_low <= nz_excess * NOISE_SCALE[5:0];
      nz_floor <= nz_product[XW-1:8];
    end
  end

endmodule
