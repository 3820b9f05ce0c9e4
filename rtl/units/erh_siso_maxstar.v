module erh_siso_maxstar #(
    parameter METRIC_WIDTH = 14
) (
    input  wire [METRIC_WIDTH-1:0] maxstar_a,
    input  wire [METRIC_WIDTH-1:0] maxstar_b,
    input  wire [METRIC_WIDTH-1:0] maxstar_diff,
    output wire [METRIC_WIDTH-1:0] maxstar_out
);

  // maxstar_diff is a - b, formed by the caller so that it can merge the subtraction
  // into its own adder tree. Metrics wrap, so only the sign of the difference is used.
  wire                    maxstar_b_larger;
  wire [METRIC_WIDTH-2:0] maxstar_folded;
  wire                    maxstar_far;
  wire [             5:0] maxstar_magnitude;
  reg  [             2:0] maxstar_correction;

  assign maxstar_b_larger = maxstar_diff[METRIC_WIDTH-1];

  // |d| = d or ~d + 1, the increment is folded into the small table input
  assign maxstar_folded = maxstar_b_larger ? ~maxstar_diff[METRIC_WIDTH-2:0] : maxstar_diff[METRIC_WIDTH-2:0];
  assign maxstar_far = |maxstar_folded[METRIC_WIDTH-2:5];
  assign maxstar_magnitude = {1'b0, maxstar_folded[4:0]} + {5'd0, maxstar_b_larger};

  // correction table indexed by floor(|d| / 4)
  always @(*) begin
    if (maxstar_far) begin
      maxstar_correction = 3'd0;
    end else if (maxstar_magnitude < 6'd4) begin
      maxstar_correction = 3'd5;
    end else if (maxstar_magnitude < 6'd8) begin
      maxstar_correction = 3'd3;
    end else if (maxstar_magnitude < 6'd12) begin
      maxstar_correction = 3'd2;
    end else if (maxstar_magnitude < 6'd20) begin
      maxstar_correction = 3'd1;
    end else begin
      maxstar_correction = 3'd0;
    end
  end

  assign maxstar_out = (maxstar_b_larger ? maxstar_b : maxstar_a)
                     + {{(METRIC_WIDTH - 3) {1'b0}}, maxstar_correction};

endmodule
