module erh_siso_maxstar_corr #(
    parameter METRIC_WIDTH = 14
) (
    corr_diff,
    corr_b_larger,
    corr_value
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [METRIC_WIDTH-1:0] corr_diff;
  output wire corr_b_larger;
  output reg [ERH_MAXSTAR_CORR_WIDTH-1:0] corr_value;

  // corr_diff is a - b. Metrics wrap, so only the sign of the difference is used.
  wire [METRIC_WIDTH-2:0] corr_folded;
  wire                    corr_far;
  wire [             4:0] corr_low;

  assign corr_b_larger = corr_diff[METRIC_WIDTH-1];

  // |d| = d or ~d + 1. The increment is not formed: for a negative d each bound of the
  // table is taken one lower on ~d instead, so the table reads the folded bits directly.
  assign corr_folded = corr_b_larger ? ~corr_diff[METRIC_WIDTH-2:0] : corr_diff[METRIC_WIDTH-2:0];
  assign corr_far = |corr_folded[METRIC_WIDTH-2:5];
  assign corr_low = corr_folded[4:0];

  // correction table indexed by floor(|d| / 4)
  always @(*) begin
    if (corr_far) begin
      corr_value = 3'd0;
    end else if (corr_low < (corr_b_larger ? 5'd3 : 5'd4)) begin
      corr_value = 3'd5;
    end else if (corr_low < (corr_b_larger ? 5'd7 : 5'd8)) begin
      corr_value = 3'd3;
    end else if (corr_low < (corr_b_larger ? 5'd11 : 5'd12)) begin
      corr_value = 3'd2;
    end else if (corr_low < (corr_b_larger ? 5'd19 : 5'd20)) begin
      corr_value = 3'd1;
    end else begin
      corr_value = 3'd0;
    end
  end

endmodule
