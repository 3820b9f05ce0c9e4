// The synthesized netlist has no parameters, so the testbench's instance of
// erh_top lands on this shell. The netlist itself is renamed erh_top_netlist
// when it is copied into the build folder.
module erh_top #(
    parameter ENGINES = 8,
    parameter MAX_K = 6144,
    parameter LLR_WIDTH = 6
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_mode,

    input  wire        s_axis_sample_tvalid,
    output wire        s_axis_sample_tready,
    input  wire [23:0] s_axis_sample_tdata,
    input  wire        s_axis_sample_tlast,

    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    output wire        m_axis_out_tvalid,
    input  wire        m_axis_out_tready,
    output wire [63:0] m_axis_out_tdata,
    output wire [ 7:0] m_axis_out_tkeep,
    output wire        m_axis_out_tlast,
    output wire [ 0:0] m_axis_out_tuser,

    output wire        irq
);

  // the netlist is the default build
  initial begin
    if (ENGINES != 8 || MAX_K != 6144 || LLR_WIDTH != 6) begin
      $fatal(1, "netlist shell: build ENGINES=%0d MAX_K=%0d LLR_WIDTH=%0d is not the synthesized one",
             ENGINES, MAX_K, LLR_WIDTH);
    end
  end

  erh_top_netlist u_netlist (
      .clk                 (clk),
      .rst_n               (rst_n),
      .test_mode           (test_mode),
      .s_axis_sample_tvalid(s_axis_sample_tvalid),
      .s_axis_sample_tready(s_axis_sample_tready),
      .s_axis_sample_tdata (s_axis_sample_tdata),
      .s_axis_sample_tlast (s_axis_sample_tlast),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .m_axis_out_tvalid   (m_axis_out_tvalid),
      .m_axis_out_tready   (m_axis_out_tready),
      .m_axis_out_tdata    (m_axis_out_tdata),
      .m_axis_out_tkeep    (m_axis_out_tkeep),
      .m_axis_out_tlast    (m_axis_out_tlast),
      .m_axis_out_tuser    (m_axis_out_tuser),
      .irq                 (irq)
  );

endmodule
