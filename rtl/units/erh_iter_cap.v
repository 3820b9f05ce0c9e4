module erh_iter_cap (
    clk,
    rst_n,
    cap_take,
    cap_modcod,
    cap_desc_esn0,
    cfg_iter_cap,
    cfg_iter_stop,
    cfg_modcod_thresh,
    cfg_margin_table,
    cap_half_total,
    cap_stop_enable
);

  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire cap_take;
  input wire [ERH_MODCOD_WIDTH-1:0] cap_modcod;
  input wire [ERH_ESN0_WIDTH-1:0] cap_desc_esn0;
  input wire [ERH_ITER_CAP_WIDTH-1:0] cfg_iter_cap;
  input wire cfg_iter_stop;
  input wire [ERH_MODCOD_COUNT * ERH_THRESH_WIDTH-1:0] cfg_modcod_thresh;
  input wire [ERH_MARGIN_TABLE_ENTRIES * ERH_MARGIN_TABLE_WIDTH-1:0] cfg_margin_table;
  output reg [ERH_HALF_ITER_WIDTH-1:0] cap_half_total;
  output reg cap_stop_enable;

  localparam CAP_MAX = 16;
  localparam THRESH_WIDTH = ERH_THRESH_WIDTH;
  localparam MARGIN_WIDTH = ERH_ESN0_WIDTH + 1;
  localparam MARGIN_WORDS = ERH_MARGIN_TABLE_ENTRIES;
  localparam INDEX_WIDTH = 4;
  localparam QUOTIENT_WIDTH = MARGIN_WIDTH - 7;
  localparam [INDEX_WIDTH-1:0] INDEX_ZERO_DB = 4'd4;
  localparam signed [QUOTIENT_WIDTH-1:0] QUOTIENT_LOW = -4;
  localparam signed [QUOTIENT_WIDTH-1:0] QUOTIENT_HIGH = 11;

  function [4:0] clamp_cap;
    input [4:0] value;
    begin
      if (value == 5'd0) begin
        clamp_cap = 5'd1;
      end else if (value > CAP_MAX) begin
        clamp_cap = CAP_MAX[4:0];
      end else begin
        clamp_cap = value;
      end
    end
  endfunction

  // block settings, sampled at the take
  reg  [                4:0] cap_limit;
  reg  [   THRESH_WIDTH-1:0] cap_thresh;
  reg  [ ERH_ESN0_WIDTH-1:0] cap_esn0;
  reg  [ MARGIN_WORDS*5-1:0] cap_table;
  wire [   THRESH_WIDTH-1:0] cap_thresh_select;
  wire [16*THRESH_WIDTH-1:0] cap_thresh_words;

  // words 12 to 15 are zero, no listed modcod selects them
  assign cap_thresh_words  = {{(16 - ERH_MODCOD_COUNT) * THRESH_WIDTH{1'b0}}, cfg_modcod_thresh};
  assign cap_thresh_select = cap_thresh_words[cap_modcod*THRESH_WIDTH+:THRESH_WIDTH];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_limit       <= 5'd1;
      cap_stop_enable <= 1'b0;
      cap_thresh      <= {THRESH_WIDTH{1'b0}};
      cap_esn0        <= {ERH_ESN0_WIDTH{1'b0}};
      cap_table       <= {MARGIN_WORDS{5'd1}};
    end else if (cap_take) begin
      cap_limit       <= clamp_cap(cfg_iter_cap);
      cap_stop_enable <= cfg_iter_stop;
      cap_thresh      <= cap_thresh_select;
      cap_esn0        <= cap_desc_esn0;
      cap_table       <= cfg_margin_table;
    end
  end

  // margin, table index and cap, one step per clock
  // the index takes whole steps of 128, so the low margin bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [  MARGIN_WIDTH-1:0] cap_margin;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [QUOTIENT_WIDTH-1:0] cap_quotient;
  reg        [   INDEX_WIDTH-1:0] cap_index;
  wire       [               4:0] cap_entry;
  wire       [               4:0] cap_block;

  assign cap_margin = {cap_esn0[ERH_ESN0_WIDTH-1], cap_esn0} - {cap_thresh[THRESH_WIDTH-1], cap_thresh};
  assign cap_entry = clamp_cap(cap_table[cap_index*5+:5]);
  assign cap_block = (cap_entry < cap_limit) ? cap_entry : cap_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_quotient   <= {QUOTIENT_WIDTH{1'b0}};
      cap_index      <= INDEX_ZERO_DB;
      cap_half_total <= 6'd2;
    end else begin
      cap_quotient <= cap_margin[MARGIN_WIDTH-1:7];
      if (cap_quotient < QUOTIENT_LOW) begin
        cap_index <= {INDEX_WIDTH{1'b0}};
      end else if (cap_quotient > QUOTIENT_HIGH) begin
        cap_index <= {INDEX_WIDTH{1'b1}};
      end else begin
        cap_index <= cap_quotient[INDEX_WIDTH-1:0] + INDEX_ZERO_DB;
      end
      cap_half_total <= {cap_block, 1'b0};
    end
  end

endmodule
