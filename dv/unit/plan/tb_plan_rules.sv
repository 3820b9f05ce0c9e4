`timescale 1ns / 1ps
module tb_plan_rules;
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
  logic plan_arm_valid, det_arm_ready = 0;
  logic [5:0] plan_arm_slot;
  logic [31:0] plan_arm_start;
  logic [15:0] plan_arm_length, plan_arm_burst_len;
  logic [3:0] plan_arm_modcod;
  logic [4:0] plan_arm_size;
  logic det_res_valid = 0, det_res_detected = 0;
  logic [5:0] det_res_slot = 0;
  logic [31:0] det_search_time = 0;
  logic plan_occupied;
  logic plan_rec_valid, out_rec_ready = 0;
  logic [160:0] plan_rec;
  logic out_done_valid = 0;
  logic [5:0] out_done_slot = 0;
  logic [2:0] out_done_outcome = 0;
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
      .ing_time(32'd0), .ing_gain(12'h100), .ing_overrun_inc(1'b0), .ing_saturation_inc(1'b0),
      .plan_arm_valid(plan_arm_valid), .det_arm_ready(det_arm_ready), .plan_arm_slot(plan_arm_slot),
      .plan_arm_start(plan_arm_start), .plan_arm_length(plan_arm_length), .plan_arm_modcod(plan_arm_modcod),
      .plan_arm_size(plan_arm_size), .plan_arm_burst_len(plan_arm_burst_len),
      .det_res_valid(det_res_valid), .det_res_slot(det_res_slot), .det_res_detected(det_res_detected),
      .det_res_uw_time(32'd0), .det_res_metric(32'd0), .det_bound(32'd0),
      .det_bound_valid(1'b0), .det_search_time(det_search_time), .det_floor_time(32'd0),
      .det_floor_time_valid(1'b0), .plan_occupied(plan_occupied), .det_floor(24'h123456),
      .sync_drop_valid(1'b0), .sync_drop_slot(6'd0), .llr_res_valid(1'b0),
      .llr_res_slot(6'd0), .llr_res_truncated(1'b0), .llr_bank_state(6'b000000),
      .iter_busy(1'b0), .plan_rec_valid(plan_rec_valid), .out_rec_ready(out_rec_ready), .plan_rec(plan_rec),
      .out_done_valid(out_done_valid), .out_done_slot(out_done_slot), .out_done_outcome(out_done_outcome));

  bind erh_plan erh_plan_checker u_plan_checker (.*);
  bind erh_plan erh_axil_checker u_axil_checker (.*);

  logic [2:0] seen_outcome[64];
  logic [3:0] seen_reason[64];
  logic [31:0] armed_start[64];
  bit armed[64];
  int records = 0;

  function automatic void fail(input string message);
    $display("check failed: %s", message);
    errors++;
  endfunction

  `include "erh_plan_axil_tasks.svh"

  task automatic expect_reg(input [11:0] address, input [31:0] expected, input [15:0] port);
    logic [31:0] data;
    read_reg(address, data);
    if (data !== expected) fail($sformatf("register %h reads %h, expected %h", address, data, expected));
    if (port !== expected[15:0]) fail($sformatf("register %h drives %h, expected %h", address, port, expected[15:0]));
  endtask

  task automatic write_entry(input int slot, input [31:0] start);
    write_reg(12'h400 + slot * 16, start, 4'hf);
    write_reg(12'h400 + slot * 16 + 4, 32'd128, 4'hf);
    write_reg(12'h400 + slot * 16 + 8, {12'd0, 4'd0, 16'd256}, 4'hf);
    write_reg(12'h400 + slot * 16 + 12, 32'h100 + slot, 4'hf);
  endtask

  task automatic wait_records(input int count);
    int guard = 0;
    while (records < count && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (records < count) fail($sformatf("%0d records, expected %0d", records, count));
  endtask

  task automatic expect_record(input int slot, input [2:0] outcome, input [3:0] reason);
    if (seen_outcome[slot] !== outcome || seen_reason[slot] !== reason)
      fail($sformatf("slot %0d outcome %0d reason %0d, expected %0d reason %0d", slot, seen_outcome[slot],
                     seen_reason[slot], outcome, reason));
  endtask

  task automatic expect_armed(input int slot, input [31:0] start, input bit should);
    if (armed[slot] !== should) fail($sformatf("slot %0d armed %0d, expected %0d", slot, armed[slot], should));
    else if (should && armed_start[slot] !== start)
      fail($sformatf("slot %0d armed with start %h, expected %h", slot, armed_start[slot], start));
  endtask

  task automatic hold_search(input [31:0] value);
    det_search_time <= value;
    repeat (8) @(posedge clk);
  endtask

  // detector, every armed entry resolves as not detected
  initial begin
    forever begin
      @(posedge clk);
      det_arm_ready <= 1;
      if (plan_arm_valid && det_arm_ready) begin
        logic [5:0] slot;
        slot = plan_arm_slot;
        armed[slot] = 1;
        armed_start[slot] = plan_arm_start;
        det_arm_ready <= 0;
        repeat (3) @(posedge clk);
        det_res_valid <= 1; det_res_slot <= slot; det_res_detected <= 0;
        @(posedge clk);
        det_res_valid <= 0;
      end
    end
  end

  // output side
  initial begin
    forever begin
      @(posedge clk);
      out_rec_ready <= 1;
      if (plan_rec_valid && out_rec_ready) begin
        int slot;
        slot = plan_rec[ERH_REC_SLOT_LSB+:6];
        seen_outcome[slot] = plan_rec[ERH_REC_OUTCOME_LSB+:3];
        seen_reason[slot] = plan_rec[ERH_REC_REASON_LSB+:4];
        records++;
        out_rec_ready <= 0;
        repeat (2) @(posedge clk);
        out_done_valid <= 1;
        out_done_slot <= slot;
        out_done_outcome <= seen_outcome[slot];
        @(posedge clk);
        out_done_valid <= 0;
      end
    end
  end

  localparam logic [31:0] BASE = 32'h0000_1000;
  localparam logic [31:0] FAR_START = BASE + 32'h8000_0000 + 32'd100;
  localparam logic [31:0] EXPIRY = FAR_START + 32'h4000_0000;
  localparam logic [31:0] NEAR_START = BASE + 32'd110;

  initial begin
    foreach (armed[s]) begin
      armed[s] = 0;
      seen_outcome[s] = 3'd6;
      seen_reason[s] = 4'd15;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);

    // loop shifts keep bits 12:8 and 4:0 only
    expect_reg(ERH_REG_SYNC_TIMING, 32'h0000_120a, cfg_sync_timing);
    expect_reg(ERH_REG_SYNC_PHASE, 32'h0000_0c06, cfg_sync_phase);
    write_reg(ERH_REG_SYNC_TIMING, 32'h5a5a_5a5a, 4'hf);
    write_reg(ERH_REG_SYNC_PHASE, 32'h5a5a_5a5a, 4'hf);
    expect_reg(ERH_REG_SYNC_TIMING, 32'h0000_1a1a, cfg_sync_timing);
    expect_reg(ERH_REG_SYNC_PHASE, 32'h0000_1a1a, cfg_sync_phase);
    write_reg(ERH_REG_SYNC_TIMING, 32'ha5a5_a5a5, 4'hf);
    write_reg(ERH_REG_SYNC_PHASE, 32'ha5a5_a5a5, 4'hf);
    expect_reg(ERH_REG_SYNC_TIMING, 32'h0000_0505, cfg_sync_timing);
    expect_reg(ERH_REG_SYNC_PHASE, 32'h0000_0505, cfg_sync_phase);
    write_reg(ERH_REG_SYNC_TIMING, 32'hffff_ffff, 4'b0010);
    write_reg(ERH_REG_SYNC_PHASE, 32'hffff_ffff, 4'b1101);
    expect_reg(ERH_REG_SYNC_TIMING, 32'h0000_1f05, cfg_sync_timing);
    expect_reg(ERH_REG_SYNC_PHASE, 32'h0000_051f, cfg_sync_phase);

    // a late entry still becomes the reference start
    det_search_time <= BASE;
    write_reg(ERH_REG_CTRL, 32'd1, 4'hf);
    write_entry(0, FAR_START);
    write_entry(1, BASE + 32'd300);
    write_reg(ERH_REG_PLAN_PROD, 32'd2, 4'hf);
    wait_records(2);
    expect_record(0, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
    expect_record(1, ERH_OUTCOME_REJECTED, ERH_REASON_ORDER);
    expect_armed(0, FAR_START, 0);
    expect_armed(1, 32'd0, 0);

    // the search time leaves the window behind the reference, then comes up to 2^30 past it
    hold_search(BASE + 32'd200);
    hold_search(EXPIRY - 32'd1);
    write_entry(2, NEAR_START);
    write_reg(ERH_REG_PLAN_PROD, 32'd3, 4'hf);
    wait_records(3);
    expect_record(2, ERH_OUTCOME_REJECTED, ERH_REASON_ORDER);
    expect_armed(2, 32'd0, 0);

    // reaching START + 2^30 drops the reference
    hold_search(EXPIRY);
    write_entry(3, NEAR_START);
    write_reg(ERH_REG_PLAN_PROD, 32'd4, 4'hf);
    wait_records(4);
    expect_record(3, ERH_OUTCOME_NOT_DETECTED, ERH_REASON_NONE);
    expect_armed(3, NEAR_START, 1);

    // the armed entry is the new reference
    write_entry(4, NEAR_START);
    write_entry(5, NEAR_START + 32'd1);
    write_reg(ERH_REG_PLAN_PROD, 32'd6, 4'hf);
    wait_records(6);
    expect_record(4, ERH_OUTCOME_REJECTED, ERH_REASON_ORDER);
    expect_record(5, ERH_OUTCOME_NOT_DETECTED, ERH_REASON_NONE);
    expect_armed(4, 32'd0, 0);
    expect_armed(5, NEAR_START + 32'd1, 1);

    // a reference set ahead of the search time lasts until its START + 2^30 as well
    hold_search(NEAR_START + 32'd1 + 32'h4000_0000 - 32'd1);
    write_entry(6, NEAR_START + 32'd1 + 32'h8000_0000);
    write_reg(ERH_REG_PLAN_PROD, 32'd7, 4'hf);
    wait_records(7);
    expect_record(6, ERH_OUTCOME_REJECTED, ERH_REASON_ORDER);
    expect_armed(6, 32'd0, 0);
    hold_search(NEAR_START + 32'd1 + 32'h4000_0000);
    write_entry(7, NEAR_START + 32'd1 + 32'h8000_0000);
    write_reg(ERH_REG_PLAN_PROD, 32'd8, 4'hf);
    wait_records(8);
    expect_record(7, ERH_OUTCOME_NOT_DETECTED, ERH_REASON_NONE);
    expect_armed(7, NEAR_START + 32'd1 + 32'h8000_0000, 1);

    $display("%0d records checked", records);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $error("watchdog");
    $display("TEST FAILED");
    $finish;
  end
endmodule
