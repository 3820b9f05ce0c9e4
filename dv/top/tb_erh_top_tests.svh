    // scenario helpers

    function erh_entry entry_of(longint start, int aplen, int modcod, int kbits,
                                          int terminal = 0);
      erh_entry entry;
      entry = new(start, aplen, modcod, kbits, terminal);
      return entry;
    endfunction

    function void place(erh_capture capture, erh_burst burst, longint uw_time);
      capture.add_burst(tx, burst, uw_time);
      note_air(burst, capture.base_time + capture.size());
      log_burst(burst);
    endfunction

    task run_capture(erh_capture capture, erh_entry entries[$], longint last_time);
      close_capture(capture, last_time);
      model.capture_end = last_time;
      log_event("capture_end", last_time);
      commit_entries(entries, capture.bursts);
      driver.busy = 1;
      fork
        driver.play(capture);
      join_none
      collect();
      wait_driver();
      model.end_capture(last_time);
      log_event("capture_done", last_time);
    endtask

    task reset_and_forget(int cycles = 8);
      apply_reset(cycles);
      history.delete();
      u_sink.packets.delete();
      log_event("reset", 0);
    endtask

    // outcome counters against the reports checked since the last reset
    task check_counters();
      int detected;
      foreach (history[n]) if (history[n].any_outcome) return;
      detected = count_outcome(history, ERH_OUTCOME_DECODED)
          + count_outcome(history, ERH_OUTCOME_CRC_FAILED)
          + count_outcome(history, ERH_OUTCOME_TRUNCATED) + count_outcome(history, ERH_OUTCOME_DROPPED);
      host.expect_read(ERH_REG_CNT_DETECTED, 32'(detected), '1, "CNT_DETECTED");
      host.expect_read(ERH_REG_CNT_NOT_DETECTED, 32'(count_outcome(history, ERH_OUTCOME_NOT_DETECTED)),
                         '1, "CNT_NOT_DETECTED");
      host.expect_read(ERH_REG_CNT_DECODED, 32'(count_outcome(history, ERH_OUTCOME_DECODED)), '1,
                         "CNT_DECODED");
      host.expect_read(ERH_REG_CNT_CRC_FAILED, 32'(count_outcome(history, ERH_OUTCOME_CRC_FAILED)),
                         '1, "CNT_CRC_FAILED");
      host.expect_read(ERH_REG_CNT_TRUNCATED, 32'(count_outcome(history, ERH_OUTCOME_TRUNCATED)),
                         '1, "CNT_TRUNCATED");
      host.expect_read(ERH_REG_CNT_DROPPED, 32'(count_outcome(history, ERH_OUTCOME_DROPPED)), '1,
                         "CNT_DROPPED");
      host.expect_read(ERH_REG_CNT_REJECTED, 32'(count_outcome(history, ERH_OUTCOME_REJECTED)), '1,
                         "CNT_REJECTED");
      host.expect_read(ERH_REG_PLAN_CONS, 32'(next_slot % (2 * ERH_RING_DEPTH)), '1, "PLAN_CONS");
    endtask

    // one burst in a fresh capture, offset samples into its aperture
    task single_burst(int modcod, int kbits, real esn0_db, real freq, int offset = 40,
                      real delay = 0.0);
      burst_alone(make_burst(modcod, kbits, esn0_db, freq, delay), offset);
    endtask

    task burst_alone(erh_burst burst, int offset = 40, erh_impairment impairment = null,
                     real clip_level = 0.0, int quant_step = 1);
      erh_capture capture;
      erh_entry entries[$];
      longint base;
      longint uw_time;
      longint last_time;

      base = driver.accepted;
      uw_time = base + 300 + offset;
      last_time = uw_time + burst.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      if (impairment != null) begin
        impairment.enabled = 1;
        capture.impairments.push_back(impairment);
      end
      capture.clip_level = clip_level;
      capture.quant_step = quant_step;
      place(capture, burst, uw_time);
      entries.push_back(entry_of(base + 300, 128, burst.modcod, burst.k, 16'h0a00 + burst.k / 64));
      run_capture(capture, entries, last_time);
    endtask

    // one burst in its own capture, played without waiting for its report
    task play_alone(erh_burst burst, int terminal);
      erh_capture capture;
      erh_entry entries[$];
      longint base;
      longint last_time;

      base = driver.accepted;
      last_time = base + 300 + burst.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, burst, base + 300);
      entries.push_back(entry_of(base + 260, 128, burst.modcod, burst.k, terminal));
      close_capture(capture, last_time);
      model.capture_end = last_time;
      log_event("capture_end", last_time);
      commit_entries(entries, capture.bursts);
      driver.play(capture);
      model.end_capture(last_time);
      log_event("capture_done", last_time);
    endtask

    // outcome the plan model cannot know, such as a drop for want of a bank
    function void set_outcome(erh_expect want, bit [2:0] outcome);
      want.outcome = outcome;
      if (outcome != ERH_OUTCOME_DECODED && outcome != ERH_OUTCOME_CRC_FAILED) want.iterations = 0;
      if (dump_file != 0) $fdisplay(dump_file, "outcome %0d %0d", want.entry.slot, outcome);
    endfunction

    // a count that the stopping rule allows and the test demands exactly
    function void expect_iterations(erh_expect want, int count);
      want.iterations = 8'(count);
      if (dump_file != 0) $fdisplay(dump_file, "iterations %0d %0d", want.entry.slot, count);
    endfunction

    // iteration cap registers, mirrored in the plan model

    function void log_iteration();
      string line;
      if (dump_file == 0) return;
      line = $sformatf("iteration %0d %0d", model.iter_cap, model.iter_stop);
      foreach (model.modcod_thresh[m]) line = {line, $sformatf(" %0d", model.modcod_thresh[m])};
      foreach (model.margin_table[i]) line = {line, $sformatf(" %0d", model.margin_table[i])};
      $fdisplay(dump_file, "%s", line);
    endfunction

    task write_iter_cap(int cap, bit stop);
      host.write_ok(ERH_REG_ITER_CAP, 32'(cap & 255) | (32'(stop) << ITER_STOP_BIT));
      model.iter_cap  = clamp_cap(cap & 255);
      model.iter_stop = stop;
      log_iteration();
    endtask

    task write_threshold(int modcod, real esn0_db);
      bit [15:0] value;
      value = 16'(int'(esn0_db * 256.0));
      host.write_ok(ERH_REG_MODCOD_THRESH + 12'(4 * modcod), {16'd0, value});
      model.modcod_thresh[modcod] = int'($signed(value));
      log_iteration();
    endtask

    task write_margin(int index, int cap);
      host.write_ok(ERH_REG_MARGIN_TABLE + 12'(4 * index), 32'(cap & 255));
      model.margin_table[index] = clamp_cap(cap & 255);
      log_iteration();
    endtask

    function int busy_banks(bit [31:0] status_word);
      int count;
      count = 0;
      for (int b = 0; b < ERH_BANKS; b++)
        if (status_word[ERH_BANK_WIDTH*b+:ERH_BANK_WIDTH] != ERH_BANK_FREE) count++;
      return count;
    endfunction

    // decoding

    task test_decode(int kbits);
      real esn0_db;
      real freq;
      real delay;
      int modcod;
      int offset;
      if (!$value$plusargs("ERH_ESN0=%f", esn0_db)) esn0_db = 8.0;
      if (!$value$plusargs("ERH_FREQ=%f", freq)) freq = 0.01;
      if (!$value$plusargs("ERH_MODCOD=%d", modcod)) modcod = 0;
      if (!$value$plusargs("ERH_DELAY=%f", delay)) delay = rng.uniform();
      offset = int'(rng.below(80));
      enable_block();
      settle_floor(LEAD_IN);
      single_burst(modcod, kbits, esn0_db, freq, offset, delay);
      check_counters();
    endtask

    task test_back_to_back();
      erh_capture capture;
      erh_burst bursts[$];
      erh_entry entries[$];
      longint base;
      longint uw_time;
      longint last_time;
      int offset;

      enable_block();
      settle_floor(LEAD_IN);
      u_sink.ready_percent = 30;
      base = driver.accepted;
      uw_time = base + 300;
      for (int n = 0; n < 10; n++) begin
        bursts.push_back(make_burst(0, 256, 6.0 + 6.0 * rng.uniform(), 0.04 * (rng.uniform() - 0.5)));
        offset = 1 + int'(rng.below(100));
        entries.push_back(entry_of(uw_time - offset, 128, 0, 256, n));
        if (n < 9) uw_time += bursts[n].length + 2 * ERH_PILOT_SYMBOLS;
      end
      last_time = uw_time + bursts[9].length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      uw_time = base + 300;
      foreach (bursts[n]) begin
        place(capture, bursts[n], uw_time);
        uw_time += bursts[n].length + 2 * ERH_PILOT_SYMBOLS;
      end
      run_capture(capture, entries, last_time);
      check_counters();
    endtask

    task test_noise_only();
      erh_capture capture;
      erh_burst burst;
      erh_entry entries[$];
      longint base;
      longint last_time;

      enable_block();
      settle_floor(LEAD_IN);
      base = driver.accepted;
      burst = make_burst(0, 256, 10.0, 0.0);
      last_time = base + 700 + burst.length + 300 + 256 + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, burst, base + 700);
      entries.push_back(entry_of(base + 200, 256, 0, 256, 1));
      entries.push_back(entry_of(base + 640, 128, 0, 256, 2));
      entries.push_back(entry_of(base + 700 + burst.length + 300, 256, 0, 256, 3));
      run_capture(capture, entries, last_time);
      check_counters();
    endtask

    // validation

    task test_rejects();
      erh_capture capture;
      erh_burst first;
      erh_burst second;
      erh_entry entries[$];
      longint base;
      longint last_time;

      enable_block();
      settle_floor(LEAD_IN);
      base = driver.accepted;
      first = make_burst(0, 256, 10.0, 0.0);
      second = make_burst(0, 256, 10.0, 0.0);
      last_time = base + 2500 + second.length + 2600;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, first, base + 300);
      place(capture, second, base + 2500);
      entries.push_back(entry_of(base + 250, 128, 0, 256, 10));
      entries.push_back(entry_of(base + 1300, 100, 12, 256, 11));
      entries.push_back(entry_of(base + 1310, 0, 13, 256, 12));
      entries.push_back(entry_of(base + 1320, 100, 0, 1000, 13));
      entries.push_back(entry_of(base + 1400, 64, 0, 4096, 14));
      entries.push_back(entry_of(base + 1500, 0, 0, 256, 15));
      entries.push_back(entry_of(base + 1600, ERH_APERTURE_MAX + 1, 0, 256, 16));
      entries.push_back(entry_of(base + 250, 128, 0, 256, 17));
      entries.push_back(entry_of(base + 2450, 128, 0, 256, 18));
      run_capture(capture, entries, last_time);

      // an entry committed long after its start and after the bound
      base = driver.accepted;
      second = make_burst(0, 256, 10.0, 0.0);
      last_time = base + 600 + second.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, second, base + 600);
      entries.delete();
      entries.push_back(entry_of(base - 1800, 128, 0, 256, 19));
      entries.push_back(entry_of(base + 560, 128, 0, 256, 20));
      run_capture(capture, entries, last_time);
      check_counters();
    endtask

    // The report of an entry rejected at once leaves while the host still holds bready low
    // after its PLAN_PROD write, because the entries are committed when the write is performed.
    task test_held_write_response();
      localparam int HOLD = 15;
      erh_capture capture;
      erh_entry entry;
      erh_expect prediction;
      erh_report report;
      longint base;
      longint last_time;
      int status;
      int held;
      int beats_held;
      bit taken;
      bit [1:0] response;

      noise_rms = 40.0 * $sqrt(2.0);
      u_sink.ready_percent = 100;
      enable_block();
      base = driver.accepted;
      last_time = base + 2000;
      capture = make_capture(int'(last_time - base + 1), base);
      close_capture(capture, last_time);
      model.capture_end = last_time;
      driver.busy = 1;
      fork
        driver.play(capture);
      join_none
      repeat (400) @(posedge clk);

      entry = entry_of(base + 1000, 128, 13, 256, 16'h0d0d);
      entry.slot = next_slot % ERH_RING_DEPTH;
      write_entry(entry, entry.slot);
      next_slot++;

      // response and report beats as sampled at each edge
      fork
        begin
          host.bready_delay = HOLD;
          host.write(ERH_REG_PLAN_PROD, 32'(next_slot % (2 * ERH_RING_DEPTH)), status);
          host.bready_delay = 0;
        end
        begin
          held = 0;
          beats_held = 0;
          do @(posedge clk); while (!axil.bvalid);
          while (axil.bvalid && !axil.bready) begin
            held++;
            if (out_tvalid && out_tready) beats_held++;
            @(posedge clk);
          end
          taken = axil.bvalid && axil.bready;
          response = axil.bresp;
        end
      join
      $display("write response held for %0d clocks, %0d report beats taken meanwhile", held, beats_held);

      if (held != HOLD)
        fail($sformatf("bready held low for %0d clocks after bvalid rose, %0d expected", held, HOLD));
      if (!taken) fail("bvalid fell before bready rose");
      if (response != 2'b00 || status != 0)
        fail($sformatf("PLAN_PROD write answered %0d on the bus and %0d to the host, OKAY expected", response,
                       status));
      if (beats_held < ERH_REPORT_BEATS)
        fail($sformatf("test setup: %0d report beats left while the response was held, %0d needed", beats_held,
                       ERH_REPORT_BEATS));

      entry.commit_time = driver.accepted;
      prediction = model.predict(entry, capture.bursts, entry.commit_time);
      if (prediction.outcome != ERH_OUTCOME_REJECTED || prediction.reason != ERH_REASON_MODCOD)
        fail($sformatf("test setup: model gives outcome %0d reason %0d", prediction.outcome, prediction.reason));
      expected.push_back(prediction);
      history.push_back(prediction);
      log_entry(prediction);

      if (u_sink.packets.size() == 0) begin
        fail("no report in the sink after the PLAN_PROD write");
      end else begin
        report = new();
        if (!report.parse(u_sink.packets[0])) fail($sformatf("packet shape: %s", report.error));
        if (report.slot != 6'(entry.slot) || report.outcome != ERH_OUTCOME_REJECTED
            || report.reason != ERH_REASON_MODCOD)
          fail($sformatf("report %s, slot %0d rejected with reason %0d expected", report.text(), entry.slot,
                         ERH_REASON_MODCOD));
      end
      collect();
      wait_driver();
      model.end_capture(last_time);
      check_counters();
    endtask

    // registers

    task expect_write(bit [11:0] addr, bit [31:0] data, int want, string what,
                                bit [3:0] strobe = 4'hf);
      int status;
      host.write(addr, data, status, strobe);
      if (status != want) fail($sformatf("%s: write %h gave response %0d, %0d expected", what, addr,
                                         status, want));
    endtask

    task expect_read_status(bit [11:0] addr, int want, string what);
      bit [31:0] data;
      int status;
      host.read(addr, data, status);
      if (status != want) fail($sformatf("%s: read %h gave response %0d, %0d expected", what, addr,
                                         status, want));
      if (want == RESPONSE_SLVERR && data != 0) fail($sformatf("%s: refused read returned %h", what,
                                                               data));
    endtask

    function bit [31:0] reset_value(bit [11:0] addr);
      case (addr)
        ERH_REG_ID: return 32'h4552_4844;
        ERH_REG_BUILD: return 32'(ENGINES) | (32'(MAX_K / 64) << 8) | (32'(LLR_WIDTH) << 16);
        ERH_REG_AGC_TARGET: return 32'h200;
        ERH_REG_AGC_CTRL: return 32'h0100_0008;
        ERH_REG_FLOOR_INIT: return 32'h0001_0000;
        ERH_REG_DET_K: return 32'h1f80;
        ERH_REG_FLOOR_CTRL: return 32'hb;
        ERH_REG_FLOOR_GATE: return 32'h20;
        ERH_REG_DET_ENERGY: return 32'h0c;
        ERH_REG_FADE_LEVEL: return 32'h1870_8040;
        ERH_REG_RING_RATIO: return 32'h5b;
        ERH_REG_EXT_SCALE: return 32'h10;
        ERH_REG_ITER_CAP: return 32'h108;
        ERH_REG_SYNC_TIMING: return 32'h120a;
        ERH_REG_SYNC_PHASE: return 32'hc06;
        ERH_REG_FREQ_PILOTS0: return 32'h0004_4444;
        ERH_REG_AGC_GAIN: return 32'h100;
        default: begin
          if (addr >= ERH_REG_MARGIN_TABLE && addr < ERH_REG_MARGIN_TABLE + 12'd64) return 32'h8;
          return 0;
        end
      endcase
    endfunction

    // every register and plan word except the live STATUS and FLOOR
    task check_reset_values();
      bit [11:0] addresses[$];
      addresses = '{ERH_REG_ID, ERH_REG_BUILD, ERH_REG_CTRL, ERH_REG_IRQ_STATUS, ERH_REG_IRQ_ENABLE,
                    ERH_REG_PLAN_PROD, ERH_REG_PLAN_CONS, ERH_REG_AGC_TARGET, ERH_REG_AGC_CTRL,
                    ERH_REG_DC_CTRL, ERH_REG_FLOOR_INIT, ERH_REG_DET_K, ERH_REG_FLOOR_CTRL,
                    ERH_REG_FLOOR_GATE, ERH_REG_DET_ENERGY, ERH_REG_FADE_LEVEL, ERH_REG_RING_RATIO,
                    ERH_REG_EXT_SCALE, ERH_REG_ITER_CAP, ERH_REG_SYNC_TIMING, ERH_REG_SYNC_PHASE,
                    ERH_REG_FREQ_PILOTS0, ERH_REG_FREQ_PILOTS1, ERH_REG_SAMPLE_TIME, ERH_REG_AGC_GAIN};
      for (int n = 0; n < ERH_MODCOD_COUNT; n++) addresses.push_back(ERH_REG_MODCOD_THRESH + 12'(4 * n));
      for (int n = 0; n < 16; n++) addresses.push_back(ERH_REG_MARGIN_TABLE + 12'(4 * n));
      for (int a = ERH_REG_CNT_OVERRUN; a <= ERH_REG_CNT_REJECTED; a += 4) addresses.push_back(12'(a));
      for (int n = 0; n < 4 * ERH_RING_DEPTH; n++) addresses.push_back(ERH_REG_PLAN_BASE + 12'(4 * n));
      foreach (addresses[n])
        host.expect_read(addresses[n], reset_value(addresses[n]),
                         (addresses[n] == ERH_REG_BUILD) ? 32'h000f_ffff : '1, "reset value");
      host.expect_read(ERH_REG_STATUS, 32'h0000_0400, 32'h007f_073f, "STATUS reset");
    endtask

    // writes two patterns and reads them back through the field mask
    task check_rw(bit [11:0] addr, bit [31:0] mask, bit [31:0] restore, string what);
      host.write_ok(addr, 32'h5a5a_5a5a);
      host.expect_read(addr, 32'h5a5a_5a5a & mask, '1, what);
      host.write_ok(addr, 32'ha5a5_a5a5);
      host.expect_read(addr, 32'ha5a5_a5a5 & mask, '1, what);
      host.write_ok(addr, restore);
    endtask

    task test_registers();
      bit [31:0] value;
      erh_entry entries[$];

      check_reset_values();

      // read and write
      check_rw(ERH_REG_IRQ_ENABLE, 32'h3f, reset_value(ERH_REG_IRQ_ENABLE), "IRQ_ENABLE");
      check_rw(ERH_REG_AGC_TARGET, 32'hffff, reset_value(ERH_REG_AGC_TARGET), "AGC_TARGET");
      check_rw(ERH_REG_AGC_CTRL, 32'h0fff_000f, reset_value(ERH_REG_AGC_CTRL), "AGC_CTRL");
      check_rw(ERH_REG_DC_CTRL, 32'hf, reset_value(ERH_REG_DC_CTRL), "DC_CTRL");
      check_rw(ERH_REG_FLOOR_INIT, 32'hff_ffff, reset_value(ERH_REG_FLOOR_INIT), "FLOOR_INIT");
      check_rw(ERH_REG_DET_K, 32'hffff, reset_value(ERH_REG_DET_K), "DET_K");
      check_rw(ERH_REG_FLOOR_CTRL, 32'hf, reset_value(ERH_REG_FLOOR_CTRL), "FLOOR_CTRL");
      check_rw(ERH_REG_FLOOR_GATE, 32'hff, reset_value(ERH_REG_FLOOR_GATE), "FLOOR_GATE");
      check_rw(ERH_REG_DET_ENERGY, 32'hff, reset_value(ERH_REG_DET_ENERGY), "DET_ENERGY");
      check_rw(ERH_REG_FADE_LEVEL, 32'h3fff_ffff, reset_value(ERH_REG_FADE_LEVEL), "FADE_LEVEL");
      check_rw(ERH_REG_RING_RATIO, 32'hff, reset_value(ERH_REG_RING_RATIO), "RING_RATIO");
      check_rw(ERH_REG_SYNC_TIMING, 32'h1f1f, reset_value(ERH_REG_SYNC_TIMING), "SYNC_TIMING");
      check_rw(ERH_REG_SYNC_PHASE, 32'h1f1f, reset_value(ERH_REG_SYNC_PHASE), "SYNC_PHASE");
      check_rw(ERH_REG_FREQ_PILOTS0, '1, reset_value(ERH_REG_FREQ_PILOTS0), "FREQ_PILOTS0");
      check_rw(ERH_REG_FREQ_PILOTS1, 32'hffff, reset_value(ERH_REG_FREQ_PILOTS1), "FREQ_PILOTS1");
      for (int n = 0; n < ERH_MODCOD_COUNT; n++)
        check_rw(ERH_REG_MODCOD_THRESH + 12'(4 * n), 32'hffff, 0, "MODCOD_THRESH");
      for (int n = 0; n < 16; n++) begin
        host.write_ok(ERH_REG_MARGIN_TABLE + 12'(4 * n), 32'ha5a5_a505);
        host.expect_read(ERH_REG_MARGIN_TABLE + 12'(4 * n), 32'h5, '1, "MARGIN_TABLE");
        host.write_ok(ERH_REG_MARGIN_TABLE + 12'(4 * n), 32'h5a5a_5a5a);
        host.expect_read(ERH_REG_MARGIN_TABLE + 12'(4 * n), 32'h10, '1, "MARGIN_TABLE");
        host.write_ok(ERH_REG_MARGIN_TABLE + 12'(4 * n), 32'(n + 1));
      end
      for (int n = 0; n < 16; n++)
        host.expect_read(ERH_REG_MARGIN_TABLE + 12'(4 * n), 32'(n + 1), '1, "MARGIN_TABLE word");
      for (int n = 0; n < 16; n++) host.write_ok(ERH_REG_MARGIN_TABLE + 12'(4 * n), 32'h8);
      for (int n = 0; n < 4; n++)
        check_rw(ERH_REG_PLAN_BASE + 12'(16 * 5 + 4 * n), (n == 1 || n == 3) ? 32'hffff :
                     (n == 2) ? 32'hf_ffff : '1, 0, "plan entry word");

      // stored limits
      host.write_ok(ERH_REG_ITER_CAP, 0);
      host.expect_read(ERH_REG_ITER_CAP, 1, '1, "ITER_CAP of 0");
      host.write_ok(ERH_REG_ITER_CAP, 31);
      host.expect_read(ERH_REG_ITER_CAP, 16, '1, "ITER_CAP above 16");
      host.write_ok(ERH_REG_ITER_CAP, 5);
      host.expect_read(ERH_REG_ITER_CAP, 5, '1, "ITER_CAP");
      host.write_ok(ERH_REG_ITER_CAP, 32'h100);
      host.expect_read(ERH_REG_ITER_CAP, 32'h101, '1, "ITER_CAP of 0 with STOP_ENABLE");
      host.write_ok(ERH_REG_ITER_CAP, 32'h1ff);
      host.expect_read(ERH_REG_ITER_CAP, 32'h110, '1, "ITER_CAP with bits 7:5 set");
      host.write_ok(ERH_REG_ITER_CAP, 32'hffff_fe0c);
      host.expect_read(ERH_REG_ITER_CAP, 32'h00c, '1, "ITER_CAP with bits 31:9 set");
      host.write_ok(ERH_REG_ITER_CAP, 32'h5a5a_5a5a);
      host.expect_read(ERH_REG_ITER_CAP, 32'h010, '1, "ITER_CAP pattern");
      host.write_ok(ERH_REG_ITER_CAP, 32'ha5a5_a5a5);
      host.expect_read(ERH_REG_ITER_CAP, 32'h110, '1, "ITER_CAP pattern");
      expect_write(ERH_REG_ITER_CAP, 32'h0000_0000, 0, "STOP_ENABLE byte", 4'b0010);
      host.expect_read(ERH_REG_ITER_CAP, 32'h010, '1, "ITER_CAP after clearing byte 1");
      expect_write(ERH_REG_ITER_CAP, 32'h0000_0109, 0, "CAP byte", 4'b0001);
      host.expect_read(ERH_REG_ITER_CAP, 32'h009, '1, "ITER_CAP after writing byte 0");
      expect_write(ERH_REG_ITER_CAP, 32'h0000_0100, 0, "STOP_ENABLE byte", 4'b0010);
      host.expect_read(ERH_REG_ITER_CAP, 32'h109, '1, "ITER_CAP after setting byte 1");
      host.write_ok(ERH_REG_ITER_CAP, reset_value(ERH_REG_ITER_CAP));
      host.expect_read(ERH_REG_ITER_CAP, 32'h108, '1, "ITER_CAP restored");
      host.write_ok(ERH_REG_MARGIN_TABLE, 0);
      host.expect_read(ERH_REG_MARGIN_TABLE, 1, '1, "MARGIN_TABLE of 0");
      host.write_ok(ERH_REG_MARGIN_TABLE + 12'd60, 17);
      host.expect_read(ERH_REG_MARGIN_TABLE + 12'd60, 16, '1, "MARGIN_TABLE above 16");
      host.write_ok(ERH_REG_MARGIN_TABLE + 12'd60, 32'hffff_ff00);
      host.expect_read(ERH_REG_MARGIN_TABLE + 12'd60, 1, '1, "MARGIN_TABLE with bits 31:8 set");
      host.write_ok(ERH_REG_MARGIN_TABLE + 12'd60, 32'h0000_0021);
      host.expect_read(ERH_REG_MARGIN_TABLE + 12'd60, 16, '1, "MARGIN_TABLE of 33");
      host.write_ok(ERH_REG_MARGIN_TABLE, 32'h8);
      host.write_ok(ERH_REG_MARGIN_TABLE + 12'd60, 32'h8);
      host.write_ok(ERH_REG_MODCOD_THRESH + 12'd44, 32'hffff_8000);
      host.expect_read(ERH_REG_MODCOD_THRESH + 12'd44, 32'h8000, '1, "MODCOD_THRESH bits 31:16");
      host.write_ok(ERH_REG_MODCOD_THRESH + 12'd44, 0);
      host.write_ok(ERH_REG_EXT_SCALE, 29);
      host.expect_read(ERH_REG_EXT_SCALE, 16, '1, "EXT_SCALE above 16");
      host.write_ok(ERH_REG_EXT_SCALE, reset_value(ERH_REG_EXT_SCALE));
      host.expect_read(ERH_REG_EXT_SCALE, reset_value(ERH_REG_EXT_SCALE), '1, "EXT_SCALE");

      // byte strobes
      host.write_ok(ERH_REG_AGC_TARGET, 32'h1234);
      expect_write(ERH_REG_AGC_TARGET, 32'h0000_5678, 0, "strobed byte", 4'b0001);
      host.expect_read(ERH_REG_AGC_TARGET, 32'h1278, '1, "AGC_TARGET after a byte write");
      host.write_ok(ERH_REG_AGC_TARGET, reset_value(ERH_REG_AGC_TARGET));

      // read-only, unmapped and aliased addresses
      expect_write(ERH_REG_ID, 32'h0, 0, "write to ID");
      host.expect_read(ERH_REG_ID, 32'h4552_4844, '1, "ID after a write");
      expect_write(ERH_REG_SAMPLE_TIME, 32'h55, 0, "write to SAMPLE_TIME");
      host.expect_read(ERH_REG_SAMPLE_TIME, 0, '1, "SAMPLE_TIME after a write");
      expect_write(12'h02c, 32'h1, RESPONSE_SLVERR, "unmapped write");
      expect_read_status(12'h02c, RESPONSE_SLVERR, "unmapped read");
      expect_read_status(12'h200, RESPONSE_SLVERR, "unmapped read");
      host.expect_read(ERH_REG_ITER_CAP | 12'h3, 32'h108, '1, "address bits 1:0 ignored");

      // owned entries and the producer index, while nothing is issued
      entries.push_back(entry_of(1000, 64, 12, 256, 1));
      entries.push_back(entry_of(2000, 64, 0, 1000, 2));
      entries.push_back(entry_of(3000, 0, 0, 256, 3));
      foreach (entries[n]) begin
        entries[n].slot = n;
        write_entry(entries[n], n);
      end
      host.write_ok(ERH_REG_PLAN_PROD, 3);
      next_slot = 3;
      host.expect_read(ERH_REG_STATUS, 32'h0003_0000, 32'h007f_0400, "STATUS with three pending");
      expect_write(ERH_REG_PLAN_BASE + 12'd16, 32'h77, RESPONSE_SLVERR, "write to an owned entry");
      host.expect_read(ERH_REG_PLAN_BASE + 12'd16, 2000, '1, "owned entry unchanged");
      expect_write(ERH_REG_PLAN_BASE + 12'(16 * 3), 32'h77, 0, "write to a free entry");
      host.write_ok(ERH_REG_PLAN_BASE + 12'(16 * 3), 0);
      expect_write(ERH_REG_PLAN_PROD, 65, RESPONSE_SLVERR, "overfilling producer index");
      expect_write(ERH_REG_PLAN_PROD, 2, RESPONSE_SLVERR, "producer index moved back");
      host.expect_read(ERH_REG_PLAN_PROD, 3, '1, "PLAN_PROD after refused writes");
      expect_write(ERH_REG_PLAN_PROD, 3, 0, "producer index rewritten");
      expect_write(ERH_REG_PLAN_PROD, 40, 0, "producer index with byte 0 off", 4'b1110);
      host.expect_read(ERH_REG_PLAN_PROD, 3, '1, "PLAN_PROD after an unstrobed write");

      // the entries resolve as rejected once enabled
      foreach (entries[n]) begin
        erh_expect prediction;
        erh_burst none[$];
        entries[n].commit_time = 0;
        prediction = model.predict(entries[n], none, 0);
        log_entry(prediction);
        expected.push_back(prediction);
        history.push_back(prediction);
      end
      if (irq) fail("irq high with every cause masked");
      enable_block();
      collect(20000);
      repeat (20) @(posedge clk);
      check_counters();
      host.expect_read(ERH_REG_IRQ_STATUS, 32'h29, '1, "IRQ_STATUS after rejected reports");
      host.expect_read(ERH_REG_STATUS, 32'h0000_0400, 32'h007f_0700, "STATUS when drained");
      if (irq) fail("irq high with every cause masked");
      host.write_ok(ERH_REG_IRQ_ENABLE, 32'h8);
      repeat (2) @(posedge clk);
      if (!irq) fail("irq low with REJECTED set and enabled");
      host.write_ok(ERH_REG_IRQ_STATUS, 32'h0);
      host.expect_read(ERH_REG_IRQ_STATUS, 32'h29, '1, "IRQ_STATUS after writing zero");
      expect_write(ERH_REG_IRQ_STATUS, 32'h8, 0, "clearing REJECTED", 4'b0010);
      host.expect_read(ERH_REG_IRQ_STATUS, 32'h29, '1, "IRQ_STATUS after an unstrobed clear");
      host.write_ok(ERH_REG_IRQ_STATUS, 32'h8);
      host.expect_read(ERH_REG_IRQ_STATUS, 32'h21, '1, "IRQ_STATUS after clearing REJECTED");
      repeat (2) @(posedge clk);
      if (irq) fail("irq high after its cause was cleared");
      host.write_ok(ERH_REG_IRQ_STATUS, 32'h3f);
      host.expect_read(ERH_REG_IRQ_STATUS, 0, '1, "IRQ_STATUS cleared");

      // counters clear on any write
      expect_write(ERH_REG_CNT_REJECTED, 32'h0, 0, "counter clear", 4'b0000);
      host.expect_read(ERH_REG_CNT_REJECTED, 0, '1, "CNT_REJECTED cleared");
      history.delete();

      // saturation counted once per sample at either rail
      begin
        erh_capture capture;
        capture = make_capture(64, driver.accepted);
        capture.finish();
        for (int n = 0; n < 64; n++) begin
          case (n % 4)
            0: capture.words[n] = {12'd0, 12'h800};
            1: capture.words[n] = {12'h7ff, 12'd5};
            2: capture.words[n] = {12'h800, 12'h7ff};
            default: capture.words[n] = {12'd3, 12'hffd};
          endcase
        end
        driver.play(capture);
        repeat (40) @(posedge clk);
        host.expect_read(ERH_REG_CNT_SATURATION, 48, '1, "CNT_SATURATION");
        host.expect_read(ERH_REG_SAMPLE_TIME, 64, '1, "SAMPLE_TIME after 64 samples");
        host.write_ok(ERH_REG_CNT_SATURATION, 32'hffff_ffff);
        host.expect_read(ERH_REG_CNT_SATURATION, 0, '1, "CNT_SATURATION cleared");
      end

      // a read and a write at once
      fork
        host.write_ok(ERH_REG_FADE_LEVEL, 32'h33);
      join_none
      begin
        int read_status;
        host.read(ERH_REG_ID, value, read_status);
        if (read_status != 0 || value != 32'h4552_4844) fail("read beside a write");
      end
      repeat (40) @(posedge clk);
      host.expect_read(ERH_REG_FADE_LEVEL, 32'h33, '1, "FADE_LEVEL written beside a read");
      host.write_ok(ERH_REG_FADE_LEVEL, reset_value(ERH_REG_FADE_LEVEL));
    endtask

    // resets

    // releases reset and presents a read of ID in the first clock after it, or with
    // write_first a write and samples
    task release_with_access(int cycles);
      bit [31:0] value;
      int status;
      @(posedge clk);
      rst_n <= 0;
      driver.stop = 1;
      repeat (cycles) @(posedge clk);
      wait (!host.busy);
      if (write_first) begin
        release_with_write();
        return;
      end
      rst_n <= 1;
      host.start_now = 1;
      host.read(ERH_REG_ID, value, status);
      if (status != 0 || value != 32'h4552_4844) begin
        fail($sformatf("read in the first clock after reset gave %h, response %0d", value, status));
      end
      host.start_now = 1;
      host.write(ERH_REG_CTRL, 32'h1, status);
      if (status != 0) fail("write right after reset refused");
      model.reset();
      next_slot = 0;
      history.delete();
      expected.delete();
      log_event("reset", 0);
    endtask

    bit write_first = 0;

    // AW, W and a sample are all offered in the first clock after reset
    task release_with_write();
      bit [31:0] value;
      int status;
      int offered;

      wait (!driver.busy);
      rst_n <= 1;
      samples.tvalid <= 1;
      samples.tdata <= 24'h010_020;
      samples.tlast <= 0;
      fork
        begin
          host.start_now = 1;
          host.write(ERH_REG_FADE_LEVEL, 32'h5a, status);
          if (status != 0) fail($sformatf("write in the first clock after reset gave %0d", status));
        end
        begin
          offered = 0;
          while (offered < 4) begin
            @(posedge clk);
            if (samples.tvalid && samples.tready) begin
              offered++;
              samples.tvalid <= 0;
              repeat (ERH_CLOCKS_PER_SAMPLE - 1) @(posedge clk);
              samples.tvalid <= 1;
            end
          end
          samples.tvalid <= 0;
        end
      join
      driver.accepted = offered;
      repeat (40) @(posedge clk);
      host.expect_read(ERH_REG_FADE_LEVEL, 32'h5a, '1, "FADE_LEVEL written in the first clock");
      host.expect_read(ERH_REG_SAMPLE_TIME, 32'(offered), '1, "SAMPLE_TIME after the first clock");
      host.write_ok(ERH_REG_FADE_LEVEL, reset_value(ERH_REG_FADE_LEVEL));
      host.write_ok(ERH_REG_CTRL, 32'h1);

      // the samples reached the floor before FLOOR_INIT, so settle it again
      floor_settled = -1.0;
      model.reset();
      next_slot = 0;
      history.delete();
      expected.delete();
      log_event("reset", 0);
    endtask

    task expect_cleared(string why);
      host.expect_read(ERH_REG_PLAN_PROD, 0, '1, why);
      host.expect_read(ERH_REG_PLAN_CONS, 0, '1, why);
      host.expect_read(ERH_REG_STATUS, 32'h0000_0400, 32'h007f_073f, why);
      host.expect_read(ERH_REG_IRQ_STATUS, 0, '1, why);
      for (int a = ERH_REG_CNT_OVERRUN; a <= ERH_REG_CNT_REJECTED; a += 4)
        host.expect_read(12'(a), 0, '1, why);
      host.expect_read(ERH_REG_PLAN_BASE, 0, '1, why);
    endtask

    // starts one burst and returns once it is playing
    task start_burst(output longint uw_time, output int length);
      erh_capture capture;
      erh_burst burst;
      erh_entry entries[$];
      longint base;
      longint last_time;

      base = driver.accepted;
      burst = make_burst(0, 1024, 10.0, 0.0);
      uw_time = base + 300;
      length = burst.length;
      last_time = uw_time + burst.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, burst, uw_time);
      entries.push_back(entry_of(base + 260, 128, 0, 1024, 7));
      close_capture(capture, last_time);
      model.capture_end = last_time;
      log_event("capture_end", last_time);
      commit_entries(entries, capture.bursts);
      driver.busy = 1;
      fork
        driver.play(capture);
      join_none
    endtask

    task recover(string after_what);
      expect_silence(2000, after_what);
      expect_cleared(after_what);
      u_sink.ready_percent = 100;
      settle_floor(LEAD_IN);
      single_burst(0, 256, 10.0, 0.0);
      check_counters();
    endtask

    task test_resets(bit write_at_release);
      longint uw_time;
      int length;

      write_first = write_at_release;

      // alone
      release_with_access(8);
      expect_cleared("after a reset alone");
      settle_floor(LEAD_IN);

      // in mid-burst
      start_burst(uw_time, length);
      wait (driver.accepted >= uw_time + length / 2);
      release_with_access(3);
      wait_driver();
      recover("reset in mid-burst");

      // in mid-decode, once the burst has been received
      // a clean block can stop after three half-iterations, too soon to be seen decoding
      write_iter_cap(ITER_CAP_RESET, 0);
      start_burst(uw_time, length);
      wait_driver();
      begin
        bit [31:0] status_word;
        int polls;
        polls = 0;
        do begin
          host.read_ok(ERH_REG_STATUS, status_word);
          polls++;
        end while (!status_word[9] && polls < 2000 && u_sink.packets.size() == 0);
        if (!status_word[9]) fail("decoder never seen running before the reset");
      end
      release_with_access(5);
      recover("reset in mid-decode");

      // in mid-packet, with the sink nearly stalled
      u_sink.ready_percent = 2;
      start_burst(uw_time, length);
      wait (u_sink.current.data.size() >= 6);
      release_with_access(4);
      if (u_sink.cut_packets == 0) fail("no packet was cut by the reset");
      recover("reset in mid-packet");

      // in mid-access, with the write response held back
      host.bready_delay = 30;
      fork
        begin
          int status;
          host.write(ERH_REG_DET_K, 32'h0777, status);
          if (status != HOST_ABORTED) fail("write cut by reset still completed");
        end
      join_none
      wait (axil.bvalid);
      repeat (3) @(posedge clk);
      @(posedge clk);
      rst_n <= 0;
      wait (!host.busy);
      host.bready_delay = 0;
      release_with_access(2);
      host.expect_read(ERH_REG_DET_K, reset_value(ERH_REG_DET_K), '1, "DET_K back to reset after a cut write");
      recover("reset in mid-access");
    endtask

    // sample spacing

    task test_spacing();
      erh_capture capture;
      erh_entry entries[$];
      bit [31:0] time_now;
      bit [31:0] overruns;
      longint offered;

      enable_block();
      settle_floor(LEAD_IN);

      driver.spacing = SPACING_JITTER;
      single_burst(0, 1024, 8.0, -0.01);
      driver.spacing = SPACING_GROUPED;
      single_burst(0, 1024, 8.0, 0.015);
      host.expect_read(ERH_REG_CNT_OVERRUN, 0, '1, "no overrun with jitter");
      check_counters();

      // sustained over-rate across an armed aperture, any outcome
      driver.spacing = SPACING_OVER_RATE;
      driver.over_rate_interval = 2;
      capture = make_capture(12000, driver.accepted);
      begin
        erh_burst burst;
        erh_expect prediction;
        burst = make_burst(0, 256, 10.0, 0.0);
        place(capture, burst, capture.base_time + 2000);
        entries.push_back(entry_of(capture.base_time + 1950, 128, 0, 256, 9));
        capture.finish();
        commit_entries(entries, capture.bursts);
        expected[expected.size()-1].any_outcome = 1;
        log_event("free", expected[expected.size()-1].entry.slot);
      end
      offered = driver.accepted;
      driver.play(capture);
      offered = driver.accepted - offered;
      repeat (100) @(posedge clk);
      host.read_ok(ERH_REG_SAMPLE_TIME, time_now);
      host.read_ok(ERH_REG_CNT_OVERRUN, overruns);
      if (overruns == 0) fail("over-rate input counted no overrun");
      if (longint'(time_now) + longint'(overruns) != driver.accepted) begin
        fail($sformatf("SAMPLE_TIME %0d plus %0d overruns, %0d samples offered", time_now, overruns,
                       driver.accepted));
      end
      host.expect_read(ERH_REG_IRQ_STATUS, 32'h2, 32'h2, "OVERRUN interrupt");

      // the block carries on at the normal rate, on its own time
      driver.spacing = SPACING_REGULAR;
      driver.accepted = longint'(time_now);
      begin
        erh_capture tail;
        tail = make_capture(2000, driver.accepted);
        tail.finish();
        fork
          driver.play(tail);
        join_none
        collect();
        wait_driver();
      end
      single_burst(0, 256, 10.0, 0.0);
      host.expect_read(ERH_REG_CNT_OVERRUN, overruns, '1, "no overrun after the rate drops");
    endtask

    // capture ends

    // burst whose capture ends at its UW time plus cut, or at its filter tail plus cut
    task burst_with_end(int kbits, bit from_tail, longint cut);
      erh_capture capture;
      erh_burst burst;
      erh_entry entries[$];
      longint base;
      longint uw_time;
      longint last_time;

      base = driver.accepted;
      burst = make_burst(0, kbits, 10.0, 0.0);
      uw_time = base + 300;
      last_time = uw_time + cut;
      if (from_tail) last_time += burst.length + ERH_FILTER_TAIL - 1;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, burst, uw_time);
      entries.push_back(entry_of(uw_time - 30, 64, 0, kbits, 5));
      run_capture(capture, entries, last_time);
    endtask

    task test_tlast();
      erh_capture capture;
      erh_entry entries[$];
      longint base;

      enable_block();
      settle_floor(LEAD_IN);

      // one before, at and one after the filter tail
      burst_with_end(256, 1, -1);
      burst_with_end(256, 1, 0);
      burst_with_end(256, 1, 1);

      // three bursts cut in the middle leave every bank free
      burst_with_end(1024, 0, 1000);
      burst_with_end(1024, 0, 2000);
      burst_with_end(1024, 0, 300);
      burst_with_end(1024, 1, 0);

      // an aperture open at tlast
      base = driver.accepted;
      capture = make_capture(400, base);
      entries.push_back(entry_of(base + 200, 1000, 0, 256, 6));
      run_capture(capture, entries, base + 399);
      single_burst(0, 256, 10.0, 0.0);
      check_counters();
    endtask

    // bound and order corner cases

    task test_bound_after_truncation();
      erh_capture capture;
      erh_burst burst;
      erh_entry entries[$];
      longint base;
      longint first_uw;
      longint last_time;

      enable_block();
      settle_floor(LEAD_IN);

      // the first burst is cut 300 samples after its UW
      base = driver.accepted;
      burst = make_burst(0, 1024, 10.0, 0.0);
      first_uw = base + 300;
      capture = make_capture(601, base);
      place(capture, burst, first_uw);
      entries.push_back(entry_of(first_uw - 20, 64, 0, 1024, 1));
      run_capture(capture, entries, first_uw + 300);

      // the next capture holds a burst that starts below the old bound
      base = driver.accepted;
      burst = make_burst(0, 256, 10.0, 0.0);
      if (base + 300 >= first_uw + burst.length) fail("test setup: second burst is not below the bound");
      last_time = base + 300 + burst.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, burst, base + 300);
      entries.delete();
      entries.push_back(entry_of(base + 250, 128, 0, 256, 2));
      run_capture(capture, entries, last_time);
      check_counters();
    endtask

    task test_bound_after_reject();
      erh_capture capture;
      erh_burst loud;
      erh_burst later;
      erh_entry entries[$];
      longint base;
      longint uw_time;
      longint last_time;

      enable_block();
      settle_floor(LEAD_IN);
      base = driver.accepted;
      loud = make_burst(0, 1024, 16.0, 0.0);
      later = make_burst(0, 256, 8.0, 0.0);
      uw_time = base + 300;
      last_time = uw_time + loud.length + 400 + later.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, loud, uw_time);
      place(capture, later, uw_time + loud.length + 400);

      // the rejected entry ends long before the bound, the last aperture opens inside the loud burst
      entries.push_back(entry_of(uw_time - 40, 128, 0, 1024, 1));
      entries.push_back(entry_of(uw_time + 100, 200, 14, 256, 2));
      entries.push_back(entry_of(uw_time + loud.length - 1500, ERH_APERTURE_MAX, 0, 256, 3));
      run_capture(capture, entries, last_time);
      check_counters();
    endtask

    task test_overlap();
      erh_capture capture;
      erh_burst first;
      erh_burst second;
      erh_entry entries[$];
      longint base;
      longint aperture;
      longint last_time;

      enable_block();
      settle_floor(LEAD_IN);
      base = driver.accepted;
      aperture = base + 300;
      first = make_burst(4, 256, 10.0, 0.0);
      second = make_burst(4, 256, 10.0, 0.0);
      last_time = aperture + 720 + second.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, first, aperture + 5);
      place(capture, second, aperture + 5 + first.length + 2 * ERH_PILOT_SYMBOLS);
      if (second.uw_time >= aperture + 720 || second.uw_time < aperture + 320)
        fail("test setup: second burst outside its aperture");
      entries.push_back(entry_of(aperture, 400, 4, 256, 1));
      entries.push_back(entry_of(aperture + 320, 400, 4, 256, 2));
      run_capture(capture, entries, last_time);
      check_counters();
    endtask

    // The reference start expires only 2^30 samples after it is passed, far beyond
    // simulation, so the modulo rule is checked at the ports instead.
    task test_long_gap();
      erh_capture capture;
      erh_entry entries[$];
      bit [31:0] status_word;
      longint base;

      // with no reference start, a start 2^31 + 100 ahead is late, and it becomes the reference
      enable_block();
      settle_floor(LEAD_IN);
      base = driver.accepted;
      capture = make_capture(600, base);
      entries.push_back(entry_of(base + 64'h8000_0000 + 100, 128, 0, 256, 1));
      entries.push_back(entry_of(base + 300, 128, 0, 256, 2));
      run_capture(capture, entries, base + 599);

      // exactly 2^31 ahead of the reference is not later
      reset_and_forget();
      enable_block();
      settle_floor(LEAD_IN);
      base = driver.accepted;
      capture = make_capture(600, base);
      entries.delete();
      entries.push_back(entry_of(base + 300, 128, 0, 256, 3));
      entries.push_back(entry_of(base + 300 + 64'h8000_0000, 128, 0, 256, 4));
      run_capture(capture, entries, base + 599);
      check_counters();

      // 2^31 - 1 ahead is later and not late, so it is armed and waits
      entries.delete();
      entries.push_back(entry_of(base + 300 + 64'h7fff_ffff, 128, 0, 256, 5));
      entries[0].slot = next_slot % ERH_RING_DEPTH;
      write_entry(entries[0], entries[0].slot);
      next_slot++;
      host.write_ok(ERH_REG_PLAN_PROD, 32'(next_slot % (2 * ERH_RING_DEPTH)));
      repeat (200) @(posedge clk);
      host.read_ok(ERH_REG_STATUS, status_word);
      if (!status_word[8] || status_word[22:16] != 1) begin
        fail($sformatf("entry 2^31 - 1 ahead not armed and pending, STATUS %h", status_word));
      end
      expect_silence(2000, "entry far ahead");
    endtask

    // drops and CRC failures

    task test_dropped();
      erh_expect dropped;
      bit [31:0] status_word;
      int sent;

      enable_block();
      settle_floor(LEAD_IN);

      // fill every bank behind a stalled sink
      u_sink.ready_percent = 0;
      sent = 0;
      status_word = 0;
      while (busy_banks(status_word) < ERH_BANKS && sent < 8) begin
        play_alone(make_burst(0, 256, 10.0, 0.0, rng.uniform()), sent);
        sent++;
        repeat (4000) @(posedge clk);
        host.read_ok(ERH_REG_STATUS, status_word);
      end
      $display("%0d bursts held behind the stalled sink, STATUS %h", sent, status_word);
      if (busy_banks(status_word) < ERH_BANKS) fail("the banks never all became busy");
      if (sent < ERH_BANKS) fail($sformatf("%0d bursts made every bank busy", sent));

      // the next detection finds no bank
      play_alone(make_burst(0, 256, 10.0, 0.0, rng.uniform()), sent);
      dropped = expected[expected.size()-1];
      set_outcome(dropped, ERH_OUTCOME_DROPPED);
      repeat (2000) @(posedge clk);
      if (u_sink.packets.size() != 0 || u_sink.current.data.size() != 0)
        fail("the stalled sink took a beat");
      host.expect_read(ERH_REG_CNT_DETECTED, 32'(sent + 1), '1, "CNT_DETECTED behind the stall");
      host.expect_read(ERH_REG_CNT_DROPPED, 0, '1, "CNT_DROPPED before its report leaves");
      host.expect_read(ERH_REG_IRQ_STATUS, 0, '1, "IRQ_STATUS before any report leaves");
      host.write_ok(ERH_REG_IRQ_ENABLE, 32'(1 << ERH_IRQ_DROPPED));
      repeat (2) @(posedge clk);
      if (irq) fail("irq high before the dropped report left");

      // drain, then later bursts decode
      u_sink.ready_percent = 100;
      collect();
      host.expect_read(ERH_REG_IRQ_STATUS, 32'h25, '1, "IRQ_STATUS after the dropped report");
      if (!irq) fail("irq low with DROPPED set and enabled");
      host.write_ok(ERH_REG_IRQ_STATUS, 32'(1 << ERH_IRQ_DROPPED));
      repeat (2) @(posedge clk);
      if (irq) fail("irq high after DROPPED was cleared");
      single_burst(0, 256, 10.0, 0.0, 20, rng.uniform());
      single_burst(0, 1024, 8.0, 0.01, 60, rng.uniform());
      check_counters();
      host.expect_read(ERH_REG_IRQ_STATUS, 32'h21, '1, "IRQ_STATUS after later decodes");
    endtask

    // the transmitter inverts the last CRC bit, so the codeword is clean and the CRC fails
    task test_crc_failed();
      enable_block();
      settle_floor(LEAD_IN);
      host.write_ok(ERH_REG_IRQ_ENABLE, 32'(1 << ERH_IRQ_CRC_FAILED));

      burst_alone(make_burst(0, 1024, 10.0, 0.005, rng.uniform(), 1));
      host.expect_read(ERH_REG_IRQ_STATUS, 32'h31, '1, "IRQ_STATUS after a CRC failure");
      if (!irq) fail("irq low with CRC_FAILED set and enabled");
      host.write_ok(ERH_REG_IRQ_STATUS, 32'(1 << ERH_IRQ_CRC_FAILED));
      repeat (2) @(posedge clk);
      if (irq) fail("irq high after CRC_FAILED was cleared");

      burst_alone(make_burst(10, 6144, 16.0, -0.005, rng.uniform(), 1));
      host.expect_read(ERH_REG_IRQ_STATUS, 32'h31, '1, "IRQ_STATUS after a 16APSK CRC failure");
      host.write_ok(ERH_REG_IRQ_STATUS, 32'h3f);

      single_burst(0, 256, 10.0, 0.0, 40, rng.uniform());
      host.expect_read(ERH_REG_IRQ_STATUS, 32'h21, '1, "IRQ_STATUS after a decode");
      check_counters();
    endtask

    // throughput target

    task test_throughput();
      erh_capture capture;
      erh_burst bursts[$];
      erh_entry entries[$];
      longint base;
      longint uw_time;
      longint last_time;
      int count;
      int guard;

      if (!$value$plusargs("ERH_BURSTS=%d", count)) count = 50;
      guard = 8 * ERH_SAMPLES_PER_SYMBOL;
      enable_block();
      write_iter_cap(8, 0);
      settle_floor(LEAD_IN);
      u_sink.ready_percent = 100;
      latency_limit = 21600;

      base = driver.accepted;
      uw_time = base + 300;
      for (int n = 0; n < count; n++) begin
        bursts.push_back(make_burst(10, 6144, 16.0, 0.02 * (rng.uniform() - 0.5), rng.uniform()));
        entries.push_back(entry_of(uw_time - guard / 2, 128, 10, 6144, n));
        symbol_cycle[uw_time+bursts[n].length-ERH_SAMPLES_PER_SYMBOL] = -1;
        uw_time += bursts[n].length + guard;
      end
      last_time = uw_time - guard + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      uw_time = base + 300;
      foreach (bursts[n]) begin
        place(capture, bursts[n], uw_time);
        uw_time += bursts[n].length + guard;
      end
      run_capture(capture, entries, last_time);
      check_counters();
      $display("worst last symbol to last byte over %0d bursts: %0d clocks, %.2f us", count,
               worst_latency, worst_latency / CLOCK_MHZ);
    endtask

    // channel impairments, one at a time

    task impaired_case(string what, erh_impairment impairment, real clip_level = 0.0,
                       int quant_step = 1, real esn0_db = 10.0);
      erh_burst burst;
      int failed_before;

      failed_before = failures + host.errors;
      burst = make_burst(0, 1024, esn0_db, 0.0, rng.uniform());
      // clipping adds distortion that the transmitted Es/N0 does not count
      if (clip_level > 0.0 || esn0_db > 20.0) burst.esn0_known = 0;
      if (impairment != null) burst.power_db = impairment.power_db(burst.length);
      burst_alone(burst, int'(rng.below(80)), impairment, clip_level, quant_step);
      if (failures + host.errors == failed_before) $display("case %s: decoded", what);
      else
        $display(
            "case %s: QPSK 1/3 K 1024 at %.1f dB, delay %.3f, clip %.0f, step %0d: expected decoded, %0d checks failed above",
            what,
            esn0_db,
            burst.delay,
            clip_level,
            quant_step,
            failures + host.errors - failed_before
        );
      if (impairment != null) impairment.clear();
    endtask

    task test_impairments();
      erh_freq_drift drift;
      erh_timing_drift stretch;
      erh_phase_noise jitter;
      erh_scintillation fading;
      bit [31:0] saturated;

      enable_block();
      settle_floor(LEAD_IN);

      drift = new();
      drift.rate = 3.0e-7;
      impaired_case("frequency drift 3e-7 cycles per sample squared", drift);

      stretch = new();
      stretch.ppm = 100.0;
      impaired_case("timing drift 100 ppm", stretch);

      jitter = new();
      jitter.step_rad = 0.004;
      impaired_case("phase noise 0.004 rad per sample", jitter);

      fading = new();
      fading.depth = 0.3;
      fading.phase_rad = 0.2;
      fading.period = 1500.0;
      impaired_case("scintillation 30 percent, 0.2 rad, 1500 samples", fading);

      impaired_case("clipping at 600", null, 600.0);
      impaired_case("quantization step 64", null, 0.0, 64);

      host.write_ok(ERH_REG_CNT_SATURATION, 0);
      impaired_case("full scale at 22 dB", null, 0.0, 1, 22.0);
      host.read_ok(ERH_REG_CNT_SATURATION, saturated);
      if (saturated == 0) fail("full-scale burst counted no saturation");
      check_counters();
    endtask

    // floor and detection around bursts outside the plan

    localparam real FLOOR_TOLERANCE = 0.1;
    localparam int UNLISTED_K = 1000;
    localparam int GUARD = 2 * ERH_PILOT_SYMBOLS;

    longint floor_reference;
    int watch_first;
    longint sample_at_report[$];

    // the floor freeze length, which is the longest burst of the table
    function int longest_burst();
      int longest;
      longest = 0;
      for (int m = 0; m < ERH_MODCOD_COUNT; m++)
        for (int s = 0; s < 32; s++)
          if (int'(erh_burst_len(4'(m), 5'(s))) > longest) longest = int'(erh_burst_len(4'(m), 5'(s)));
      return longest;
    endfunction

    task check_floor(string where);
      bit [31:0] value;
      host.read_ok(ERH_REG_FLOOR, value);
      $display("noise floor %0d %s", value[23:0], where);
      if (!near(real'(value[23:0]), real'(floor_reference), FLOOR_TOLERANCE * floor_reference))
        fail($sformatf("noise floor %0d %s, %0d before the stream", value[23:0], where,
                       floor_reference));
    endtask

    task floor_at(longint sample_time, string where);
      wait (driver.accepted >= sample_time);
      check_floor(where);
    endtask

    // notes the input sample time as each of the next reports is checked
    task watch_reports(int count);
      watch_first = checked_packets;
      sample_at_report.delete();
      fork
        for (int n = 1; n <= count; n++) begin
          wait (checked_packets >= watch_first + n);
          sample_at_report.push_back(driver.accepted);
        end
      join_none
    endtask

    // the burst must reach the port only once the report of entry index has left
    function void expect_report_before(int index, erh_burst burst, string what);
      longint first_sample;
      first_sample = burst.uw_time - RRC_HALF;
      if (index >= sample_at_report.size())
        fail($sformatf("test setup: report %0d not seen before the %s", index, what));
      else if (sample_at_report[index] > first_sample)
        fail($sformatf(
             "test setup: report %0d left at sample %0d, after the %s began at %0d",
             index,
             sample_at_report[index],
             what,
             first_sample
             ));
    endfunction

    function erh_entry planned(erh_burst burst, int terminal);
      return entry_of(burst.uw_time - 1 - longint'(rng.below(100)), 128, burst.modcod, burst.k,
                      terminal);
    endfunction

    task test_rejected_transmits();
      erh_capture capture;
      erh_burst stream[$];
      erh_burst rejected;
      erh_burst unplanned;
      erh_burst all[$];
      erh_entry entries[$];
      bit [31:0] value;
      real esn0_db;
      longint base;
      longint uw_time;
      longint last_time;
      int freeze;

      if (!$value$plusargs("ERH_ESN0=%f", esn0_db)) esn0_db = 3.0;
      freeze = longest_burst();
      enable_block();
      settle_floor(LEAD_IN);
      host.read_ok(ERH_REG_FLOOR, value);
      floor_reference = longint'(value[23:0]);

      for (int n = 0; n < 8; n++)
        stream.push_back(make_burst(0, 1024, esn0_db, 0.02 * (rng.uniform() - 0.5), rng.uniform()));
      rejected = make_burst(0, 1024, 10.0, 0.0, rng.uniform());
      unplanned = make_burst(0, 1024, 16.0, 0.0, rng.uniform());

      // Every detection freezes the floor for the longest burst. The rejected and the
      // unplanned burst are placed 3,000 samples after that freeze has run out, where the
      // floor learns again.
      base = driver.accepted;
      uw_time = base + 300;
      for (int n = 0; n < 2; n++) begin
        stream[n].uw_time = uw_time;
        uw_time += stream[n].length + GUARD;
      end
      rejected.uw_time = stream[1].uw_time + freeze + 3000;
      uw_time = rejected.uw_time + rejected.length + 2000;
      for (int n = 2; n < 4; n++) begin
        stream[n].uw_time = uw_time;
        uw_time += stream[n].length + GUARD;
      end
      unplanned.uw_time = stream[3].uw_time + freeze + 3000;
      uw_time = unplanned.uw_time + unplanned.length + 2000;
      for (int n = 4; n < 8; n++) begin
        stream[n].uw_time = uw_time;
        uw_time += stream[n].length + GUARD;
      end
      last_time = stream[7].uw_time + stream[7].length + TRAILER;

      capture = make_capture(int'(last_time - base + 1), base);
      all = {stream[0:1], rejected, stream[2:3], unplanned, stream[4:7]};
      foreach (all[n]) place(capture, all[n], all[n].uw_time);
      for (int n = 0; n < 2; n++) entries.push_back(planned(stream[n], n));
      entries.push_back(entry_of(rejected.uw_time - 40, 128, 0, UNLISTED_K, 2));
      for (int n = 2; n < 8; n++) entries.push_back(planned(stream[n], n + 1));
      if (rejected.uw_time + rejected.length + ERH_FILTER_TAIL >= entries[3].start
          || unplanned.uw_time + unplanned.length + ERH_FILTER_TAIL >= entries[5].start)
        fail("test setup: a strong burst runs into the next aperture");

      close_capture(capture, last_time);
      model.capture_end = last_time;
      log_event("capture_end", last_time);
      commit_entries(entries, capture.bursts);
      if (expected[expected.size()-7].outcome != ERH_OUTCOME_REJECTED)
        fail("test setup: the entry with an unlisted size is not predicted rejected");
      watch_reports(entries.size());
      driver.busy = 1;
      fork
        driver.play(capture);
        begin
          floor_at(rejected.uw_time - 100, "before the rejected burst");
          floor_at(rejected.uw_time + rejected.length + 1000, "after the rejected burst");
          floor_at(unplanned.uw_time - 100, "before the unplanned burst");
          floor_at(unplanned.uw_time + unplanned.length + 1000, "after the unplanned burst");
        end
      join_none
      collect();
      wait_driver();
      model.end_capture(last_time);
      log_event("capture_done", last_time);

      // the rejected entry and the two bursts before the unplanned one are off the ring
      expect_report_before(2, rejected, "rejected burst");
      expect_report_before(4, unplanned, "unplanned burst");
      repeat (200) @(posedge clk);
      check_floor("after the stream");
      check_counters();
    endtask

    // A rejected or blanked burst is followed after the guard by a burst whose aperture
    // opens lead samples before its UW, inside the payload of the first.
    task next_aperture_case(int modcod, int kbits, bit blank, int lead, int terminal,
                            ref int passed);
      erh_capture capture;
      erh_burst front;
      erh_burst target;
      erh_entry entries[$];
      longint base;
      longint last_time;
      int failed_before;
      string how;

      failed_before = failures + host.errors;
      how = blank ? "UW blanked" : "entry rejected";
      front = make_burst(modcod, kbits, 10.0, 0.02 * (rng.uniform() - 0.5), rng.uniform());
      if (blank) begin
        for (int s = 0; s < ERH_UW_SYMBOLS; s++) begin
          front.sym_i[s] = 0.0;
          front.sym_q[s] = 0.0;
        end
      end
      target = make_burst(0, 1024, 10.0, 0.02 * (rng.uniform() - 0.5), rng.uniform());

      base = driver.accepted;
      front.uw_time = base + 300;
      target.uw_time = front.uw_time + front.length + GUARD;
      if (target.uw_time - lead < front.uw_time + ERH_SAMPLES_PER_SYMBOL * ERH_UW_SYMBOLS)
        fail("test setup: the aperture opens before the payload");
      last_time = target.uw_time + target.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, front, front.uw_time);
      place(capture, target, target.uw_time);
      entries.push_back(planned(front, terminal));
      if (!blank) entries[0].kbits = 16'(UNLISTED_K);
      entries.push_back(entry_of(target.uw_time - lead, lead + 200, 0, 1024, terminal + 1));

      close_capture(capture, last_time);
      model.capture_end = last_time;
      log_event("capture_end", last_time);
      commit_entries(entries, capture.bursts);
      if (blank) set_outcome(expected[expected.size()-2], ERH_OUTCOME_NOT_DETECTED);
      else if (expected[expected.size()-2].outcome != ERH_OUTCOME_REJECTED)
        fail("test setup: the entry with an unlisted size is not predicted rejected");
      driver.busy = 1;
      fork
        driver.play(capture);
      join_none
      collect();
      wait_driver();
      model.end_capture(last_time);
      log_event("capture_done", last_time);

      if (failures + host.errors == failed_before) begin
        passed++;
        $display("case MODCOD %0d K %0d, %s: next burst found at its UW and decoded", modcod,
                 kbits, how);
      end else begin
        $display(
            "case MODCOD %0d K %0d at 10 dB, %s, aperture opening %0d samples early: %0d checks failed above",
            modcod, kbits, how, lead, failures + host.errors - failed_before);
      end
    endtask

    task test_payload_in_next_aperture();
      int modcods[3] = '{0, 6, 10};
      int sizes[3] = '{1024, 2048, 2048};
      int cases;
      int passed;

      if (!$value$plusargs("ERH_CASES=%d", cases)) cases = 6;
      enable_block();
      settle_floor(LEAD_IN);
      passed = 0;
      for (int n = 0; n < cases; n++)
        next_aperture_case(modcods[(n/2)%3], sizes[(n/2)%3], n % 2 == 1, 1000, 2 * n, passed);
      $display("%0d of %0d cases passed", passed, cases);
      check_counters();
    endtask

    // iteration cap and early stop

    // a clean block stops after half-iteration 2, when decoder 1 agrees with decoder 2
    task clean_stop(int modcod, int kbits, real esn0_db, bit wrong_crc = 0);
      demand_iterations = wrong_crc ? 2 * model.iter_cap : 3;
      burst_alone(make_burst(modcod, kbits, esn0_db, 0.02 * (rng.uniform() - 0.5), rng.uniform(),
                             wrong_crc), int'(rng.below(80)));
      demand_iterations = 0;
    endtask

    task test_early_stop();
      enable_block();
      settle_floor(LEAD_IN);
      verbose_iterations = 1;
      clean_stop(0, 1024, 14.0);
      clean_stop(3, 2048, 14.0);
      clean_stop(6, 1024, 16.0);
      clean_stop(10, 2048, 16.0);

      // agreeing halves without a CRC pass run to the cap
      clean_stop(0, 1024, 14.0, 1);
      clean_stop(10, 2048, 16.0, 1);

      // near the waterfall any count the rule allows
      single_burst(0, 1024, 2.0, 0.005, 40, rng.uniform());
      single_burst(5, 1024, 7.0, -0.005, 40, rng.uniform());
      check_counters();
    endtask

    // CRC-failed burst, whose count is exactly twice the intended cap
    task cap_case(int modcod, int kbits, real esn0_db, int cap);
      demand_iterations = 2 * cap;
      burst_alone(make_burst(modcod, kbits, esn0_db, 0.01 * (rng.uniform() - 0.5), rng.uniform(), 1),
                  int'(rng.below(80)));
      demand_iterations = 0;
    endtask

    // Margins sit at least 1 dB inside their table span, so an Es/N0 estimate within
    // 1 dB of the truth selects the intended cap.
    task test_margin_caps();
      enable_block();
      settle_floor(LEAD_IN);
      verbose_iterations = 1;
      write_iter_cap(6, 1);
      write_threshold(0, 7.0);
      write_threshold(6, 9.0);
      for (int i = 0; i < MARGIN_ENTRIES; i++)
        write_margin(i, (i < 3) ? 0 : (i < 8) ? 2 : (i < 12) ? 3 : 31);

      cap_case(0, 512, 13.0, 6);
      cap_case(0, 512, 4.0, 1);
      cap_case(0, 512, 8.0, 2);
      cap_case(6, 1024, 12.0, 3);
      single_burst(0, 512, 13.0, 0.01, 40, rng.uniform());
      single_burst(6, 1024, 16.0, -0.01, 40, rng.uniform());

      // a new threshold applies from the next block, to its own MODCOD only
      write_threshold(0, -2.0);
      cap_case(0, 512, 4.0, 6);
      cap_case(6, 1024, 12.0, 3);

      // one full iteration leaves nothing to check
      write_iter_cap(0, 1);
      cap_case(0, 512, 11.0, 1);
      demand_iterations = 2;
      single_burst(0, 512, 11.0, 0.0, 40, rng.uniform());
      demand_iterations = 0;
      check_counters();
    endtask

    task test_no_stop();
      enable_block();
      settle_floor(LEAD_IN);
      verbose_iterations = 1;
      write_iter_cap(5, 0);
      demand_iterations = 10;
      single_burst(0, 1024, 14.0, 0.01, 40, rng.uniform());
      single_burst(10, 2048, 16.0, -0.01, 40, rng.uniform());

      for (int i = 0; i < MARGIN_ENTRIES; i++) write_margin(i, 3);
      demand_iterations = 6;
      single_burst(0, 1024, 14.0, 0.0, 40, rng.uniform());
      demand_iterations = 0;

      write_iter_cap(5, 1);
      clean_stop(0, 1024, 14.0);
      check_counters();
    endtask

    // aperture corners

    // burst whose UW lies lead samples after the aperture start
    task aperture_case(int aplen, int lead, real delay, int terminal);
      erh_capture capture;
      erh_burst burst;
      erh_entry entries[$];
      longint base;
      longint uw_time;
      longint last_time;

      base = driver.accepted;
      burst = make_burst(0, 256, 10.0, 0.01 * (rng.uniform() - 0.5), delay);
      uw_time = base + 300 + lead;
      last_time = uw_time + burst.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, burst, uw_time);
      entries.push_back(entry_of(uw_time - lead, aplen, 0, 256, terminal));
      run_capture(capture, entries, last_time);
    endtask

    task test_aperture_edges();
      enable_block();
      settle_floor(LEAD_IN);
      aperture_case(128, 0, 0.3, 1);
      aperture_case(128, 127, 0.3, 2);
      aperture_case(128, 127, 0.7, 3);
      aperture_case(1, 0, 0.4, 4);
      aperture_case(2, 1, 0.6, 5);
      aperture_case(ERH_APERTURE_MAX, ERH_APERTURE_MAX - 1, 0.5, 6);
      check_counters();
    endtask

    // abutting apertures

    localparam int ABUT_COMMIT_LEAD = 1500;
    localparam real ABUT_MARGIN_DB = 8.0;
    localparam real ABUT_NOISE_RMS = 40.0;

    // Entry A ends at the boundary where entry B starts, and the burst's first UW symbol is centred
    // offset samples after the boundary. Each entry is committed ABUT_COMMIT_LEAD samples before its
    // START, A first, while the capture plays.
    task abut_case(longint start, int first_length, int second_length, int first_modcod, int modcod, int kbits,
                   real esn0_db, real freq, real offset, int terminal);
      erh_capture capture;
      erh_burst burst;
      erh_entry first[$];
      erh_entry second[$];
      longint base;
      longint boundary;
      longint last_time;

      base = driver.accepted;
      boundary = start + first_length;
      if (start - ABUT_COMMIT_LEAD < base) fail("test setup: entry A falls due before its capture plays");
      burst = make_burst(modcod, kbits, esn0_db, freq, offset - $floor(offset));
      last_time = boundary + second_length + burst.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, burst, boundary + longint'($floor(offset)));
      first.push_back(entry_of(start, first_length, first_modcod, kbits, terminal));
      second.push_back(entry_of(boundary, second_length, modcod, kbits, terminal + 1));
      $display("case A %0d + %0d MODCOD %0d, B %0d + %0d MODCOD %0d, K %0d at %.1f dB, UW centred at %.3f",
               start, first_length, first_modcod, boundary, second_length, modcod, kbits, esn0_db, burst.centre());
      close_capture(capture, last_time);
      model.capture_end = last_time;
      log_event("capture_end", last_time);
      driver.busy = 1;
      fork
        driver.play(capture);
      join_none
      wait (driver.accepted >= start - ABUT_COMMIT_LEAD);
      commit_entries(first, capture.bursts);
      wait (driver.accepted >= boundary - ABUT_COMMIT_LEAD);
      commit_entries(second, capture.bursts);
      collect();
      wait_driver();
      model.end_capture(last_time);
      log_event("capture_done", last_time);
    endtask

    // a random pair whose burst lies about 8 dB above its decoding threshold
    task abut_random(real offset, int terminal);
      int modcod;
      modcod = int'(rng.below(ERH_MODCOD_COUNT));
      abut_case(driver.accepted + ABUT_COMMIT_LEAD + 500 + longint'(rng.below(2000)), 32 + int'(rng.below(600)),
                32 + int'(rng.below(600)), offset < 0.0 ? modcod : int'(rng.below(ERH_MODCOD_COUNT)), modcod,
                rng.coin() ? 256 : 512, traffic_threshold_db(modcod) + ABUT_MARGIN_DB, 0.04 * (rng.uniform() - 0.5),
                offset, terminal);
    endtask

    // Noise of ABUT_NOISE_RMS a component from reset, FLOOR_INIT at its filter output power and CTRL
    // enabling the block alone. A UW that starts at the boundary or after it belongs to B, one that
    // starts before it to A, and either is reported at the sample before its centre.
    task test_aperture_abut();
      int floor_init;
      noise_rms = ABUT_NOISE_RMS * $sqrt(2.0);
      reset_and_forget();
      floor_init = int'(2.0 * ABUT_NOISE_RMS * ABUT_NOISE_RMS * FILTER_POWER_GAIN);
      host.write_ok(ERH_REG_FLOOR_INIT, 32'(floor_init));
      enable_block();
      demand_exact_uw = 1;
      if (seed == 1) begin
        abut_case(13006, 370, 262, 0, 11, 256, 21.2, 0.0199, 0.22, 16'h0ab0);
      end else begin
        for (int n = 0; n < 3; n++) abut_random(0.15 + 0.1 * rng.uniform(), 16'h0ab0 + 2 * n);
      end
      abut_random(-0.3, 16'h0abe);
      demand_exact_uw = 0;
      check_counters();
    endtask

    // short apertures

    // the synchronizer's own bench holds its timing to 0.2 sample of the truth (synchronizer
    // specification, section Verification), tighter than the 0.25 of the other directed tests
    localparam real SHORT_TIMING_BOUND = 0.2;

    task short_setup();
      noise_rms = ABUT_NOISE_RMS * $sqrt(2.0);
      reset_and_forget();
      host.write_ok(ERH_REG_FLOOR_INIT, 32'(int'(2.0 * ABUT_NOISE_RMS * ABUT_NOISE_RMS * FILTER_POWER_GAIN)));
      enable_block();
    endtask

    // The entries are committed with one PLAN_PROD write ABUT_COMMIT_LEAD samples before the first
    // START, and the burst, in the format of the last entry, has its first UW symbol centred offset
    // samples after that entry's START.
    task short_chain(erh_entry entries[$], real esn0_db, real freq, real offset);
      erh_capture capture;
      erh_burst burst;
      erh_entry last;
      longint base;
      longint last_time;
      string line;

      base = driver.accepted;
      last = entries[entries.size()-1];
      if (longint'(entries[0].start) - ABUT_COMMIT_LEAD < base)
        fail("test setup: the first entry falls due before its capture plays");
      burst = make_burst(int'(last.modcod), int'(last.kbits), esn0_db, freq, offset - $floor(offset));
      last_time = longint'(last.start) + longint'(last.aplen) + burst.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, burst, longint'(last.start) + longint'($floor(offset)));

      line = "case";
      foreach (entries[n])
        line = {line, $sformatf(" %0d + %0d MODCOD %0d,", entries[n].start, entries[n].aplen, entries[n].modcod)};
      $display("%s K %0d at %.1f dB, offset %.4f, UW centred at %.3f", line, last.kbits, esn0_db, freq,
               burst.centre());

      close_capture(capture, last_time);
      model.capture_end = last_time;
      log_event("capture_end", last_time);
      driver.busy = 1;
      fork
        driver.play(capture);
      join_none
      wait (driver.accepted >= longint'(entries[0].start) - ABUT_COMMIT_LEAD);
      commit_entries(entries, capture.bursts);
      collect();
      wait_driver();
      model.end_capture(last_time);
      log_event("capture_done", last_time);
    endtask

    // Z, A and B abut, A of one sample, and the UW lies just after B's START
    task test_short_aperture();
      erh_entry entries[$];
      demand_exact_uw = 1;
      demand_timing_bound = SHORT_TIMING_BOUND;

      short_setup();
      entries.push_back(entry_of(12351, 249, 9, 256, 16'h0b00));
      entries.push_back(entry_of(12600, 1, 10, 256, 16'h0b01));
      entries.push_back(entry_of(12601, 264, 8, 256, 16'h0b02));
      short_chain(entries, 19.0, -0.0217, 0.17);
      check_counters();

      short_setup();
      entries.delete();
      entries.push_back(entry_of(12299, 417, 6, 256, 16'h0b10));
      entries.push_back(entry_of(12716, 1, 7, 256, 16'h0b11));
      entries.push_back(entry_of(12717, 137, 5, 256, 16'h0b12));
      short_chain(entries, 13.5, -0.0191, 0.24);
      check_counters();

      demand_timing_bound = 0.0;
      demand_exact_uw = 0;
    endtask

    // Z of 100 to 500 samples, then A of one sample (kind 0), A of 2 to 6 samples (kind 1), A and an
    // entry rejected for its MODCOD (kind 2) or two or three one-sample entries (kind 3), then B of 100
    // to 300 samples with the burst 8 dB above its decoding threshold. The UW is centred 0.17 to 0.8
    // sample after B's START, clear of the band around the boundary where either entry may take it.
    task short_random(int kind, int terminal);
      erh_entry entries[$];
      longint start;
      int kbits;
      int modcod;
      int shorts;

      kbits = rng.coin() ? 256 : 512;
      modcod = int'(rng.below(ERH_MODCOD_COUNT));
      start = driver.accepted + ABUT_COMMIT_LEAD + 500 + longint'(rng.below(2000));
      entries.push_back(entry_of(start, 100 + int'(rng.below(401)), int'(rng.below(ERH_MODCOD_COUNT)), kbits,
                                 terminal));
      start += entries[0].aplen;

      shorts = (kind == 3) ? 2 + int'(rng.below(2)) : 1;
      for (int n = 0; n < shorts; n++) begin
        entries.push_back(entry_of(start, (kind == 1) ? 2 + int'(rng.below(5)) : 1,
                                   int'(rng.below(ERH_MODCOD_COUNT)), kbits, terminal + entries.size()));
        start += entries[entries.size()-1].aplen;
      end
      if (kind == 2)
        entries.push_back(entry_of(start, 1 + int'(rng.below(300)),
                                   ERH_MODCOD_COUNT + int'(rng.below(16 - ERH_MODCOD_COUNT)), kbits,
                                   terminal + entries.size()));

      entries.push_back(entry_of(start, 100 + int'(rng.below(201)), modcod, kbits, terminal + entries.size()));
      short_chain(entries, traffic_threshold_db(modcod) + ABUT_MARGIN_DB, 0.04 * (rng.uniform() - 0.5),
                  0.17 + 0.63 * rng.uniform());
    endtask

    task test_short_aperture_random();
      int triples;
      if (!$value$plusargs("ERH_CASES=%d", triples)) triples = 8;
      short_setup();
      demand_exact_uw = 1;
      for (int n = 0; n < triples; n++) short_random(n % 4, 16'h0b20 + 8 * n);
      demand_exact_uw = 0;
      check_counters();
    endtask

    // entries nested inside an earlier aperture

    // the plan model must give not detected to every entry of the chain but the last, which decodes
    function void check_nested_prediction(int count);
      for (int n = history.size() - count; n < history.size(); n++) begin
        bit [2:0] intended;
        intended = (n == history.size() - 1) ? ERH_OUTCOME_DECODED : ERH_OUTCOME_NOT_DETECTED;
        if (history[n].outcome != intended)
          fail($sformatf("test setup: the plan model gives slot %0d outcome %0d, the chain intends %0d",
                         history[n].entry.slot, history[n].outcome, intended));
      end
    endfunction

    task nested_case(erh_entry entries[$], real esn0_db, real freq, real offset);
      short_setup();
      short_chain(entries, esn0_db, freq, offset);
      check_nested_prediction(entries.size());
      check_counters();
    endtask

    // Z ends where B starts, and the entries between them lie wholly inside Z
    task test_nested_entries();
      erh_entry entries[$];
      demand_exact_uw = 1;
      demand_timing_bound = SHORT_TIMING_BOUND;

      entries.push_back(entry_of(17512, 706, 3, 256, 16'h0c00));
      entries.push_back(entry_of(17666, 42, 11, 256, 16'h0c01));
      entries.push_back(entry_of(18218, 1, 2, 256, 16'h0c02));
      nested_case(entries, 12.0, -0.0123, 0.58);

      entries.delete();
      entries.push_back(entry_of(15129, 1122, 1, 256, 16'h0c10));
      entries.push_back(entry_of(15837, 7, 8, 256, 16'h0c11));
      entries.push_back(entry_of(15878, 61, 7, 256, 16'h0c12));
      entries.push_back(entry_of(15889, 68, 8, 256, 16'h0c13));
      entries.push_back(entry_of(16251, 162, 0, 256, 16'h0c14));
      nested_case(entries, 8.4, 0.0143, 0.66);

      entries.delete();
      entries.push_back(entry_of(12145, 1023, 8, 256, 16'h0c20));
      entries.push_back(entry_of(12817, 23, 9, 256, 16'h0c21));
      entries.push_back(entry_of(13168, 94, 7, 256, 16'h0c22));
      nested_case(entries, 17.5, 0.0173, 0.20);

      entries.delete();
      entries.push_back(entry_of(22141, 1271, 10, 256, 16'h0c30));
      entries.push_back(entry_of(22823, 98, 1, 256, 16'h0c31));
      entries.push_back(entry_of(23412, 53, 9, 256, 16'h0c32));
      nested_case(entries, 18.5, 0.0139, 0.69);

      demand_timing_bound = 0.0;
      demand_exact_uw = 0;
    endtask

    // Z of 300 to 1,500 samples, one to three entries nested inside it in START order, then B at Z's
    // end with APLEN 1 or 2 to 300 and the burst 8 dB above its decoding threshold. In a tight chain
    // the nested apertures end 0 to 5 samples short of Z's end, at most two of them on it or one
    // sample short of it. The UW is centred 0.17 to 0.25 sample after B's START, or 0.35 to 0.8 with
    // near_start clear.
    task nested_random(bit tight, bit near_start, int terminal);
      erh_entry entries[$];
      longint starts[$];
      longint first;
      longint finish;
      longint aperture_end;
      int nested;
      int edges;
      int modcod;
      int kbits;
      int length;
      real freq;
      real offset;

      first = driver.accepted + ABUT_COMMIT_LEAD + 500 + longint'(rng.below(2000));
      finish = first + 300 + longint'(rng.below(1201));
      modcod = int'(rng.below(ERH_MODCOD_COUNT));
      kbits = rng.coin() ? 256 : 512;
      entries.push_back(entry_of(first, int'(finish - first), modcod, kbits, terminal));

      // distinct STARTs from Z's START + 1 to Z's end - 9, in rising order
      nested = 1 + int'(rng.below(3));
      while (starts.size() < nested) begin
        longint candidate;
        int at;
        bit taken;
        candidate = first + 1 + longint'(rng.below(int'(finish - first) - 9));
        taken = 0;
        foreach (starts[n]) if (starts[n] == candidate) taken = 1;
        if (taken) continue;
        at = 0;
        while (at < starts.size() && starts[at] < candidate) at++;
        starts.insert(at, candidate);
      end

      edges = 0;
      foreach (starts[n]) begin
        if (tight) begin
          aperture_end = finish - longint'(rng.below(6));
          if (n == nested - 1 && edges < 2) aperture_end = finish - longint'(rng.below(2));
          if (aperture_end >= finish - 1) begin
            if (edges == 2) aperture_end = finish - 2 - longint'(rng.below(4));
            else edges++;
          end
        end else begin
          aperture_end = starts[n] + 1 + longint'(rng.below(int'(finish - 6 - starts[n])));
        end
        modcod = int'(rng.below(ERH_MODCOD_COUNT));
        kbits = rng.coin() ? 256 : 512;
        entries.push_back(entry_of(starts[n], int'(aperture_end - starts[n]), modcod, kbits,
                                   terminal + entries.size()));
      end

      modcod = int'(rng.below(ERH_MODCOD_COUNT));
      kbits = rng.coin() ? 256 : 512;
      length = rng.coin() ? 1 : 2 + int'(rng.below(299));
      entries.push_back(entry_of(finish, length, modcod, kbits, terminal + entries.size()));
      freq = 0.04 * (rng.uniform() - 0.5);
      offset = near_start ? 0.17 + 0.08 * rng.uniform() : 0.35 + 0.45 * rng.uniform();
      short_chain(entries, traffic_threshold_db(modcod) + ABUT_MARGIN_DB, freq, offset);
      check_nested_prediction(entries.size());
    endtask

    task test_nested_entries_random();
      int chains;
      if (!$value$plusargs("ERH_CASES=%d", chains)) chains = 8;
      short_setup();
      demand_exact_uw = 1;
      for (int n = 0; n < chains; n++) nested_random(n % 2 == 1, (n / 2) % 2 == 0, 16'h0c40 + 8 * n);
      demand_exact_uw = 0;
      check_counters();
    endtask

    // entries crowding the end of an earlier aperture

    // the plan model must reject every entry whose MODCOD is 12 or above for its MODCOD, decode the
    // last entry and give not detected to every other entry of the chain
    function void check_crowd_prediction(erh_entry entries[$]);
      int first;
      first = history.size() - entries.size();
      foreach (entries[n]) begin
        erh_expect want;
        bit [2:0] intended;
        bit [3:0] reason;
        want = history[first + n];
        reason = ERH_REASON_NONE;
        if (n == entries.size() - 1) intended = ERH_OUTCOME_DECODED;
        else if (entries[n].modcod >= ERH_MODCOD_COUNT) begin
          intended = ERH_OUTCOME_REJECTED;
          reason = ERH_REASON_MODCOD;
        end else intended = ERH_OUTCOME_NOT_DETECTED;
        if (want.outcome != intended || want.reason != reason)
          fail($sformatf("test setup: the plan model gives slot %0d outcome %0d reason %0d, the chain intends %0d %0d",
                         want.entry.slot, want.outcome, want.reason, intended, reason));
      end
    endfunction

    task crowd_case(erh_entry entries[$], real esn0_db, real freq, real offset);
      short_setup();
      short_chain(entries, esn0_db, freq, offset);
      check_crowd_prediction(entries);
      check_counters();
    endtask

    // Z ends at e where B starts, and the entries between them end in the last samples of Z
    task test_nested_crowd();
      erh_entry entries[$];
      demand_exact_uw = 1;
      demand_timing_bound = SHORT_TIMING_BOUND;

      // six nested entries ending at e - 2
      entries.push_back(entry_of(12322, 753, 3, 256, 16'h0d00));
      entries.push_back(entry_of(12417, 656, 5, 256, 16'h0d01));
      entries.push_back(entry_of(12630, 443, 8, 256, 16'h0d02));
      entries.push_back(entry_of(12852, 221, 8, 256, 16'h0d03));
      entries.push_back(entry_of(12928, 145, 11, 256, 16'h0d04));
      entries.push_back(entry_of(12939, 134, 5, 256, 16'h0d05));
      entries.push_back(entry_of(13001, 72, 2, 256, 16'h0d06));
      entries.push_back(entry_of(13075, 167, 2, 256, 16'h0d07));
      crowd_case(entries, 12.0, -0.0238, 0.17);

      // three nested entries ending at e - 2, four rejected for their MODCOD, B of one sample
      entries.delete();
      entries.push_back(entry_of(15999, 411, 0, 256, 16'h0d10));
      entries.push_back(entry_of(16042, 366, 2, 256, 16'h0d11));
      entries.push_back(entry_of(16066, 342, 8, 256, 16'h0d12));
      entries.push_back(entry_of(16206, 202, 6, 256, 16'h0d13));
      entries.push_back(entry_of(16222, 1, 13, 256, 16'h0d14));
      entries.push_back(entry_of(16247, 1, 12, 256, 16'h0d15));
      entries.push_back(entry_of(16294, 1, 12, 256, 16'h0d16));
      entries.push_back(entry_of(16314, 1, 15, 256, 16'h0d17));
      entries.push_back(entry_of(16410, 1, 11, 256, 16'h0d18));
      crowd_case(entries, 21.2, -0.0287, 0.18);

      // nested entries ending at e - 1, e and e - 1
      entries.delete();
      entries.push_back(entry_of(12158, 1223, 8, 256, 16'h0d20));
      entries.push_back(entry_of(12605, 775, 10, 256, 16'h0d21));
      entries.push_back(entry_of(12844, 537, 4, 256, 16'h0d22));
      entries.push_back(entry_of(12880, 500, 7, 256, 16'h0d23));
      entries.push_back(entry_of(13381, 68, 7, 256, 16'h0d24));
      crowd_case(entries, 17.5, 0.0254, 0.21);

      demand_timing_bound = 0.0;
      demand_exact_uw = 0;
    endtask

    // count distinct STARTs from low to high in rising order
    function void draw_starts(ref longint starts[$], input longint low, input longint high, input int count);
      starts.delete();
      if (high < low) return;
      if (count > int'(high - low + 1)) count = int'(high - low + 1);
      while (starts.size() < count) begin
        longint candidate;
        int at;
        bit taken;
        candidate = low + longint'(rng.below(int'(high - low + 1)));
        taken = 0;
        foreach (starts[n]) if (starts[n] == candidate) taken = 1;
        if (taken) continue;
        at = 0;
        while (at < starts.size() && starts[at] < candidate) at++;
        starts.insert(at, candidate);
      end
    endfunction

    // Entries at the given STARTs that end from close - 12 to close. Style 0 draws the ends evenly,
    // style 1 puts most of them on close - 2, close - 1 or close, and style 2 nests each entry inside
    // the one before it.
    function void add_crowd(ref erh_entry entries[$], input longint starts[$], input longint close,
                            input int style, input int kbits, input int terminal);
      longint previous;
      previous = close - longint'(rng.below(3));
      foreach (starts[n]) begin
        longint aperture_end;
        case (style)
          1: aperture_end = (rng.below(4) != 0) ? close - longint'(rng.below(3)) : close - longint'(rng.below(13));
          2: begin
            aperture_end = previous - longint'(rng.below(int'(previous - (close - 12)) + 1));
            previous = aperture_end;
          end
          default: aperture_end = close - longint'(rng.below(13));
        endcase
        entries.push_back(entry_of(starts[n], int'(aperture_end - starts[n]), int'(rng.below(ERH_MODCOD_COUNT)),
                                   kbits, terminal + entries.size()));
      end
    endfunction

    // Z of 400 to 1,500 samples ending at e with 0 to 12 entries nested inside it. Kinds 0, 1 and 2
    // draw their ends in styles 0, 1 and 2 of add_crowd. Kind 3 adds W, which starts inside Z after the
    // nested STARTs and ends 1 to 300 samples after e, with 1 to 12 entries nested inside W, and B
    // then starts at the end of W. Up to four entries rejected for their MODCOD may follow, then B
    // with APLEN 1 or 2 to 300 and its burst 8 dB above its decoding threshold.
    task crowd_random(int kind, bit near_start, int terminal);
      erh_entry entries[$];
      longint starts[$];
      longint first;
      longint finish;
      longint close;
      longint lowest;
      int kbits;
      int modcod;
      int count;
      int length;
      int abutted;
      int edges;
      real freq;
      real offset;

      kbits = rng.coin() ? 256 : 512;
      first = driver.accepted + ABUT_COMMIT_LEAD + 500 + longint'(rng.below(2000));
      finish = first + 400 + longint'(rng.below(1101));
      entries.push_back(entry_of(first, int'(finish - first), int'(rng.below(ERH_MODCOD_COUNT)), kbits, terminal));

      count = (kind == 1) ? 3 + int'(rng.below(10)) : int'(rng.below(13));
      draw_starts(starts, first + 1, finish - 13, count);
      add_crowd(entries, starts, finish, (kind == 3) ? int'(rng.below(3)) : kind, kbits, terminal);
      lowest = (starts.size() > 0) ? starts[starts.size()-1] + 1 : first + 1;
      close = finish;
      abutted = 0;

      // W across Z's end
      if (kind == 3) begin
        longint inner;
        inner = lowest + longint'(rng.below(int'(finish - lowest)));
        close = finish + 1 + longint'(rng.below(300));
        if (close < inner + 30) close = inner + 30;
        abutted = entries.size();
        entries.push_back(entry_of(inner, int'(close - inner), int'(rng.below(ERH_MODCOD_COUNT)), kbits,
                                   terminal + entries.size()));
        draw_starts(starts, inner + 1, close - 13, 1 + int'(rng.below(12)));
        add_crowd(entries, starts, close, int'(rng.below(3)), kbits, terminal);
        lowest = starts[starts.size()-1] + 1;
      end

      // entries rejected for their MODCOD
      count = rng.coin() ? 0 : 1 + int'(rng.below(4));
      draw_starts(starts, lowest, close - 1, count);
      foreach (starts[n])
        entries.push_back(entry_of(starts[n], rng.coin() ? 1 : 1 + int'(rng.below(int'(close - starts[n]))),
                                   ERH_MODCOD_COUNT + int'(rng.below(16 - ERH_MODCOD_COUNT)), kbits,
                                   terminal + entries.size()));

      modcod = int'(rng.below(ERH_MODCOD_COUNT));
      length = rng.coin() ? 1 : 2 + int'(rng.below(299));
      entries.push_back(entry_of(close, length, modcod, kbits, terminal + entries.size()));
      edges = 0;
      for (int n = abutted + 1; n < entries.size() - 1; n++)
        if (entries[n].modcod < ERH_MODCOD_COUNT
            && longint'(entries[n].start) + longint'(entries[n].aplen) >= close - 1)
          edges++;
      $display("%0d entries between the aperture ending at %0d and B end at %0d or %0d", edges, close,
               close - 1, close);
      freq = 0.06 * (rng.uniform() - 0.5);
      offset = near_start ? 0.17 + 0.08 * rng.uniform() : 0.35 + 0.45 * rng.uniform();
      short_chain(entries, traffic_threshold_db(modcod) + ABUT_MARGIN_DB, freq, offset);
      check_crowd_prediction(entries);
    endtask

    task test_nested_crowd_random();
      int chains;
      if (!$value$plusargs("ERH_CASES=%d", chains)) chains = 16;
      short_setup();
      demand_exact_uw = 1;
      for (int n = 0; n < chains; n++) crowd_random(n % 4, (n / 4) % 2 == 0, 16'h0e00 + 32 * n);
      demand_exact_uw = 0;
      check_counters();
    endtask

    // entries read again behind an aperture that closes early

    function erh_burst planned_burst(int modcod, int kbits, longint uw_time, real delay, real freq);
      erh_burst burst;
      burst = make_burst(modcod, kbits, traffic_threshold_db(modcod) + ABUT_MARGIN_DB, freq, delay);
      burst.uw_time = uw_time;
      return burst;
    endfunction

    // inserts the entry behind those with the same or an earlier START, with the burst it must decode
    function void nest(ref erh_entry entries[$], ref erh_burst carried[$], input erh_entry entry,
                       input erh_burst burst = null);
      int at;
      at = entries.size();
      while (at > 0 && entries[at-1].start > entry.start) at--;
      entries.insert(at, entry);
      carried.insert(at, burst);
    endfunction

    function void predict_entry(erh_entry entry, erh_burst bursts[$]);
      erh_expect prediction;
      entry.commit_time = driver.accepted;
      prediction = model.predict(entry, bursts, entry.commit_time);
      if (model.problem != "") fail({"test setup: ", model.problem});
      model.problem = "";
      expected.push_back(prediction);
      history.push_back(prediction);
      log_entry(prediction);
    endfunction

    // The entries are committed with one PLAN_PROD write ABUT_COMMIT_LEAD samples before the first
    // START. With cut at -1 every burst lies in one capture. Otherwise the first capture ends with
    // tlast on sample cut and the next one starts gap clocks later.
    task reread_chain(erh_entry entries[$], erh_burst carried[$], longint cut, int gap);
      erh_capture first;
      erh_capture second;
      erh_burst early[$];
      erh_burst bursts[$];
      longint base;
      longint last_time;
      string line;

      base = driver.accepted;
      if (longint'(entries[0].start) - ABUT_COMMIT_LEAD < base)
        fail("test setup: the first entry falls due before its capture plays");

      // bursts in time order
      last_time = 0;
      foreach (entries[n]) begin
        longint reach;
        reach = longint'(entries[n].start) + longint'(entries[n].aplen) + TRAILER;
        if (reach > last_time) last_time = reach;
        if (carried[n] != null) begin
          int at;
          reach = carried[n].uw_time + carried[n].length + TRAILER;
          if (reach > last_time) last_time = reach;
          at = bursts.size();
          while (at > 0 && bursts[at-1].uw_time > carried[n].uw_time) at--;
          bursts.insert(at, carried[n]);
        end
      end

      line = "case";
      foreach (entries[n]) begin
        line = {line, $sformatf(" %0d + %0d MODCOD %0d", entries[n].start, entries[n].aplen,
                                entries[n].modcod)};
        if (carried[n] != null)
          line = {line, $sformatf(" (K %0d, UW centred at %.3f)", carried[n].k, carried[n].centre())};
        line = {line, ","};
      end
      if (cut >= 0) line = {line, $sformatf(" tlast on %0d, next capture %0d clocks later", cut, gap)};
      $display("%s", line);

      if (cut < 0) begin
        first = make_capture(int'(last_time - base + 1), base);
        foreach (bursts[n]) place(first, bursts[n], bursts[n].uw_time);
        early = bursts;
        close_capture(first, last_time);
      end else begin
        first = make_capture(int'(cut - base + 1), base);
        second = make_capture(int'(last_time - cut), cut + 1);
        foreach (bursts[n]) begin
          if (bursts[n].uw_time + bursts[n].length + ERH_FILTER_TAIL - 1 <= cut) begin
            place(first, bursts[n], bursts[n].uw_time);
            early.push_back(bursts[n]);
          end else if (bursts[n].uw_time - RRC_HALF > cut) begin
            place(second, bursts[n], bursts[n].uw_time);
          end else begin
            fail($sformatf("test setup: burst at %0d crosses tlast on %0d", bursts[n].uw_time, cut));
          end
        end
        close_capture(first, cut);
        close_capture(second, last_time);
      end
      model.capture_end = (cut < 0) ? last_time : cut;
      log_event("capture_end", model.capture_end);

      driver.busy = 1;
      fork
        begin
          driver.play(first);
          if (second != null) begin
            driver.busy = 1;
            repeat (gap) @(posedge clk);
            driver.play(second);
          end
        end
      join_none
      wait (driver.accepted >= longint'(entries[0].start) - ABUT_COMMIT_LEAD);
      foreach (entries[n]) begin
        entries[n].slot = next_slot % ERH_RING_DEPTH;
        write_entry(entries[n], entries[n].slot);
        next_slot++;
      end
      host.write_ok(ERH_REG_PLAN_PROD, 32'(next_slot % (2 * ERH_RING_DEPTH)));

      // The plan model does not close an aperture at tlast, so Z is judged on the bursts of its own
      // capture and the entries behind it after the capture end has moved the bound back.
      predict_entry(entries[0], early);
      if (cut >= 0) begin
        model.end_capture(cut);
        log_event("capture_done", cut);
        model.capture_end = last_time;
        log_event("capture_end", last_time);
      end
      for (int n = 1; n < entries.size(); n++) predict_entry(entries[n], bursts);

      collect();
      wait_driver();
      model.end_capture(last_time);
      log_event("capture_done", last_time);
    endtask

    // the plan model must give each burst to the entry it was planned for, reject the entries whose
    // MODCOD is 12 or above for their MODCOD and find nothing for the others
    function void check_reread_prediction(erh_entry entries[$], erh_burst carried[$]);
      int first;
      first = history.size() - entries.size();
      foreach (entries[n]) begin
        erh_expect want;
        bit [2:0] intended;
        bit [3:0] reason;
        want = history[first + n];
        reason = ERH_REASON_NONE;
        if (entries[n].modcod >= ERH_MODCOD_COUNT) begin
          intended = ERH_OUTCOME_REJECTED;
          reason = ERH_REASON_MODCOD;
        end else if (carried[n] != null) intended = ERH_OUTCOME_DECODED;
        else intended = ERH_OUTCOME_NOT_DETECTED;
        if (want.outcome != intended || want.reason != reason || want.burst != carried[n])
          fail($sformatf("test setup: the plan model gives slot %0d outcome %0d reason %0d%s, the chain intends %0d %0d",
                         want.entry.slot, want.outcome, want.reason,
                         (want.burst != carried[n]) ? " with another burst" : "", intended, reason));
      end
    endfunction

    task reread_case(erh_entry entries[$], erh_burst carried[$], longint cut, int gap, int terminal);
      short_setup();
      foreach (entries[n]) entries[n].terminal = 16'(terminal + n);
      reread_chain(entries, carried, cut, gap);
      check_reread_prediction(entries, carried);
      check_counters();
    endtask

    // Z closes early by a detection or by tlast, and every entry inside it is read again
    task test_nested_reread();
      erh_entry entries[$];
      erh_burst carried[$];
      demand_exact_uw = 1;
      demand_timing_bound = SHORT_TIMING_BOUND;

      // Z decodes 37 samples into its aperture, whose bound is 12,919
      nest(entries, carried, entry_of(12400, 2048, 3, 256), planned_burst(3, 256, 12437, 0.21, -0.0131));
      nest(entries, carried, entry_of(12405, 100, 5, 256));
      nest(entries, carried, entry_of(12410, 300, 8, 256));
      nest(entries, carried, entry_of(12602, 317, 1, 256));
      nest(entries, carried, entry_of(12800, 125, 11, 256));
      nest(entries, carried, entry_of(12935, 300, 6, 256), planned_burst(6, 256, 12935, 0.19, 0.0172));
      nest(entries, carried, entry_of(13000, 150, 9, 256));
      nest(entries, carried, entry_of(13100, 135, 4, 256));
      nest(entries, carried, entry_of(13400, 800, 2, 256));
      nest(entries, carried, entry_of(14000, 446, 10, 256));
      nest(entries, carried, entry_of(14448, 180, 7, 256), planned_burst(7, 256, 14448, 0.23, -0.0204));
      reread_case(entries, carried, -1, 0, 16'h0f00);

      // tlast on 13,000 inside Z, the next capture at once
      entries.delete();
      carried.delete();
      nest(entries, carried, entry_of(12300, 2048, 0, 256));
      nest(entries, carried, entry_of(12500, 541, 4, 256));
      nest(entries, carried, entry_of(12950, 50, 2, 256));
      nest(entries, carried, entry_of(13001, 40, 8, 256));
      nest(entries, carried, entry_of(13041, 500, 5, 256), planned_burst(5, 256, 13041, 0.20, 0.0118));
      nest(entries, carried, entry_of(13300, 241, 10, 256));
      nest(entries, carried, entry_of(13600, 700, 3, 256));
      nest(entries, carried, entry_of(14348, 200, 9, 256), planned_burst(9, 256, 14348, 0.23, -0.0157));
      reread_case(entries, carried, 13000, 0, 16'h0f10);

      // a detection with the bound on 16,886, one-sample entries rejected for their MODCOD among the
      // nested ones and B of one sample
      entries.delete();
      carried.delete();
      nest(entries, carried, entry_of(15600, 2048, 1, 512), planned_burst(1, 512, 15690, 0.62, 0.0093));
      nest(entries, carried, entry_of(15601, 1, 13, 256));
      nest(entries, carried, entry_of(15650, 200, 2, 256));
      nest(entries, carried, entry_of(15700, 1, 12, 256));
      nest(entries, carried, entry_of(15710, 1176, 7, 256));
      nest(entries, carried, entry_of(16000, 1, 15, 256));
      nest(entries, carried, entry_of(16300, 590, 3, 256));
      nest(entries, carried, entry_of(16900, 300, 10, 256), planned_burst(10, 256, 16920, 0.45, -0.0166));
      nest(entries, carried, entry_of(17000, 1, 14, 256));
      nest(entries, carried, entry_of(17050, 150, 0, 256));
      nest(entries, carried, entry_of(17300, 348, 8, 256));
      nest(entries, carried, entry_of(17400, 1, 12, 256));
      nest(entries, carried, entry_of(17648, 1, 11, 256), planned_burst(11, 256, 17648, 0.18, 0.0211));
      reread_case(entries, carried, -1, 0, 16'h0f20);

      // the same at a tlast on 13,200, the next capture 2,000 clocks later
      entries.delete();
      carried.delete();
      nest(entries, carried, entry_of(12200, 1900, 6, 256));
      nest(entries, carried, entry_of(12201, 1, 12, 256));
      nest(entries, carried, entry_of(12300, 950, 9, 256));
      nest(entries, carried, entry_of(13150, 1, 13, 256));
      nest(entries, carried, entry_of(13201, 1, 14, 256));
      nest(entries, carried, entry_of(13260, 400, 2, 512), planned_burst(2, 512, 13290, 0.55, -0.0122));
      nest(entries, carried, entry_of(13300, 1, 15, 256));
      nest(entries, carried, entry_of(13400, 260, 11, 256));
      nest(entries, carried, entry_of(13700, 400, 4, 256));
      nest(entries, carried, entry_of(14100, 300, 8, 256), planned_burst(8, 256, 14230, 0.20, 0.0147));
      reread_case(entries, carried, 13200, 2000, 16'h0f30);

      demand_timing_bound = 0.0;
      demand_exact_uw = 0;
    endtask

    function real reread_delay(bit near_start);
      return near_start ? 0.17 + 0.08 * rng.uniform() : 0.35 + 0.45 * rng.uniform();
    endfunction

    function int draw_below(longint limit);
      return int'(rng.below(int'(limit)));
    endfunction

    // an entry of a random valid format that holds no burst
    function erh_entry empty_entry(longint start, longint aperture_end);
      return entry_of(start, int'(aperture_end - start), int'(rng.below(ERH_MODCOD_COUNT)), rng.coin() ? 256 : 512);
    endfunction

    // Z of up to 2,048 samples with its burst 1 to 150 samples after its START, or with no burst and
    // cut by tlast (at_end). One to six entries inside Z end by N's START. N starts 8 to 120 samples
    // after Z's bound, or in the next capture, and holds its own burst at its START or up to 40
    // samples later. Up to three entries lie inside N and up to three more between N's end and Z's.
    // With rejects set, one to four entries rejected for their MODCOD lie among them. B starts at
    // Z's end and holds the last burst.
    task reread_random(bit at_end, bit rejects, bit near_start, int terminal);
      erh_entry entries[$];
      erh_burst carried[$];
      erh_burst burst;
      longint starts[$];
      longint first;
      longint finish;
      longint bound;
      longint cut;
      longint opening;
      longint closing;
      longint uw;
      longint aperture_end;
      int modcod;
      int kbits;
      int gap;

      first = driver.accepted + ABUT_COMMIT_LEAD + 500 + longint'(rng.below(2000));
      modcod = int'(rng.below(ERH_MODCOD_COUNT));
      kbits = rng.coin() ? 256 : 512;
      cut = -1;
      gap = 0;
      if (!at_end) begin
        uw = first + 1 + longint'(rng.below(150));
        burst = planned_burst(modcod, kbits, uw, reread_delay(near_start), 0.04 * (rng.uniform() - 0.5));
        bound = uw + burst.length;
        finish = bound + 100 + longint'(draw_below(first + ERH_APERTURE_MAX - bound - 99));
        nest(entries, carried, entry_of(first, int'(finish - first), modcod, kbits), burst);
        opening = bound + 8 + longint'(draw_below((finish - bound - 50 < 113) ? finish - bound - 50 : 113));
      end else begin
        finish = first + 1200 + longint'(rng.below(849));
        nest(entries, carried, entry_of(first, int'(finish - first), modcod, kbits));
        cut = first + 20 + longint'(draw_below((finish - first) / 2));
        bound = cut + 1;
        opening = cut + 1 + (rng.coin() ? 0 : 20 + longint'(rng.below(150)));
        if (opening > cut + 1) nest(entries, carried, empty_entry(cut + 1, cut + 2 + draw_below(opening - cut - 1)));
        gap = rng.coin() ? 0 : int'(rng.below(3000));
      end

      // inside Z ahead of N, a third of them ending on the bound or a sample either side of it
      draw_starts(starts, first + 1, at_end ? cut : opening - 1, 1 + int'(rng.below(6)));
      foreach (starts[n]) begin
        aperture_end = starts[n] + 1 + longint'(draw_below(opening - starts[n]));
        if (rng.below(3) == 0 && bound > starts[n] + 1) aperture_end = bound - 1 + longint'(rng.below(3));
        if (aperture_end > opening) aperture_end = opening;
        nest(entries, carried, empty_entry(starts[n], aperture_end));
      end

      // N
      uw = opening + (near_start ? 0 : longint'(rng.below(41)));
      if (at_end && uw <= cut + RRC_HALF) uw = cut + RRC_HALF + 1;
      closing = uw + 1 + longint'(draw_below(((finish - uw - 1 < 500) ? finish - uw - 1 : 500) + 1));
      modcod = int'(rng.below(ERH_MODCOD_COUNT));
      kbits = rng.coin() ? 256 : 512;
      burst = planned_burst(modcod, kbits, uw, reread_delay(near_start), 0.04 * (rng.uniform() - 0.5));
      nest(entries, carried, entry_of(opening, int'(closing - opening), modcod, kbits), burst);
      bound = uw + burst.length;

      // inside N, then between N's end and Z's
      draw_starts(starts, opening + 1, closing - 1, int'(rng.below(4)));
      foreach (starts[n])
        nest(entries, carried, empty_entry(starts[n], starts[n] + 1 + draw_below(closing - starts[n])));
      draw_starts(starts, closing, finish - 1, int'(rng.below(4)));
      foreach (starts[n])
        nest(entries, carried, empty_entry(starts[n], starts[n] + 1 + draw_below(finish - starts[n])));

      if (rejects) begin
        draw_starts(starts, first + 1, finish - 1, 1 + int'(rng.below(4)));
        foreach (starts[n])
          nest(entries, carried, entry_of(starts[n], rng.coin() ? 1 : 1 + int'(rng.below(300)),
                                          ERH_MODCOD_COUNT + int'(rng.below(16 - ERH_MODCOD_COUNT)), 256));
      end

      // B, with its UW after N's burst where that burst runs past Z's end
      if (bound <= finish) uw = finish + (near_start ? 0 : longint'(rng.below(41)));
      else uw = bound + 8 + longint'(rng.below(60));
      modcod = int'(rng.below(ERH_MODCOD_COUNT));
      kbits = rng.coin() ? 256 : 512;
      burst = planned_burst(modcod, kbits, uw, reread_delay(near_start), 0.04 * (rng.uniform() - 0.5));
      nest(entries, carried, entry_of(finish, int'(uw - finish) + 1 + int'(rng.below(300)), modcod, kbits), burst);

      foreach (entries[n]) entries[n].terminal = 16'(terminal + n);
      reread_chain(entries, carried, cut, gap);
      check_reread_prediction(entries, carried);
    endtask

    task test_nested_reread_random();
      int chains;
      if (!$value$plusargs("ERH_CASES=%d", chains)) chains = 16;
      short_setup();
      demand_exact_uw = 1;
      for (int n = 0; n < chains; n++)
        reread_random(n % 2 == 1, (n / 2) % 2 == 1, (n / 4) % 2 == 0, 16'h1000 + 32 * n);
      demand_exact_uw = 0;
      check_counters();
    endtask

    // entries read again after ENABLE returns or after a late rejection at the head

    // S(t) needs sample t + 139, so the search trails the input by at least that much. An entry whose
    // START lies REREAD_LEAD samples ahead of that limit when ENABLE is set, or when PLAN_PROD is
    // written into an idle plan, is still ahead of the search after the 20 or so clocks that the
    // write, the drop, the reads again and up to three late rejections at the head take.
    localparam int SEARCH_TRAIL = 139;
    localparam int REREAD_LEAD = 5;
    // the UW lies past the first two candidates, which an entry read again may miss
    localparam int REREAD_UW_AFTER = 2;

    erh_entry chain_entries[$];
    erh_burst chain_bursts[$];
    bit [2:0] chain_outcomes[$];
    bit [3:0] chain_reasons[$];

    function void chain_clear();
      chain_entries.delete();
      chain_bursts.delete();
      chain_outcomes.delete();
      chain_reasons.delete();
    endfunction

    function void chain_item(longint start, longint finish, int modcod, erh_burst burst, bit [2:0] outcome,
                             bit [3:0] reason = ERH_REASON_NONE);
      chain_entries.push_back(entry_of(start, int'(finish - start), modcod, 256));
      chain_bursts.push_back(burst);
      chain_outcomes.push_back(outcome);
      chain_reasons.push_back(reason);
    endfunction

    // a burst whose UW the plan must not lose, REREAD_UW_AFTER samples after START
    function erh_burst rearm_burst(int modcod, longint start, real delay, real freq);
      return planned_burst(modcod, 256, start + REREAD_UW_AFTER, delay, freq);
    endfunction

    // the report that the plan rules give an entry whose chain the plan model cannot follow
    function void expect_entry(erh_entry entry, erh_burst burst, bit [2:0] outcome, bit [3:0] reason);
      erh_expect want;
      want = new();
      want.entry = entry;
      want.burst = burst;
      want.outcome = outcome;
      want.reason = reason;
      want.iterations = 0;
      want.measured = (burst != null);
      if (outcome inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED}) begin
        want.iter_cap = model.iter_cap;
        want.iter_stop = model.iter_stop;
        want.threshold = model.modcod_thresh[entry.modcod];
        want.margins = model.margin_table;
      end
      expected.push_back(want);
      history.push_back(want);
      log_entry(want);
    endfunction

    function bit [31:0] chain_irq();
      bit [31:0] causes;
      causes = 32'(1 << ERH_IRQ_REPORT) | 32'(1 << ERH_IRQ_RING_EMPTY);
      foreach (chain_outcomes[n]) begin
        if (chain_outcomes[n] == ERH_OUTCOME_REJECTED) causes |= 32'(1 << ERH_IRQ_REJECTED);
        if (chain_outcomes[n] == ERH_OUTCOME_CRC_FAILED) causes |= 32'(1 << ERH_IRQ_CRC_FAILED);
        if (chain_outcomes[n] == ERH_OUTCOME_DROPPED) causes |= 32'(1 << ERH_IRQ_DROPPED);
      end
      return causes;
    endfunction

    // Every burst of the chain lies in one capture. The entry words are written ahead and PLAN_PROD
    // once commit_at samples have entered. ENABLE is cleared at off_at, while an entry is armed, and
    // set again at on_at, after it has resolved, unless they are negative. No entry from held on may
    // report while ENABLE is 0.
    task rearm_chain(longint commit_at, longint off_at, longint on_at, int held, int terminal);
      erh_capture capture;
      bit [31:0] status_word;
      longint base;
      longint last_time;
      longint entered;
      string line;

      base = driver.accepted;
      last_time = 0;
      foreach (chain_entries[n]) begin
        longint reach;
        reach = longint'(chain_entries[n].start) + longint'(chain_entries[n].aplen) + TRAILER;
        if (reach > last_time) last_time = reach;
        if (chain_bursts[n] != null) begin
          reach = chain_bursts[n].uw_time + chain_bursts[n].length + TRAILER;
          if (reach > last_time) last_time = reach;
        end
      end
      if (commit_at - 200 < base) fail("test setup: the chain is committed before its capture plays");
      begin
        longint clear;
        clear = 0;
        foreach (chain_bursts[n]) begin
          if (chain_bursts[n] == null) continue;
          if (chain_bursts[n].uw_time < clear)
            fail($sformatf("test setup: the burst at %0d starts under the one before it", chain_bursts[n].uw_time));
          clear = chain_bursts[n].uw_time + chain_bursts[n].length + 8;
        end
      end
      capture = make_capture(int'(last_time - base + 1), base);
      foreach (chain_bursts[n]) if (chain_bursts[n] != null) place(capture, chain_bursts[n], chain_bursts[n].uw_time);

      line = "case";
      foreach (chain_entries[n]) begin
        line = {line, $sformatf(" %0d + %0d MODCOD %0d", chain_entries[n].start, chain_entries[n].aplen,
                                chain_entries[n].modcod)};
        if (chain_bursts[n] != null) line = {line, $sformatf(" (UW centred at %.3f)", chain_bursts[n].centre())};
        line = {line, ","};
      end
      line = {line, $sformatf(" committed at %0d", commit_at)};
      if (off_at >= 0) line = {line, $sformatf(", ENABLE cleared at %0d and set at %0d", off_at, on_at)};
      $display("%s", line);

      close_capture(capture, last_time);
      model.capture_end = last_time;
      log_event("capture_end", last_time);
      driver.busy = 1;
      fork
        driver.play(capture);
      join_none

      // words ahead, PLAN_PROD on time
      wait (driver.accepted >= commit_at - 100);
      foreach (chain_entries[n]) begin
        chain_entries[n].terminal = 16'(terminal + n);
        chain_entries[n].slot = next_slot % ERH_RING_DEPTH;
        write_entry(chain_entries[n], chain_entries[n].slot);
        next_slot++;
      end
      if (driver.accepted >= commit_at) fail("test setup: entry words still written at the commit");
      wait (driver.accepted >= commit_at);
      host.write_ok(ERH_REG_PLAN_PROD, 32'(next_slot % (2 * ERH_RING_DEPTH)));
      entered = driver.accepted;
      if (entered > commit_at + 1) fail($sformatf("test setup: PLAN_PROD written with %0d samples entered", entered));
      foreach (chain_entries[n]) begin
        chain_entries[n].commit_time = entered;
        expect_entry(chain_entries[n], chain_bursts[n], chain_outcomes[n], chain_reasons[n]);
      end

      if (off_at >= 0) begin
        wait (driver.accepted >= off_at);
        host.write_ok(ERH_REG_CTRL, 32'h0);
        host.read_ok(ERH_REG_STATUS, status_word);
        if (!status_word[8]) fail($sformatf("no entry armed when ENABLE is cleared, STATUS %h", status_word));

        wait (driver.accepted >= on_at - 2);
        host.read_ok(ERH_REG_STATUS, status_word);
        if (status_word[8]) fail($sformatf("an entry armed while ENABLE is 0, STATUS %h", status_word));
        if (u_sink.packets.size() > held)
          fail($sformatf("%0d reports left while ENABLE is 0, at most %0d expected", u_sink.packets.size(), held));
        wait (driver.accepted >= on_at);
        host.write_ok(ERH_REG_CTRL, 32'h1);
        entered = driver.accepted;
        if (entered > on_at + 1) fail($sformatf("test setup: ENABLE set with %0d samples entered", entered));
      end

      collect();
      wait_driver();
      model.end_capture(last_time);
      log_event("capture_done", last_time);
    endtask

    task rearm_case(longint commit_at, longint off_at, longint on_at, int held, int terminal);
      bit [31:0] causes;
      short_setup();
      rearm_chain(commit_at, off_at, on_at, held, terminal);
      check_counters();
      causes = chain_irq();
      host.expect_read(ERH_REG_IRQ_STATUS, causes, '1, "IRQ_STATUS after the chain");
      host.write_ok(ERH_REG_IRQ_ENABLE, 32'(1 << ERH_IRQ_REJECTED));
      repeat (2) @(posedge clk);
      if (irq != causes[ERH_IRQ_REJECTED]) fail($sformatf("irq %0d with only REJECTED enabled", irq));
      chain_clear();
    endtask

    // Z is armed when ENABLE is cleared and resolves by its result while ENABLE is 0, and the entries
    // nested inside it are read again once ENABLE is set
    task test_rearm_enable();
      longint t0;
      longint on_at;
      demand_exact_uw = 1;
      demand_timing_bound = SHORT_TIMING_BOUND;

      // Z finds nothing, so its nested entries are late against its bound when read again, and E,
      // the first entry after them, starts just ahead of the search
      t0 = 12400;
      on_at = t0 + 1180;
      chain_clear();
      chain_item(t0, t0 + 1000, 3, null, ERH_OUTCOME_NOT_DETECTED);
      chain_item(t0 + 100, t0 + 300, 5, null, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
      chain_item(t0 + 400, t0 + 700, 8, null, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
      chain_item(t0 + 800, t0 + 1000, 2, null, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
      begin
        longint start;
        start = on_at - SEARCH_TRAIL + REREAD_LEAD;
        chain_item(start, start + 300, 9, rearm_burst(9, start, 0.21, 0.0137), ERH_OUTCOME_DECODED);
      end
      rearm_case(t0 - ABUT_COMMIT_LEAD, t0 - ABUT_COMMIT_LEAD + 100, on_at, 1, 16'h1200);

      // Z decodes 40 samples into its aperture and ENABLE returns under its burst, whose bound is
      // t0 + 708, so the entries read again are not late
      t0 = 15600;
      on_at = t0 + 420;
      chain_item(t0, t0 + 2048, 1, planned_burst(1, 256, t0 + 40, 0.62, 0.0091), ERH_OUTCOME_DECODED);
      chain_item(t0 + 5, t0 + 30, 4, null, ERH_OUTCOME_NOT_DETECTED);
      chain_item(t0 + 100, t0 + 400, 7, null, ERH_OUTCOME_NOT_DETECTED);
      chain_item(t0 + 760, t0 + 1200, 6, planned_burst(6, 256, t0 + 790, 0.30, -0.0162), ERH_OUTCOME_DECODED);
      chain_item(t0 + 1300, t0 + 2000, 10, null, ERH_OUTCOME_NOT_DETECTED);
      chain_item(t0 + 2048, t0 + 2348, 0, planned_burst(0, 256, t0 + 2060, 0.45, 0.0118), ERH_OUTCOME_DECODED);
      rearm_case(t0 - ABUT_COMMIT_LEAD, t0 - ABUT_COMMIT_LEAD + 100, on_at, 1, 16'h1210);

      // Z is offered behind A when ENABLE is cleared, so it is armed once A resolves and decodes its
      // burst with ENABLE 0, and the entries nested inside it are read again under its bound, t0 + 992
      t0 = 12300;
      on_at = t0 + 1100;
      chain_item(t0, t0 + 300, 7, null, ERH_OUTCOME_NOT_DETECTED);
      chain_item(t0 + 400, t0 + 1400, 6, planned_burst(6, 256, t0 + 600, 0.35, 0.0152), ERH_OUTCOME_DECODED);
      chain_item(t0 + 450, t0 + 500, 2, null, ERH_OUTCOME_NOT_DETECTED);
      chain_item(t0 + 1100, t0 + 1350, 8, rearm_burst(8, t0 + 1100, 0.24, -0.0117), ERH_OUTCOME_DECODED);
      chain_item(t0 + 1400, t0 + 1700, 11, planned_burst(11, 256, t0 + 1470, 0.55, 0.0205), ERH_OUTCOME_DECODED);
      rearm_case(t0 - ABUT_COMMIT_LEAD, t0 - ABUT_COMMIT_LEAD + 100, on_at, 2, 16'h1220);

      demand_timing_bound = 0.0;
      demand_exact_uw = 0;
    endtask

    // Z heads the queue with entries nested inside it when it is rejected as late, and the nested
    // entry whose START the search has not reached must still find its burst
    task test_rearm_late();
      longint t0;
      longint now;
      longint start;
      demand_exact_uw = 1;
      demand_timing_bound = SHORT_TIMING_BOUND;

      // Z committed into an idle plan after the search has passed its START, with no bound in force
      t0 = 12600;
      now = t0 + 740;
      start = now - SEARCH_TRAIL + REREAD_LEAD;
      chain_clear();
      chain_item(t0, t0 + 1200, 2, null, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
      chain_item(t0 + 50, t0 + 150, 11, null, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
      chain_item(t0 + 300, t0 + 650, 3, null, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
      chain_item(start, t0 + 1100, 8, rearm_burst(8, start, 0.20, -0.0148), ERH_OUTCOME_DECODED);
      chain_item(t0 + 1200, t0 + 1500, 5, planned_burst(5, 256, t0 + 1215, 0.50, 0.0171), ERH_OUTCOME_DECODED);
      rearm_case(now, -1, -1, 0, 16'h1300);

      // Z waits behind A when ENABLE is cleared, A resolves while ENABLE is 0, and Z is late against
      // A's bound once ENABLE is set. The entry nested inside A keeps Z from being offered, because an
      // offered entry that heads the queue when ENABLE falls would be armed once A resolves.
      t0 = 12300;
      now = t0 + 940;
      start = now - SEARCH_TRAIL + REREAD_LEAD;
      chain_item(t0, t0 + 300, 7, null, ERH_OUTCOME_NOT_DETECTED);
      chain_item(t0 + 100, t0 + 250, 3, null, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
      chain_item(t0 + 400, t0 + 1400, 4, null, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
      chain_item(t0 + 450, t0 + 500, 0, null, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
      chain_item(t0 + 600, t0 + 900, 9, null, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
      chain_item(start, t0 + 1300, 6, rearm_burst(6, start, 0.22, 0.0126), ERH_OUTCOME_DECODED);
      chain_item(t0 + 1400, t0 + 1700, 10, planned_burst(10, 256, t0 + 1410, 0.40, -0.0193), ERH_OUTCOME_DECODED);
      rearm_case(t0 - ABUT_COMMIT_LEAD, t0 - ABUT_COMMIT_LEAD + 100, now, 1, 16'h1310);

      demand_timing_bound = 0.0;
      demand_exact_uw = 0;
    endtask

    function int any_modcod();
      return int'(rng.below(ERH_MODCOD_COUNT));
    endfunction

    function erh_burst drawn_burst(int modcod, longint uw_time);
      return planned_burst(modcod, 256, uw_time, reread_delay(rng.coin()), 0.04 * (rng.uniform() - 0.5));
    endfunction

    // entries at the given STARTs whose ends rise strictly up to limit, so that none lies inside another
    function void add_rising(longint starts[$], longint limit, bit [2:0] outcome, bit [3:0] reason);
      longint previous;
      previous = 0;
      foreach (starts[n]) begin
        longint low;
        longint high;
        low = starts[n] + 1;
        if (previous + 1 > low) low = previous + 1;
        high = limit - longint'(starts.size() - 1 - n);
        previous = low + longint'(rng.below(int'(high - low + 1)));
        chain_item(starts[n], previous, any_modcod(), null, outcome, reason);
      end
    endfunction

    // the burst lies at most 40 samples into the entry and after the bound of the burst before it
    function void add_last(longint start, longint bound);
      longint uw;
      int modcod;
      modcod = any_modcod();
      uw = ((bound + 8 > start) ? bound + 8 : start) + longint'(rng.below(41));
      chain_item(start, uw + 1 + longint'(rng.below(300)), modcod, drawn_burst(modcod, uw), ERH_OUTCOME_DECODED);
    endfunction

    function longint burst_bound();
      for (int n = chain_bursts.size() - 1; n >= 0; n--)
        if (chain_bursts[n] != null) return chain_bursts[n].uw_time + chain_bursts[n].length;
      return 0;
    endfunction

    // Z of 800 to 2,048 samples ending at finish, the entries inside it that the search has passed when
    // the plan reaches them again at now, rejected as late, and the entry whose START lies just ahead
    // of the search, with its burst
    function void late_inside(longint first, longint finish, longint now);
      longint starts[$];
      longint start;
      longint close;
      int modcod;
      chain_item(first, finish, any_modcod(), null, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
      start = now - SEARCH_TRAIL + REREAD_LEAD;
      close = start + 3 + longint'(rng.below(int'((finish - start - 3 < 400) ? finish - start - 3 : 400) + 1));
      draw_starts(starts, first + 1, now - 200, 1 + int'(rng.below(3)));
      add_rising(starts, close - 1, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
      modcod = any_modcod();
      chain_item(start, close, modcod, rearm_burst(modcod, start, reread_delay(rng.coin()), 0.04 * (rng.uniform() - 0.5)),
                 ERH_OUTCOME_DECODED);
    endfunction

    // Kind 0: Z of 600 to 2,048 samples finds nothing and resolves while ENABLE is 0, one to four
    // entries inside it are late when read again, and E starts 0 to 3 samples later than in the
    // directed case. Kind 1: Z decodes a burst 1 to 150 samples into its aperture while ENABLE is 0,
    // ENABLE returns under that burst, one to three entries under the bound find nothing, and one
    // entry after the bound has its own burst. Kind 2: Z is committed into an idle plan after the
    // search has passed its START. Kind 3: Z waits behind A, whose aperture holds one or two entries
    // and ends while ENABLE is 0, and Z is late once ENABLE returns. B starts at Z's end, or at E's
    // end in kind 0, and holds the last burst.
    task rearm_random(int kind, int terminal);
      longint starts[$];
      longint first;
      longint finish;
      longint commit_at;
      longint off_at;
      longint on_at;
      longint now;
      int held;

      chain_clear();
      first = driver.accepted + ABUT_COMMIT_LEAD + 500 + longint'(rng.below(1000));
      commit_at = first - ABUT_COMMIT_LEAD;
      off_at = commit_at + 100;
      held = 1;
      case (kind)
        0: begin
          longint start;
          int modcod;
          finish = first + 600 + longint'(rng.below(1449));
          chain_item(first, finish, any_modcod(), null, ERH_OUTCOME_NOT_DETECTED);
          draw_starts(starts, first + 1, finish - 10, 1 + int'(rng.below(4)));
          add_rising(starts, finish, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
          on_at = finish + 170 + longint'(rng.below(200));
          start = on_at - SEARCH_TRAIL + REREAD_LEAD + longint'(rng.below(4));
          modcod = any_modcod();
          chain_item(start, start + 3 + longint'(rng.below(298)), modcod,
                     rearm_burst(modcod, start, reread_delay(rng.coin()), 0.04 * (rng.uniform() - 0.5)),
                     ERH_OUTCOME_DECODED);
        end
        1: begin
          erh_burst burst;
          longint uw;
          longint bound;
          longint start;
          int modcod;
          modcod = any_modcod();
          uw = first + 1 + longint'(rng.below(150));
          burst = drawn_burst(modcod, uw);
          bound = uw + burst.length;
          finish = first + ERH_APERTURE_MAX;
          chain_item(first, finish, modcod, burst, ERH_OUTCOME_DECODED);
          draw_starts(starts, first + 1, bound - 4, 1 + int'(rng.below(3)));
          add_rising(starts, bound, ERH_OUTCOME_NOT_DETECTED, ERH_REASON_NONE);
          start = bound + 8 + longint'(rng.below(100));
          modcod = any_modcod();
          begin
            longint close;
            longint at;
            close = start + 3 + longint'(rng.below(int'((finish - start - 3 < 500) ? finish - start - 3 : 500) + 1));
            at = start + longint'(rng.below(int'((close - start < 41) ? close - start : 41)));
            chain_item(start, close, modcod, drawn_burst(modcod, at), ERH_OUTCOME_DECODED);
          end
          on_at = uw + 310 + longint'(rng.below(burst.length - 181));
        end
        2: begin
          finish = first + 800 + longint'(rng.below(1249));
          now = first + 300 + longint'(rng.below(int'(finish - first - 700)));
          late_inside(first, finish, now);
          commit_at = now;
          off_at = -1;
          on_at = -1;
          held = 0;
        end
        default: begin
          longint close;
          close = first + 100 + longint'(rng.below(500));
          chain_item(first, close, any_modcod(), null, ERH_OUTCOME_NOT_DETECTED);
          draw_starts(starts, first + 1, close - 3, 1 + int'(rng.below(2)));
          add_rising(starts, close, ERH_OUTCOME_REJECTED, ERH_REASON_LATE);
          first = close + 50 + longint'(rng.below(200));
          finish = first + 800 + longint'(rng.below(1249));
          now = first + 300 + longint'(rng.below(int'(finish - first - 700)));
          late_inside(first, finish, now);
          on_at = now;
        end
      endcase
      begin
        erh_entry last;
        last = chain_entries[chain_entries.size()-1];
        if (longint'(last.start) + longint'(last.aplen) > finish) finish = longint'(last.start) + longint'(last.aplen);
      end
      add_last(finish, burst_bound());

      host.write_ok(ERH_REG_IRQ_STATUS, 32'h3f);
      rearm_chain(commit_at, off_at, on_at, held, terminal);
      host.expect_read(ERH_REG_IRQ_STATUS, chain_irq(), '1, "IRQ_STATUS after the chain");
    endtask

    task test_rearm_random();
      int chains;
      if (!$value$plusargs("ERH_CASES=%d", chains)) chains = 8;
      short_setup();
      demand_exact_uw = 1;
      for (int n = 0; n < chains; n++) rearm_random(n % 4, 16'h1400 + 16 * n);
      demand_exact_uw = 0;
      check_counters();
    endtask

    // Es/N0 across AGC gain moves

    localparam real GAIN_NOISE_RMS = 60.0;
    localparam int GAIN_FIRST_LEAD = 12000;
    localparam int GAIN_FIRST_AFTER = 1500;
    localparam int GAIN_SPACING = 4000;
    localparam int GAIN_BURSTS = 6;
    localparam real GAIN_ESN0_DB = 10.0;
    // A report with ESN0_REF set is held to the 0.3 dB bias that the Es/N0 target allows plus four
    // standard deviations of one estimate. For K = 256 at rate 1/2 (262 payload symbols) at 10 dB the
    // mean power of the payload spreads by sqrt((2 / 10 + 1 / 100) / 262), which is 0.12 dB, and the
    // reference's 1.1 % adds 0.05 dB, about 0.15 dB in all.
    localparam real GAIN_ESN0_BOUND_DB = 0.3 + 4.0 * 0.15;
    // the floor stays frozen by the bursts' crossings, which the rule for ESN0_REF relies on
    localparam real GAIN_FLOOR_DRIFT = 0.05;

    // writes GAIN_INIT with the AGC disabled and keeps the floor that the blocks after the move meet
    task gain_move(int gain, output bit [31:0] floor_value);
      host.write_ok(ERH_REG_AGC_CTRL, 32'(gain) << 16 | 32'h8);
      host.read_ok(ERH_REG_FLOOR, floor_value);
      gain_move_floor.push_back(longint'(floor_value));
      $display("GAIN_INIT %0d at sample %0d, floor %0d", gain, driver.accepted, floor_value);
    endtask

    // bursts GAIN_SPACING apart, the first GAIN_FIRST_AFTER samples into the capture, each in its own aperture
    task gain_bursts(int count, int modcod, int kbits, int lead);
      erh_capture capture;
      erh_burst bursts[$];
      erh_entry entries[$];
      longint base;
      longint start;
      longint last_time;
      int offset;

      base = driver.accepted;
      for (int n = 0; n < count; n++) begin
        start = base + lead + GAIN_SPACING * n;
        offset = 20 + int'(rng.below(80));
        bursts.push_back(make_burst(modcod, kbits, GAIN_ESN0_DB, 0.02 * (rng.uniform() - 0.5), rng.uniform()));
        bursts[n].uw_time = start + offset;
        entries.push_back(entry_of(start, 128, modcod, kbits, 16'h0ac0 + n));
      end
      last_time = bursts[count-1].uw_time + bursts[count-1].length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      foreach (bursts[n]) place(capture, bursts[n], bursts[n].uw_time);
      run_capture(capture, entries, last_time);
    endtask

    task check_gain_floor(bit [31:0] at_move, string phase);
      bit [31:0] value;
      host.read_ok(ERH_REG_FLOOR, value);
      if (real'(value) > real'(at_move) * (1.0 + GAIN_FLOOR_DRIFT) || real'(value) < real'(at_move) * (1.0 - GAIN_FLOOR_DRIFT))
        fail($sformatf("test setup: floor %0d after the bursts %s, %0d at the gain move", value, phase, at_move));
    endtask

    // A burst in noise long enough for a ready reference, then GAIN_INIT down 6 dB and back with the AGC
    // disabled, six bursts after each write. A burst gets ESN0_REF only once two blocks after the move have
    // been skipped and eight taken, and then its estimate holds the target.
    task test_esn0_gain_move();
      int checked_before;
      bit [31:0] floor_value;
      noise_rms = GAIN_NOISE_RMS * $sqrt(2.0);
      reset_and_forget();
      host.write_ok(ERH_REG_FLOOR_INIT, 32'(int'(2.0 * GAIN_NOISE_RMS * GAIN_NOISE_RMS * FILTER_POWER_GAIN)));
      enable_block();
      esn0_ref_bound_db = GAIN_ESN0_BOUND_DB;
      checked_before = ref_checked;

      demand_esn0_ref = 1;
      gain_bursts(1, 1, 512, GAIN_FIRST_LEAD);
      demand_esn0_ref = -1;

      gain_move(128, floor_value);
      gain_bursts(GAIN_BURSTS, 1, 256, GAIN_FIRST_AFTER);
      check_gain_floor(floor_value, "at GAIN_INIT 128");
      gain_move(256, floor_value);
      gain_bursts(GAIN_BURSTS, 1, 256, GAIN_FIRST_AFTER);
      check_gain_floor(floor_value, "at GAIN_INIT 256");

      esn0_ref_bound_db = 0.0;
      check_counters();
      if (ref_checked - checked_before != 1 + 2 * GAIN_BURSTS)
        fail($sformatf("ESN0_REF decided on %0d of %0d reports", ref_checked - checked_before, 1 + 2 * GAIN_BURSTS));
    endtask

    // Es/N0 after a gain move ahead of the first taken block

    localparam int RESET_MOVE_APERTURE = 50;
    localparam int RESET_MOVE_EARLIEST = 142;
    localparam int RESET_MOVE_LATEST = 1462;
    // the write of the first draw of seed 1, which leaves about three quarters of the first block at the old gain
    localparam int RESET_MOVE_CASE = 823;
    // The mean error over n reports with ESN0_REF set spreads by 0.12 dB / sqrt(n) from the payload power
    // and by 0.05 dB / sqrt(draws) from the reference, which each draw shares between its reports. It is
    // held to the 0.3 dB bias of the target plus four of those, and the spread of the errors to 0.5 dB.
    localparam real RESET_MOVE_PAYLOAD_DB = 0.12;
    localparam real RESET_MOVE_REFERENCE_DB = 0.05;
    localparam real ESN0_BIAS_DB = 0.3;
    localparam real ESN0_SPREAD_DB = 0.5;

    int reset_move_bursts;
    real reset_move_errors[$];
    int reset_move_draw_set;
    int reset_move_demanded;

    // ESN0_REF of a burst after the move by the detector's rule, -1 where the floor step lag leaves it open.
    // This rule holds only for a move down, whose blocks pass the gate against the floor that reset left.
    function int reset_move_ref(erh_expect want, longint move_time);
      longint uw;
      longint age;
      uw = want.burst.uw_time;
      age = (uw + REF_TAKE_REACH - last_block_by(longint'(want.entry.start))) / REF_BLOCK;
      if (age > longint'(snr_ref_value[11:0])) return -1;
      if (blocks_between(move_time - STEP_LAG_LOW, uw) >= REF_SKIPPED + REF_BLOCKS) return 1;
      if (blocks_between(move_time - STEP_LAG_HIGH, uw + REF_TAKE_REACH) < REF_SKIPPED + REF_BLOCKS) return 0;
      return -1;
    endfunction

    // collect() with the Es/N0 error of every report that carries ESN0_REF
    task reset_move_collect(longint move_time, bit decide);
      erh_packet packet;
      erh_report report;
      erh_expect want;
      int idle;
      int rule;
      real error;

      idle = 0;
      while (expected.size() != 0 && idle < REPORT_WAIT) begin
        @(posedge clk);
        if (!driver.busy) idle++;
        while (u_sink.packets.size() != 0) begin
          packet = u_sink.packets.pop_front();
          log_packet(packet);
          idle = 0;
          checked_packets++;
          report = new();
          if (!report.parse(packet)) fail($sformatf("packet shape: %s", report.error));
          if (expected.size() == 0) begin
            fail($sformatf("packet without a committed entry: %s", report.text()));
            continue;
          end
          want = expected.pop_front();
          check_report(report, want);
          log_chain_report(report);
          log_model_report(report);
          note_latency(packet, want);
          if (want.burst == null || !(report.outcome inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED}))
            continue;

          error = signed16(report.esn0) / 256.0 - (want.burst.esn0_db + want.burst.power_db);
          if (report.esn0_ref) begin
            reset_move_errors.push_back(error);
            reset_move_draw_set++;
          end
          rule = decide ? reset_move_ref(want, move_time) : -1;
          if (rule == 1) reset_move_demanded++;
          if (rule >= 0 && int'(report.esn0_ref) != rule)
            fail($sformatf("slot %0d: ESN0_REF %0d with the UW %0d samples after the gain move, %0d expected",
                           report.slot, report.esn0_ref, want.burst.uw_time - move_time, rule));
        end
      end
      foreach (expected[n]) begin
        bit [31:0] status_word;
        if (expected[n].overdue) continue;
        expected[n].overdue = 1;
        host.read_ok(ERH_REG_STATUS, status_word);
        fail($sformatf("report for slot %0d did not arrive within %0d idle cycles, STATUS %h",
                       expected[n].entry.slot, REPORT_WAIT, status_word));
      end
    endtask

    // noise alone up to the write, then the bursts, each in its own aperture
    task reset_move_draw(int write_at, int gain);
      erh_capture capture;
      erh_burst bursts[$];
      erh_entry entries[$];
      longint move_time;
      longint start;
      longint last_time;

      noise_rms = GAIN_NOISE_RMS * $sqrt(2.0);
      reset_and_forget();
      host.write_ok(ERH_REG_FLOOR_INIT, 32'(int'(2.0 * GAIN_NOISE_RMS * GAIN_NOISE_RMS * FILTER_POWER_GAIN)));
      enable_block();
      capture = make_capture(write_at, driver.accepted);
      capture.finish();
      driver.play(capture);
      host.write_ok(ERH_REG_AGC_CTRL, 32'(gain) << 16 | 32'h8);
      move_time = driver.accepted;

      for (int n = 0; n < reset_move_bursts; n++) begin
        start = move_time + GAIN_FIRST_AFTER + GAIN_SPACING * n;
        bursts.push_back(make_burst(1, 256, GAIN_ESN0_DB, 0.02 * (rng.uniform() - 0.5), rng.uniform()));
        bursts[n].uw_time = start + 5 + longint'(rng.below(RESET_MOVE_APERTURE - 10));
        entries.push_back(entry_of(start, RESET_MOVE_APERTURE, 1, 256, 16'h0ad0 + n));
      end
      last_time = bursts[reset_move_bursts-1].uw_time + bursts[reset_move_bursts-1].length + TRAILER;
      capture = make_capture(int'(last_time - move_time + 1), move_time);
      foreach (bursts[n]) place(capture, bursts[n], bursts[n].uw_time);
      close_capture(capture, last_time);
      model.capture_end = last_time;
      log_event("capture_end", last_time);
      commit_entries(entries, capture.bursts);
      reset_move_draw_set = 0;
      reset_move_demanded = 0;
      driver.busy = 1;
      fork
        driver.play(capture);
      join_none
      reset_move_collect(move_time, gain < UNITY_GAIN);
      wait_driver();
      model.end_capture(last_time);
      log_event("capture_done", last_time);
      check_counters();

      $display("GAIN_INIT %0d written after %0d samples: ESN0_REF set on %0d of %0d reports, %0d demanded by the rule",
               gain, move_time, reset_move_draw_set, reset_move_bursts, reset_move_demanded);
      if (gain < UNITY_GAIN && reset_move_demanded == 0)
        fail("test setup: no burst after the gain move lies where ESN0_REF must be set");
    endtask

    // After a reset with FLOOR_INIT at the noise, GAIN_INIT is written with the AGC disabled while the first
    // block is still being collected, in several noise draws. The reference must skip two blocks after the
    // move, so every report with ESN0_REF set holds the Es/N0 target. A single report is held to the 0.3 dB
    // bias plus four standard deviations of one estimate, about 0.15 dB at 10 dB, as in esn0_gain_move.
    task test_esn0_gain_reset();
      int gain;
      int write_at;
      real sum;
      real squares;
      real mean;
      real spread;
      real bound;
      int count;
      int draws;

      if (!$value$plusargs("ERH_GAIN_INIT=%d", gain)) gain = 128;
      if (!$value$plusargs("ERH_BURSTS=%d", reset_move_bursts)) reset_move_bursts = 10;
      if (!$value$plusargs("ERH_DRAWS=%d", draws)) draws = 4;
      esn0_ref_bound_db = GAIN_ESN0_BOUND_DB;
      reset_move_errors.delete();
      for (int draw = 0; draw < draws; draw++) begin
        write_at = (seed == 1 && draw == 0) ? RESET_MOVE_CASE
                   : RESET_MOVE_EARLIEST + int'(rng.below(RESET_MOVE_LATEST - RESET_MOVE_EARLIEST + 1));
        reset_move_draw(write_at, gain);
      end
      esn0_ref_bound_db = 0.0;

      count = reset_move_errors.size();
      if (count < 2) begin
        fail($sformatf("ESN0_REF set on %0d reports, too few for the Es/N0 target", count));
        return;
      end
      sum = 0.0;
      squares = 0.0;
      foreach (reset_move_errors[n]) sum += reset_move_errors[n];
      mean = sum / count;
      foreach (reset_move_errors[n]) squares += (reset_move_errors[n] - mean) ** 2;
      spread = $sqrt(squares / (count - 1));
      bound = ESN0_BIAS_DB + 4.0 * $sqrt(RESET_MOVE_PAYLOAD_DB ** 2 / count
                                         + RESET_MOVE_REFERENCE_DB ** 2 / draws);
      $display("Es/N0 over %0d reports with ESN0_REF set: bias %.3f dB, bound %.3f dB, standard deviation %.3f dB",
               count, mean, bound, spread);
      if (mean > bound || mean < -bound)
        fail($sformatf("Es/N0 bias %.3f dB over %0d reports with ESN0_REF set, bound %.3f dB", mean, count, bound));
      if (spread > ESN0_SPREAD_DB)
        fail($sformatf("Es/N0 standard deviation %.3f dB over %0d reports with ESN0_REF set, target %.1f dB",
                       spread, count, ESN0_SPREAD_DB));
    endtask

    // fade across one pilot block and margin symbols either side of it

    task fade_case(int modcod, int kbits, real esn0_db, int block, int margin, bit may_fail = 0);
      erh_fade fade;
      erh_burst burst;
      int failed_before;

      failed_before = failures + host.errors;
      burst = make_burst(modcod, kbits, esn0_db, 0.01 * (rng.uniform() - 0.5), rng.uniform());
      fade = new();
      fade.first_symbol = erh_burst::pilot_symbol(block) - margin;
      fade.symbols = ERH_PILOT_SYMBOLS + 2 * margin;
      fade.depth_db = 30.0;
      if (erh_burst::pilot_symbol(block) + ERH_PILOT_SYMBOLS + margin > burst.sym_i.size())
        fail($sformatf("test setup: K %0d has no pilot block %0d", kbits, block));
      burst.faded = 1;
      burst.power_db = fade.power_db(burst.length);

      // payload moments over a long fade have no defined truth
      if (may_fail) burst.esn0_known = 0;
      allow_failure = may_fail;
      burst_alone(burst, int'(rng.below(80)), fade);
      allow_failure = 0;
      $display("case MODCOD %0d K %0d at %.1f dB, pilot block %0d and %0d symbols either side faded by %.0f dB: %0d checks failed",
               modcod, kbits, esn0_db, block, margin, fade.depth_db,
               failures + host.errors - failed_before);
    endtask

    task test_fade_pilot();
      enable_block();
      settle_floor(LEAD_IN);
      verbose_iterations = 1;
      fade_case(0, 1024, 10.0, 1, 2);
      fade_case(1, 2048, 8.0, 0, 2);
      fade_case(6, 2048, 14.0, 2, 2);

      // 48 erased payload symbols leave QPSK 1/3 well inside its margin at 10 dB, so it must decode
      fade_case(0, 1024, 10.0, 3, 24);
      // a fade of 56 symbols may defeat the code, and the report must then say so
      fade_case(6, 2048, 14.0, 2, 24, 1);
      single_burst(0, 1024, 10.0, 0.0, 40, rng.uniform());
      check_counters();
    endtask

    // erased payload symbols of one QPSK 1/3 burst against those inside a 56-symbol fade
    task fade_erase_case(real esn0_db, int block, bit may_fail);
      int margin;
      int reach_before;
      int reach_after;
      erh_fade fade;
      erh_burst burst;
      int failed_before;
      int number;
      int low;
      int high;
      int index;
      int inner;
      int inner_erased;
      int faded_erased;
      int clear_erased;
      int edge_erased;

      margin = 24;
      reach_before = 4;
      reach_after = 3;
      failed_before = failures + host.errors;
      burst = make_burst(0, 1024, esn0_db, 0.01 * (rng.uniform() - 0.5), rng.uniform());
      fade = new();
      fade.first_symbol = erh_burst::pilot_symbol(block) - margin;
      fade.symbols = ERH_PILOT_SYMBOLS + 2 * margin;
      fade.depth_db = 30.0;
      burst.faded = 1;
      burst.power_db = fade.power_db(burst.length);
      if (may_fail) burst.esn0_known = 0;
      number = erh_snr_probe_pkg::bursts + 1;
      allow_failure = may_fail;
      burst_alone(burst, int'(rng.below(80)), fade);
      allow_failure = 0;

      // faded payload indices, and those whose whole erasure window is faded
      low = ERH_PILOT_PERIOD * (block + 1) - margin;
      high = ERH_PILOT_PERIOD * (block + 1) + margin - 1;
      inner = (high - reach_after) - (low + reach_before) + 1;
      inner_erased = 0;
      faded_erased = 0;
      clear_erased = 0;
      edge_erased = 0;
      foreach (erh_snr_probe_pkg::erased_index[n]) begin
        if (erh_snr_probe_pkg::erased_burst[n] != number) continue;
        index = erh_snr_probe_pkg::erased_index[n];
        if (index >= low + reach_before && index <= high - reach_after) inner_erased++;
        if (index >= low && index <= high) faded_erased++;
        else if (index + reach_after < low || index - reach_before > high) clear_erased++;
        else edge_erased++;
      end
      $display("case QPSK 1/3 K 1024 at %.1f dB, pilot block %0d and %0d symbols either side faded by 30 dB: %0d of %0d faded payload symbols erased, %0d of %0d inside the window, %0d near the edges, %0d clear of the fade",
               esn0_db, block, margin, faded_erased, high - low + 1, inner_erased, inner, edge_erased,
               clear_erased);
      if (inner_erased != inner)
        fail($sformatf("%0d payload symbols inside the fade not erased at %.1f dB", inner - inner_erased, esn0_db));
      if (clear_erased != 0)
        fail($sformatf("%0d payload symbols erased away from the fade at %.1f dB", clear_erased, esn0_db));
      $display("case QPSK 1/3 K 1024 at %.1f dB, block %0d: %0d checks failed", esn0_db, block,
               failures + host.errors - failed_before);
    endtask

    // at -1 dB the code may fail, as for an unfaded burst near its threshold
    task test_fade_erase();
      enable_block();
      settle_floor(LEAD_IN);
      verbose_iterations = 1;
      for (int block = 1; block <= 3; block++) fade_erase_case(-1.0, block, 1);
      for (int block = 1; block <= 3; block++) fade_erase_case(3.0, block, 0);
      for (int block = 1; block <= 3; block++) fade_erase_case(8.0, block, 0);
      check_counters();
    endtask

    // deep fade centred on the first, a middle or the last pilot block

    `include "erh_fade_points.svh"

    function int fade_block(string where, int blocks);
      case (where)
        "first": return 0;
        "middle": return blocks / 2;
        "last": return blocks - 1;
        "none": return -1;
        default: fail({"test setup: +ERH_FADE=", where, " is not first, middle, last or none"});
      endcase
      return -1;
    endfunction

    // the decoder model failed every burst of the case with the fade erased
    localparam real FADE_UNDECODABLE_FER = 1.0;

    // One burst 2 dB above the FER 1e-2 point of its case, faded or not, with FADE exactly when a
    // pilot block lies inside the fade. It must decode with the transmitted payload unless the
    // decoder model fails such bursts even with every faded payload symbol erased, and it must end
    // CRC failed where the model failed all of them.
    task test_fade_deep();
      string where;
      int modcod;
      int kbits;
      int symbols;
      int side;
      int block;
      int number;
      int erased;
      int faded_erased;
      int low;
      int high;
      int index;
      real esn0_db;
      bit undecodable;
      erh_fade fade;
      erh_burst burst;

      if (!$value$plusargs("ERH_MODCOD=%d", modcod)) modcod = 0;
      if (!$value$plusargs("ERH_KBITS=%d", kbits)) kbits = 1024;
      if (!$value$plusargs("ERH_FADE=%s", where)) where = "none";
      if (!$value$plusargs("ERH_FADE_SYMBOLS=%d", symbols)) symbols = 56;
      if (where == "none") symbols = 0;
      side = (symbols - ERH_PILOT_SYMBOLS) / 2;
      esn0_db = fade_point_db(modcod, kbits) + FADE_MARGIN_DB;
      if (fade_point_db(modcod, kbits) > 90.0)
        fail($sformatf("test setup: no fade point for MODCOD %0d K %0d", modcod, kbits));
      if (fade_ideal_fer(modcod, kbits, where, symbols) < 0.0)
        fail($sformatf("test setup: no decoder-model FER for MODCOD %0d K %0d with a fade of %0d symbols on the %s pilot block",
                       modcod, kbits, symbols, where));
      enable_block();
      settle_floor(LEAD_IN);
      verbose_iterations = 1;

      burst = make_burst(modcod, kbits, esn0_db, 0.01 * (rng.uniform() - 0.5), rng.uniform());
      block = fade_block(where, burst.data_symbols / ERH_PILOT_PERIOD);
      fade = null;
      low = 0;
      high = -1;
      if (block >= 0) begin
        fade = new();
        fade.first_symbol = erh_burst::pilot_symbol(block) - side;
        fade.symbols = symbols;
        fade.depth_db = 30.0;
        burst.faded = 1;
        burst.power_db = fade.power_db(burst.length);
        low = ERH_PILOT_PERIOD * (block + 1) - side;
        high = ERH_PILOT_PERIOD * (block + 1) + side - 1;
        if (high >= burst.data_symbols) high = burst.data_symbols - 1;
      end
      number = erh_snr_probe_pkg::bursts + 1;
      undecodable = fade_ideal_fer(modcod, kbits, where, symbols) >= FADE_UNDECODABLE_FER;
      allow_failure = !undecodable && fade_ideal_fer(modcod, kbits, where, symbols) > FADE_DECODE_FER;
      if (undecodable) demand_outcome = ERH_OUTCOME_CRC_FAILED;
      burst_alone(burst, int'(rng.below(80)), fade);
      allow_failure = 0;
      demand_outcome = -1;

      erased = 0;
      faded_erased = 0;
      foreach (erh_snr_probe_pkg::erased_index[n]) begin
        if (erh_snr_probe_pkg::erased_burst[n] != number) continue;
        index = erh_snr_probe_pkg::erased_index[n];
        erased++;
        if (index >= low && index <= high) faded_erased++;
      end
      $display("case MODCOD %0d K %0d at %.1f dB, %0d-symbol fade %s (pilot block %0d of %0d), FER %.3f with the fade erased, %s: %0d payload symbols erased, %0d of %0d inside the fade",
               modcod, kbits, esn0_db, symbols, where, block, burst.data_symbols / ERH_PILOT_PERIOD,
               fade_ideal_fer(modcod, kbits, where, symbols),
               undecodable ? "CRC failed required" : allow_failure ? "CRC failed allowed" : "decoding required",
               erased, faded_erased, (high >= low) ? high - low + 1 : 0);
      check_counters();
    endtask

    // bursts alone 1 dB above the ideal FER 1e-2 point of their MODCOD and size, with a 3 % offset

    `include "erh_frontend_points.svh"

    // The bound is the most CRC failures that a design meeting the goal FER exceeds with a
    // probability below FRONTEND_ALPHA, so a test of a handful of bursts allows one.
    localparam real FRONTEND_ALPHA = 0.001;

    function int frontend_allowed(int count);
      real term;
      real above;
      term = (1.0 - FRONTEND_GOAL_FER) ** count;
      above = 1.0 - term;
      for (int failures = 0; failures < count; failures++) begin
        if (above < FRONTEND_ALPHA) return failures;
        term = term * (count - failures) / (failures + 1) * FRONTEND_GOAL_FER / (1.0 - FRONTEND_GOAL_FER);
        above -= term;
      end
      return count;
    endfunction

    // decoded block, its report and the setting in force, for the model decode beside the LLR probe
    function void log_model_report(erh_report report);
      erh_decoder_setting setting;
      string bits;
      if (model_report_file == 0 || !(report.outcome inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED}))
        return;
      setting = new();
      setting.cap = model.iter_cap;
      setting.stop = model.iter_stop;
      setting.ext_scale = FRONTEND_EXT_SCALE;
      setting.thresholds = model.modcod_thresh;
      setting.margins = model.margin_table;
      bits = "";
      foreach (report.payload[n]) bits = {bits, report.payload[n] ? "1" : "0"};
      $fdisplay(model_report_file, "report %0d %0d %0d %0d %0d %0d %s", report.slot, report.outcome,
                report.iterations, report.esn0, report.modcod, report.kbits, bits);
      $fdisplay(model_report_file, "%s", setting.line(int'(report.modcod)));
      $fflush(model_report_file);
    endfunction

    task test_frontend_loss();
      int modcod;
      int kbits;
      int count;
      int allowed;
      real esn0_db;
      string folder;
      erh_burst burst;
      bit [31:0] crc_failed;

      if (!$value$plusargs("ERH_MODCOD=%d", modcod)) modcod = 5;
      if (!$value$plusargs("ERH_KBITS=%d", kbits)) kbits = 256;
      if (!$value$plusargs("ERH_BURSTS=%d", count)) count = 4;
      if (frontend_point_db(modcod, kbits) > 90.0)
        fail($sformatf("test setup: no ideal FER 1e-2 point for MODCOD %0d K %0d", modcod, kbits));
      if (!$value$plusargs("llr_probe=%s", folder))
        fail("test setup: the front-end loss test needs +llr_probe for its model decode");
      else begin
        model_report_file = $fopen({folder, "/reports.txt"}, "w");
        if (model_report_file == 0) fail($sformatf("cannot open %s/reports.txt", folder));
        else $fdisplay(model_report_file, "build %0d %0d %0d", ENGINES, MAX_K, LLR_WIDTH);
      end
      esn0_db = frontend_point_db(modcod, kbits) + FRONTEND_GOAL_DB;
      enable_block();
      settle_floor(LEAD_IN);
      verbose_iterations = 1;
      write_iter_cap(FRONTEND_ITER_CAP, 1);
      host.write_ok(ERH_REG_EXT_SCALE, 32'(FRONTEND_EXT_SCALE));

      // each outcome is held to the model decode of the model chain's LLRs, and the count to the goal
      for (int n = 0; n < count; n++) begin
        burst = make_burst(modcod, kbits, esn0_db, rng.coin() ? FRONTEND_OFFSET : -FRONTEND_OFFSET,
                           rng.uniform());
        allow_failure = 1;
        burst_alone(burst, int'(rng.below(80)));
        allow_failure = 0;
      end
      host.read_ok(ERH_REG_CNT_CRC_FAILED, crc_failed);
      allowed = frontend_allowed(count);
      $display("case MODCOD %0d K %0d at %.2f dB (ideal FER 1e-2 point plus %.1f dB), offset %.0f %%: %0d of %0d bursts failed their CRC, %0d allowed",
               modcod, kbits, esn0_db, FRONTEND_GOAL_DB, 100.0 * FRONTEND_OFFSET, crc_failed, count, allowed);
      if (int'(crc_failed) > allowed)
        fail($sformatf("%0d CRC failures in %0d bursts, FER %.2f at the goal allows %0d", crc_failed, count,
                       FRONTEND_GOAL_FER, allowed));
      check_counters();
      if (model_report_file != 0) $fclose(model_report_file);
      model_report_file = 0;
    endtask

    // Es/N0 sweep through the whole chain

    // commits and plays one capture; outcomes are left free, because only Es/N0 is measured
    task play_measured(erh_capture capture, erh_entry entries[$], longint last_time);
      int first;
      close_capture(capture, last_time);
      model.capture_end = last_time;
      log_event("capture_end", last_time);
      first = expected.size();
      commit_entries(entries, capture.bursts);
      for (int n = first; n < expected.size(); n++) expected[n].any_outcome = 1;
      driver.busy = 1;
      fork
        driver.play(capture);
      join_none
      collect();
      wait_driver();
      model.end_capture(last_time);
      log_event("capture_done", last_time);
    endtask

    // noise alone, long enough for a noise reference averaged over 1,024-sample blocks to follow a new level
    task settle_noise(int samples);
      erh_capture capture;
      capture = make_capture(samples, driver.accepted);
      capture.finish();
      driver.play(capture);
      repeat (64) @(posedge clk);
    endtask

    // Slots are unique within one capture, so each entry is matched among the records its capture added.
    function void take_records(erh_entry entries[$], int first_record, ref int record_of[$]);
      foreach (entries[n]) begin
        int at;
        at = -1;
        for (int m = first_record; m < erh_snr_probe_pkg::done_slot.size(); m++)
          if (erh_snr_probe_pkg::done_slot[m] == entries[n].slot) at = m;
        record_of.push_back(at);
      end
    endfunction

    // Bursts of one point, each in its own capture or back to back with 8-symbol guards. The
    // figures are taken over the reports with ESN0_REF set, the population of the goal, and the
    // bit must be set wherever a ready reference, SNR_REF.ENABLE and the age leave no other value.
    task snr_point(int modcod, int kbits, real esn0_db, int count, bit stream, bit ref_ready, ref int missed,
                   ref int ref_total, ref int clear_total);
      erh_capture capture;
      erh_burst bursts[$];
      erh_entry single[$];
      int record_of[$];
      longint starts[$];
      longint base;
      longint uw_time;
      longint last_time;
      longint age;
      int guard;
      int start;
      int measured;
      int with_ref;
      int without_ref;
      int due;
      int due_clear;
      int fades;
      int erased;
      real error;
      real sum;
      real sum_sq;
      real sum_all;
      real sum_sq_all;
      real bias;
      real spread;
      real bias_all;
      real spread_all;

      guard = 8 * ERH_SAMPLES_PER_SYMBOL;
      for (int n = 0; n < count; n++)
        bursts.push_back(make_burst(modcod, kbits, esn0_db, 0.02 * (rng.uniform() - 0.5), rng.uniform()));
      if (stream) begin
        // the plan ring holds 64 entries, so a long stream is played as several captures
        for (int first = 0; first < count; first += 25) begin
          int last;
          last = (first + 25 < count) ? first + 25 : count;
          single.delete();
          base = driver.accepted;
          uw_time = base + 300;
          for (int n = first; n < last; n++) begin
            single.push_back(entry_of(uw_time - guard / 2, 128, modcod, kbits, n));
            starts.push_back(uw_time - guard / 2);
            uw_time += bursts[n].length + guard;
          end
          last_time = uw_time - guard + TRAILER;
          capture = make_capture(int'(last_time - base + 1), base);
          uw_time = base + 300;
          for (int n = first; n < last; n++) begin
            place(capture, bursts[n], uw_time);
            uw_time += bursts[n].length + guard;
          end
          start = erh_snr_probe_pkg::done_slot.size();
          play_measured(capture, single, last_time);
          take_records(single, start, record_of);
        end
      end else begin
        foreach (bursts[n]) begin
          single.delete();
          base = driver.accepted;
          uw_time = base + 300 + int'(rng.below(80));
          last_time = uw_time + bursts[n].length + TRAILER;
          capture = make_capture(int'(last_time - base + 1), base);
          place(capture, bursts[n], uw_time);
          single.push_back(entry_of(base + 300, 128, modcod, kbits, n));
          starts.push_back(base + 300);
          start = erh_snr_probe_pkg::done_slot.size();
          play_measured(capture, single, last_time);
          take_records(single, start, record_of);
        end
      end

      // each burst's descriptor out of erh_snr
      measured = 0;
      with_ref = 0;
      without_ref = 0;
      due = 0;
      due_clear = 0;
      fades = 0;
      erased = 0;
      sum = 0.0;
      sum_sq = 0.0;
      sum_all = 0.0;
      sum_sq_all = 0.0;
      foreach (record_of[n]) begin
        int at;
        at = record_of[n];
        if (at < 0) begin
          missed++;
          continue;
        end
        error = erh_snr_probe_pkg::done_esn0[at] / 256.0 - esn0_db;
        sum_all += error;
        sum_sq_all += error * error;
        if (erh_snr_probe_pkg::done_ref[at]) begin
          sum += error;
          sum_sq += error * error;
          with_ref++;
        end else begin
          without_ref++;
        end
        fades += erh_snr_probe_pkg::done_fade[at];
        erased += erh_snr_probe_pkg::done_erased[at];
        measured++;

        // The age is counted from the last block that must have completed before START, so it
        // can only read high. One unit of margin keeps an age step during the take out of the check.
        age = (bursts[n].uw_time + REF_TAKE_REACH - last_block_by(starts[n])) / REF_BLOCK;
        if (ref_ready && !front_moved && snr_ref_value[ERH_SNR_REF_ENABLE_BIT]
            && age < longint'(snr_ref_value[11:0])) begin
          due++;
          if (!erh_snr_probe_pkg::done_ref[at]) due_clear++;
        end
      end
      ref_total += with_ref;
      clear_total += without_ref;

      // a burst that was not detected has no estimate, and a point with few estimates is no measurement
      if (measured < 2 || 10 * measured < 9 * count) begin
        fail($sformatf("MODCOD %0d at %.1f dB: %0d of %0d bursts measured", modcod, esn0_db, measured, count));
        if (measured < 2) return;
      end
      bias_all = sum_all / measured;
      spread_all = $sqrt((sum_sq_all - measured * bias_all * bias_all) / (measured - 1));
      bias = 0.0;
      spread = 0.0;
      if (with_ref >= 2) begin
        bias = sum / with_ref;
        spread = $sqrt((sum_sq - with_ref * bias * bias) / (with_ref - 1));
      end
      $display("snr MODCOD %0d K %0d %s %6.1f dB, noise rms %.0f: bias %.3f dB, std %.3f dB over %0d of %0d bursts with ESN0_REF set, %0d clear, %0d checked; all %0d measured: bias %.3f dB, std %.3f dB; %0d fade flags, %0d erased",
               modcod, kbits, stream ? "stream" : "alone", esn0_db, noise_rms, bias, spread, with_ref, count,
               without_ref, due, measured, bias_all, spread_all, fades, erased);
      if (due_clear != 0)
        fail($sformatf("MODCOD %0d %s at %.1f dB: ESN0_REF clear on %0d of %0d reports with a ready reference under AGE_FULL",
                       modcod, stream ? "stream" : "alone", esn0_db, due_clear, due));
      if (with_ref < 2 || 10 * with_ref < 9 * count) begin
        fail($sformatf("MODCOD %0d %s at %.1f dB: ESN0_REF set on %0d of %0d bursts", modcod,
                       stream ? "stream" : "alone", esn0_db, with_ref, count));
        if (with_ref < 2) return;
      end
      if (bias > 0.3 || bias < -0.3 || spread > 0.5)
        fail($sformatf("snr target missed for MODCOD %0d %s at %.1f dB", modcod, stream ? "stream" : "alone",
                       esn0_db));
      // at most 1 % of unfaded bursts flagged from the MODCOD's FER 1e-2 point up
      if (esn0_db >= traffic_threshold_db(modcod) && fades * 100 > count)
        fail($sformatf("%0d fade flags on unfaded bursts, MODCOD %0d at %.1f dB", fades, modcod, esn0_db));
    endtask

    task test_snr_sweep();
      int modcod;
      int kbits;
      int count;
      int missed;
      int ref_total;
      int clear_total;
      bit ref_ready;
      real steps[3] = '{0.0, -3.0, -1.5};

      if (!$value$plusargs("ERH_MODCOD=%d", modcod)) modcod = 0;
      if (!$value$plusargs("ERH_KBITS=%d", kbits)) kbits = 1024;
      if (!$value$plusargs("ERH_BURSTS=%d", count)) count = 10;
      enable_block();
      settle_floor(LEAD_IN);
      u_sink.ready_percent = 100;
      missed = 0;
      ref_total = 0;
      clear_total = 0;
      ref_ready = 0;
      // The noise level steps between points, so that a noise reference that never follows it
      // gives a wrong Es/N0. The level stays put within a point.
      for (int db = -2; db <= 16; db += 2) begin
        noise_rms = 181.0 * 10.0 ** (steps[((db + 2) / 2) % 3] / 20.0);
        settle_noise(24 * 1024);

        // Readiness is known only where the first blocks pass the gate at the nominal noise. Once
        // ready, only an AGC restart clears the count of blocks, so it holds over the later steps.
        if (!ref_ready && !front_moved && noise_rms == NOMINAL_NOISE_RMS && reset_noise_rms == NOMINAL_NOISE_RMS
            && reference_blocks(driver.accepted) >= REF_BLOCKS)
          ref_ready = 1;
        if (!ref_ready) fail($sformatf("noise reference not known ready at %0d dB", db));

        snr_point(modcod, kbits, db, count, 1'b0, ref_ready, missed, ref_total, clear_total);
        snr_point(modcod, kbits, db, count, 1'b1, ref_ready, missed, ref_total, clear_total);
      end
      $display("%0d bursts without an Es/N0 from the SNR unit, ESN0_REF set on %0d and clear on %0d of the others",
               missed, ref_total, clear_total);
      noise_rms = 181.0;
    endtask

    // Wiener phase noise of a given linewidth at the 90 Msps sample rate

    task phase_case(int modcod, int kbits, real esn0_db, real linewidth_hz);
      erh_phase_noise noise;
      int failed_before;

      failed_before = failures + host.errors;
      noise = new();
      noise.set_linewidth(linewidth_hz);
      burst_alone(make_burst(modcod, kbits, esn0_db, 0.01 * (rng.uniform() - 0.5), rng.uniform()),
                  int'(rng.below(80)), noise);
      $display("case MODCOD %0d K %0d at %.1f dB, linewidth %.0f Hz (%.4f rad per sample): %0d checks failed",
               modcod, kbits, esn0_db, linewidth_hz, noise.step_rad,
               failures + host.errors - failed_before);
    endtask

    task test_phase_noise();
      enable_block();
      settle_floor(LEAD_IN);
      phase_case(0, 1024, 8.0, 1000.0);
      phase_case(6, 1024, 14.0, 500.0);
      phase_case(10, 1024, 18.0, 200.0);
      check_counters();
    endtask

    // frequency holds at the top level

    // every FREQ_PILOTS field at 15, which acts as 4, under the longest QPSK bursts back to back
    task test_hold_max();
      erh_capture capture;
      erh_burst bursts[$];
      erh_entry entries[$];
      longint base;
      longint uw_time;
      longint last_time;
      int guard;

      enable_block();
      host.write_ok(ERH_REG_FREQ_PILOTS0, '1);
      host.write_ok(ERH_REG_FREQ_PILOTS1, '1);
      host.expect_read(ERH_REG_FREQ_PILOTS0, 32'hffff_ffff, '1, "FREQ_PILOTS0 at 15");
      host.expect_read(ERH_REG_FREQ_PILOTS1, 32'h0000_ffff, '1, "FREQ_PILOTS1 at 15");
      settle_floor(LEAD_IN);
      guard = 8 * ERH_SAMPLES_PER_SYMBOL;
      base = driver.accepted;
      uw_time = base + 300;
      for (int n = 0; n < 5; n++) begin
        bursts.push_back(make_burst(n == 3 ? 6 : n == 4 ? 10 : 0, 6144, n == 2 ? 2.0 : n == 4 ? 16.0 : 10.0,
                                    0.06 * (rng.uniform() - 0.5), rng.uniform()));
        entries.push_back(entry_of(uw_time - guard / 2, 128, bursts[n].modcod, 6144, n));
        uw_time += bursts[n].length + guard;
      end
      last_time = uw_time - guard + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      uw_time = base + 300;
      foreach (bursts[n]) begin
        place(capture, bursts[n], uw_time);
        uw_time += bursts[n].length + guard;
      end
      run_capture(capture, entries, last_time);
      host.expect_read(ERH_REG_CNT_OVERRUN, 0, '1, "no overrun under the longest holds");
      check_counters();
      single_burst(1, 1024, 8.0, 0.01, 40, rng.uniform());
      host.write_ok(ERH_REG_FREQ_PILOTS0, reset_value(ERH_REG_FREQ_PILOTS0));
      host.write_ok(ERH_REG_FREQ_PILOTS1, reset_value(ERH_REG_FREQ_PILOTS1));
      check_counters();
    endtask

    // Back-to-back bursts of three pilot blocks whose holds end with the burst, so that every
    // burst keeps all of its up to 1,054 symbols in the symbol buffer until its choice, while
    // the next burst starts its own hold. The register is at 15 for every MODCOD.
    task test_hold_buffer();
      erh_capture capture;
      erh_burst bursts[$];
      erh_entry entries[$];
      int modcods[4] = '{0, 4, 8, 11};
      int sizes[4] = '{640, 1536, 2304, 3072};
      real levels[4] = '{10.0, 10.0, 16.0, 16.0};
      longint base;
      longint uw_time;
      longint last_time;
      int guard;

      enable_block();
      host.write_ok(ERH_REG_FREQ_PILOTS0, '1);
      host.write_ok(ERH_REG_FREQ_PILOTS1, '1);
      settle_floor(LEAD_IN);
      guard = 8 * ERH_SAMPLES_PER_SYMBOL;
      base = driver.accepted;
      uw_time = base + 300;
      for (int n = 0; n < 8; n++) begin
        int kind;
        kind = (n < 4) ? n : 7 - n;
        bursts.push_back(make_burst(modcods[kind], sizes[kind], levels[kind], 0.06 * (rng.uniform() - 0.5),
                                    rng.uniform()));
        entries.push_back(entry_of(uw_time - guard / 2, 128, modcods[kind], sizes[kind], n));
        uw_time += bursts[n].length + guard;
      end
      last_time = uw_time - guard + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      uw_time = base + 300;
      foreach (bursts[n]) begin
        place(capture, bursts[n], uw_time);
        uw_time += bursts[n].length + guard;
      end
      run_capture(capture, entries, last_time);
      host.expect_read(ERH_REG_CNT_OVERRUN, 0, '1, "no overrun under the held bursts");
      check_counters();
      host.write_ok(ERH_REG_FREQ_PILOTS0, reset_value(ERH_REG_FREQ_PILOTS0));
      host.write_ok(ERH_REG_FREQ_PILOTS1, reset_value(ERH_REG_FREQ_PILOTS1));
    endtask

    // a pilot block among the first ones faded inside the reset hold
    task test_fade_hold();
      enable_block();
      host.write_ok(ERH_REG_FREQ_PILOTS0, 32'h0004_4444);
      settle_floor(LEAD_IN);
      verbose_iterations = 1;
      fade_case(1, 2048, 8.0, 0, 2);
      fade_case(1, 2048, 8.0, 1, 2);
      fade_case(0, 1024, 8.0, 2, 2);
      fade_case(0, 1024, -1.0, 0, 2, 1);
      fade_case(0, 1024, -1.0, 1, 2, 1);
      single_burst(0, 1024, 10.0, 0.0, 40, rng.uniform());
      check_counters();
    endtask

    // captures ending inside holds, and a drop decided while the burst before it chooses
    task test_hold_events();
      erh_capture capture;
      erh_burst first;
      erh_burst second;
      erh_entry entries[$];
      erh_expect dropped;
      bit [31:0] status_word;
      longint base;
      longint last_time;
      int sent;

      enable_block();
      host.write_ok(ERH_REG_FREQ_PILOTS0, 32'h0004_4444);
      settle_floor(LEAD_IN);
      burst_with_end(1024, 0, 856);
      burst_with_end(1024, 0, 1284);
      burst_with_end(2048, 0, 2300);
      single_burst(0, 1024, 10.0, 0.0, 40, rng.uniform());

      // two banks held behind a stalled sink
      u_sink.ready_percent = 0;
      sent = 0;
      status_word = 0;
      while (busy_banks(status_word) < ERH_BANKS - 1 && sent < 8) begin
        play_alone(make_burst(0, 256, 10.0, 0.0, rng.uniform()), 20 + sent);
        sent++;
        repeat (4000) @(posedge clk);
        host.read_ok(ERH_REG_STATUS, status_word);
      end
      if (busy_banks(status_word) != ERH_BANKS - 1) fail("the banks never reached one free");

      // the last bank goes to a one-block burst whose choice is running when the next is detected
      base = driver.accepted;
      first = make_burst(0, 256, 10.0, 0.01, rng.uniform());
      second = make_burst(1, 512, 10.0, -0.01, rng.uniform());
      last_time = base + 300 + first.length + 16 + second.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, first, base + 300);
      place(capture, second, base + 300 + first.length + 16);
      entries.push_back(entry_of(base + 260, 128, 0, 256, 30));
      entries.push_back(entry_of(base + 300 + first.length + 16 - 40, 128, 1, 512, 31));
      close_capture(capture, last_time);
      model.capture_end = last_time;
      log_event("capture_end", last_time);
      commit_entries(entries, capture.bursts);
      driver.play(capture);
      model.end_capture(last_time);
      log_event("capture_done", last_time);
      dropped = expected[expected.size()-1];
      set_outcome(dropped, ERH_OUTCOME_DROPPED);
      repeat (4000) @(posedge clk);
      u_sink.ready_percent = 100;
      collect();
      single_burst(1, 512, 10.0, 0.0, 40, rng.uniform());
      check_counters();
    endtask

    // DC removal

    localparam int DC_SETTLE = 16;
    localparam int DC_SETTLE_MIN = 2000;
    localparam int DC_LEAD_AFTER_STEP = 4;
    localparam int DC_SHIFT_LOW = 10;
    localparam int DC_SHIFT_FAST = 8;
    localparam int DC_LEAD = 300;

    int offset_i = 0;
    int offset_q = 0;
    int dc_shift = 0;

    // the offset in force, from the given sample of the capture on
    function void add_offset(erh_capture capture, int from_index = 0);
      for (int n = from_index; n < capture.size(); n++) begin
        capture.si[n] += real'(offset_i);
        capture.sq[n] += real'(offset_q);
      end
    endfunction

    function void step_offset(erh_capture capture, int index, int new_i, int new_q);
      for (int n = index; n < capture.size(); n++) begin
        capture.si[n] += real'(new_i - offset_i);
        capture.sq[n] += real'(new_q - offset_q);
      end
      offset_i = new_i;
      offset_q = new_q;
      $display("offset (%0d, %0d) from sample %0d", new_i, new_q, capture.base_time + index);
    endfunction

    // The probe tells which sample took a new setting only when no sample is in the front end.
    task write_dc_shift(int shift);
      wait_driver();
      repeat (16 * ERH_CLOCKS_PER_SAMPLE) @(posedge clk);
      host.write_ok(ERH_REG_DC_CTRL, 32'(shift));
      dc_shift = shift;
    endtask

    // noise with the offset until the estimate has settled
    task settle_offset(int samples);
      erh_capture capture;
      capture = make_capture(samples, driver.accepted);
      add_offset(capture, 0);
      capture.finish();
      driver.play(capture);
    endtask

    function int dc_settle_samples(int shift);
      return (DC_SETTLE << shift) > DC_SETTLE_MIN ? (DC_SETTLE << shift) : DC_SETTLE_MIN;
    endfunction

    // A slow setting starts from an estimate settled at DC_SHIFT_FAST, because the estimate is kept
    // across SHIFT changes above zero and 16 * 2^15 samples would be too long a run.
    task enter_dc_shift(int shift);
      if (shift > DC_SHIFT_FAST) begin
        write_dc_shift(DC_SHIFT_FAST);
        settle_offset(dc_settle_samples(DC_SHIFT_FAST));
        write_dc_shift(shift);
        settle_offset(DC_SETTLE_MIN);
      end else begin
        write_dc_shift(shift);
        settle_offset(dc_settle_samples(shift));
      end
    endtask

    // One burst behind the offset in force, lead samples into its capture. The offset may step at
    // step_at samples from the UW start (negative is before it), or in the middle of the burst. The
    // burst must decode only from a SHIFT for traffic, with the UW at least 4 * 2^SHIFT samples after
    // a step, or with the bypass and no offset. Otherwise any outcome passes the scoreboard, and the
    // LLR probe still compares every sample.
    task dc_burst(int modcod, int kbits, real esn0_db, int lead = DC_LEAD, bit stepped = 0,
                  int step_at = 0, int step_i = 0, int step_q = 0, bit mid_burst = 0);
      erh_capture capture;
      erh_burst burst;
      erh_entry entries[$];
      longint base;
      longint uw_time;
      longint last_time;
      bit loose;
      int failed_before;

      failed_before = failures + host.errors;
      if (dc_shift == 0) loose = offset_i != 0 || offset_q != 0 || stepped;
      else
        loose = dc_shift < DC_SHIFT_LOW || mid_burst
            || (stepped && -step_at < (DC_LEAD_AFTER_STEP << dc_shift));
      burst = make_burst(modcod, kbits, esn0_db, 0.01 * (rng.uniform() - 0.5), rng.uniform());
      base = driver.accepted;
      uw_time = base + lead;
      last_time = uw_time + burst.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, burst, uw_time);
      add_offset(capture, 0);
      if (mid_burst) step_at = burst.length / 2;
      if (stepped) step_offset(capture, lead + step_at, step_i, step_q);
      entries.push_back(entry_of(uw_time - 40, 128, modcod, kbits, 16'h0d00 + dc_shift));
      close_capture(capture, last_time);
      model.capture_end = last_time;
      log_event("capture_end", last_time);
      commit_entries(entries, capture.bursts);
      if (loose) expected[expected.size()-1].any_outcome = 1;
      driver.busy = 1;
      fork
        driver.play(capture);
      join_none
      collect();
      wait_driver();
      model.end_capture(last_time);
      log_event("capture_done", last_time);
      $display("case DC_CTRL.SHIFT %0d, offset (%0d, %0d), MODCOD %0d K %0d at %.1f dB: %s, %0d checks failed",
               dc_shift, offset_i, offset_q, modcod, kbits, esn0_db, loose ? "any outcome" : "decoded expected",
               failures + host.errors - failed_before);
    endtask

    // short run: offsets up to 10 % of full scale, steps between and inside bursts, slow settings
    // entered from a settled estimate, and the bypass clearing the estimate
    task test_dc_removal();
      enable_block();
      settle_floor(LEAD_IN);
      offset_i = 200;
      offset_q = -80;
      enter_dc_shift(10);
      dc_burst(0, 1024, 8.0);
      dc_burst(0, 1024, 8.0, 5000, 1, -4500, -80, 20);
      dc_burst(6, 1024, 13.0, DC_LEAD, 1, 0, -60, 40, 1);
      enter_dc_shift(13);
      dc_burst(10, 1024, 16.0);
      write_dc_shift(0);
      offset_i = 0;
      offset_q = 0;
      dc_burst(0, 1024, 6.0);
      offset_i = -20;
      offset_q = 80;
      enter_dc_shift(5);
      dc_burst(1, 512, 8.0);
      offset_i = 150;
      offset_q = 120;
      enter_dc_shift(12);
      dc_burst(9, 1024, 14.0);
      check_counters();
    endtask

    task test_dc_writes();
      enable_block();
      settle_floor(LEAD_IN);
      offset_i = -20;
      offset_q = 80;
      enter_dc_shift(8);
      dc_burst(0, 1024, 8.0);
      dc_writes_in_flight();
      check_counters();
    endtask

    // DC_CTRL written while samples stream, so that samples are in the front end at each write: the
    // bypass, back to a setting from zero, and a change between two settings
    task dc_writes_in_flight();
      erh_capture capture;
      int writes[$] = '{0, 8, 9};
      capture = make_capture(6000, driver.accepted);
      add_offset(capture, 0);
      capture.finish();
      driver.busy = 1;
      fork
        driver.play(capture);
      join_none
      foreach (writes[n]) begin
        wait (driver.accepted >= capture.base_time + 300 + 500 * n);
        host.write_ok(ERH_REG_DC_CTRL, 32'(writes[n]));
        dc_shift = writes[n];
        $display("DC_CTRL.SHIFT %0d written at sample %0d with the input running", writes[n], driver.accepted);
      end
      wait_driver();
      dc_burst(0, 1024, 8.0);
    endtask

    // every setting from 1 to 15 in turn, one burst each, with the offset changed ahead of the
    // settling, and below the settings for traffic stepped by 20 in the middle of the burst
    task test_dc_sweep();
      int modcod;
      int kbits;
      real esn0_db;
      int offsets[7] = '{0, 20, -20, 80, -80, 200, -200};
      if (!$value$plusargs("ERH_MODCOD=%d", modcod)) modcod = 0;
      if (!$value$plusargs("ERH_KBITS=%d", kbits)) kbits = 1024;
      if (!$value$plusargs("ERH_ESN0=%f", esn0_db)) esn0_db = 6.0;
      enable_block();
      settle_floor(LEAD_IN);
      for (int shift = 1; shift <= 15; shift++) begin
        offset_i = offsets[shift % 7];
        offset_q = offsets[(3 * shift + 2) % 7];
        enter_dc_shift(shift);
        if (shift < DC_SHIFT_LOW)
          dc_burst(modcod, kbits, esn0_db, DC_LEAD, 1, 0, offset_i + (shift % 2 ? 20 : -20),
                   offset_q + (shift % 3 ? -20 : 20), 1);
        else dc_burst(modcod, kbits, esn0_db);
      end
      write_dc_shift(0);
      offset_i = 0;
      offset_q = 0;
      dc_burst(modcod, kbits, esn0_db);
    endtask

    // AGC hold ahead of every planned START

    localparam int AGC_TEST_TARGET = 300;
    localparam int AGC_TEST_SHIFT = 3;
    localparam int AGC_ENABLE_LAG = 60;
    localparam bit [31:0] CTRL_AGC = 32'h2;
    localparam bit [31:0] CTRL_AGC_ENABLE = 32'h3;

    int hold_file = 0;

    // A crossing freezes the floor, and with it the AGC, for the longest burst of the table, so a
    // START sees AGC steps ahead of it only after a quiet stretch at least that long.
    function int quiet_gap();
      return longest_burst() + 1500;
    endfunction

    // the probe's model chain requires one gain from START to the end of each listed burst
    function void note_hold(erh_entry entry, erh_burst burst);
      if (hold_file == 0) return;
      $fdisplay(hold_file, "hold %0d %0d slot%0d", entry.start, burst.uw_time + burst.length, entry.slot);
      $fflush(hold_file);
    endfunction

    task ctrl_at(longint sample_time, bit [31:0] value);
      wait (driver.accepted >= sample_time);
      host.write_ok(ERH_REG_CTRL, value);
      $display("CTRL %0h at sample %0d", value, driver.accepted);
    endtask

    // Bursts gap samples apart, their entries committed with CTRL.ENABLE 0 when held is set. ENABLE
    // is set AGC_ENABLE_LAG samples after each START, while the detector is still short of it, and
    // cleared 50 samples later, before the armed entry resolves, so that no entry is armed in the
    // 192 samples before its START.
    task agc_hold_case(int modcods[$], int kbits[$], real esn0_db[$], int gap, bit held);
      erh_capture capture;
      erh_burst bursts[$];
      erh_entry entries[$];
      longint base;
      longint uw_time;
      longint last_time;

      base = driver.accepted;
      uw_time = base + gap;
      foreach (modcods[n]) begin
        bursts.push_back(make_burst(modcods[n], kbits[n], esn0_db[n], 0.01 * (rng.uniform() - 0.5),
                                    rng.uniform()));
        entries.push_back(entry_of(uw_time - 40, 128, modcods[n], kbits[n], 16'h0a60 + n));
        uw_time += bursts[n].length + gap;
      end
      last_time = uw_time - gap + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      uw_time = base + gap;
      foreach (bursts[n]) begin
        place(capture, bursts[n], uw_time);
        uw_time += bursts[n].length + gap;
      end
      close_capture(capture, last_time);
      model.capture_end = last_time;
      log_event("capture_end", last_time);
      if (held) host.write_ok(ERH_REG_CTRL, CTRL_AGC);
      commit_entries(entries, capture.bursts);
      foreach (entries[n]) note_hold(entries[n], bursts[n]);
      driver.busy = 1;
      fork
        driver.play(capture);
        if (held) begin
          foreach (entries[n]) begin
            ctrl_at(longint'(entries[n].start) + AGC_ENABLE_LAG, CTRL_AGC_ENABLE);
            ctrl_at(longint'(entries[n].start) + AGC_ENABLE_LAG + 50, CTRL_AGC);
          end
          host.write_ok(ERH_REG_CTRL, CTRL_AGC_ENABLE);
        end
      join_none
      collect();
      wait_driver();
      model.end_capture(last_time);
      log_event("capture_done", last_time);
    endtask

    // The entry after a long empty aperture starts soon after that aperture's occupancy, while the
    // detector may still be searching it.
    task agc_hold_after_search();
      erh_capture capture;
      erh_burst burst;
      erh_entry entries[$];
      longint base;
      longint start;
      longint last_time;
      int occupancy;

      base = driver.accepted;
      occupancy = ERH_APERTURE_MAX + int'(erh_burst_len(4'd4, 5'(size_index_of(256)))) + 41;
      burst = make_burst(0, 1024, 8.0, 0.0, rng.uniform());
      start = base + quiet_gap() + occupancy + 100;
      last_time = start + 40 + burst.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, burst, start + 40);
      entries.push_back(entry_of(base + quiet_gap(), ERH_APERTURE_MAX, 4, 256, 16'h0a70));
      entries.push_back(entry_of(start, 128, 0, 1024, 16'h0a71));
      run_capture(capture, entries, last_time);
      note_hold(entries[1], burst);
    endtask

    // A rejected entry stays owned while the report before it is held by the sink.
    task agc_hold_rejected();
      erh_capture capture;
      erh_burst burst;
      erh_entry entries[$];
      longint base;
      longint start;
      longint last_time;

      base = driver.accepted;
      burst = make_burst(0, 1024, 8.0, 0.0, rng.uniform());
      start = base + DC_LEAD + burst.length + quiet_gap();
      last_time = start + 1000;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, burst, base + DC_LEAD);
      entries.push_back(entry_of(base + DC_LEAD - 40, 128, 0, 1024, 16'h0a80));
      entries.push_back(entry_of(start, 128, ERH_MODCOD_COUNT, 1024, 16'h0a81));
      close_capture(capture, last_time);
      model.capture_end = last_time;
      log_event("capture_end", last_time);
      u_sink.ready_percent = 0;
      commit_entries(entries, capture.bursts);
      note_hold(entries[0], burst);
      if (hold_file != 0) $fdisplay(hold_file, "hold %0d %0d slot%0d", start, start + 256, entries[1].slot);
      driver.busy = 1;
      fork
        driver.play(capture);
      join_none
      wait (driver.accepted >= start + 600);
      u_sink.ready_percent = 100;
      collect();
      wait_driver();
      model.end_capture(last_time);
      log_event("capture_done", last_time);
    endtask

    task test_agc_hold();
      string folder;
      int modcods[$];
      int kbits[$];
      real esn0_db[$];

      if (!$value$plusargs("llr_probe=%s", folder)) fail("the AGC hold test needs the LLR probe");
      else begin
        hold_file = $fopen({folder, "/holds.txt"}, "w");
        if (hold_file == 0) fail($sformatf("cannot open %s/holds.txt", folder));
      end
      host.write_ok(ERH_REG_AGC_TARGET, AGC_TEST_TARGET);
      host.write_ok(ERH_REG_AGC_CTRL, 32'h0100_0000 | AGC_TEST_SHIFT);
      host.write_ok(ERH_REG_CTRL, CTRL_AGC_ENABLE);
      settle_floor(LEAD_IN);

      // committed with ENABLE 1, the reference case
      modcods = '{0, 6};
      kbits = '{1024, 1024};
      esn0_db = '{8.0, 12.0};
      agc_hold_case(modcods, kbits, esn0_db, quiet_gap(), 0);

      // committed while ENABLE is 0
      modcods = '{0, 6, 1};
      kbits = '{1024, 1024, 2048};
      esn0_db = '{8.0, 12.0, 8.0};
      agc_hold_case(modcods, kbits, esn0_db, quiet_gap(), 1);

      // the next START behind a long search, and a rejected entry behind a held report
      agc_hold_after_search();
      agc_hold_rejected();
      check_counters();
      if (hold_file != 0) $fclose(hold_file);
      hold_file = 0;
    endtask

    // short decode on each build

    task test_builds();
      enable_block();
      host.expect_read(ERH_REG_BUILD, reset_value(ERH_REG_BUILD), 32'h000f_ffff, "BUILD");
      settle_floor(LEAD_IN);
      verbose_iterations = 1;
      single_burst(0, 1024, 6.0, 0.01, int'(rng.below(80)), rng.uniform());
      single_burst(6, 2048, 13.0, -0.01, int'(rng.below(80)), rng.uniform());
      cap_case(10, 2048, 17.0, 8);
      single_burst(1, 256, 8.0, 0.0, int'(rng.below(80)), rng.uniform());
      check_counters();
    endtask

    // ESN0_REF against the noise reference and SNR_REF.ENABLE

    localparam int REF_WARM_NOISE = 6000;

    task write_snr_ref(bit [31:0] value);
      host.write_ok(ERH_REG_SNR_REF, value);
      host.expect_read(ERH_REG_SNR_REF, value, '1, "SNR_REF");
    endtask

    // bursts one after another in one capture, each with ESN0_REF demanded
    task esn0_ref_bursts(int modcods[$], int kbits[$], real esn0_db[$], int want);
      erh_capture capture;
      erh_burst bursts[$];
      erh_entry entries[$];
      longint base;
      longint uw_time;
      longint last_time;
      int guard;

      guard = 8 * ERH_SAMPLES_PER_SYMBOL;
      base = driver.accepted;
      uw_time = base + 300;
      foreach (modcods[n]) begin
        bursts.push_back(make_burst(modcods[n], kbits[n], esn0_db[n], 0.02 * (rng.uniform() - 0.5), rng.uniform()));
        entries.push_back(entry_of(uw_time - guard / 2, 64, modcods[n], kbits[n], 16'h0e00 + n));
        uw_time += bursts[n].length + guard;
      end
      last_time = uw_time - guard + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      uw_time = base + 300;
      foreach (bursts[n]) begin
        place(capture, bursts[n], uw_time);
        uw_time += bursts[n].length + guard;
      end
      demand_esn0_ref = want;
      run_capture(capture, entries, last_time);
      demand_esn0_ref = -1;
    endtask

    // bursts after a reset, before the detector's reference can hold eight block means
    task test_esn0_ref_cold();
      int modcods[$];
      int kbits[$];
      real levels[$];
      int checked_before;

      enable_block();
      settle_floor(LEAD_IN);
      checked_before = ref_checked;
      modcods = '{0, 10};
      kbits = '{256, 2048};
      levels = '{8.0, 16.0};
      esn0_ref_bursts(modcods, kbits, levels, 0);
      check_counters();

      // again right after a reset, the floor loaded from FLOOR_INIT
      reset_and_forget();
      enable_block();
      settle_floor(LEAD_IN);
      modcods = '{7, 0, 1};
      kbits = '{1024, 512, 256};
      levels = '{14.0, 6.0, 8.0};
      esn0_ref_bursts(modcods, kbits, levels, 0);
      check_counters();

      // enough noise for eight block means, then the reference holds
      settle_noise(REF_BLOCKS * REF_BLOCK + REF_WARM_NOISE);
      modcods = '{0};
      kbits = '{1024};
      levels = '{6.0};
      esn0_ref_bursts(modcods, kbits, levels, 1);
      check_counters();
      if (ref_checked - checked_before != 6) fail($sformatf("ESN0_REF checked on %0d of 6 reports", ref_checked - checked_before));
    endtask

    // SNR_REF.ENABLE clear with the reference ready, then set again
    task test_esn0_ref_disabled();
      int modcods[$];
      int kbits[$];
      real levels[$];
      int checked_before;

      enable_block();
      write_snr_ref(SNR_REF_RESET & ~(32'd1 << ERH_SNR_REF_ENABLE_BIT));
      settle_floor(LEAD_IN);
      settle_noise(REF_BLOCKS * REF_BLOCK);
      checked_before = ref_checked;
      modcods = '{0, 7, 10};
      kbits = '{1024, 2048, 2048};
      levels = '{4.0, 13.0, 16.0};
      esn0_ref_bursts(modcods, kbits, levels, 0);
      write_snr_ref(SNR_REF_RESET);
      modcods = '{0};
      kbits = '{1024};
      levels = '{4.0};
      esn0_ref_bursts(modcods, kbits, levels, 1);
      check_counters();
      if (ref_checked - checked_before != 4) fail($sformatf("ESN0_REF checked on %0d of 4 reports", ref_checked - checked_before));
    endtask

    // the reference ready and SNR_REF at its reset value
    task test_esn0_ref_warm();
      int modcods[$];
      int kbits[$];
      real levels[$];
      int checked_before;

      enable_block();
      host.expect_read(ERH_REG_SNR_REF, SNR_REF_RESET, '1, "SNR_REF reset value");
      settle_floor(LEAD_IN);
      settle_noise(REF_WARM_NOISE);
      checked_before = ref_checked;
      modcods = '{0, 5, 7, 10, 11};
      kbits = '{1024, 512, 2048, 2048, 256};
      levels = '{2.0, 9.0, 13.0, 15.0, 16.0};
      esn0_ref_bursts(modcods, kbits, levels, 1);
      settle_noise(3000);
      modcods = '{1};
      kbits = '{6144};
      levels = '{6.0};
      esn0_ref_bursts(modcods, kbits, levels, 1);
      check_counters();
      if (ref_checked - checked_before != 6) fail($sformatf("ESN0_REF checked on %0d of 6 reports", ref_checked - checked_before));
    endtask

    // three bursts inside the SNR unit

    localparam int SLOTS_APERTURE_LEAD = 8;
    localparam int SLOTS_APERTURE = SLOTS_APERTURE_LEAD + 2;

    // A burst whose UW is at the second last candidate of a short aperture, in a capture of its own
    // that opens lead samples before the UW and ends cut samples after it, or after the trailer.
    function erh_capture slots_capture(erh_burst burst, longint base, int lead, int cut, output erh_entry entry,
                                       output longint last_time);
      erh_capture capture;
      longint uw_time;
      uw_time = base + lead;
      last_time = (cut > 0) ? uw_time + cut : uw_time + burst.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, burst, uw_time);
      close_capture(capture, last_time);
      entry = entry_of(uw_time - SLOTS_APERTURE_LEAD, SLOTS_APERTURE, burst.modcod, burst.k,
                       16'h0f00 + burst.modcod);
      return capture;
    endfunction

    // Two bursts cut by tlast cut samples after their UW, then a burst that decodes, in three
    // captures played without a gap, each UW lead samples into its capture.
    task slots_case(int cut, int lead);
      erh_burst bursts[3];
      erh_capture captures[3];
      erh_entry entry;
      erh_entry entries[$];
      erh_burst aired[$];
      longint last_time[3];
      longint base;
      int modcods[3] = '{0, 6, 10};
      int sizes[3] = '{1024, 2048, 1536};
      real levels[3] = '{12.0, 15.0, 16.0};
      real offsets[3] = '{0.012, -0.012, 0.004};
      int crowded_before;
      int failed_before;

      failed_before = failures + host.errors;
      crowded_before = erh_snr_probe_pkg::crowded;
      base = driver.accepted;
      foreach (bursts[n]) begin
        bursts[n] = make_burst(modcods[n], sizes[n], levels[n], offsets[n], 0.25 + 0.5 * rng.uniform());
        captures[n] = slots_capture(bursts[n], base, lead, (n < 2) ? cut : 0, entry, last_time[n]);
        base = last_time[n] + 1;

        // each entry is predicted against the end of its own capture
        entries.delete();
        entries.push_back(entry);
        aired.delete();
        aired.push_back(bursts[n]);
        model.capture_end = last_time[n];
        log_event("capture_end", last_time[n]);
        commit_entries(entries, aired);
        model.end_capture(last_time[n]);
        log_event("capture_done", last_time[n]);
      end
      if (expected.size() < 3 || expected[expected.size()-3].outcome != ERH_OUTCOME_TRUNCATED
          || expected[expected.size()-2].outcome != ERH_OUTCOME_TRUNCATED
          || expected[expected.size()-1].outcome != ERH_OUTCOME_DECODED)
        fail("test setup: the plan model does not predict truncated, truncated and decoded");

      driver.busy = 1;
      fork
        begin
          foreach (captures[n]) driver.play(captures[n]);
        end
      join_none
      collect();
      wait_driver();
      $display("case cut %0d, lead %0d: %0d first symbols entered with three bursts inside the SNR unit, %0d checks failed",
               cut, lead, erh_snr_probe_pkg::crowded - crowded_before, failures + host.errors - failed_before);
    endtask

    task test_descriptor_slots();
      int cuts[$];
      int cut;
      int lead;
      string list;

      if (!$value$plusargs("ERH_LEAD=%d", lead)) lead = 24;
      if ($value$plusargs("ERH_CUT=%d", cut)) cuts.push_back(cut);
      else cuts = '{148, 152, 170, 240};
      enable_block();
      settle_floor(LEAD_IN);
      settle_noise(REF_WARM_NOISE);
      verbose_iterations = 1;
      foreach (cuts[n]) slots_case(cuts[n], lead);
      single_burst(1, 512, 8.0, 0.0, 40, rng.uniform());
      check_counters();

      list = "";
      foreach (erh_snr_probe_pkg::entered[n])
        list = {list, $sformatf(" %0d%s", erh_snr_probe_pkg::entered[n], erh_snr_probe_pkg::entered_abort[n] ? "a" : "")};
      $display("entries per burst into the SNR unit (a for an abort):%s", list);
      $display("at most %0d bursts inside the SNR unit at once", erh_snr_probe_pkg::most_inside);
      if (erh_snr_probe_pkg::crowded == 0)
        fail("no burst entered the SNR unit while two others were inside it, so the case was not reached");
    endtask

    task run_test(string name);
      case (name)
        "decode_k1024": test_decode(1024);
        "decode_k6144": test_decode(6144);
        "back_to_back": test_back_to_back();
        "noise_only": test_noise_only();
        "rejects": test_rejects();
        "held_write_response": test_held_write_response();
        "registers": test_registers();
        "resets": test_resets(0);
        "spacing": test_spacing();
        "tlast": test_tlast();
        "bound_after_truncation": test_bound_after_truncation();
        "bound_after_reject": test_bound_after_reject();
        "overlap": test_overlap();
        "long_gap": test_long_gap();
        "dropped": test_dropped();
        "crc_failed": test_crc_failed();
        "throughput": test_throughput();
        "impairments": test_impairments();
        "reset_first_cycle": test_resets(1);
        "rejected_transmits": test_rejected_transmits();
        "payload_in_next_aperture": test_payload_in_next_aperture();
        "early_stop": test_early_stop();
        "margin_caps": test_margin_caps();
        "no_stop": test_no_stop();
        "aperture_edges": test_aperture_edges();
        "aperture_abut": test_aperture_abut();
        "short_aperture": test_short_aperture();
        "short_aperture_random": test_short_aperture_random();
        "nested_entries": test_nested_entries();
        "nested_entries_random": test_nested_entries_random();
        "nested_crowd": test_nested_crowd();
        "nested_crowd_random": test_nested_crowd_random();
        "nested_reread": test_nested_reread();
        "nested_reread_random": test_nested_reread_random();
        "rearm_enable": test_rearm_enable();
        "rearm_late": test_rearm_late();
        "rearm_random": test_rearm_random();
        "esn0_gain_move": test_esn0_gain_move();
        "esn0_gain_reset": test_esn0_gain_reset();
        "fade_pilot": test_fade_pilot();
        "fade_erase": test_fade_erase();
        "fade_deep": test_fade_deep();
        "frontend_loss": test_frontend_loss();
        "snr_sweep": test_snr_sweep();
        "phase_noise": test_phase_noise();
        "hold_max": test_hold_max();
        "hold_buffer": test_hold_buffer();
        "fade_hold": test_fade_hold();
        "hold_events": test_hold_events();
        "builds": test_builds();
        "dc_removal": test_dc_removal();
        "dc_sweep": test_dc_sweep();
        "dc_writes": test_dc_writes();
        "agc_hold": test_agc_hold();
        "random_traffic": test_random_traffic();
        "traffic_case": test_traffic_case();
        "esn0_ref_cold": test_esn0_ref_cold();
        "esn0_ref_disabled": test_esn0_ref_disabled();
        "esn0_ref_warm": test_esn0_ref_warm();
        "descriptor_slots": test_descriptor_slots();
        default: fail({"unknown test ", name});
      endcase
    endtask
