module erh_ram_1r1w_checker #(
    parameter ADDR_WIDTH = 8,
    parameter MACRO = 1
) (
    input logic                  clk,
    input logic                  ram_rd_en,
    input logic [ADDR_WIDTH-1:0] ram_rd_addr,
    input logic                  ram_wr_en,
    input logic [ADDR_WIDTH-1:0] ram_wr_addr
);

  // The macros return undefined data for a read of the row written in the same clock. The flip-flop
  // form returns the stored word, and the engine stacks read the entry they overwrite on purpose behind
  // a bypass register, so only the macro form is checked.
  if (MACRO) begin : g_macro
    assert property (@(posedge clk) ram_rd_en && ram_wr_en |-> ram_rd_addr != ram_wr_addr)
    else $error("read of the row written in the same clock");
  end

endmodule

bind erh_ram_1r1w erh_ram_1r1w_checker #(
    .ADDR_WIDTH(ADDR_WIDTH),
    .MACRO     (DEPTH * WIDTH > MACRO_THRESHOLD)
) u_ram_checker (.*);
