module erh_ram_1r1w_checker #(
    parameter ADDR_WIDTH = 8
) (
    input logic                  clk,
    input logic                  ram_rd_en,
    input logic [ADDR_WIDTH-1:0] ram_rd_addr,
    input logic                  ram_wr_en,
    input logic [ADDR_WIDTH-1:0] ram_wr_addr
);

  // the macros return undefined data for a read of the row written in the same clock
  assert property (@(posedge clk) ram_rd_en && ram_wr_en |-> ram_rd_addr != ram_wr_addr)
  else $error("read of the row written in the same clock");

endmodule

bind erh_ram_1r1w erh_ram_1r1w_checker #(.ADDR_WIDTH(ADDR_WIDTH)) u_ram_checker (.*);
