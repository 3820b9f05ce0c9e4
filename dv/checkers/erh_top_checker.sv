module erh_top_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_sample_tvalid,
    input logic        s_axis_sample_tready,
    input logic [23:0] s_axis_sample_tdata,
    input logic        s_axis_sample_tlast,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        m_axis_out_tvalid,
    input logic        m_axis_out_tready,
    input logic [63:0] m_axis_out_tdata,
    input logic [ 7:0] m_axis_out_tkeep,
    input logic        m_axis_out_tlast,
    input logic [ 0:0] m_axis_out_tuser,
    input logic        irq
);

  `include "erh_defs.vh"
  `include "erh_regmap.vh"

  // readies and valids are low in reset and in the first clock after it

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !s_axis_sample_tready && !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("ready output high in reset");

  a_out_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_out_tvalid && !s_axil_bvalid && !s_axil_rvalid)
  else $error("valid output high in reset");

  a_out_flags_low_when_idle :
  assert property (@(posedge clk) !m_axis_out_tvalid |-> !m_axis_out_tlast && !m_axis_out_tuser[0])
  else $error("tlast or tuser not low without a beat");

  property p_ready_low_after_release;
    @(posedge clk) $rose(
        rst_n
    ) |-> !s_axis_sample_tready && !s_axil_awready && !s_axil_wready && !s_axil_arready;
  endproperty
  a_ready_low_after_release :
  assert property (p_ready_low_after_release)
  else $error("ready output high in the first clock after reset");

  a_out_idle_after_release :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> !m_axis_out_tvalid && !s_axil_bvalid && !s_axil_rvalid)
  else $error("valid output high in the first clock after reset");

  // sources hold their requests until they are taken

  a_host_idle_in_reset :
  assert property (@(posedge clk) !rst_n |->
      s_axil_awvalid !== 1'b1 && s_axil_wvalid !== 1'b1 && s_axil_arvalid !== 1'b1)
  else $error("host request in reset");

  a_hold_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("host changed or dropped a write address before awready");

  a_hold_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("host changed or dropped write data before wready");

  a_hold_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("host changed or dropped a read address before arready");

  a_hold_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_sample_tvalid && !s_axis_sample_tready |=> s_axis_sample_tvalid &&
      $stable(
      s_axis_sample_tdata
  ) && $stable(
      s_axis_sample_tlast
  ))
  else $error("sample source changed or dropped a sample before tready");

  // slave outputs hold while stalled

  property p_hold_b;
    @(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid
        && $stable(
        s_axil_bresp
    );
  endproperty
  a_hold_b :
  assert property (p_hold_b)
  else $error("write response changed while stalled");

  property p_hold_r;
    @(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid
        && $stable(
        s_axil_rdata
    ) && $stable(
        s_axil_rresp
    );
  endproperty
  a_hold_r :
  assert property (p_hold_r)
  else $error("read data changed while stalled");

  property p_hold_out;
    @(posedge clk) disable iff (!rst_n) m_axis_out_tvalid && !m_axis_out_tready |=>
        m_axis_out_tvalid && $stable(
        m_axis_out_tdata
    ) && $stable(
        m_axis_out_tkeep
    ) && $stable(
        m_axis_out_tlast
    ) && $stable(
        m_axis_out_tuser
    );
  endproperty
  a_hold_out :
  assert property (p_hold_out)
  else $error("output beat changed while stalled");

  // responses only for accepted requests

  int writes_addressed;
  int writes_with_data;
  int writes_answered;
  int reads_addressed;
  int reads_answered;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_addressed <= 0;
      writes_with_data <= 0;
      writes_answered  <= 0;
      reads_addressed  <= 0;
      reads_answered   <= 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) writes_addressed <= writes_addressed + 1;
      if (s_axil_wvalid && s_axil_wready) writes_with_data <= writes_with_data + 1;
      if (s_axil_bvalid && s_axil_bready) writes_answered <= writes_answered + 1;
      if (s_axil_arvalid && s_axil_arready) reads_addressed <= reads_addressed + 1;
      if (s_axil_rvalid && s_axil_rready) reads_answered <= reads_answered + 1;
    end
  end

  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> writes_answered < writes_addressed && writes_answered < writes_with_data)
  else $error("write response without an accepted address and data");

  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> reads_answered < reads_addressed)
  else $error("read data without an accepted address");

  // reports leave in ring order, one per committed entry

  logic [                  11:0] pending_awaddr;
  logic [                  31:0] pending_wdata;
  logic                          pending_wstrobe;
  logic                          pending_aw;
  logic                          pending_w;
  logic                          pending_performed;
  logic [ERH_RING_PTR_WIDTH-1:0] produced;
  logic [ERH_RING_PTR_WIDTH-1:0] reported;
  int                            beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_aw <= 0;
      pending_w <= 0;
      pending_performed <= 0;
      pending_awaddr <= '0;
      pending_wdata <= '0;
      pending_wstrobe <= 0;
      produced <= '0;
      reported <= '0;
      beat <= 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        pending_aw <= 1;
        pending_awaddr <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        pending_w <= 1;
        pending_wdata <= s_axil_wdata;
        pending_wstrobe <= s_axil_wstrb[0];
      end

      // produced moves when bvalid rises, not at the response, because a PLAN_PROD write
      // commits its entries when it is performed and the host may hold bready low for as long
      // as it likes
      if (s_axil_bvalid && !pending_performed) begin
        pending_performed <= 1;
        if (pending_awaddr == ERH_REG_PLAN_PROD && pending_wstrobe && s_axil_bresp == 2'b00) begin
          produced <= pending_wdata[ERH_RING_PTR_WIDTH-1:0];
        end
      end
      if (s_axil_bvalid && s_axil_bready) begin
        pending_aw <= 0;
        pending_w <= 0;
        pending_performed <= 0;
      end

      if (m_axis_out_tvalid && m_axis_out_tready) begin
        beat <= m_axis_out_tlast ? 0 : beat + 1;
        if (beat == 1) begin
          reported <= reported + 1'b1;
        end
      end
    end
  end

  wire report_slot_beat = m_axis_out_tvalid && m_axis_out_tready && beat == 1;
  wire [ERH_SLOT_WIDTH-1:0] report_slot = m_axis_out_tdata[ERH_RPT1_SLOT_LSB+:ERH_SLOT_WIDTH];

  a_report_in_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_slot_beat |-> report_slot == reported[ERH_SLOT_WIDTH-1:0])
  else
    $error(
        "report for slot %0d, slot %0d expected",
        $sampled(
            report_slot
        ),
        $sampled(
            reported[ERH_SLOT_WIDTH-1:0]
        )
    );

  a_report_committed :
  assert property (@(posedge clk) disable iff (!rst_n) report_slot_beat |-> reported != produced)
  else
    $error(
        "report for slot %0d, which was never committed", $sampled(reported[ERH_SLOT_WIDTH-1:0])
    );

  a_report_beat_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid && beat < ERH_REPORT_BEATS |-> m_axis_out_tuser[0])
  else $error("report beat %0d without tuser", $sampled(beat));

endmodule

bind erh_top erh_top_checker u_erh_top_checker (.*);
