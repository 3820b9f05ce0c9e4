module erh_siso_terms #(
    parameter LLR_WIDTH = 6,
    parameter METRIC_WIDTH = LLR_WIDTH + 8
) (
    input  wire                    clk,
    input  wire                    terms_load,
    input  wire [   LLR_WIDTH+2:0] terms_a,
    input  wire [   LLR_WIDTH+1:0] terms_b,
    output reg  [METRIC_WIDTH-1:0] terms_g_a,
    output reg  [METRIC_WIDTH-1:0] terms_g_b,
    output reg  [METRIC_WIDTH-1:0] terms_g_ab,
    output reg  [METRIC_WIDTH-1:0] terms_g_amb,
    output reg  [METRIC_WIDTH-1:0] terms_g_nab,
    output reg  [METRIC_WIDTH-1:0] terms_g_namb
);

  localparam MW = METRIC_WIDTH;
  localparam A_WIDTH = LLR_WIDTH + 3;
  localparam B_WIDTH = LLR_WIDTH + 2;

  wire [MW-1:0] terms_a_wide;
  wire [MW-1:0] terms_b_wide;

  assign terms_a_wide = {{(MW - A_WIDTH) {terms_a[A_WIDTH-1]}}, terms_a};
  assign terms_b_wide = {{(MW - B_WIDTH) {terms_b[B_WIDTH-1]}}, terms_b};

  // branch metric sums and differences, one cycle ahead of the recursion
  always @(posedge clk) begin
    if (terms_load) begin
      terms_g_a    <= terms_a_wide;
      terms_g_b    <= terms_b_wide;
      terms_g_ab   <= terms_a_wide + terms_b_wide;
      terms_g_amb  <= terms_a_wide - terms_b_wide;
      terms_g_nab  <= {MW{1'b0}} - terms_a_wide - terms_b_wide;
      terms_g_namb <= terms_b_wide - terms_a_wide;
    end
  end

endmodule
