module erh_clkgate (
    input  wire clk_in,
    input  wire clkgate_enable,
    input  wire test_mode,
    output wire clk_out
);

`ifdef ERH_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .GCLK(clk_out),
      .ENA (clkgate_enable),
      .SE  (test_mode),
      .CLK (clk_in)
  );
`else
  reg clkgate_open_l;

  // transparent while the clock is low, so the enable cannot glitch the high phase
  /* verilator lint_off LATCH */
  // the enable latch is the intended clock-gate structure
  always @(*) begin
    if (!clk_in) begin
      clkgate_open_l = clkgate_enable | test_mode;
    end
  end

  /* verilator lint_on LATCH */

  assign clk_out = clk_in & clkgate_open_l;
`endif

endmodule
