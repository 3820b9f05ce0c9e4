module erh_reset_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  // the synchronizer output drives asynchronous resets by design
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] reset_sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      reset_sync_q <= 2'b00;
    end else begin
      reset_sync_q <= {reset_sync_q[0], 1'b1};
    end
  end

  assign rst_out_n = reset_sync_q[1];

endmodule
