`timescale 1ns / 1ps
module tb_plan_hold;
  `include "erh_defs.vh"
  `include "erh_regmap.vh"

  localparam int HOLD_LEAD = 192;
  localparam int MAX_ENTRIES = 1024;
  localparam int NEVER = 1 << 30;
  // The plan reads the next entry in up to 10 clocks after a commit, a pass or a report, and holds
  // while it reads. A validation or release read goes first, so the late bound allows two more
  // clocks for them. No read ends in fewer than 6 clocks.
  localparam int READ_EARLY = 4;
  localparam int READ_LATE = 12;
  localparam int READ_SHORTEST = 6;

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
  logic det_res_valid = 0;
  logic [5:0] det_res_slot = 0;
  logic [31:0] det_search_time = 0, det_floor_time = 0;
  logic det_floor_time_valid = 0;
  logic plan_occupied, plan_agc_hold;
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
      .det_res_valid(det_res_valid), .det_res_slot(det_res_slot), .det_res_detected(1'b0),
      .det_res_uw_time(32'd0), .det_res_metric(32'd0), .det_bound(32'd0),
      .det_bound_valid(1'b0), .det_search_time(det_search_time), .det_floor_time(det_floor_time),
      .det_floor_time_valid(det_floor_time_valid), .plan_occupied(plan_occupied),
      .plan_agc_hold(plan_agc_hold), .det_floor(24'h0),
      .sync_drop_valid(1'b0), .sync_drop_slot(6'd0), .llr_res_valid(1'b0), .llr_res_slot(6'd0),
      .llr_res_truncated(1'b0), .llr_bank_state(6'b100100), .iter_busy(1'b0),
      .plan_rec_valid(plan_rec_valid), .out_rec_ready(out_rec_ready), .plan_rec(plan_rec),
      .out_done_valid(out_done_valid), .out_done_slot(out_done_slot), .out_done_outcome(out_done_outcome));

  bind erh_plan erh_plan_checker u_plan_checker (.*);
  bind erh_plan erh_axil_checker u_axil_checker (.*);

  function automatic void fail(input string message);
    if (errors < 20) $display("check failed: %s", message);
    errors++;
  endfunction

  `include "erh_plan_axil_tasks.svh"

  // sample times modulo 2^32
  function automatic bit in_lead(input logic [31:0] start, input logic [31:0] sample);
    logic [31:0] ahead;
    ahead = start - sample;
    in_lead = ahead >= 32'd1 && ahead <= HOLD_LEAD;
  endfunction

  function automatic bit started(input logic [31:0] start, input logic [31:0] sample);
    logic [31:0] behind;
    behind = sample - start;
    started = !behind[31];
  endfunction

  // entries in ring order since the last reset
  logic [31:0] entry_start[MAX_ENTRIES];
  int entry_commit[MAX_ENTRIES];
  int entry_report[MAX_ENTRIES];
  int entry_pass_early[MAX_ENTRIES];
  int entry_pass_late[MAX_ENTRIES];
  int staged;
  int committed;
  int reported;
  int first_live;

  // gone means passed by the floor query or reported, as early or as late as the read time allows
  function automatic int gone_early(input int index);
    gone_early = entry_pass_early[index] < entry_report[index] ? entry_pass_early[index] :
        entry_report[index];
  endfunction

  function automatic int gone_late(input int index);
    gone_late = entry_pass_late[index] < entry_report[index] ? entry_pass_late[index] :
        entry_report[index];
  endfunction

  // a report holds from the query in its own clock, a pass or a commit from the next one
  function automatic int hold_from(input int index);
    int begin_at;
    begin_at = begin_late(index);
    hold_from = begin_at >= NEVER ? NEVER :
        index > 0 && begin_at == entry_report[index - 1] ? begin_at : begin_at + 1;
  endfunction

  function automatic int later(input int a, input int b);
    later = a > b ? a : b;
  endfunction

  // the read of an entry begins at its commit or when the entry before it is gone
  function automatic int begin_early(input int index);
    int previous;
    previous = index == 0 ? -NEVER : gone_early(index - 1);
    begin_early = previous >= NEVER ? NEVER : later(entry_commit[index], previous);
  endfunction

  function automatic int begin_late(input int index);
    int previous;
    previous = index == 0 ? -NEVER : gone_late(index - 1);
    begin_late = previous >= NEVER ? NEVER : later(entry_commit[index], previous);
  endfunction

  function automatic int read_early(input int index);
    read_early = begin_early(index) >= NEVER ? NEVER : begin_early(index) + READ_EARLY;
  endfunction

  function automatic int read_late(input int index);
    read_late = begin_late(index) >= NEVER ? NEVER : begin_late(index) + READ_LATE;
  endfunction

  // model state changes at the clock edge where the event is seen
  int cycle = 0;
  int reset_cycle = 0;
  bit bvalid_before = 0;
  int pulse_cycle[2];
  logic [31:0] pulse_time[2];
  bit pulse_seen[2];
  int must_hold = 0;
  int must_clear = 0;
  int free_queries = 0;
  int held_answers = 0;

  // answers named by the scenarios
  logic [31:0] named_sample[$];
  bit named_value[$];
  int named_seen = 0;

  task automatic expect_at(input logic [31:0] sample, input bit value);
    named_sample.push_back(sample);
    named_value.push_back(value);
  endtask

  task automatic model_reset();
    staged = 0;
    committed = 0;
    reported = 0;
    first_live = 0;
  endtask

  // expected answer of the query in cycle c at sample t, decided two cycles later
  task automatic check_query(input int c, input logic [31:0] t);
    bit must;
    bit may;
    must = 0;
    may = 0;
    for (int index = first_live; index < committed; index++) begin
      int early;
      int late;
      early = read_early(index);
      late = read_late(index);
      if (early >= NEVER) break;
      // a read after a pass begins with the next query, one after a commit can begin a clock early
      if (c >= begin_early(index) + (index > 0 && begin_early(index) == entry_pass_early[index - 1] ?
                                     1 : -1) && c < late)
        may = 1;
      if (c >= hold_from(index) && c < begin_early(index) + READ_SHORTEST &&
          entry_report[index] > c + 1)
        must = 1;
      if (in_lead(entry_start[index], t)) begin
        if (c >= early && entry_report[index] >= c) may = 1;
        // read or still being read, the entry holds from the start of its read
        if (c >= hold_from(index) && entry_report[index] > c + 1 && c < entry_pass_early[index])
          must = 1;
      end
    end
    if (must) must_hold++;
    if (!may) must_clear++;
    if (!must && may) free_queries++;
    if (plan_agc_hold) held_answers++;
    foreach (named_sample[index])
      if (named_sample[index] == t) begin
        named_seen++;
        if (plan_agc_hold != named_value[index])
          fail($sformatf("AGC hold %0d at sample %0d, %0d expected", plan_agc_hold, t,
                         named_value[index]));
        if (must != named_value[index] || may != named_value[index])
          fail($sformatf("model and scenario differ at sample %0d", t));
        named_sample.delete(index);
        named_value.delete(index);
        break;
      end
    if (must && !plan_agc_hold) fail($sformatf("no AGC hold at sample %0d", t));
    if (!may && plan_agc_hold) fail($sformatf("AGC hold at sample %0d with no entry ahead", t));
  endtask

  // passes, in ring order, as early and as late as each entry can have been read
  task automatic pass_entries(input int c, input logic [31:0] t);
    for (int index = first_live; index < committed; index++) begin
      int early;
      int late;
      early = read_early(index);
      late = read_late(index);
      if (early >= NEVER) break;
      if (started(entry_start[index], t)) begin
        if (entry_pass_early[index] == NEVER && c >= early) entry_pass_early[index] = c;
        if (entry_pass_late[index] == NEVER && c >= late) entry_pass_late[index] = c;
      end
    end
    while (first_live < committed && gone_late(first_live) < NEVER &&
           gone_late(first_live) + READ_LATE < c)
    first_live++;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
      reset_cycle = cycle;
      pulse_seen[0] = 0;
      pulse_seen[1] = 0;
    end else begin
      // a written PLAN_PROD is in force from the clock in which bvalid rises
      if (bvalid && !bvalid_before && awaddr == ERH_REG_PLAN_PROD && bresp == 2'b00) begin
        if (wdata[6:0] != 7'(staged % 128)) fail("PLAN_PROD write of an unexpected value");
        while (committed < staged) begin
          entry_commit[committed] = cycle;
          committed++;
        end
      end
      bvalid_before = bvalid;
      if (out_done_valid) begin
        if (out_done_slot != reported[5:0]) fail("report out of ring order");
        entry_report[reported] = cycle;
        reported++;
      end
      if (pulse_seen[1]) check_query(pulse_cycle[1], pulse_time[1]);
      pulse_seen[1] = pulse_seen[0];
      pulse_cycle[1] = pulse_cycle[0];
      pulse_time[1] = pulse_time[0];
      pulse_seen[0] = det_floor_time_valid && cycle > reset_cycle + 2;
      pulse_cycle[0] = cycle;
      pulse_time[0] = det_floor_time;
      if (pulse_seen[0]) pass_entries(cycle, det_floor_time);
    end
  end

  // host side
  task automatic stage_entry(input logic [31:0] start, input int length, input int modcod);
    int slot;
    slot = staged % 64;
    entry_start[staged] = start;
    entry_commit[staged] = NEVER;
    entry_report[staged] = NEVER;
    entry_pass_early[staged] = NEVER;
    entry_pass_late[staged] = NEVER;
    write_reg(12'h400 + slot * 16, start);
    write_reg(12'h404 + slot * 16, length);
    write_reg(12'h408 + slot * 16, {12'd0, modcod[3:0], 16'd1024});
    write_reg(12'h40c + slot * 16, staged);
    staged++;
  endtask

  task automatic commit_staged();
    write_reg(ERH_REG_PLAN_PROD, staged % 128);
  endtask

  task automatic add_entry(input logic [31:0] start, input int length, input int modcod);
    stage_entry(start, length, modcod);
    commit_staged();
  endtask

  // floor queries, one sample each, in time order
  bit queries_on = 0;
  bit uneven = 0;
  logic [31:0] next_sample = 0;
  initial begin
    forever begin
      @(posedge clk);
      det_floor_time_valid <= 0;
      if (queries_on && rst_n) begin
        det_floor_time_valid <= 1;
        det_floor_time <= next_sample;
        det_search_time <= next_sample;
        next_sample = next_sample + 1;
        repeat (uneven ? $urandom_range(3, 7) : 3) @(posedge clk) det_floor_time_valid <= 0;
      end
    end
  end

  task automatic wait_sample(input logic [31:0] sample);
    while (!started(sample, next_sample)) @(posedge clk);
  endtask

  // detector: searches the armed aperture until the queries pass its end, and longer on request
  bit detector_on = 0;
  int search_extra = 0;
  initial begin
    forever begin
      @(posedge clk);
      det_res_valid <= 0;
      det_arm_ready <= detector_on && rst_n;
      if (plan_arm_valid && det_arm_ready && rst_n) begin
        logic [5:0] slot;
        logic [31:0] search_end;
        slot = plan_arm_slot;
        search_end = plan_arm_start + plan_arm_length + search_extra;
        det_arm_ready <= 0;
        while (rst_n && !started(search_end, next_sample)) @(posedge clk);
        if (rst_n) begin
          det_res_valid <= 1;
          det_res_slot  <= slot;
        end
      end
    end
  end

  // output side, reports leave only while allowed
  bit output_on = 0;
  initial begin
    forever begin
      @(posedge clk);
      out_done_valid <= 0;
      out_rec_ready  <= output_on && rst_n;
      if (plan_rec_valid && out_rec_ready && rst_n) begin
        logic [5:0] slot;
        logic [2:0] outcome;
        bit cut;
        slot = plan_rec[ERH_REC_SLOT_LSB+:6];
        outcome = plan_rec[ERH_REC_OUTCOME_LSB+:3];
        cut = 0;
        out_rec_ready <= 0;
        repeat ($urandom_range(1, 4)) begin
          @(posedge clk);
          if (!rst_n) cut = 1;
        end
        if (!cut && rst_n) begin
          out_done_valid <= 1;
          out_done_slot <= slot;
          out_done_outcome <= outcome;
        end
      end
    end
  end

  task automatic do_reset();
    @(posedge clk);
    rst_n <= 0;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);
  endtask

  localparam int MODCOD_BAD = 12;

  initial begin
    model_reset();
    do_reset();

    // ENABLE 0: close entries, an entry out of time order and the first entry of a gap
    queries_on = 1;
    add_entry(600, 128, 1);
    add_entry(700, 128, 1);
    add_entry(1500, 128, 1);
    add_entry(1450, 128, 1);
    add_entry(2600, 64, 1);
    expect_at(407, 0);
    expect_at(408, 1);
    expect_at(599, 1);
    expect_at(600, 0);
    expect_at(699, 1);
    expect_at(700, 0);
    expect_at(1257, 0);
    expect_at(1258, 0);
    expect_at(1308, 1);
    expect_at(1499, 1);
    expect_at(1500, 0);
    expect_at(2408, 1);
    wait_sample(3000);

    // an entry armed and searched long while the next waits, a rejected entry behind them
    write_reg(ERH_REG_CTRL, 32'd1);
    detector_on = 1;
    search_extra = 600;
    add_entry(3400, 2000, 1);
    add_entry(4000, 128, 1);
    add_entry(4600, 128, MODCOD_BAD);
    expect_at(3808, 1);
    expect_at(3950, 1);
    expect_at(4407, 0);
    expect_at(4408, 1);
    expect_at(4599, 1);
    wait_sample(3900);
    write_reg(ERH_REG_CTRL, 32'd0);
    wait_sample(4500);
    write_reg(ERH_REG_CTRL, 32'd1);
    wait_sample(6100);
    output_on = 1;

    // a rejected entry reported before its start, long before and inside its lead
    add_entry(7000, 128, MODCOD_BAD);
    add_entry(7100, 128, 1);
    expect_at(6850, 0);
    expect_at(6907, 0);
    expect_at(6908, 1);
    expect_at(7099, 1);
    wait_sample(7300);
    output_on = 0;
    search_extra = 0;
    add_entry(8000, 128, MODCOD_BAD);
    add_entry(8050, 128, 1);
    expect_at(7850, 1);
    expect_at(7950, 1);
    expect_at(8049, 1);
    wait_sample(7900);
    output_on = 1;
    wait_sample(8400);

    // the entry ahead reported at every distance from the START of the next one
    for (int distance = 1; distance <= 260; distance += distance < 8 ? 1 : 13) begin
      logic [31:0] next_start;
      output_on = 0;
      next_start = next_sample + 400;
      add_entry(next_start - 50, 64, MODCOD_BAD);
      add_entry(next_start, 64, 1);
      wait_sample(next_start - distance);
      output_on = 1;
      wait_sample(next_start + 1);
      expect_at(next_start + 300, 0);
      wait_sample(next_start + 400);
    end

    // an entry committed inside its own lead
    add_entry(next_sample + 100, 128, 1);
    wait_sample(next_sample + 300);

    // a reset inside a lead clears the plan
    add_entry(next_sample + 400, 128, 1);
    expect_at(next_sample + 250, 1);
    wait_sample(next_sample + 300);
    do_reset();
    model_reset();
    expect_at(next_sample + 50, 0);
    wait_sample(next_sample + 300);

    // the lead across the wrap of the sample time
    queries_on = 0;
    repeat (8) @(posedge clk);
    do_reset();
    model_reset();
    next_sample = 32'hffff_fda8;
    queries_on = 1;
    add_entry(32'hffff_fed4, 128, 1);
    add_entry(32'd60, 128, 1);
    add_entry(32'd100, 128, 1);
    expect_at(32'hffff_fe13, 0);
    expect_at(32'hffff_fe14, 1);
    expect_at(32'hffff_fed3, 1);
    expect_at(32'hffff_fed4, 0);
    expect_at(32'hffff_ff7b, 0);
    expect_at(32'hffff_ff7c, 1);
    expect_at(32'hffff_ffff, 1);
    expect_at(32'd0, 1);
    expect_at(32'd99, 1);
    expect_at(32'd100, 0);
    wait_sample(32'd600);

    // random traffic with uneven query spacing, enable toggles and report stalls
    uneven = 1;
    output_on = 1;
    write_reg(ERH_REG_CTRL, 32'd1);
    begin
      logic [31:0] start;
      start = next_sample + 300;
      for (int n = 0; n < 300; n++) begin
        int modcod;
        if ($urandom_range(0, 9) == 0) start = start - $urandom_range(1, 300);
        else start = start + $urandom_range(20, 600);
        if (started(start, next_sample + 50)) start = next_sample + 250 + $urandom_range(0, 300);
        modcod = $urandom_range(0, 4) == 0 ? MODCOD_BAD : $urandom_range(0, 3);
        wait_sample(start - $urandom_range(150, 500));
        while (committed - reported >= 60) @(posedge clk);
        search_extra = $urandom_range(0, 3) == 0 ? $urandom_range(100, 900) : 0;
        add_entry(start, $urandom_range(1, 400), modcod);
        if ($urandom_range(0, 7) == 0) write_reg(ERH_REG_CTRL, {31'd0, 1'($urandom_range(0, 1))});
        if ($urandom_range(0, 5) == 0) output_on = !output_on;
      end
      output_on = 1;
      write_reg(ERH_REG_CTRL, 32'd1);
      wait_sample(start + 3000);
    end

    $display("queries with the hold required %0d, required clear %0d, either %0d, answered held %0d",
             must_hold, must_clear, free_queries, held_answers);
    if (named_sample.size() != 0) fail($sformatf("%0d named samples never queried", named_sample.size()));
    if (must_hold < 1000) fail("too few queries with the hold required");
    if (must_clear < 1000) fail("too few queries with the hold required clear");
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (3000000) @(posedge clk);
    $error("watchdog");
    $display("TEST FAILED");
    $finish;
  end
endmodule
