module erh_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                  clk,
    input  wire                  ram_rd_en,
    input  wire [ADDR_WIDTH-1:0] ram_rd_addr,
    output wire [     WIDTH-1:0] ram_rd_data,
    input  wire                  ram_wr_en,
    input  wire [ADDR_WIDTH-1:0] ram_wr_addr,
    input  wire [     WIDTH-1:0] ram_wr_data
);

  localparam MACRO_THRESHOLD = 4096;
  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_WIDTH = 7;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam ROW_SLOTS = 1 << ROW_WIDTH;
  localparam PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  generate
    if (DEPTH * WIDTH <= MACRO_THRESHOLD) begin : g_flops
      erh_ram_flops #(
          .DEPTH     (DEPTH),
          .WIDTH     (WIDTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_flops (
          .clk        (clk),
          .ram_rd_en  (ram_rd_en),
          .ram_rd_addr(ram_rd_addr),
          .ram_rd_data(ram_rd_data),
          .ram_wr_en  (ram_wr_en),
          .ram_wr_addr(ram_wr_addr),
          .ram_wr_data(ram_wr_data)
      );
    end else begin : g_macros
      wire [PADDED_WIDTH-1:0] ram_wr_data_padded;
      wire [PADDED_WIDTH-1:0] ram_row_rd_data[0:ROW_SLOTS-1];
      wire [ROW_WIDTH-1:0] ram_rd_row;
      wire [ROW_WIDTH-1:0] ram_wr_row;
      wire [MACRO_ADDR_WIDTH-1:0] ram_rd_macro_addr;
      wire [MACRO_ADDR_WIDTH-1:0] ram_wr_macro_addr;
      reg [ROW_WIDTH-1:0] ram_rd_row_q;
      // the padding bits of the last macro column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PADDED_WIDTH-1:0] ram_rd_data_padded;
      /* verilator lint_on UNUSEDSIGNAL */

      assign ram_wr_data_padded = {{(PADDED_WIDTH - WIDTH) {1'b0}}, ram_wr_data};

      if (ROWS > 1) begin : g_rows
        wire [ROW_WIDTH+MACRO_ADDR_WIDTH-1:0] ram_rd_addr_wide;
        wire [ROW_WIDTH+MACRO_ADDR_WIDTH-1:0] ram_wr_addr_wide;
        assign ram_rd_addr_wide = {{(ROW_WIDTH + MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, ram_rd_addr};
        assign ram_wr_addr_wide = {{(ROW_WIDTH + MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, ram_wr_addr};
        assign ram_rd_row = ram_rd_addr_wide[ROW_WIDTH+MACRO_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
        assign ram_wr_row = ram_wr_addr_wide[ROW_WIDTH+MACRO_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
        assign ram_rd_macro_addr = ram_rd_addr_wide[MACRO_ADDR_WIDTH-1:0];
        assign ram_wr_macro_addr = ram_wr_addr_wide[MACRO_ADDR_WIDTH-1:0];
      end else begin : g_one_row
        assign ram_rd_row = 1'b0;
        assign ram_wr_row = 1'b0;
        assign ram_rd_macro_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, ram_rd_addr};
        assign ram_wr_macro_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, ram_wr_addr};
      end

      always @(posedge clk) begin
        if (ram_rd_en) begin
          ram_rd_row_q <= ram_rd_row;
        end
      end

      // rows past the tiling read as zero
      genvar pad;
      for (pad = ROWS; pad < ROW_SLOTS; pad = pad + 1) begin : g_row_pad
        assign ram_row_rd_data[pad] = {PADDED_WIDTH{1'b0}};
      end

      assign ram_rd_data_padded = ram_row_rd_data[ram_rd_row_q];
      assign ram_rd_data = ram_rd_data_padded[WIDTH-1:0];

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire ram_tile_ren;
        wire ram_tile_wen;
        assign ram_tile_ren = ram_rd_en & (ram_rd_row == row);
        assign ram_tile_wen = ram_wr_en & (ram_wr_row == row);
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (ram_tile_ren),
              .raddr_in (ram_rd_macro_addr),
              .rdata_out(ram_row_rd_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (ram_tile_wen),
              .waddr_in (ram_wr_macro_addr),
              .wdata_in (ram_wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  endgenerate

endmodule
