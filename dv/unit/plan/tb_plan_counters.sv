`timescale 1ns / 1ps
module tb_plan_counters;
  `include "erh_defs.vh"
  `include "erh_regmap.vh"

  logic clk = 0;
  logic rst_n = 0;
  always #1.39 clk = ~clk;

  logic awvalid = 0, awready, wvalid = 0, wready, bvalid, bready = 0;
  logic [11:0] awaddr = 0, araddr = 0;
  logic [31:0] wdata = 0, rdata;
  logic [3:0] wstrb = 4'hf;
  logic [1:0] bresp, rresp;
  logic arvalid = 0, arready, rvalid, rready = 0;
  logic irq;
  logic cfg_agc_enable;
  logic [15:0] cfg_agc_target, cfg_det_k, cfg_sync_timing, cfg_sync_phase;
  logic [3:0] cfg_agc_shift, cfg_dc_shift, cfg_floor_shift;
  logic [11:0] cfg_agc_gain_init;
  logic [23:0] cfg_floor_init;
  logic [7:0] cfg_floor_gate, cfg_det_energy, cfg_fade_level, cfg_ring_ratio;
  logic [4:0] cfg_ext_scale, cfg_iter_cap;
  logic plan_arm_valid;
  logic [5:0] plan_arm_slot;
  logic [31:0] plan_arm_start;
  logic [15:0] plan_arm_length, plan_arm_burst_len;
  logic [3:0] plan_arm_modcod;
  logic [4:0] plan_arm_size;
  logic plan_occupied;
  logic plan_rec_valid;
  logic [160:0] plan_rec;
  logic overrun_inc = 0;
  logic saturation_inc = 0;
  int errors = 0;

  erh_plan #(.ENGINES(8), .MAX_K(6144), .LLR_WIDTH(6)) dut (
      .clk(clk), .rst_n(rst_n),
      .s_axil_awvalid(awvalid), .s_axil_awready(awready), .s_axil_awaddr(awaddr), .s_axil_awprot(3'd0),
      .s_axil_wvalid(wvalid), .s_axil_wready(wready), .s_axil_wdata(wdata), .s_axil_wstrb(wstrb),
      .s_axil_bvalid(bvalid), .s_axil_bready(bready), .s_axil_bresp(bresp),
      .s_axil_arvalid(arvalid), .s_axil_arready(arready), .s_axil_araddr(araddr), .s_axil_arprot(3'd0),
      .s_axil_rvalid(rvalid), .s_axil_rready(rready), .s_axil_rdata(rdata), .s_axil_rresp(rresp),
      .irq(irq),
      .cfg_agc_enable(cfg_agc_enable), .cfg_agc_target(cfg_agc_target),
      .cfg_agc_shift(cfg_agc_shift), .cfg_agc_gain_init(cfg_agc_gain_init), .cfg_dc_shift(cfg_dc_shift),
      .cfg_floor_init(cfg_floor_init), .cfg_det_k(cfg_det_k),
      .cfg_floor_shift(cfg_floor_shift), .cfg_floor_gate(cfg_floor_gate), .cfg_det_energy(cfg_det_energy),
      .cfg_sync_timing(cfg_sync_timing), .cfg_sync_phase(cfg_sync_phase), .cfg_fade_level(cfg_fade_level),
      .cfg_ring_ratio(cfg_ring_ratio), .cfg_ext_scale(cfg_ext_scale), .cfg_iter_cap(cfg_iter_cap),
      .ing_time(32'd0), .ing_gain(12'h100), .ing_overrun_inc(overrun_inc),
      .ing_saturation_inc(saturation_inc),
      .plan_arm_valid(plan_arm_valid), .det_arm_ready(1'b0), .plan_arm_slot(plan_arm_slot),
      .plan_arm_start(plan_arm_start), .plan_arm_length(plan_arm_length), .plan_arm_modcod(plan_arm_modcod),
      .plan_arm_size(plan_arm_size), .plan_arm_burst_len(plan_arm_burst_len),
      .det_res_valid(1'b0), .det_res_slot(6'd0), .det_res_detected(1'b0),
      .det_res_uw_time(32'd0), .det_res_metric(32'd0), .det_bound(32'd0),
      .det_bound_valid(1'b0), .det_search_time(32'd0), .det_floor_time(32'd0),
      .det_floor_time_valid(1'b0), .plan_occupied(plan_occupied), .det_floor(24'h123456),
      .sync_drop_valid(1'b0), .sync_drop_slot(6'd0), .llr_res_valid(1'b0),
      .llr_res_slot(6'd0), .llr_res_truncated(1'b0), .llr_bank_state(6'b000000),
      .iter_busy(1'b0), .plan_rec_valid(plan_rec_valid), .out_rec_ready(1'b0), .plan_rec(plan_rec),
      .out_done_valid(1'b0), .out_done_slot(6'd0), .out_done_outcome(3'd0));

  bind erh_plan erh_plan_checker u_plan_checker (.*);
  bind erh_plan erh_axil_checker u_axil_checker (.*);

  // the wrap flag of each lower half
  genvar word;
  for (word = 0; word < 9; word++) begin : g_flag
    counter_low_full_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      dut.u_axil.counter_low_full[word] == (dut.u_axil.counter_low[word] == 16'hffff));
  end

  int overruns = 0;
  int saturations = 0;

  function automatic void fail(input string message);
    $display("check failed: %s", message);
    errors++;
  endfunction

  `include "erh_plan_axil_tasks.svh"

  task automatic expect_counts(input string where);
    logic [31:0] data;
    repeat (4) @(posedge clk);
    read_reg(ERH_REG_CNT_OVERRUN, data);
    if (data !== 32'(overruns)) fail($sformatf("%s: CNT_OVERRUN %0d, expected %0d", where, data, overruns));
    read_reg(ERH_REG_CNT_SATURATION, data);
    if (data !== 32'(saturations))
      fail($sformatf("%s: CNT_SATURATION %0d, expected %0d", where, data, saturations));
  endtask

  // events on random clocks until the saturation count reaches its target
  task automatic run_events(input int saturation_target);
    while (saturations < saturation_target) begin
      bit saturation;
      bit overrun;
      saturation = ($urandom % 8) != 0;
      overrun = $urandom % 2;
      @(posedge clk);
      saturation_inc <= saturation;
      overrun_inc <= overrun;
      saturations += int'(saturation);
      overruns += int'(overrun);
    end
    @(posedge clk);
    saturation_inc <= 0;
    overrun_inc <= 0;
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (5) @(posedge clk);
    expect_counts("after reset");

    // lower half full, then one more event
    run_events(65535);
    expect_counts("lower half full");
    run_events(65536);
    expect_counts("first carry");

    // past the second carry, with the overrun count across its first
    run_events(2 * 65536 + 300);
    expect_counts("second carry");
    if (overruns < 65536) fail($sformatf("only %0d overruns, the upper half was not reached", overruns));

    // a clear with a full lower half must not carry into the next count
    write_reg(ERH_REG_CNT_SATURATION, 32'd0);
    saturations = 0;
    run_events(65535);
    expect_counts("full again after clear");
    write_reg(ERH_REG_CNT_SATURATION, 32'd0);
    saturations = 0;
    run_events(1);
    expect_counts("one event after clear");

    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (600000) @(posedge clk);
    $error("watchdog");
    $display("TEST FAILED");
    $finish;
  end
endmodule
