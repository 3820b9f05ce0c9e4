module erh_axil_checker #(
    parameter HOST_RESET = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp
);

  int writes_open;
  int reads_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + int'(s_axil_awvalid && s_axil_awready) -
          int'(s_axil_bvalid && s_axil_bready);
      reads_open <= reads_open + int'(s_axil_arvalid && s_axil_arready) -
          int'(s_axil_rvalid && s_axil_rready);
    end
  end

  // reset
  // A ready or response that is still unknown before the first clock edge is not taken as high.
  axil_ready_in_reset :
  assert property (@(posedge clk) !rst_n |->
      s_axil_awready !== 1'b1 && s_axil_wready !== 1'b1 && s_axil_arready !== 1'b1)
  else $error("axil ready in reset");

  axil_response_in_reset :
  assert property (@(posedge clk) !rst_n |-> s_axil_bvalid !== 1'b1 && s_axil_rvalid !== 1'b1)
  else $error("axil response in reset");

  // The host of the top level is reset by the block's rst_n, which reaches this unit two clocks later
  // through the reset synchronizer, so there the top-level checker holds the host to its reset instead.
  if (HOST_RESET) begin : g_host_reset
    axil_request_in_reset :
    assert property (@(posedge clk) !rst_n |->
        s_axil_awvalid !== 1'b1 && s_axil_wvalid !== 1'b1 && s_axil_arvalid !== 1'b1)
    else $error("host request in reset");
  end

  axil_ready_after_release :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("axil ready in the first clock after reset");

  // slave side
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("bvalid dropped or bresp changed before bready");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("rvalid dropped or rdata changed before rready");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> (s_axil_bresp == 2'b00) || (s_axil_bresp == 2'b10))
  else $error("bresp neither OKAY nor SLVERR");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> (s_axil_rresp == 2'b00) || (s_axil_rresp == 2'b10))
  else $error("rresp neither OKAY nor SLVERR");

  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= 1 && writes_open >= 0)
  else $error("more than one write outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 1 && reads_open >= 0)
  else $error("more than one read outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> writes_open == 1)
  else $error("write response without a write");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> reads_open == 1)
  else $error("read data without a read");

  // master side
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("host changed awaddr before awready");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("host changed wdata before wready");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("host changed araddr before arready");

endmodule
