module erh_iter_stop #(
    parameter ENGINES = 8
) (
    clk,
    rst_n,
    stop_start,
    stop_size,
    stop_valid,
    stop_last,
    stop_offset,
    stop_hd,
    stop_hd_prior,
    stop_done,
    stop_pass
);

  /* verilator lint_off UNUSEDPARAM */
  `include "erh_stopcrc.vh"
  `include "erh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire stop_start;
  input wire [ERH_SIZE_WIDTH-1:0] stop_size;
  input wire stop_valid;
  input wire stop_last;
  input wire [$clog2(ERH_CRC_FOLD_BITS)-1:0] stop_offset;
  input wire [ENGINES-1:0] stop_hd;
  input wire [ENGINES-1:0] stop_hd_prior;
  output reg stop_done;
  output reg stop_pass;

  localparam E = ENGINES;
  localparam CRC_WIDTH = 24;
  localparam FOLD_BITS = ERH_CRC_FOLD_BITS;
  localparam LEVELS = $clog2(ENGINES);
  localparam NODES = 2 * E - 1;
  localparam [2:0] LEVELS_CODE = LEVELS[2:0];

  function [CRC_WIDTH-1:0] crc_fold;
    input [CRC_WIDTH-1:0] state;
    input [FOLD_BITS-1:0] word;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < CRC_WIDTH; bit_index = bit_index + 1) begin
        crc_fold[bit_index] = ^(state & ERH_CRC_FOLD_STATE[bit_index*CRC_WIDTH+:CRC_WIDTH])
                            ^ ^(word & ERH_CRC_FOLD_WORD[bit_index*FOLD_BITS+:FOLD_BITS]);
      end
    end
  endfunction

  function [CRC_WIDTH-1:0] crc_shift;
    input [CRC_WIDTH-1:0] state;
    input [CRC_WIDTH*CRC_WIDTH-1:0] rows;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < CRC_WIDTH; bit_index = bit_index + 1) begin
        crc_shift[bit_index] = ^(state & rows[bit_index*CRC_WIDTH+:CRC_WIDTH]);
      end
    end
  endfunction

  // agreement with the previous half-iteration
  reg stop_differs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_differs <= 1'b0;
    end else if (stop_start) begin
      stop_differs <= 1'b0;
    end else if (stop_valid && (stop_hd != stop_hd_prior)) begin
      stop_differs <= 1'b1;
    end
  end

  // window gather and fold control
  reg  [E*FOLD_BITS-1:0] stop_window;
  reg  [E*FOLD_BITS-1:0] fold_word;
  reg                    fold_valid;
  reg                    fold_first;
  reg                    fold_last;
  reg                    stop_first;
  wire [E*FOLD_BITS-1:0] stop_window_next;
  wire                   stop_window_end;

  assign stop_window_end = stop_valid & (stop_offset == 5'd0);

  genvar lane;
  genvar position;
  generate
    for (lane = 0; lane < E; lane = lane + 1) begin : g_window
      for (position = 0; position < FOLD_BITS; position = position + 1) begin : g_bit
        assign stop_window_next[lane*FOLD_BITS+position] =
            (stop_valid && (stop_offset == position[4:0])) ? stop_hd[lane] : stop_window[lane*FOLD_BITS+position];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_window <= {E * FOLD_BITS{1'b0}};
      stop_first  <= 1'b0;
      fold_valid  <= 1'b0;
      fold_first  <= 1'b0;
      fold_last   <= 1'b0;
    end else begin
      fold_valid <= stop_window_end;
      fold_last  <= stop_window_end & stop_last;
      if (stop_start) begin
        stop_window <= {E * FOLD_BITS{1'b0}};
        stop_first  <= 1'b1;
      end else if (stop_window_end) begin
        stop_window <= {E * FOLD_BITS{1'b0}};
        stop_first  <= 1'b0;
        fold_first  <= stop_first;
      end else if (stop_valid) begin
        stop_window <= stop_window_next;
      end
    end
  end

  always @(posedge clk) begin
    if (stop_window_end) begin
      fold_word <= stop_window_next;
    end
  end

  // lane crc states, one 32-bit fold per window
  wire [NODES*CRC_WIDTH-1:0] tree_node;
  reg  [           LEVELS:0] tree_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid <= {(LEVELS + 1) {1'b0}};
    end else begin
      tree_valid <= {tree_valid[LEVELS-1:0], fold_last};
    end
  end

  generate
    for (lane = 0; lane < E; lane = lane + 1) begin : g_lane
      reg [CRC_WIDTH-1:0] lane_crc;

      always @(posedge clk) begin
        if (fold_valid) begin
          lane_crc <= crc_fold(fold_first ? {CRC_WIDTH{1'b0}} : lane_crc,
                               fold_word[lane*FOLD_BITS+:FOLD_BITS]);
        end
      end

      assign tree_node[lane*CRC_WIDTH+:CRC_WIDTH] = lane_crc;
    end
  endgenerate

  // lane tree, x^(L 2^j) times the lower group plus the upper one
  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam IN_BASE = 2 * E - 2 * (E >> (level - 1));
      localparam OUT_BASE = 2 * E - 2 * (E >> level);
      localparam SPLIT_INDEX = LEVELS - level;
      localparam [1:0] SPLIT = SPLIT_INDEX[1:0];
      reg [CRC_WIDTH*CRC_WIDTH-1:0] level_rows;

      // The rows are looked up a clock ahead, so the tree folds from a register and not
      // through the size table. The size changes only at the take of a block, long before
      // the first check.
      always @(posedge clk) begin
        level_rows <= erh_crc_shift(SPLIT, stop_size);
      end

      for (node = 0; node < (E >> level); node = node + 1) begin : g_node
        reg [CRC_WIDTH-1:0] node_crc;

        always @(posedge clk) begin
          if (tree_valid[level-1]) begin
            node_crc <= crc_shift(tree_node[(IN_BASE+2*node)*CRC_WIDTH+:CRC_WIDTH], level_rows) ^
                tree_node[(IN_BASE+2*node+1)*CRC_WIDTH+:CRC_WIDTH];
          end
        end

        assign tree_node[(OUT_BASE+node)*CRC_WIDTH+:CRC_WIDTH] = node_crc;
      end
    end
  endgenerate

  // root against the start value's contribution
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_done <= 1'b0;
      stop_pass <= 1'b0;
    end else begin
      stop_done <= tree_valid[LEVELS];
      if (tree_valid[LEVELS]) begin
        stop_pass <= (tree_node[(NODES-1)*CRC_WIDTH+:CRC_WIDTH] ==
                      erh_crc_target(LEVELS_CODE, stop_size)) & ~stop_differs;
      end
    end
  end

endmodule
