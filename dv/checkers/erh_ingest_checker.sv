module erh_ingest_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_sample_tvalid,
    input logic        s_axis_sample_tready,
    input logic        fifo_push,
    input logic        fifo_full,
    input logic        fifo_pop,
    input logic        fifo_empty,
    input logic        ing_valid,
    input logic [31:0] ing_time,
    input logic        ing_overrun_inc
);

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      assert (s_axis_sample_tready !== 1'b1)
      else $error("sample input ready in reset");
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_push && fifo_full))
  else $error("input fifo overflow");

  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_pop && fifo_empty))
  else $error("input fifo underflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_sample_tvalid && s_axis_sample_tready && !fifo_full |-> fifo_push)
  else $error("sample lost with room in the fifo");

  assert property (@(posedge clk) disable iff (!rst_n) ing_overrun_inc == $past(
      s_axis_sample_tvalid && s_axis_sample_tready && fifo_full
  ))
  else $error("overrun count does not match discarded samples");

  assert property (@(posedge clk) disable iff (!rst_n)
      ing_valid |=> !ing_valid ##1 !ing_valid ##1 !ing_valid)
  else $error("conditioned samples closer than four clocks");

  assert property (@(posedge clk) disable iff (!rst_n) ing_valid |=> ing_time == $past(
      ing_time
  ) + 32'd1)
  else $error("sample time did not advance by one");

  assert property (@(posedge clk) disable iff (!rst_n) !ing_valid |=> ing_time == $past(ing_time))
  else $error("sample time moved without a sample");

endmodule
