// Read data comes from a free value in every clock. The miter gives both designs the same value
// and checks that both drive the memory the same way, which stands for equal contents.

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

  (* anyseq *) wire [WIDTH-1:0] ram_free;

  assign ram_rdata = ram_free;

endmodule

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

  (* anyseq *) wire [WIDTH-1:0] ram_free;

  assign ram_rd_data = ram_free;

endmodule
