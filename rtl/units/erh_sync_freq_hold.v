module erh_sync_freq_hold (
    clk,
    rst_n,
    hd_clear,
    hd_qpsk,
    hd_uw_valid,
    hd_uw_index,
    hd_uw_i,
    hd_uw_q,
    hd_pilot_valid,
    hd_pilot_i,
    hd_pilot_q,
    hd_pilot_angle,
    hd_pilot_faded,
    hd_term_valid,
    hd_term_addr,
    hd_term_odd,
    hd_term_i,
    hd_term_q,
    hd_uw_slot,
    hd_pilot_slot,
    hd_fourth_read,
    hd_fourth_index,
    hd_qpsk_held,
    hd_blocks,
    hd_uw_i_out,
    hd_uw_q_out,
    hd_pilot_i_out,
    hd_pilot_q_out,
    hd_pilot_angles,
    hd_pilot_faded_held,
    hd_norm_pilot,
    hd_norm_fourth,
    hd_even_rdata,
    hd_odd_rdata
);

  // the shared include file defines more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GW = ERH_SYNC_GAIN_WIDTH;
  localparam TW = ERH_SYNC_TERM_WIDTH;
  localparam AW = ERH_SYNC_ANGLE_WIDTH;
  localparam NW = 24;
  localparam [2:0] MAX_BLOCKS = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire hd_clear;
  input wire hd_qpsk;
  input wire hd_uw_valid;
  input wire [ERH_SYNC_SEGMENT_WIDTH-1:0] hd_uw_index;
  input wire [GW-1:0] hd_uw_i;
  input wire [GW-1:0] hd_uw_q;
  input wire hd_pilot_valid;
  input wire [GW-1:0] hd_pilot_i;
  input wire [GW-1:0] hd_pilot_q;
  input wire [AW-1:0] hd_pilot_angle;
  input wire hd_pilot_faded;
  input wire hd_term_valid;
  input wire [ERH_SYNC_TERM_ADDR_WIDTH-1:0] hd_term_addr;
  input wire hd_term_odd;
  input wire [TW-1:0] hd_term_i;
  input wire [TW-1:0] hd_term_q;
  input wire [2:0] hd_uw_slot;
  input wire [1:0] hd_pilot_slot;
  input wire hd_fourth_read;
  input wire [ERH_SYNC_TERM_ADDR_WIDTH-1:0] hd_fourth_index;
  output reg hd_qpsk_held;
  output reg [2:0] hd_blocks;
  output wire [GW-1:0] hd_uw_i_out;
  output wire [GW-1:0] hd_uw_q_out;
  output wire [GW-1:0] hd_pilot_i_out;
  output wire [GW-1:0] hd_pilot_q_out;
  output wire [4*AW-1:0] hd_pilot_angles;
  output reg [3:0] hd_pilot_faded_held;
  output reg [NW-1:0] hd_norm_pilot;
  output wire [NW-1:0] hd_norm_fourth;
  output wire [2*TW-1:0] hd_even_rdata;
  output wire [2*TW-1:0] hd_odd_rdata;

  // max(|re|, |im|) + min(|re|, |im|) / 2
  function [GW:0] hd_amag;
    input [GW-1:0] value_i;
    input [GW-1:0] value_q;
    reg [GW-1:0] abs_i;
    reg [GW-1:0] abs_q;
    begin
      abs_i   = value_i[GW-1] ? -value_i : value_i;
      abs_q   = value_q[GW-1] ? -value_q : value_q;
      hd_amag = (abs_i > abs_q) ? {1'b0, abs_i} + {2'b00, abs_q[GW-1:1]} : {1'b0, abs_q} + {2'b00, abs_i[GW-1:1]};
    end
  endfunction

  // uw and pilot terms
  reg  [GW-1:0] hd_uw_i_mem       [0:7];
  reg  [GW-1:0] hd_uw_q_mem       [0:7];
  reg  [GW-1:0] hd_pilot_i_mem    [0:3];
  reg  [GW-1:0] hd_pilot_q_mem    [0:3];
  reg  [AW-1:0] hd_pilot_angle_mem[0:3];
  reg  [NW-1:0] hd_norm_block     [0:3];
  reg  [NW-1:0] hd_norm_first;
  reg  [NW-1:0] hd_norm_second;
  wire          hd_block_write;
  wire [TW-1:0] hd_term_i_abs;
  wire [TW-1:0] hd_term_q_abs;
  wire [  TW:0] hd_term_amag;

  assign hd_block_write = hd_pilot_valid && (hd_blocks != MAX_BLOCKS);
  assign hd_term_i_abs = hd_term_i[TW-1] ? -hd_term_i : hd_term_i;
  assign hd_term_q_abs = hd_term_q[TW-1] ? -hd_term_q : hd_term_q;
  assign hd_term_amag = (hd_term_i_abs > hd_term_q_abs) ? {1'b0, hd_term_i_abs} + {2'b00, hd_term_q_abs[TW-1:1]} :
                                                           {1'b0, hd_term_q_abs} + {2'b00, hd_term_i_abs[TW-1:1]};

  always @(posedge clk) begin
    if (hd_uw_valid) begin
      hd_uw_i_mem[hd_uw_index] <= hd_uw_i;
      hd_uw_q_mem[hd_uw_index] <= hd_uw_q;
    end
    if (hd_block_write) begin
      hd_pilot_i_mem[hd_blocks[1:0]] <= hd_pilot_i;
      hd_pilot_q_mem[hd_blocks[1:0]] <= hd_pilot_q;
      hd_pilot_angle_mem[hd_blocks[1:0]] <= hd_pilot_angle;
    end
  end

  assign hd_uw_i_out = hd_uw_i_mem[hd_uw_slot];
  assign hd_uw_q_out = hd_uw_q_mem[hd_uw_slot];
  assign hd_pilot_i_out = hd_pilot_i_mem[hd_pilot_slot];
  assign hd_pilot_q_out = hd_pilot_q_mem[hd_pilot_slot];
  assign hd_pilot_angles = {hd_pilot_angle_mem[3], hd_pilot_angle_mem[2], hd_pilot_angle_mem[1], hd_pilot_angle_mem[0]};

  // magnitude sums
  reg            hd_amag_valid;
  reg     [GW:0] hd_amag_value;
  reg            hd_term_amag_valid;
  reg     [ 1:0] hd_term_amag_block;
  reg     [TW:0] hd_term_amag_value;

  integer        block_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_qpsk_held <= 1'b0;
      hd_blocks <= 3'd0;
      hd_pilot_faded_held <= 4'd0;
      hd_norm_pilot <= {NW{1'b0}};
      hd_amag_valid <= 1'b0;
      hd_amag_value <= {(GW + 1) {1'b0}};
      hd_term_amag_valid <= 1'b0;
      hd_term_amag_block <= 2'd0;
      hd_term_amag_value <= {(TW + 1) {1'b0}};
      for (block_index = 0; block_index < 4; block_index = block_index + 1) begin
        hd_norm_block[block_index] <= {NW{1'b0}};
      end
    end else if (hd_clear) begin
      hd_amag_valid <= 1'b0;
      hd_term_amag_valid <= 1'b0;
      hd_qpsk_held <= hd_qpsk;
      hd_blocks <= 3'd0;
      hd_pilot_faded_held <= 4'd0;
      hd_norm_pilot <= {NW{1'b0}};
      for (block_index = 0; block_index < 4; block_index = block_index + 1) begin
        hd_norm_block[block_index] <= {NW{1'b0}};
      end
    end else begin
      hd_amag_valid <= hd_uw_valid || (hd_block_write && !hd_pilot_faded);
      hd_amag_value <= hd_uw_valid ? hd_amag(hd_uw_i, hd_uw_q) : hd_amag(hd_pilot_i, hd_pilot_q);
      if (hd_amag_valid) begin
        hd_norm_pilot <= hd_norm_pilot + {{(NW - GW - 1) {1'b0}}, hd_amag_value};
      end
      hd_term_amag_valid <= hd_term_valid;
      hd_term_amag_block <= hd_term_addr[5:4];
      hd_term_amag_value <= hd_term_amag;
      if (hd_block_write) begin
        hd_pilot_faded_held[hd_blocks[1:0]] <= hd_pilot_faded;
        hd_blocks <= hd_blocks + 3'd1;
      end
      if (hd_term_amag_valid) begin
        hd_norm_block[hd_term_amag_block] <= hd_norm_block[hd_term_amag_block] +
                                             {{(NW - TW - 1) {1'b0}}, hd_term_amag_value};
      end
    end
  end

  // the fourth-power normalizer of the blocks in, ready one clock after any term
  always @(posedge clk) begin
    hd_norm_first <= hd_norm_block[0] + ((hd_blocks > 3'd1) ? hd_norm_block[1] : {NW{1'b0}});
    hd_norm_second <= ((hd_blocks > 3'd2) ? hd_norm_block[2] : {NW{1'b0}}) +
                      ((hd_blocks > 3'd3) ? hd_norm_block[3] : {NW{1'b0}});
  end

  assign hd_norm_fourth = hd_norm_first + hd_norm_second;

  // fourth-power terms, even slots in one memory and odd slots in the other
  wire [ERH_SYNC_TERM_ADDR_WIDTH-1:0] hd_ram_addr;

  assign hd_ram_addr = hd_term_valid ? hd_term_addr : hd_fourth_index;

  erh_ram_1rw #(
      .DEPTH(64),
      .WIDTH(2 * TW)
  ) u_even_terms (
      .clk      (clk),
      .ram_en   ((hd_term_valid && !hd_term_odd) || hd_fourth_read),
      .ram_we   (hd_term_valid && !hd_term_odd),
      .ram_addr (hd_ram_addr),
      .ram_wdata({hd_term_q, hd_term_i}),
      .ram_rdata(hd_even_rdata)
  );

  erh_ram_1rw #(
      .DEPTH(64),
      .WIDTH(2 * TW)
  ) u_odd_terms (
      .clk      (clk),
      .ram_en   ((hd_term_valid && hd_term_odd) || hd_fourth_read),
      .ram_we   (hd_term_valid && hd_term_odd),
      .ram_addr (hd_ram_addr),
      .ram_wdata({hd_term_q, hd_term_i}),
      .ram_rdata(hd_odd_rdata)
  );

endmodule
