module erh_qpp_net #(
    parameter ENGINES = 8,
    parameter WIDTH = 8,
    parameter INVERSE = 0,
    parameter SEL_WIDTH = $clog2(ENGINES)
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [    ENGINES*WIDTH-1:0] net_in,
    input  wire [ENGINES*SEL_WIDTH-1:0] net_sel,
    output reg  [    ENGINES*WIDTH-1:0] net_out
);

  reg [ENGINES*WIDTH-1:0] net_out_next;

  integer lane;
  integer source;

  // forward gathers out[i] = in[sel[i]], inverse scatters out[sel[i]] = in[i]
  // The inverse is an and-or over the lanes whose select names the output.
  // It relies on the selects being a permutation, as erh_qpp gives them.
  always @(*) begin
    net_out_next = {ENGINES * WIDTH{1'b0}};
    for (lane = 0; lane < ENGINES; lane = lane + 1) begin
      for (source = 0; source < ENGINES; source = source + 1) begin
        if (INVERSE == 0) begin
          if (net_sel[lane*SEL_WIDTH+:SEL_WIDTH] == source[SEL_WIDTH-1:0]) begin
            net_out_next[lane*WIDTH+:WIDTH] = net_out_next[lane*WIDTH+:WIDTH] | net_in[source*WIDTH+:WIDTH];
          end
        end else begin
          if (net_sel[source*SEL_WIDTH+:SEL_WIDTH] == lane[SEL_WIDTH-1:0]) begin
            net_out_next[lane*WIDTH+:WIDTH] = net_out_next[lane*WIDTH+:WIDTH] | net_in[source*WIDTH+:WIDTH];
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      net_out <= {ENGINES * WIDTH{1'b0}};
    end else begin
      net_out <= net_out_next;
    end
  end

endmodule
