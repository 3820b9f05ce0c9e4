`timescale 1ns / 1ps

module tb_reset_x;

  localparam real CLOCK_PERIOD = 2.778;
  localparam int RESET_CLOCKS = 16;
  localparam int WATCH_CLOCKS = 400;

  logic        clk = 0;
  logic        rst_n = 0;
  logic        test_mode = 0;

  logic        sample_tready;
  logic        awready;
  logic        wready;
  logic        bvalid;
  logic [ 1:0] bresp;
  logic        arready;
  logic        rvalid;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        out_tvalid;
  logic [63:0] out_tdata;
  logic [ 7:0] out_tkeep;
  logic        out_tlast;
  logic [ 0:0] out_tuser;
  logic        irq;

  int          unknown_clocks = 0;
  int          watched_clocks = 0;

  always #(CLOCK_PERIOD / 2.0) clk = ~clk;

  erh_top u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .test_mode           (test_mode),
      .s_axis_sample_tvalid(1'b0),
      .s_axis_sample_tready(sample_tready),
      .s_axis_sample_tdata (24'd0),
      .s_axis_sample_tlast (1'b0),
      .s_axil_awvalid      (1'b0),
      .s_axil_awready      (awready),
      .s_axil_awaddr       (12'd0),
      .s_axil_awprot       (3'd0),
      .s_axil_wvalid       (1'b0),
      .s_axil_wready       (wready),
      .s_axil_wdata        (32'd0),
      .s_axil_wstrb        (4'd0),
      .s_axil_bvalid       (bvalid),
      .s_axil_bready       (1'b1),
      .s_axil_bresp        (bresp),
      .s_axil_arvalid      (1'b0),
      .s_axil_arready      (arready),
      .s_axil_araddr       (12'd0),
      .s_axil_arprot       (3'd0),
      .s_axil_rvalid       (rvalid),
      .s_axil_rready       (1'b1),
      .s_axil_rdata        (rdata),
      .s_axil_rresp        (rresp),
      .m_axis_out_tvalid   (out_tvalid),
      .m_axis_out_tready   (1'b1),
      .m_axis_out_tdata    (out_tdata),
      .m_axis_out_tkeep    (out_tkeep),
      .m_axis_out_tlast    (out_tlast),
      .m_axis_out_tuser    (out_tuser),
      .irq                 (irq)
  );

  wire [9:0] controls = {
    sample_tready, awready, wready, bvalid, arready, rvalid, out_tvalid, out_tlast, out_tuser, irq
  };

  task automatic check_known(string phase);
    watched_clocks++;
    if ($isunknown(controls)) begin
      unknown_clocks++;
      if (unknown_clocks <= 5) begin
        $display("%s, clock %0d: control outputs %b (sample_tready awready wready bvalid arready rvalid tvalid tlast tuser irq)",
                 phase, watched_clocks, controls);
      end
    end
  endtask

  // no register starts known, so the first two clocks of reset are not judged
  initial begin
    repeat (2) @(posedge clk);
    for (int clock = 2; clock < RESET_CLOCKS; clock++) begin
      @(negedge clk);
      check_known("in reset");
    end
    @(negedge clk);
    rst_n = 1;
    repeat (WATCH_CLOCKS) begin
      @(negedge clk);
      check_known("after release");
    end
    if (unknown_clocks != 0 || watched_clocks != RESET_CLOCKS - 2 + WATCH_CLOCKS) begin
      $error("control outputs unknown in %0d of %0d clocks", unknown_clocks, watched_clocks);
      $display("TEST FAILED");
    end else begin
      $display("control outputs known in all %0d clocks", watched_clocks);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
