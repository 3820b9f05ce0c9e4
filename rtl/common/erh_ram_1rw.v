module erh_ram_1rw #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                  clk,
    input  wire                  ram_en,
    input  wire                  ram_we,
    input  wire [ADDR_WIDTH-1:0] ram_addr,
    input  wire [     WIDTH-1:0] ram_wdata,
    output wire [     WIDTH-1:0] ram_rdata
);

  localparam MACRO_THRESHOLD = 4096;

  // macro shape: 0 fakeram7_256x32, 1 fakeram7_2048x39, 2 fakeram_256x64
  localparam MACRO_KIND = (WIDTH > 39) ? 2 : (WIDTH > 32) ? ((DEPTH > 1024) ? 1 : 2) : ((DEPTH > 1024) ? 1 : 0);
  localparam MACRO_DEPTH = (MACRO_KIND == 1) ? 2048 : 256;
  localparam MACRO_WIDTH = (MACRO_KIND == 0) ? 32 : (MACRO_KIND == 1) ? 39 : 64;
  localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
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
          .ram_rd_en  (ram_en & ~ram_we),
          .ram_rd_addr(ram_addr),
          .ram_rd_data(ram_rdata),
          .ram_wr_en  (ram_en & ram_we),
          .ram_wr_addr(ram_addr),
          .ram_wr_data(ram_wdata)
      );
    end else begin : g_macros
      wire [PADDED_WIDTH-1:0] ram_wdata_padded;
      wire [PADDED_WIDTH-1:0] ram_row_rdata[0:ROW_SLOTS-1];
      wire [ROW_WIDTH-1:0] ram_row;
      wire [MACRO_ADDR_WIDTH-1:0] ram_macro_addr;
      reg [ROW_WIDTH-1:0] ram_row_q;
      // the padding bits of the last macro column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PADDED_WIDTH-1:0] ram_rdata_padded;
      /* verilator lint_on UNUSEDSIGNAL */

      assign ram_wdata_padded = {{(PADDED_WIDTH - WIDTH) {1'b0}}, ram_wdata};

      if (ROWS > 1) begin : g_rows
        wire [ROW_WIDTH+MACRO_ADDR_WIDTH-1:0] ram_addr_wide;
        assign ram_addr_wide = {{(ROW_WIDTH + MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, ram_addr};
        assign ram_row = ram_addr_wide[ROW_WIDTH+MACRO_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
        assign ram_macro_addr = ram_addr_wide[MACRO_ADDR_WIDTH-1:0];
      end else begin : g_one_row
        assign ram_row = 1'b0;
        assign ram_macro_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, ram_addr};
      end

      // read row select, registered with the read
      always @(posedge clk) begin
        if (ram_en && !ram_we) begin
          ram_row_q <= ram_row;
        end
      end

      // rows past the tiling read as zero
      genvar pad;
      for (pad = ROWS; pad < ROW_SLOTS; pad = pad + 1) begin : g_row_pad
        assign ram_row_rdata[pad] = {PADDED_WIDTH{1'b0}};
      end

      assign ram_rdata_padded = ram_row_rdata[ram_row_q];
      assign ram_rdata = ram_rdata_padded[WIDTH-1:0];

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire ram_tile_ce;
        assign ram_tile_ce = ram_en & (ram_row == row);
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (MACRO_KIND == 0) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (ram_tile_ce),
                .we_in  (ram_we),
                .addr_in(ram_macro_addr),
                .wd_in  (ram_wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (ram_row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (MACRO_KIND == 1) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (ram_tile_ce),
                .we_in  (ram_we),
                .addr_in(ram_macro_addr),
                .wd_in  (ram_wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (ram_row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (ram_tile_ce),
                .we_in  (ram_we),
                .addr_in(ram_macro_addr),
                .wd_in  (ram_wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (ram_row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end
    end
  endgenerate

endmodule
