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

  // reset
  // A ready that is still unknown before the first clock edge is not taken as high.
  ingest_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> s_axis_sample_tready !== 1'b1)
  else $error("sample input ready in reset");

  ingest_ready_after_release :
  assert property (@(posedge clk) $rose(rst_n) |-> !s_axis_sample_tready)
  else $error("sample input ready in the first clock after reset");

  ingest_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> ing_valid !== 1'b1 && ing_overrun_inc !== 1'b1)
  else $error("conditioned sample or overrun in reset");

  // input fifo
  ingest_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_push && fifo_full))
  else $error("input fifo overflow");

  ingest_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_pop && fifo_empty))
  else $error("input fifo underflow");

  ingest_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_sample_tvalid && s_axis_sample_tready && !fifo_full |-> fifo_push)
  else $error("sample lost with room in the fifo");

  ingest_overrun_count :
  assert property (@(posedge clk) disable iff (!rst_n) ing_overrun_inc == $past(
      s_axis_sample_tvalid && s_axis_sample_tready && fifo_full
  ))
  else $error("overrun count does not match discarded samples");

  // conditioned samples
  ingest_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_valid |=> !ing_valid ##1 !ing_valid ##1 !ing_valid)
  else $error("conditioned samples closer than four clocks");

  ingest_time_step :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid |=> ing_time == $past(
      ing_time
  ) + 32'd1)
  else $error("sample time did not advance by one");

  ingest_time_held :
  assert property (@(posedge clk) disable iff (!rst_n) !ing_valid |=> ing_time == $past(ing_time))
  else $error("sample time moved without a sample");

endmodule

bind erh_ingest erh_ingest_checker u_ingest_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axis_sample_tvalid(s_axis_sample_tvalid),
    .s_axis_sample_tready(s_axis_sample_tready),
    .fifo_push           (fifo_push),
    .fifo_full           (fifo_full),
    .fifo_pop            (fifo_pop),
    .fifo_empty          (fifo_empty),
    .ing_valid           (ing_valid),
    .ing_time            (ing_time),
    .ing_overrun_inc     (ing_overrun_inc)
);
