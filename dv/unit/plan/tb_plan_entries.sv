`timescale 1ns / 1ps
module tb_plan_entries;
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
  logic [31:0] ing_time = 0;
  logic ing_overrun_inc = 0, ing_saturation_inc = 0;
  logic plan_arm_valid, det_arm_ready = 0;
  logic [5:0] plan_arm_slot;
  logic [31:0] plan_arm_start;
  logic [15:0] plan_arm_length, plan_arm_burst_len;
  logic [3:0] plan_arm_modcod;
  logic [4:0] plan_arm_size;
  logic det_res_valid = 0, det_res_detected = 0;
  logic [5:0] det_res_slot = 0;
  logic [31:0] det_res_uw_time = 0, det_res_metric = 0;
  logic [31:0] det_bound = 0, det_search_time = 0, det_floor_time = 0;
  logic det_bound_valid = 0, det_floor_time_valid = 0;
  logic plan_occupied;
  logic sync_drop_valid = 0, llr_res_valid = 0, llr_res_truncated = 0;
  logic [5:0] sync_drop_slot = 0, llr_res_slot = 0;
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
      .ing_time(ing_time), .ing_gain(12'h100), .ing_overrun_inc(ing_overrun_inc),
      .ing_saturation_inc(ing_saturation_inc),
      .plan_arm_valid(plan_arm_valid), .det_arm_ready(det_arm_ready), .plan_arm_slot(plan_arm_slot),
      .plan_arm_start(plan_arm_start), .plan_arm_length(plan_arm_length), .plan_arm_modcod(plan_arm_modcod),
      .plan_arm_size(plan_arm_size), .plan_arm_burst_len(plan_arm_burst_len),
      .det_res_valid(det_res_valid), .det_res_slot(det_res_slot), .det_res_detected(det_res_detected),
      .det_res_uw_time(det_res_uw_time), .det_res_metric(det_res_metric), .det_bound(det_bound),
      .det_bound_valid(det_bound_valid), .det_search_time(det_search_time), .det_floor_time(det_floor_time),
      .det_floor_time_valid(det_floor_time_valid), .plan_occupied(plan_occupied), .det_floor(24'h123456),
      .sync_drop_valid(sync_drop_valid), .sync_drop_slot(sync_drop_slot), .llr_res_valid(llr_res_valid),
      .llr_res_slot(llr_res_slot), .llr_res_truncated(llr_res_truncated), .llr_bank_state(6'b100100),
      .iter_busy(1'b0), .plan_rec_valid(plan_rec_valid), .out_rec_ready(out_rec_ready), .plan_rec(plan_rec),
      .out_done_valid(out_done_valid), .out_done_slot(out_done_slot), .out_done_outcome(out_done_outcome));

  bind erh_plan erh_plan_checker u_plan_checker (.*);
  bind erh_plan erh_axil_checker u_axil_checker (.*);


  localparam logic [31:0] WORD_MASK[4] = '{32'hffff_ffff, 32'h0000_ffff, 32'h000f_ffff, 32'h0000_ffff};

  logic [31:0] model_word[64][4];
  int reads_checked = 0;
  int writes_done = 0;
  int records_checked = 0;

  function automatic void fail(input string message);
    if (errors < 20) $display("check failed: %s", message);
    errors++;
  endfunction

  function automatic void model_clear();
    foreach (model_word[s, w]) model_word[s][w] = 32'd0;
  endfunction

  function automatic void model_write(input int slot, input int word, input [31:0] data, input [3:0] strb);
    for (int b = 0; b < 4; b++)
      if (strb[b]) model_word[slot][word][b*8+:8] = data[b*8+:8];
    model_word[slot][word] &= WORD_MASK[word];
  endfunction

  // the write and read channels are driven by separate processes so that they can overlap
  semaphore write_lock = new(1);
  semaphore read_lock = new(1);

  task automatic write_reg(input [11:0] address, input [31:0] data, input [3:0] strobes,
                           output [1:0] response);
    write_lock.get(1);
    @(posedge clk);
    awvalid <= 1; awaddr <= address; wvalid <= 1; wdata <= data; wstrb <= strobes;
    fork
      begin
        do @(posedge clk); while (!awready);
        awvalid <= 0;
      end
      begin
        do @(posedge clk); while (!wready);
        wvalid <= 0;
      end
    join
    bready <= 1;
    do @(posedge clk); while (!bvalid);
    response = bresp;
    bready <= 0;
    write_lock.put(1);
  endtask

  task automatic read_reg(input [11:0] address, output [31:0] data, output [1:0] response);
    read_lock.get(1);
    @(posedge clk);
    arvalid <= 1; araddr <= address;
    do @(posedge clk); while (!arready);
    arvalid <= 0;
    rready <= 1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    response = rresp;
    rready <= 0;
    read_lock.put(1);
  endtask

  task automatic write_word(input int slot, input int word, input [31:0] data, input [3:0] strb,
                            input bit owned);
    logic [1:0] response;
    write_reg(12'h400 + slot * 16 + word * 4, data, strb, response);
    if (owned) begin
      if (response !== 2'b10) fail($sformatf("write to owned slot %0d accepted", slot));
    end else begin
      if (response !== 2'b00) fail($sformatf("write to slot %0d word %0d refused", slot, word));
      model_write(slot, word, data, strb);
    end
    writes_done++;
  endtask

  task automatic check_word(input int slot, input int word);
    logic [31:0] data;
    logic [1:0] response;
    read_reg(12'h400 + slot * 16 + word * 4, data, response);
    if (response !== 2'b00 || data !== model_word[slot][word])
      fail($sformatf("slot %0d word %0d read %h resp %0d, expected %h", slot, word, data, response,
                     model_word[slot][word]));
    reads_checked++;
  endtask

  // a read that overlaps a write of the same word may return the value from before or after it
  task automatic check_word_settling(input int slot, input int word);
    logic [31:0] data;
    logic [31:0] previous;
    logic [1:0] response;
    previous = model_word[slot][word];
    read_reg(12'h400 + slot * 16 + word * 4, data, response);
    if (response !== 2'b00 || (data !== previous && data !== model_word[slot][word]))
      fail($sformatf("slot %0d word %0d read %h resp %0d, expected %h or %h", slot, word, data, response,
                     previous, model_word[slot][word]));
    reads_checked++;
  endtask

  task automatic check_all();
    for (int s = 0; s < 64; s++) for (int w = 0; w < 4; w++) check_word(s, w);
  endtask

  task automatic write_reg_ok(input [11:0] address, input [31:0] data);
    logic [1:0] response;
    write_reg(address, data, 4'hf, response);
    if (response !== 2'b00) fail($sformatf("register write %h refused", address));
  endtask

  // detector: takes one entry at a time and resolves it as not detected a few clocks later
  bit detector_on = 0;

  initial begin
    forever begin
      @(posedge clk);
      det_arm_ready <= detector_on;
      if (plan_arm_valid && det_arm_ready) begin
        logic [5:0] slot;
        slot = plan_arm_slot;
        det_arm_ready <= 0;
        repeat ($urandom_range(1, 6)) @(posedge clk);
        det_res_valid <= 1; det_res_slot <= slot; det_res_detected <= 0;
        @(posedge clk);
        det_res_valid <= 0;
      end
    end
  end

  // noise-floor queries keep the occupancy scan busy on the read port
  initial begin
    forever begin
      @(posedge clk);
      det_floor_time_valid <= ($urandom_range(0, 2) == 0);
      det_floor_time <= $urandom_range(0, 20000);
    end
  end

  // output side: every record is compared with the entry as the host wrote it
  initial begin
    forever begin
      @(posedge clk);
      out_rec_ready <= ($urandom_range(0, 1) == 0);
      if (plan_rec_valid && out_rec_ready) begin
        logic [160:0] record;
        int slot;
        record = plan_rec;
        slot = record[ERH_REC_SLOT_LSB+:6];
        if (record[ERH_REC_START_LSB+:32] !== model_word[slot][0]) fail($sformatf("record %0d START", slot));
        if (record[ERH_REC_APLEN_LSB+:16] !== model_word[slot][1][15:0]) fail($sformatf("record %0d APLEN", slot));
        if (record[ERH_REC_KBITS_LSB+:16] !== model_word[slot][2][15:0]) fail($sformatf("record %0d KBITS", slot));
        if (record[ERH_REC_MODCOD_LSB+:4] !== model_word[slot][2][19:16]) fail($sformatf("record %0d MODCOD", slot));
        if (record[ERH_REC_TERMINAL_LSB+:16] !== model_word[slot][3][15:0]) fail($sformatf("record %0d TERMINAL", slot));
        if (record[ERH_REC_OUTCOME_LSB+:3] !== ERH_OUTCOME_NOT_DETECTED) fail($sformatf("record %0d outcome", slot));
        records_checked++;
        out_rec_ready <= 0;
        repeat ($urandom_range(1, 4)) @(posedge clk);
        out_done_valid <= 1;
        out_done_slot <= slot;
        out_done_outcome <= ERH_OUTCOME_NOT_DETECTED;
        @(posedge clk);
        out_done_valid <= 0;
      end
    end
  end

  localparam int COMMITTED = 24;

  initial begin
    logic [31:0] data;
    logic [1:0] response;

    model_clear();
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);

    // every entry word reads zero after reset
    check_all();

    // random strobed writes, each word read back at once, another word of the same slot read alongside
    for (int n = 0; n < 600; n++) begin
      automatic int slot = $urandom_range(0, 63);
      automatic int word = $urandom_range(0, 3);
      automatic int other = (word + $urandom_range(1, 3)) % 4;
      fork
        write_word(slot, word, $urandom, $urandom_range(0, 15), 0);
        begin
          repeat ($urandom_range(0, 4)) @(posedge clk);
          check_word(slot, other);
        end
      join
      check_word(slot, word);
    end
    check_all();

    // valid entries in slots 0 .. COMMITTED-1, in time order
    for (int s = 0; s < COMMITTED; s++) begin
      write_word(s, 0, 32'd1000 + s * 3000, 4'hf, 0);
      write_word(s, 1, 32'd128, 4'hf, 0);
      write_word(s, 2, {12'd0, 4'd1, 16'd1024}, 4'hf, 0);
      write_word(s, 3, $urandom, 4'h3, 0);
    end
    write_reg_ok(ERH_REG_PLAN_PROD, COMMITTED);
    write_reg_ok(ERH_REG_CTRL, 32'd1);
    detector_on = 1;

    // host traffic on both channels while validation, release and scan read the store
    fork
      begin
        for (int n = 0; n < 400; n++) begin
          automatic int slot = $urandom_range(0, 63);
          automatic int word = $urandom_range(0, 3);
          if (slot < COMMITTED) begin
            logic [6:0] cons;
            read_reg(ERH_REG_PLAN_CONS, data, response);
            cons = data[6:0];
            // an entry is only known to be owned while its report is still pending
            if (slot >= cons + 2) write_word(slot, word, $urandom, $urandom_range(0, 15), 1);
          end else begin
            write_word(slot, word, $urandom, $urandom_range(0, 15), 0);
          end
        end
      end
      begin
        for (int n = 0; n < 800; n++) begin
          automatic int slot = $urandom_range(0, 63);
          automatic int word = $urandom_range(0, 3);
          check_word_settling(slot, word);
        end
      end
    join

    begin
      automatic int guard = 0;
      while (records_checked < COMMITTED && guard < 100000) begin
        @(posedge clk);
        guard++;
      end
    end
    if (records_checked != COMMITTED) fail($sformatf("%0d records, expected %0d", records_checked, COMMITTED));
    repeat (10) @(posedge clk);
    read_reg(ERH_REG_PLAN_CONS, data, response);
    if (data !== COMMITTED) fail($sformatf("PLAN_CONS %0d", data));
    check_all();

    // a reset clears the entries again, and a strobed write then merges into zeros
    detector_on = 0;
    @(posedge clk);
    rst_n <= 0;
    model_clear();
    repeat (4) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);
    write_word(5, 1, 32'hdead_beef, 4'b0001, 0);
    write_word(9, 0, 32'h1234_5678, 4'b0110, 0);
    check_all();

    $display("%0d reads checked, %0d writes, %0d records", reads_checked, writes_done, records_checked);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $error("watchdog");
    $display("TEST FAILED");
    $finish;
  end
endmodule
