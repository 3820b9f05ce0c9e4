    // random traffic

    localparam int TRAFFIC_LEAD = 2500;
    localparam int TRAFFIC_RESET_LEAD = 8000;
    localparam int TRAFFIC_LATE_SLACK = 200;
    localparam int TRAFFIC_EMPTY_CLEARANCE = 200;
    localparam int TRAFFIC_DETECT_SPAN = 400;
    localparam int TRAFFIC_IDLE_LIMIT = 200000;
    localparam int TRAFFIC_SLOTS_PERCENT = 25;
    localparam int TRAFFIC_SLOTS_CUT_LOW = 148;
    localparam int TRAFFIC_SLOTS_CUT_SPAN = 53;
    localparam int TRAFFIC_SLOTS_GAP_LOW = 16;
    localparam int TRAFFIC_SLOTS_GAP_SPAN = 33;
    localparam int TRAFFIC_SLOTS_LEAD = 8;

    erh_traffic_entry traffic_items[$];
    erh_expect traffic_expect[$];
    erh_traffic_entry traffic_done[$];
    erh_decoder_setting traffic_settings[$];
    erh_burst traffic_bursts[$];
    int traffic_reported = 0;
    int traffic_segment_open = 0;
    bit traffic_abort = 0;
    bit traffic_player_done = 0;
    bit traffic_commits_done = 0;
    bit traffic_host_locked = 0;
    bit traffic_stuck = 0;
    int traffic_outcomes[8];
    int traffic_near_failed = 0;
    int traffic_near_total = 0;
    int traffic_drops_seen = 0;
    int traffic_drops_required = 0;
    int traffic_cut_dropped = 0;
    bit traffic_dense = 0;
    erh_rng traffic_spacing_rng = null;
    erh_rng traffic_tight_rng = null;
    erh_rng traffic_poll_rng = null;
    erh_rng traffic_toggle_rng = null;
    erh_rng traffic_slots_rng = null;
    int traffic_slots_drawn = 0;
    int traffic_phase_outcomes[8];
    bit traffic_collect_done = 0;
    int traffic_polls = 0;
    erh_rng traffic_front_rng = null;
    erh_rng traffic_overrun_rng = null;
    erh_front_end traffic_front = null;
    int traffic_model_file = 0;
    longint traffic_first_beats[$];
    bit traffic_in_packet = 0;
    int traffic_exact_settings = 0;
    int traffic_several_settings = 0;
    longint traffic_rail_samples = 0;
    bit traffic_overrun_played = 0;
    longint traffic_overrun_count = 0;
    longint traffic_run_time[$];
    longint traffic_run_lost[$];

    // rates of the mixed-in items, raised by +ERH_DENSE
    function bit traffic_chance(int percent, int dense_percent);
      return rng.below(100) < (traffic_dense ? dense_percent : percent);
    endfunction

    // decoding threshold measured at the LLR width of the build
    function real traffic_build_threshold_db(int modcod);
      case (LLR_WIDTH)
        5: return traffic_threshold_llr5_db(modcod);
        6: return traffic_threshold_db(modcod);
        7: return traffic_threshold_llr7_db(modcod);
        default: begin
          fail($sformatf("test setup: no decoding thresholds for %0d-bit LLRs", LLR_WIDTH));
          return traffic_threshold_db(modcod);
        end
      endcase
    endfunction

    // host access shared by the committer and the register writer

    task traffic_lock();
      while (traffic_host_locked) @(posedge clk);
      traffic_host_locked = 1;
    endtask

    function void traffic_unlock();
      traffic_host_locked = 0;
    endfunction

    // a write cut by the planned reset is expected, any other refusal fails
    task traffic_write(bit [11:0] addr, bit [31:0] data, bit start_now = 0);
      int status;
      host.start_now = start_now;
      host.write(addr, data, status);
      if (status == HOST_ABORTED && traffic_abort) return;
      if (status != 0) fail($sformatf("write %h = %h gave status %0d", addr, data, status));
    endtask

    // decoder settings as written, one record per register write

    function void traffic_setting_reset();
      erh_decoder_setting setting;
      traffic_settings.delete();
      setting = new();
      setting.write_cycle = cycle;
      setting.done_cycle = cycle;
      setting.write_sample = driver.accepted;
      traffic_settings.push_back(setting);
    endfunction

    function erh_decoder_setting traffic_setting_now();
      return traffic_settings[traffic_settings.size()-1].copy();
    endfunction

    function void traffic_setting_note(erh_decoder_setting setting, longint started);
      setting.write_cycle = started;
      setting.done_cycle = cycle;
      setting.write_sample = driver.accepted;
      traffic_settings.push_back(setting);
      model.iter_cap = setting.cap;
      model.iter_stop = setting.stop;
      foreach (setting.thresholds[m]) model.modcod_thresh[m] = setting.thresholds[m];
      model.margin_table = setting.margins;
    endfunction

    function bit [31:0] traffic_ctrl(bit enable);
      return (traffic_front != null) ? traffic_front.ctrl(enable) : 32'(enable);
    endfunction

    // a slow DC setting first settles at TRAFFIC_DC_SHIFT_FAST, whose estimate it keeps
    task traffic_front_registers(bit settling = 0);
      int shift;
      if (traffic_front == null) return;
      shift = traffic_front.dc ? traffic_front.dc_shift : 0;
      if (settling && shift > TRAFFIC_DC_SHIFT_FAST) shift = TRAFFIC_DC_SHIFT_FAST;
      traffic_write(ERH_REG_AGC_TARGET, 32'(traffic_front.agc_target));
      traffic_write(ERH_REG_AGC_CTRL, 32'h0100_0000 | 32'(traffic_front.agc_shift));
      traffic_write(ERH_REG_DC_CTRL, 32'(shift));
      traffic_write(ERH_REG_CTRL, traffic_ctrl(1));
    endtask

    function erh_front_end traffic_draw_front();
      erh_front_end front;
      front = new();
      front.agc = traffic_front_rng.coin();
      front.agc_target = 160 + int'(traffic_front_rng.below(51));
      front.agc_shift = 6 + int'(traffic_front_rng.below(5));
      front.dc = traffic_front_rng.coin();
      front.dc_shift = TRAFFIC_DC_SHIFT_LOW +
          int'(traffic_front_rng.below(TRAFFIC_DC_SHIFT_HIGH - TRAFFIC_DC_SHIFT_LOW + 1));
      if (front.dc) begin
        front.dc_i = int'(traffic_front_rng.below(2 * TRAFFIC_DC_MAX + 1)) - TRAFFIC_DC_MAX;
        front.dc_q = int'(traffic_front_rng.below(2 * TRAFFIC_DC_MAX + 1)) - TRAFFIC_DC_MAX;
      end
      front.loud_percent = 5 + int'(traffic_front_rng.below(16));
      front.overrun_samples = TRAFFIC_OVERRUN_LOW + int'(traffic_front_rng.below(TRAFFIC_OVERRUN_HIGH - TRAFFIC_OVERRUN_LOW + 1));

      // one part switched off to narrow a failure
      if ($test$plusargs("ERH_NO_AGC")) front.agc = 0;
      void'($value$plusargs("ERH_AGC_SHIFT=%d", front.agc_shift));
      void'($value$plusargs("ERH_AGC_TARGET=%d", front.agc_target));
      if ($test$plusargs("ERH_NO_DC")) begin
        front.dc = 0;
        front.dc_i = 0;
        front.dc_q = 0;
      end
      if ($test$plusargs("ERH_NO_DC_REMOVAL")) front.dc = 0;
      void'($value$plusargs("ERH_DC_SHIFT=%d", front.dc_shift));
      return front;
    endfunction

    function int traffic_rails(erh_capture capture);
      int count;
      count = 0;
      foreach (capture.words[n])
        if (capture.words[n][11:0] inside {12'h800, 12'h7ff} || capture.words[n][23:12] inside {12'h800, 12'h7ff})
          count++;
      return count;
    endfunction

    function void traffic_add_dc(erh_capture capture);
      if (traffic_front == null || !traffic_front.dc) return;
      foreach (capture.si[n]) begin
        capture.si[n] += real'(traffic_front.dc_i);
        capture.sq[n] += real'(traffic_front.dc_q);
      end
    endfunction

    // a non-decreasing margin table from the weakest cap upwards
    task traffic_program_margins();
      erh_decoder_setting setting;
      int value;
      longint started;
      value = TRAFFIC_CAP_LOW + int'(rng.below(4));
      for (int i = 0; i < MARGIN_ENTRIES; i++) begin
        setting = traffic_setting_now();
        setting.margins[i] = value;
        started = cycle;
        traffic_write(ERH_REG_MARGIN_TABLE + 12'(4 * i), 32'(value));
        if (traffic_abort) return;
        traffic_setting_note(setting, started);
        value = clamp_cap(value + int'(rng.below(3)));
      end
    endtask

    task traffic_apply_rewrite(erh_traffic_rewrite rewrite);
      erh_decoder_setting setting;
      longint started;
      for (int m = 0; m < ERH_MODCOD_COUNT; m++) begin
        if (!rewrite.threshold_written[m]) continue;
        setting = traffic_setting_now();
        setting.thresholds[m] = rewrite.setting.thresholds[m];
        started = cycle;
        traffic_write(ERH_REG_MODCOD_THRESH + 12'(4 * m), 32'(rewrite.setting.thresholds[m] & 16'hffff));
        if (traffic_abort) return;
        traffic_setting_note(setting, started);
      end
      if (rewrite.cap_written) begin
        setting = traffic_setting_now();
        setting.cap = rewrite.setting.cap;
        setting.stop = rewrite.setting.stop;
        started = cycle;
        traffic_write(ERH_REG_ITER_CAP, 32'(setting.cap) | (32'(setting.stop) << ITER_STOP_BIT));
        if (traffic_abort) return;
        traffic_setting_note(setting, started);
      end
      if (rewrite.scale_written) begin
        setting = traffic_setting_now();
        setting.ext_scale = rewrite.setting.ext_scale;
        started = cycle;
        traffic_write(ERH_REG_EXT_SCALE, 32'(setting.ext_scale));
        if (traffic_abort) return;
        traffic_setting_note(setting, started);
      end
    endtask

    // planning

    function int traffic_size_count();
      int count;
      count = 0;
      for (int s = 0; s < ERH_SIZE_COUNT; s++) if (block_bits(s) <= MAX_K) count++;
      return count;
    endfunction

    function int traffic_aperture_width();
      int pick;
      pick = int'(rng.below(100));
      if (pick < 20) return 1 + int'(rng.below(16));
      if (pick < 70) return 17 + int'(rng.below(240));
      return 257 + int'(rng.below(ERH_APERTURE_MAX - 256));
    endfunction

    function int traffic_gap();
      int pick;
      pick = int'(rng.below(100));
      if (pick < (traffic_dense ? 50 : 30)) return TRAFFIC_GUARD;
      if (pick < 70) return TRAFFIC_GUARD + int'(rng.below(2000));
      return 2000 + int'(rng.below(6000));
    endfunction

    function erh_traffic_rewrite traffic_draw_rewrite(longint at_sample);
      erh_traffic_rewrite rewrite;
      rewrite = new();
      rewrite.at_sample = at_sample;
      rewrite.setting = new();
      rewrite.threshold_written = '0;
      rewrite.cap_written = rng.below(100) < 50;
      rewrite.scale_written = rng.below(100) < 40;
      if (rng.below(100) < 40 || !(rewrite.cap_written || rewrite.scale_written)) begin
        for (int n = 0; n <= int'(rng.below(3)); n++) begin
          int modcod;
          modcod = int'(rng.below(ERH_MODCOD_COUNT));
          rewrite.threshold_written[modcod] = 1;
          rewrite.setting.thresholds[modcod] = int'((-4.0 + 16.0 * rng.uniform()) * 256.0);
        end
      end
      rewrite.setting.cap = TRAFFIC_CAP_LOW + int'(rng.below(16 - TRAFFIC_CAP_LOW + 1));
      rewrite.setting.stop = rng.below(100) < 70;
      rewrite.setting.ext_scale = TRAFFIC_SCALE_LOW + int'(rng.below(TRAFFIC_SCALE_RESET - TRAFFIC_SCALE_LOW + 1));
      return rewrite;
    endfunction

    // an entry that fails one of the checks 1 to 6
    function erh_entry traffic_invalid_entry(longint reference_start, bit reference_valid, output string note);
      erh_entry entry;
      int kind;
      int kbits;
      longint start;
      start = reference_start + 1 + rng.below(100);
      kbits = block_bits(int'(rng.below(traffic_size_count())));
      kind = int'(rng.below(6));
      if (kind == 5 && !reference_valid) kind = 1;
      if (kind == 4 && MAX_K >= ERH_SIZE_MAX_K) kind = 1;
      case (kind)
        0: begin
          entry = entry_of(start, 1 + int'(rng.below(ERH_APERTURE_MAX)), ERH_MODCOD_COUNT + int'(rng.below(4)), kbits);
          note = "MODCOD out of range";
        end
        1: begin
          do kbits = int'(rng.below(65536)); while (erh_plan_model::size_lookup(16'(kbits)) >= 6'd32);
          entry = entry_of(start, 1 + int'(rng.below(ERH_APERTURE_MAX)), int'(rng.below(ERH_MODCOD_COUNT)), kbits);
          note = "unlisted block size";
        end
        2: begin
          entry = entry_of(start, 0, int'(rng.below(ERH_MODCOD_COUNT)), kbits);
          note = "zero aperture";
        end
        3: begin
          entry = entry_of(start, ERH_APERTURE_MAX + 1 + int'(rng.below(65535 - ERH_APERTURE_MAX)),
                           int'(rng.below(ERH_MODCOD_COUNT)), kbits);
          note = "oversized aperture";
        end
        4: begin
          do kbits = block_bits(int'(rng.below(ERH_SIZE_COUNT))); while (kbits <= MAX_K);
          entry = entry_of(start, 1 + int'(rng.below(ERH_APERTURE_MAX)), int'(rng.below(ERH_MODCOD_COUNT)), kbits);
          note = "block size above the build";
        end
        default: begin
          entry = entry_of(reference_start - rng.below(300), 1 + int'(rng.below(ERH_APERTURE_MAX)),
                           int'(rng.below(ERH_MODCOD_COUNT)), kbits);
          note = "start out of order";
        end
      endcase
      entry.terminal = 16'(rng.below(65536));
      return entry;
    endfunction

    function erh_traffic_stream plan_traffic(int count, longint base, int lead);
      erh_traffic_stream stream;
      erh_traffic_segment segment;
      erh_traffic_entry item;
      erh_traffic_sink_step step;
      erh_burst burst;
      longint previous_end;
      longint reference_start;
      bit reference_valid;
      longint floor_start;
      longint uw;
      int gap;
      bit toggled;
      int stall_left;
      int sizes;
      bit previous_whole;
      int previous_length;
      int close;

      stream = new();
      segment = new();
      segment.first = base;
      segment.cut = 0;
      stream.segments.push_back(segment);
      sizes = traffic_size_count();
      previous_end = base;
      reference_start = base;
      reference_valid = 0;
      floor_start = base + 1;
      stall_left = 0;
      previous_whole = 0;
      previous_length = 0;
      close = 0;

      for (int n = 0; n < count; n++) begin
        gap = (n == 0) ? lead : traffic_gap();

        // With +ERH_SLOTS two bursts cut by tlast shortly after their detection are followed by
        // a burst that decodes, each UW a few samples into its capture and at the second last
        // candidate of its aperture, so that their symbols reach the SNR unit close together.
        if (traffic_slots_rng != null) begin
          if (close > 0) close++;
          if (close > 3) close = 0;
          if (close == 0 && n > 0 && n < count - 2 && traffic_slots_rng.below(100) < TRAFFIC_SLOTS_PERCENT) begin
            close = 1;
            traffic_slots_drawn++;
          end
          if (close > 1) gap = TRAFFIC_SLOTS_GAP_LOW + int'(traffic_slots_rng.below(TRAFFIC_SLOTS_GAP_SPAN));
        end
        uw = previous_end + gap;

        // register rewrite between this burst and the previous one
        if (n > 0 && traffic_chance(25, 60))
          stream.rewrites.push_back(traffic_draw_rewrite(previous_end + rng.below(gap / 2 + 1)));

        // With +ERH_TOGGLE, ENABLE is cleared for a while in a long gap behind a long burst,
        // whose entry resolved long before. The next aperture opens 600 samples after
        // ENABLE returns, so every outcome stays as planned.
        toggled = 0;
        if (traffic_toggle_rng != null && n > 0 && gap >= 3000 && previous_whole && previous_length >= 1000
            && traffic_toggle_rng.below(100) < 50) begin
          longint back_on;
          back_on = previous_end + 100 + traffic_toggle_rng.below(1000);
          stream.disable_at.push_back(previous_end + 100);
          stream.enable_at.push_back(back_on);
          if (floor_start < back_on + 600) floor_start = back_on + 600;
          toggled = 1;
        end

        // With +ERH_OVERRUN a run of samples in consecutive clocks overruns the input FIFO in
        // a long gap behind a whole burst. The source then skips as many planned samples as
        // the FIFO kept, so that later bursts arrive at their planned times.
        if (traffic_overrun_rng != null && n > 0 && !toggled && previous_whole && gap >= 3000
            && traffic_overrun_rng.below(100) < 50) begin
          stream.overrun_at.push_back(previous_end + 200);
          stream.overrun_samples.push_back(TRAFFIC_OVERRUN_LOW +
                                           int'(traffic_overrun_rng.below(TRAFFIC_OVERRUN_HIGH - TRAFFIC_OVERRUN_LOW + 1)));
          if (floor_start < previous_end + 1000) floor_start = previous_end + 1000;
          toggled = 1;
        end

        // late entry in a long gap, committed once its start and the bound have passed
        if (n > 0 && !toggled && gap >= 3400 && traffic_chance(40, 80)) begin
          item = new(TRAFFIC_LATE, entry_of(reference_start + 1 + rng.below(64), 1 + int'(rng.below(ERH_APERTURE_MAX)),
                                            int'(rng.below(ERH_MODCOD_COUNT)),
                                            block_bits(int'(rng.below(sizes))), int'(rng.below(65536))),
                     stream.segments.size() - 1);
          item.earliest_commit = ((longint'(item.entry.start) > previous_end) ? longint'(item.entry.start) :
                                  previous_end) + model.late_margin + TRAFFIC_LATE_SLACK;
          item.note = "late start";
          stream.entries.push_back(item);
          reference_start = item.entry.start;
          reference_valid = 1;
          floor_start = item.earliest_commit + 3 * TRAFFIC_LATE_SLACK;
        end

        // aperture with nothing on air
        if (n > 0 && !toggled && gap >= 1200 && traffic_chance(40, 80)) begin
          longint low;
          longint room;
          int width;
          low = previous_end + TRAFFIC_EMPTY_CLEARANCE;
          if (low < floor_start) low = floor_start;
          room = uw - TRAFFIC_DETECT_SPAN - low;
          if (room > 0) begin
            width = 1 + int'(rng.below(int'((room < ERH_APERTURE_MAX) ? room : ERH_APERTURE_MAX)));
            item = new(TRAFFIC_EMPTY, entry_of(low + rng.below(int'(room) - width + 1), width,
                                               int'(rng.below(ERH_MODCOD_COUNT)),
                                               block_bits(int'(rng.below(sizes))), int'(rng.below(65536))),
                       stream.segments.size() - 1);
            item.note = "nothing on air";
            stream.entries.push_back(item);
            reference_start = item.entry.start;
            reference_valid = 1;
          end
        end

        // entry that validation rejects
        if (traffic_chance(15, 40)) begin
          string note;
          item = new(TRAFFIC_INVALID, traffic_invalid_entry(reference_start, reference_valid, note),
                     stream.segments.size() - 1);
          item.note = note;
          stream.entries.push_back(item);
        end

        // the burst
        begin
          int modcod;
          int width;
          int burst_lead;
          longint lead_low;
          longint lead_high;
          real threshold;
          real esn0_db;
          bit wrong_crc;
          bit loud;

          modcod = int'(rng.below(ERH_MODCOD_COUNT));
          threshold = traffic_build_threshold_db(modcod);
          wrong_crc = rng.below(100) < 6;
          if (wrong_crc)
            esn0_db = threshold + TRAFFIC_MAY_FAIL_MARGIN_DB +
                (TRAFFIC_TOP_ESN0_DB - threshold - TRAFFIC_MAY_FAIL_MARGIN_DB) * rng.uniform();
          else esn0_db = threshold + (TRAFFIC_TOP_ESN0_DB - threshold) * rng.uniform();
          // With +ERH_FRONT some QPSK bursts arrive loud enough to reach the ADC rails.
          loud = traffic_front != null && traffic_front_rng.below(100) < traffic_front.loud_percent;
          if (loud) begin
            modcod = int'(traffic_front_rng.below(5));
            threshold = traffic_build_threshold_db(modcod);
            wrong_crc = 0;
            esn0_db = TRAFFIC_LOUD_LOW_DB + TRAFFIC_LOUD_SPAN_DB * traffic_front_rng.uniform();
          end
          burst = make_burst(modcod, block_bits(int'(rng.below(sizes))), esn0_db,
                             TRAFFIC_FREQ_SPAN * (2.0 * rng.uniform() - 1.0), rng.uniform(), wrong_crc);
          if (loud) burst.esn0_known = 0;

          // UW inside the aperture, the aperture ending before the next UW
          width = traffic_aperture_width();
          lead_high = width - 1;
          if (uw - reference_start - 1 < lead_high) lead_high = uw - reference_start - 1;
          if (uw - floor_start < lead_high) lead_high = uw - floor_start;
          if (lead_high < 0) lead_high = 0;
          lead_low = width - burst.length;
          if (lead_low < 0) lead_low = 0;
          if (lead_low > lead_high) begin
            width = int'(lead_high) + burst.length;
            lead_low = lead_high;
          end
          burst_lead = int'(lead_low + rng.below(int'(lead_high - lead_low + 1)));

          // a UW on an aperture edge keeps its centre clear of the neighbouring sample
          if (burst_lead == 0 || burst_lead == width - 1) burst.delay = 0.25 + 0.5 * rng.uniform();
          if (close > 0) begin
            burst_lead = TRAFFIC_SLOTS_LEAD;
            if (uw - reference_start - 1 < burst_lead) burst_lead = int'(uw - reference_start - 1);
            if (uw - floor_start < burst_lead) burst_lead = int'(uw - floor_start);
            if (burst_lead < 0) burst_lead = 0;
            width = burst_lead + 2;
            burst.delay = 0.25 + 0.5 * traffic_slots_rng.uniform();
          end

          item = new(TRAFFIC_BURST, entry_of(uw - burst_lead, width, modcod, burst.k, int'(rng.below(65536))),
                     stream.segments.size() - 1);
          item.burst = burst;
          item.loud = loud;
          item.may_fail = loud || (!wrong_crc && esn0_db < threshold + TRAFFIC_MAY_FAIL_MARGIN_DB);
          item.note = $sformatf("MODCOD %0d K %0d at %.2f dB (threshold %.1f), freq %.4f, delay %.3f%s%s",
                                modcod, burst.k, esn0_db, threshold, burst.freq, burst.delay,
                                wrong_crc ? ", wrong CRC" : "", loud ? ", clipped" : "");
          stream.entries.push_back(item);
          reference_start = item.entry.start;
          reference_valid = 1;
          burst.uw_time = uw;
          segment.bursts.push_back(burst);
          segment.uw_times.push_back(uw);
        end

        // output readiness, with stalls over several bursts
        if (stall_left > 0) begin
          stall_left--;
          if (stall_left == 0) begin
            step = new();
            step.at_sample = uw + TRAFFIC_DETECT_SPAN;
            step.ready_percent = 20 + int'(rng.below(81));
            stream.sink_steps.push_back(step);
            stream.stall_last.push_back(step.at_sample);
          end
        end else if (traffic_chance(12, 25)) begin
          step = new();
          step.at_sample = uw - 100;
          step.ready_percent = 0;
          stream.sink_steps.push_back(step);
          stream.stall_first.push_back(step.at_sample);
          stall_left = TRAFFIC_DROP_DEPTH + int'(rng.below(3));
        end else if (rng.below(100) < 30) begin
          step = new();
          step.at_sample = uw - 100;
          step.ready_percent = 5 + int'(rng.below(96));
          stream.sink_steps.push_back(step);
        end

        // capture cut inside the burst, the next capture starting at the following sample
        if (close == 1 || close == 2) begin
          segment.last = uw + TRAFFIC_SLOTS_CUT_LOW + traffic_slots_rng.below(TRAFFIC_SLOTS_CUT_SPAN);
          item.note = {item.note, $sformatf(", cut %0d samples after the UW", segment.last - uw)};
          segment.cut = 1;
          previous_end = segment.last + 1;
          floor_start = previous_end;
          segment = new();
          segment.first = previous_end;
          segment.cut = 0;
          stream.segments.push_back(segment);
          previous_whole = 0;
        end else if (close != 3 && n < count - 1 && burst.length > 400 && traffic_chance(10, 30)) begin
          segment.last = uw + 300 + rng.below(burst.length + ERH_FILTER_TAIL + 20 - 300);
          segment.cut = 1;
          previous_end = segment.last + 1;
          floor_start = previous_end;
          segment = new();
          segment.first = previous_end;
          segment.cut = 0;
          stream.segments.push_back(segment);
          previous_whole = 0;
        end else begin
          previous_end = uw + burst.length;
          previous_whole = 1;
          previous_length = burst.length;
        end
      end

      segment.last = previous_end + TRAILER;
      if (stall_left > 0) begin
        step = new();
        step.at_sample = previous_end;
        step.ready_percent = 100;
        stream.sink_steps.push_back(step);
        stream.stall_last.push_back(step.at_sample);
      end

      // captures
      foreach (stream.segments[s]) begin
        erh_traffic_segment part;
        part = stream.segments[s];
        part.capture = make_capture(int'(part.last - part.first + 1), part.first);
        foreach (part.bursts[b]) begin
          part.capture.add_burst(tx, part.bursts[b], part.uw_times[b]);
          log_burst(part.bursts[b]);
        end
        if (part.cut) part.capture.last[part.last-part.first] = 1;
        traffic_add_dc(part.capture);
        part.capture.finish();
      end
      return stream;
    endfunction

    // cycle limit of a run

    localparam int TRAFFIC_CAP_MAX = 16;
    localparam int TRAFFIC_HALF_ITERATION_EXTRA = 150;
    localparam int TRAFFIC_STOP_WAIT = 5;
    localparam int TRAFFIC_REPORT_BEATS = 4;
    localparam int TRAFFIC_WATCHDOG_MARGIN_PERCENT = 50;
    localparam int TRAFFIC_WATCHDOG_CLOSING = 100000;

    // The decoder and the output are counted as if nothing overlapped, so the parts add up to
    // a bound of the whole run that does not depend on how the blocks queue.
    function void traffic_set_watchdog(erh_traffic_stream streams[$], int caps[$]);
      longint samples;
      longint decoding;
      longint beats_time;
      longint stalls;
      longint extra;
      longint limit;
      int blocks;
      int packets;
      longint beats;
      int slowest;
      samples = 0;
      decoding = 0;
      beats_time = 0;
      stalls = 0;
      extra = 0;
      blocks = 0;
      packets = 0;
      beats = 0;
      slowest = 100;
      foreach (streams[n]) begin
        erh_traffic_stream stream;
        longint first;
        longint last;
        int ready;
        stream = streams[n];

        // samples up to the last aperture's end or the capture's end
        first = stream.segments[0].first;
        last = stream.segments[stream.segments.size()-1].last + 1;
        foreach (stream.entries[e])
          if (stream.entries[e].kind inside {TRAFFIC_BURST, TRAFFIC_EMPTY} &&
              longint'(stream.entries[e].entry.start) + stream.entries[e].entry.aplen > last)
            last = longint'(stream.entries[e].entry.start) + stream.entries[e].entry.aplen;
        samples += (last - first) * ERH_CLOCKS_PER_SAMPLE;

        // decoding at the largest cap in force, and the packets at the slowest drawn sink
        ready = 100;
        foreach (stream.sink_steps[t])
          if (stream.sink_steps[t].ready_percent > 0 && stream.sink_steps[t].ready_percent < ready)
            ready = stream.sink_steps[t].ready_percent;
        if (ready < slowest) slowest = ready;
        foreach (stream.entries[e]) begin
          longint packet;
          packet = TRAFFIC_REPORT_BEATS;
          if (stream.entries[e].kind == TRAFFIC_BURST) begin
            longint lane;
            lane = stream.entries[e].burst.k / ENGINES;
            decoding += 2 * caps[n] * (lane + TRAFFIC_HALF_ITERATION_EXTRA) + TRAFFIC_STOP_WAIT * (caps[n] - 1) +
                lane + 1;
            packet += stream.entries[e].burst.k / 64;
            blocks++;
          end
          packets++;
          beats += packet;
          beats_time += (packet * 100 + ready - 1) / ready;
        end

        // stalls, overrun runs and the input FIFO drained ahead of a new spacing
        foreach (stream.stall_first[t])
          if (t < stream.stall_last.size()) stalls += (stream.stall_last[t] - stream.stall_first[t]) * ERH_CLOCKS_PER_SAMPLE;
        foreach (stream.overrun_samples[r])
          extra += ERH_INPUT_FIFO_DEPTH * ERH_CLOCKS_PER_SAMPLE * 4 + stream.overrun_samples[r] + 100;
        if (traffic_spacing_rng != null) extra += stream.segments.size() * ERH_INPUT_FIFO_DEPTH * ERH_CLOCKS_PER_SAMPLE;
      end
      if (traffic_front != null) extra += ERH_INPUT_FIFO_DEPTH * ERH_CLOCKS_PER_SAMPLE * 4 + traffic_front.overrun_samples + 100;

      limit = cycle + (samples + decoding + beats_time + stalls + extra) * (100 + TRAFFIC_WATCHDOG_MARGIN_PERCENT) / 100 +
          TRAFFIC_WATCHDOG_CLOSING;
      $display("watchdog: %0d cycles, from cycle %0d: samples %0d, decoding %0d (%0d blocks at cap %0d), output %0d (%0d packets, %0d beats at %0d%% ready), stalls %0d, overrun runs and drains %0d, plus %0d%% and %0d for the closing checks",
               limit, cycle, samples, decoding, blocks, caps[0], beats_time, packets, beats, slowest, stalls, extra,
               TRAFFIC_WATCHDOG_MARGIN_PERCENT, TRAFFIC_WATCHDOG_CLOSING);
      if (watchdog_given) $display("watchdog: ERH_WATCHDOG keeps %0d cycles", watchdog_limit);
      else watchdog_limit = limit;
    endfunction

    // execution

    task traffic_play(erh_traffic_stream stream, bit at_release);
      foreach (stream.segments[s]) begin
        erh_traffic_segment part;
        if (traffic_abort) break;
        part = stream.segments[s];
        // the input FIFO drains before a new spacing, because a grouped capture
        // restarts its group of consecutive samples
        if (traffic_spacing_rng != null) begin
          if (!(s == 0 && at_release)) repeat (ERH_INPUT_FIFO_DEPTH * ERH_CLOCKS_PER_SAMPLE) @(posedge clk);
          case (traffic_spacing_rng.below(3))
            0: driver.spacing = SPACING_JITTER;
            1: driver.spacing = SPACING_GROUPED;
            default: driver.spacing = SPACING_REGULAR;
          endcase
        end
        begin
          int next;
          next = 0;
          if (s == 0 && at_release) begin
            // the first sample is offered in the first clock after reset
            samples.tvalid <= 1;
            samples.tdata <= part.capture.words[0];
            samples.tlast <= part.capture.last[0];
            do @(posedge clk); while (!samples.tready);
            driver.accepted++;
            samples.tvalid <= 0;
            samples.tlast <= 0;
            next = 1;
          end
          foreach (stream.overrun_at[r]) begin
            int kept;
            int index;
            if (stream.overrun_at[r] <= part.first || stream.overrun_at[r] >= part.last) continue;
            index = int'(stream.overrun_at[r] - part.first);
            driver.play(part.capture, next, index - next);
            if (traffic_abort) break;
            traffic_overrun_run(stream.overrun_samples[r], kept);
            next = index + kept;
            for (int n = index; n < next; n++)
              if (part.capture.words[n][11:0] inside {12'h800, 12'h7ff} || part.capture.words[n][23:12] inside {12'h800, 12'h7ff})
                fail("test setup: a skipped sample lies at a rail");
          end
          if (!traffic_abort) driver.play(part.capture, next);
        end
        if (!traffic_abort) traffic_rail_samples += traffic_rails(part.capture);
      end
      driver.spacing = SPACING_REGULAR;
      traffic_player_done = 1;
    endtask

    // brings the plan model to the capture of the entry, ending the captures before it
    function void traffic_model_segment(erh_traffic_stream stream, int segment);
      while (traffic_segment_open < segment) begin
        if (stream.segments[traffic_segment_open].cut)
          model.end_capture(stream.segments[traffic_segment_open].last);
        traffic_segment_open++;
      end
      model.capture_end = stream.segments[segment].cut ? stream.segments[segment].last : -1;
    endfunction

    task traffic_commit(erh_traffic_stream stream, erh_traffic_entry item);
      erh_expect prediction;
      bit [11:0] base;

      item.entry.slot = next_slot % ERH_RING_DEPTH;
      base = ERH_REG_PLAN_BASE + 12'(16 * item.entry.slot);
      traffic_lock();
      traffic_write(base + 12'(ERH_PLAN_WORD_START), item.entry.start);
      traffic_write(base + 12'(ERH_PLAN_WORD_APLEN), {16'd0, item.entry.aplen});
      traffic_write(base + 12'(ERH_PLAN_WORD_FORMAT), {12'd0, item.entry.modcod, item.entry.kbits});
      traffic_write(base + 12'(ERH_PLAN_WORD_TERMINAL), {16'd0, item.entry.terminal});
      traffic_write(ERH_REG_PLAN_PROD, 32'((next_slot + 1) % (2 * ERH_RING_DEPTH)));
      traffic_unlock();
      if (traffic_abort) return;
      next_slot++;

      item.entry.commit_time = driver.accepted;
      traffic_model_segment(stream, item.segment);
      prediction = model.predict(item.entry, traffic_bursts, item.entry.commit_time);
      if (model.problem != "") fail({"test setup: ", model.problem});
      model.problem = "";
      if ((item.kind == TRAFFIC_LATE) != (prediction.reason == ERH_REASON_LATE))
        fail($sformatf("test setup: slot %0d (%s) committed at %0d predicts reason %0d", item.entry.slot,
                       item.note, item.entry.commit_time, prediction.reason));
      if ((item.kind == TRAFFIC_BURST) != (prediction.burst != null))
        fail($sformatf("test setup: slot %0d (%s) finds %s burst", item.entry.slot, item.note,
                       (prediction.burst == null) ? "no" : "a"));
      prediction.decode_or_fail = item.may_fail || traffic_model_file != 0;
      item.predicted = prediction.outcome;
      if ($test$plusargs("ERH_TRAFFIC_LIST"))
        $display("slot %0d committed at %0d: start %0d aperture %0d, %s, UW %0d, outcome %0d reason %0d",
                 item.entry.slot, item.entry.commit_time, item.entry.start, item.entry.aplen, item.note,
                 (item.burst != null) ? item.burst.uw_time : -1, prediction.outcome, prediction.reason);
      traffic_expect.push_back(prediction);
      traffic_items.push_back(item);
      history.push_back(prediction);
      log_entry(prediction);
    endtask

    task traffic_feed(erh_traffic_stream stream, bit at_release);
      if (at_release) begin
        traffic_lock();
        traffic_write(ERH_REG_CTRL, traffic_ctrl(1), 1);
        traffic_front_registers();
        traffic_program_margins();
        traffic_unlock();
      end
      foreach (stream.entries[e]) begin
        erh_traffic_entry item;
        item = stream.entries[e];
        if (item.earliest_commit >= 0)
          wait (driver.accepted >= item.earliest_commit || traffic_abort || traffic_stuck);

        // with +ERH_TIGHT an entry is committed shortly before its aperture opens
        if (traffic_tight_rng != null && item.kind inside {TRAFFIC_BURST, TRAFFIC_EMPTY}) begin
          longint due;
          due = longint'(item.entry.start) - 64 - traffic_tight_rng.below(512);
          wait (driver.accepted >= due || traffic_abort || traffic_stuck || traffic_player_done);
        end
        while (next_slot - traffic_reported >= ERH_RING_DEPTH && !traffic_abort && !traffic_stuck)
          @(posedge clk);
        if (traffic_abort || traffic_stuck) break;
        traffic_commit(stream, item);
        if (traffic_abort) break;
      end
      traffic_commits_done = 1;
    endtask

    task traffic_rewrites(erh_traffic_stream stream);
      foreach (stream.rewrites[r]) begin
        wait (driver.accepted >= stream.rewrites[r].at_sample || traffic_abort || traffic_player_done);
        if (traffic_abort) break;
        traffic_lock();
        traffic_apply_rewrite(stream.rewrites[r]);
        traffic_unlock();
      end
    endtask

    task traffic_toggle(erh_traffic_stream stream);
      foreach (stream.disable_at[t]) begin
        wait (driver.accepted >= stream.disable_at[t] || traffic_abort || traffic_player_done);
        if (traffic_abort || traffic_player_done) break;
        traffic_lock();
        traffic_write(ERH_REG_CTRL, traffic_ctrl(0));
        traffic_unlock();
        wait (driver.accepted >= stream.enable_at[t] || traffic_abort);
        if (traffic_abort) break;
        traffic_lock();
        traffic_write(ERH_REG_CTRL, traffic_ctrl(1));
        traffic_unlock();
      end
    endtask

    task traffic_steer_sink(erh_traffic_stream stream);
      foreach (stream.sink_steps[s]) begin
        wait (driver.accepted >= stream.sink_steps[s].at_sample || traffic_abort || traffic_player_done);
        if (traffic_abort) break;
        u_sink.ready_percent = stream.sink_steps[s].ready_percent;
      end
      if (!traffic_abort) u_sink.ready_percent = 100;
    endtask

    task traffic_reset_at(erh_traffic_stream stream);
      wait (driver.accepted >= stream.reset_sample || traffic_player_done);
      repeat (rng.below(4)) @(posedge clk);
      $display("reset at sample %0d, cycle %0d, %0d entries without a report", driver.accepted, cycle,
               traffic_expect.size());
      traffic_abort = 1;
      rst_n <= 0;
      driver.stop = 1;
    endtask

    // scoreboard additions

    // A bank is returned once its hard decisions are in the payload buffer, which is before the
    // first beat of its report, and the bank request follows the last UW sample by over 500 clocks.
    // Earlier bursts whose report began no earlier than 64 clocks before this UW arrived therefore
    // bound the busy banks from above.
    function int traffic_holding(erh_traffic_entry item);
      longint arrival;
      int count;
      arrival = 0;
      if (symbol_cycle.exists(traffic_port_index(item.burst.uw_time))
          && symbol_cycle[traffic_port_index(item.burst.uw_time)] >= 0)
        arrival = symbol_cycle[traffic_port_index(item.burst.uw_time)];
      count = 0;
      foreach (traffic_done[n]) begin
        if (!(traffic_done[n].seen inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED, ERH_OUTCOME_TRUNCATED}))
          continue;
        if (traffic_done[n].first_cycle + 64 >= arrival) count++;
      end
      return count;
    endfunction

    // The block is taken after the last sample of its burst arrived and before the first beat of
    // its report. A setting is a candidate when it may have been in force inside that window, which
    // runs from the start of its own write to the end of the next one.
    function void traffic_pick_setting(erh_report report, erh_expect want, erh_traffic_entry item,
                                       ref erh_decoder_setting candidates[$]);
      erh_decoder_setting chosen;
      longint low;
      longint high;
      longint last_sample;
      string tried;
      last_sample = traffic_port_index(want.burst.uw_time + want.burst.length - 1);
      low = 0;
      if (symbol_cycle.exists(last_sample) && symbol_cycle[last_sample] >= 0) low = symbol_cycle[last_sample];
      high = item.first_cycle + 2;
      candidates.delete();
      foreach (traffic_settings[i]) begin
        if (traffic_settings[i].write_cycle > high) continue;
        if (i < traffic_settings.size() - 1 && traffic_settings[i+1].done_cycle + 2 < low) continue;
        candidates.push_back(traffic_settings[i]);
      end
      if (candidates.size() == 0) candidates.push_back(traffic_settings[traffic_settings.size()-1]);
      if (candidates.size() == 1) traffic_exact_settings++;
      else traffic_several_settings++;

      chosen = null;
      tried = "";
      foreach (candidates[i]) begin
        tried = {tried, " [", candidates[i].text(), "]"};
        if (chosen == null && candidates[i].allows(int'(report.modcod), int'($signed(report.esn0)),
                                                    int'(report.iterations), report.outcome == ERH_OUTCOME_CRC_FAILED))
          chosen = candidates[i];
      end
      if (chosen == null) begin
        $display("slot %0d: no setting in force allows %0d half-iterations:%s", want.entry.slot,
                 report.iterations, tried);
        chosen = candidates[candidates.size()-1];
      end
      want.iter_cap = chosen.cap;
      want.iter_stop = chosen.stop;
      want.threshold = chosen.thresholds[report.modcod];
      want.margins = chosen.margins;
    endfunction

    // report and candidate settings of a decoded block for the model decode
    function void traffic_log_block(erh_report report, erh_decoder_setting candidates[$]);
      string bits;
      if (traffic_model_file == 0) return;
      bits = "";
      foreach (report.payload[n]) bits = {bits, report.payload[n] ? "1" : "0"};
      $fdisplay(traffic_model_file, "report %0d %0d %0d %0d %0d %0d %s", report.slot, report.outcome,
                report.iterations, report.esn0, report.modcod, report.kbits, bits);
      foreach (candidates[i]) $fdisplay(traffic_model_file, "%s", candidates[i].line(int'(report.modcod)));
      $fflush(traffic_model_file);
    endfunction

    task traffic_watch_beats();
      forever begin
        @(posedge clk);
        if (!rst_n) traffic_in_packet = 0;
        else if (out_tvalid && out_tready) begin
          if (!traffic_in_packet) traffic_first_beats.push_back(cycle);
          traffic_in_packet = !out_tlast;
        end
      end
    endtask

    function void traffic_take(erh_packet packet);
      erh_report report;
      erh_expect want;
      erh_traffic_entry item;
      int failed_before;

      log_packet(packet);
      checked_packets++;
      report = new();
      if (!report.parse(packet)) fail($sformatf("packet shape: %s", report.error));
      if (traffic_expect.size() == 0) begin
        fail($sformatf("packet without a committed entry: %s", report.text()));
        return;
      end
      want = traffic_expect.pop_front();
      item = traffic_items.pop_front();
      traffic_reported++;
      if (traffic_first_beats.size() == 0) begin
        fail($sformatf("slot %0d: no first beat seen for its packet", want.entry.slot));
        item.first_cycle = packet.end_cycle;
      end else item.first_cycle = traffic_first_beats.pop_front();

      if (report.outcome == ERH_OUTCOME_DROPPED && want.burst != null
          && want.outcome inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED, ERH_OUTCOME_TRUNCATED}) begin
        int holding;
        holding = traffic_holding(item);
        if (holding >= ERH_BANKS) set_outcome(want, ERH_OUTCOME_DROPPED);
        else
          $display("slot %0d: dropped while at most %0d earlier bursts could hold a bank", want.entry.slot,
                   holding);
      end
      if (report.outcome inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED}) begin
        erh_decoder_setting candidates[$];
        if (want.burst != null) traffic_pick_setting(report, want, item, candidates);
        else candidates.push_back(traffic_settings[traffic_settings.size()-1]);
        traffic_log_block(report, candidates);
      end

      failed_before = failures;
      check_report(report, want);
      log_chain_report(report);
      if (failures != failed_before)
        $display("slot %0d: %s, entry start %0d aperture %0d, burst UW %0d, committed at %0d",
                 want.entry.slot, item.note, want.entry.start, want.entry.aplen,
                 (want.burst != null) ? want.burst.uw_time : -1, want.entry.commit_time);

      if (item.gain_reads == 2 && item.gain_first != item.gain_last && verbose_iterations)
        $display("slot %0d: outcome %0d, AGC_GAIN %0d and %0d inside its burst (%s)", want.entry.slot, report.outcome,
                 item.gain_first, item.gain_last, item.note);
      if (item.gain_reads == 2 && report.outcome inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED}
          && item.entry.commit_time < item.burst.uw_time && item.gain_first != item.gain_last)
        fail($sformatf("slot %0d: AGC_GAIN %0d near the start of its burst and %0d near the end", want.entry.slot,
                       item.gain_first, item.gain_last));
      item.seen = report.outcome;
      item.reported = 1;
      item.end_cycle = packet.end_cycle;
      traffic_done.push_back(item);
      traffic_outcomes[report.outcome]++;
      traffic_phase_outcomes[report.outcome]++;
      if (report.outcome == ERH_OUTCOME_DROPPED) traffic_drops_seen++;
      if (report.outcome == ERH_OUTCOME_DROPPED && item.predicted == ERH_OUTCOME_TRUNCATED) traffic_cut_dropped++;
      if (item.may_fail && !item.loud && want.burst != null && traffic_model_file == 0) begin
        traffic_near_total++;
        if (report.outcome == ERH_OUTCOME_CRC_FAILED) begin
          traffic_near_failed++;
          $display("slot %0d: %s failed its CRC within %.1f dB of its threshold", want.entry.slot, item.note,
                   TRAFFIC_MAY_FAIL_MARGIN_DB);
        end
      end
    endfunction

    task traffic_collect();
      int idle;
      idle = 0;
      while (!traffic_abort) begin
        @(posedge clk);
        if (traffic_player_done) idle++;
        while (u_sink.packets.size() != 0) begin
          traffic_take(u_sink.packets.pop_front());
          idle = 0;
        end
        if (traffic_player_done && traffic_commits_done && traffic_expect.size() == 0) break;
        if (idle >= TRAFFIC_IDLE_LIMIT) begin
          traffic_stuck = 1;
          foreach (traffic_expect[n])
            fail($sformatf("slot %0d (%s) not reported within %0d idle clocks", traffic_expect[n].entry.slot,
                           traffic_items[n].note, TRAFFIC_IDLE_LIMIT));
          break;
        end
      end

      // packets that ended in the clock of the reset
      while (u_sink.packets.size() != 0) traffic_take(u_sink.packets.pop_front());
      traffic_collect_done = 1;
    endtask

    function bit [11:0] traffic_counter_address(int outcome);
      case (outcome)
        ERH_OUTCOME_DECODED: return ERH_REG_CNT_DECODED;
        ERH_OUTCOME_CRC_FAILED: return ERH_REG_CNT_CRC_FAILED;
        ERH_OUTCOME_NOT_DETECTED: return ERH_REG_CNT_NOT_DETECTED;
        ERH_OUTCOME_TRUNCATED: return ERH_REG_CNT_TRUNCATED;
        ERH_OUTCOME_DROPPED: return ERH_REG_CNT_DROPPED;
        default: return ERH_REG_CNT_REJECTED;
      endcase
    endfunction

    // An outcome counter, PLAN_CONS or PENDING read while traffic runs must lie between
    // the reports collected before the read and one more than those collected after it,
    // because the collector takes a packet up to a clock after its last beat.
    task traffic_poll();
      bit [31:0] value;
      int status;
      int choice;
      int low;
      int high;
      int committed;
      bit [11:0] address;
      while (!traffic_collect_done && !traffic_abort) begin
        repeat (500 + traffic_poll_rng.below(3000)) @(posedge clk);
        if (traffic_collect_done || traffic_abort) break;
        choice = int'(traffic_poll_rng.below(8));
        address = (choice < 6) ? traffic_counter_address(choice) : (choice == 6) ? ERH_REG_PLAN_CONS : ERH_REG_STATUS;
        traffic_lock();
        committed = next_slot;
        low = (choice < 6) ? traffic_phase_outcomes[choice] : traffic_reported;
        host.read(address, value, status);
        high = ((choice < 6) ? traffic_phase_outcomes[choice] : traffic_reported) + 1;
        traffic_unlock();
        if (status == HOST_ABORTED && traffic_abort) break;
        traffic_polls++;
        if (status != 0) begin
          fail($sformatf("read %h during traffic gave status %0d", address, status));
          continue;
        end
        case (choice)
          6: begin
            if ((int'(value) - low % (2 * ERH_RING_DEPTH) + 2 * ERH_RING_DEPTH) % (2 * ERH_RING_DEPTH) > high - low)
              fail($sformatf("PLAN_CONS %0d with %0d to %0d reports seen", value, low, high));
          end
          // explicit bounds, because Verilator 5.052 fails an inside range whose lower
          // bound is negative
          7: begin
            if (int'(value[22:16]) < committed - high || int'(value[22:16]) > committed - low)
              fail($sformatf("STATUS PENDING %0d with %0d committed and %0d to %0d reports seen", value[22:16],
                             committed, low, high));
          end
          default: begin
            if (longint'(value) < longint'(low) || longint'(value) > longint'(high))
              fail($sformatf("counter %h reads %0d with %0d to %0d such reports seen", address, value, low, high));
          end
        endcase
      end
    endtask

    // At least one burst is dropped when the sink is stalled over enough detections
    // to fill both payload-buffer halves and every bank.
    function void traffic_check_drops(erh_traffic_stream stream);
      foreach (stream.stall_first[w]) begin
        int banked;
        int dropped;
        if (w >= stream.stall_last.size()) break;
        banked = 0;
        dropped = 0;
        foreach (traffic_done[n]) begin
          erh_traffic_entry item;
          item = traffic_done[n];
          if (item.burst == null) continue;
          if (item.burst.uw_time < stream.stall_first[w]
              || item.burst.uw_time + TRAFFIC_DETECT_SPAN > stream.stall_last[w])
            continue;
          if (item.predicted inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED}) banked++;
          if (item.seen == ERH_OUTCOME_DROPPED) dropped++;
        end
        $display("stall from sample %0d to %0d: %0d bursts to decode, %0d dropped", stream.stall_first[w],
                 stream.stall_last[w], banked, dropped);
        if (banked >= TRAFFIC_DROP_DEPTH) begin
          traffic_drops_required++;
          if (dropped == 0)
            fail($sformatf("no drop among %0d bursts detected behind a stalled sink", banked));
        end
      end
    endfunction

    task run_traffic(erh_traffic_stream stream, bit at_release);
      traffic_player_done = 0;
      traffic_commits_done = 0;
      traffic_collect_done = 0;
      foreach (traffic_phase_outcomes[n]) traffic_phase_outcomes[n] = 0;
      traffic_segment_open = 0;
      traffic_bursts.delete();
      foreach (stream.segments[s]) begin
        erh_traffic_segment part;
        part = stream.segments[s];
        foreach (part.bursts[b]) begin
          traffic_bursts.push_back(part.bursts[b]);
          note_air(part.bursts[b], part.last + 1);
          symbol_cycle[part.bursts[b].uw_time] = -1;
          symbol_cycle[part.bursts[b].uw_time + part.bursts[b].length - 1] = -1;
        end
      end
      fork
        traffic_play(stream, at_release);
        traffic_feed(stream, at_release);
        traffic_rewrites(stream);
        traffic_steer_sink(stream);
        traffic_collect();
        traffic_poll();
        traffic_toggle(stream);
        traffic_watch_gain(stream);
        if (stream.reset_sample >= 0) traffic_reset_at(stream);
      join
    endtask

    // Behind a stalled sink the ring is filled to 64 entries with rejects, an overfilling
    // PLAN_PROD write and a write to an owned entry must be refused, and the ring then drains.
    task traffic_fill_ring(erh_traffic_stream stream);
      int free;
      bit [11:0] last_entry;
      u_sink.ready_percent = 0;
      repeat (20) @(posedge clk);
      while (u_sink.packets.size() != 0) traffic_take(u_sink.packets.pop_front());
      free = ERH_RING_DEPTH - (next_slot - traffic_reported);
      for (int n = 0; n < free; n++) begin
        erh_traffic_entry item;
        string note;
        item = new(TRAFFIC_INVALID, traffic_invalid_entry(0, 0, note), stream.segments.size() - 1);
        item.note = {note, " filling the ring"};
        traffic_commit(stream, item);
      end
      host.expect_read(ERH_REG_STATUS, 32'(ERH_RING_DEPTH) << 16, 32'h007f_0000, "PENDING with a full ring");
      expect_write(ERH_REG_PLAN_PROD, 32'((next_slot + 1) % (2 * ERH_RING_DEPTH)), RESPONSE_SLVERR,
                   "PLAN_PROD past a full ring");
      host.expect_read(ERH_REG_PLAN_PROD, 32'(next_slot % (2 * ERH_RING_DEPTH)), '1, "PLAN_PROD after an overfill");
      last_entry = ERH_REG_PLAN_BASE + 12'(16 * ((next_slot - 1) % ERH_RING_DEPTH));
      expect_write(last_entry + 12'(ERH_PLAN_WORD_APLEN), 32'h55, RESPONSE_SLVERR, "write to an owned entry");
      host.expect_read(last_entry + 12'(ERH_PLAN_WORD_APLEN), 32'(traffic_items[traffic_items.size()-1].entry.aplen),
                       '1, "owned entry after a refused write");
      u_sink.ready_percent = 100;
      traffic_collect_done = 0;
      traffic_collect();
    endtask

    // AGC_GAIN is read near the start and near the end of every burst of 600 samples or more.
    // The two must agree when the burst was decoded, because its entry then covered the whole
    // burst from its commit to its report.
    task traffic_watch_gain(erh_traffic_stream stream);
      foreach (stream.entries[e]) begin
        erh_traffic_entry item;
        longint first_read;
        longint last_read;
        bit [31:0] value;
        int status;
        item = stream.entries[e];
        if (item.kind != TRAFFIC_BURST || item.burst.length < 600) continue;
        first_read = item.burst.uw_time + 40;
        last_read = item.burst.uw_time + item.burst.length - 200;
        for (int n = 0; n < 2; n++) begin
          wait (driver.accepted >= ((n == 0) ? first_read : last_read) || traffic_abort || traffic_player_done);
          if (traffic_abort || traffic_player_done) return;
          traffic_lock();
          host.read(ERH_REG_AGC_GAIN, value, status);
          traffic_unlock();
          if (status == HOST_ABORTED && traffic_abort) return;
          if (status != 0 || driver.accepted >= item.burst.uw_time + item.burst.length) break;
          if (n == 0) item.gain_first = value;
          else item.gain_last = value;
          item.gain_reads++;
        end
      end
    endtask

    // port index of a sample time, counting the samples that the input FIFO discarded before it
    function longint traffic_port_index(longint sample_time);
      longint index;
      index = sample_time;
      foreach (traffic_run_time[r]) if (traffic_run_time[r] <= sample_time) index += traffic_run_lost[r];
      return index;
    endfunction

    // The input FIFO is empty after the idle stretch, so the first 8 samples of a run in
    // consecutive clocks enter it, and the conditioning takes at most one every four clocks.
    // A run of N samples therefore loses between N - 8 - ceil(N / 4) and N - 8 of them.
    task traffic_overrun_run(int count, output int kept);
      erh_capture run;
      bit [31:0] overruns;
      bit [31:0] sample_time;
      int status;
      int low;
      int high;
      longint lost;
      longint moved[$];
      kept = 0;
      repeat (ERH_INPUT_FIFO_DEPTH * ERH_CLOCKS_PER_SAMPLE * 4) @(posedge clk);
      run = make_capture(count, driver.accepted);
      run.finish();
      if (traffic_rails(run) != 0) fail("test setup: a sample of the overrun run lies at a rail");
      begin
        erh_spacing_e spacing;
        spacing = driver.spacing;
        driver.spacing = SPACING_REGULAR;
        driver.regular_interval = 1;
        driver.play(run);
        driver.regular_interval = ERH_CLOCKS_PER_SAMPLE;
        driver.spacing = spacing;
      end
      if (traffic_abort) return;
      repeat (100) @(posedge clk);
      low = count - ERH_INPUT_FIFO_DEPTH - (count + ERH_CLOCKS_PER_SAMPLE - 1) / ERH_CLOCKS_PER_SAMPLE;
      high = count - ERH_INPUT_FIFO_DEPTH;
      traffic_lock();
      host.read(ERH_REG_CNT_OVERRUN, overruns, status);
      if (status == 0) host.read(ERH_REG_SAMPLE_TIME, sample_time, status);
      traffic_unlock();
      if (status == HOST_ABORTED && traffic_abort) return;
      if (status != 0) begin
        fail($sformatf("CNT_OVERRUN or SAMPLE_TIME read gave status %0d", status));
        return;
      end
      lost = longint'(overruns) - traffic_overrun_count;
      $display("overrun run of %0d samples in consecutive clocks at sample %0d: %0d lost, %0d to %0d expected", count,
               driver.accepted - count, lost, low, high);
      if (lost < longint'(low) || lost > longint'(high)) begin
        fail($sformatf("CNT_OVERRUN rose by %0d after a run of %0d samples, %0d to %0d expected", lost, count, low,
                       high));
        if (lost < 0 || lost > count) lost = low;
      end
      traffic_overrun_played = 1;
      traffic_overrun_count = longint'(overruns);

      // later samples keep their planned times, their port indices move by the loss
      driver.accepted -= lost;
      foreach (symbol_cycle[key]) if (key >= port_samples) moved.push_back(key);
      foreach (moved[m]) begin
        symbol_cycle.delete(moved[m]);
        symbol_cycle[moved[m] + lost] = -1;
      end
      traffic_run_time.push_back(driver.accepted);
      traffic_run_lost.push_back(lost);
      if (longint'(sample_time) != driver.accepted)
        fail($sformatf("SAMPLE_TIME %0d after the overrun run, %0d samples kept", sample_time, driver.accepted));
      kept = count - int'(lost);
    endtask

    task traffic_overrun();
      int kept;
      if (traffic_front == null) return;
      traffic_overrun_run(traffic_front.overrun_samples, kept);
    endtask

    // every bank returned, the ring drained and the counters and interrupts as reported
    task traffic_check_end();
      bit [31:0] want_irq;
      repeat (50) @(posedge clk);
      host.expect_read(ERH_REG_STATUS, 32'h0000_0400, 32'h007f_073f, "STATUS after the stream");
      check_counters();
      host.expect_read(ERH_REG_CNT_OVERRUN, 32'(traffic_overrun_count), '1, "CNT_OVERRUN after the stream");
      host.expect_read(ERH_REG_CNT_SATURATION, 32'(traffic_rail_samples), '1, "CNT_SATURATION after the stream");
      want_irq = 32'(1 << ERH_IRQ_REPORT) | 32'(1 << ERH_IRQ_RING_EMPTY);
      if (traffic_overrun_played) want_irq |= 32'(1 << ERH_IRQ_OVERRUN);
      if (count_outcome(history, ERH_OUTCOME_DROPPED) != 0) want_irq |= 32'(1 << ERH_IRQ_DROPPED);
      if (count_outcome(history, ERH_OUTCOME_REJECTED) != 0) want_irq |= 32'(1 << ERH_IRQ_REJECTED);
      if (count_outcome(history, ERH_OUTCOME_CRC_FAILED) != 0) want_irq |= 32'(1 << ERH_IRQ_CRC_FAILED);
      host.expect_read(ERH_REG_IRQ_STATUS, want_irq, '1, "IRQ_STATUS after the stream");

      // the interrupt line under a random mask
      begin
        bit [31:0] mask;
        mask = 32'(rng.below(64));
        host.write_ok(ERH_REG_IRQ_ENABLE, mask);
        repeat (2) @(posedge clk);
        if (irq != |(want_irq & mask)) fail($sformatf("irq %0d with IRQ_ENABLE %h", irq, mask));
      end
    endtask

    task test_random_traffic();
      erh_traffic_stream first;
      erh_traffic_stream second;
      int count;
      bit with_reset;

      if (!$value$plusargs("ERH_BURSTS=%d", count)) count = 10;
      with_reset = $test$plusargs("ERH_RESET");
      traffic_dense = $test$plusargs("ERH_DENSE");
      verbose_iterations = $test$plusargs("ERH_VERBOSE");
      if ($test$plusargs("ERH_SPACING")) traffic_spacing_rng = new(64'(seed) + 64'd4099);
      if ($test$plusargs("ERH_TIGHT")) traffic_tight_rng = new(64'(seed) + 64'd8191);
      traffic_poll_rng = new(64'(seed) + 64'd16381);
      if ($test$plusargs("ERH_TOGGLE")) traffic_toggle_rng = new(64'(seed) + 64'd32749);
      if ($test$plusargs("ERH_OVERRUN")) traffic_overrun_rng = new(64'(seed) + 64'd131071);
      if ($test$plusargs("ERH_SLOTS")) traffic_slots_rng = new(64'(seed) + 64'd262139);
      if ($test$plusargs("ERH_FRONT")) begin
        traffic_front_rng = new(64'(seed) + 64'd65521);
        traffic_front = traffic_draw_front();
        $display("front end: %s", traffic_front.text());
      end
      begin
        string folder;
        if ($value$plusargs("llr_probe=%s", folder)) begin
          traffic_model_file = $fopen({folder, "/reports.txt"}, "w");
          if (traffic_model_file == 0) fail($sformatf("cannot open %s/reports.txt", folder));
          else $fdisplay(traffic_model_file, "build %0d %0d %0d", ENGINES, MAX_K, LLR_WIDTH);
        end
      end
      foreach (traffic_outcomes[n]) traffic_outcomes[n] = 0;
      fork
        traffic_watch_beats();
      join_none

      enable_block();
      traffic_lock();
      traffic_front_registers(1);
      traffic_unlock();
      settle_floor(LEAD_IN);

      // DC removal settles on a capture of its own, so that the floor learns after the transient
      if (traffic_front != null && traffic_front.dc) begin
        erh_capture lead;
        lead = make_capture(TRAFFIC_DC_LEAD, driver.accepted);
        traffic_add_dc(lead);
        lead.finish();
        driver.play(lead);
        traffic_rail_samples += traffic_rails(lead);

        // written with the front end empty, so that the LLR probe knows the sample it applies from
        if (traffic_front.dc_shift > TRAFFIC_DC_SHIFT_FAST) begin
          repeat (16 * ERH_CLOCKS_PER_SAMPLE) @(posedge clk);
          traffic_lock();
          traffic_write(ERH_REG_DC_CTRL, 32'(traffic_front.dc_shift));
          traffic_unlock();
        end
      end
      traffic_setting_reset();
      traffic_program_margins();

      first = plan_traffic(with_reset ? count / 2 + 1 : count, driver.accepted, TRAFFIC_LEAD);
      if (with_reset) begin
        erh_traffic_segment last;
        second = plan_traffic(count - count / 2, 0, TRAFFIC_RESET_LEAD);
        last = first.segments[first.segments.size()-1];
        first.reset_sample = first.segments[0].first + TRAFFIC_LEAD +
            rng.below(int'(last.last - first.segments[0].first - TRAFFIC_LEAD));
      end
      $display("stream of %0d entries in %0d captures, %0d rewrites, %0d stalls, %0d ENABLE toggles",
               first.entries.size(), first.segments.size(), first.rewrites.size(), first.stall_first.size(),
               first.disable_at.size());

      // the table after a reset is written later, so that stream is decoded at the largest cap
      begin
        erh_traffic_stream streams[$];
        int caps[$];
        erh_decoder_setting setting;
        int cap;
        setting = traffic_setting_now();
        cap = 1;
        foreach (setting.margins[i]) if (setting.margins[i] > cap) cap = setting.margins[i];
        streams.push_back(first);
        caps.push_back(cap);
        if (with_reset) begin
          streams.push_back(second);
          caps.push_back(TRAFFIC_CAP_MAX);
        end
        traffic_set_watchdog(streams, caps);
      end
      run_traffic(first, 0);

      if (with_reset) begin
        repeat (2 + rng.below(6)) @(posedge clk);
        wait (!host.busy);
        model.reset();
        next_slot = 0;
        history.delete();
        traffic_expect.delete();
        traffic_items.delete();
        traffic_done.delete();
        traffic_reported = 0;
        symbol_cycle.delete();
        u_sink.packets.delete();
        traffic_first_beats.delete();
        traffic_rail_samples = 0;
        traffic_run_time.delete();
        traffic_run_lost.delete();
        traffic_overrun_count = 0;
        traffic_overrun_played = 0;
        traffic_host_locked = 0;
        traffic_abort = 0;
        u_sink.ready_percent = 100;
        $display("stream of %0d entries resumes in the first clock after reset, %0d ENABLE toggles",
                 second.entries.size(), second.disable_at.size());
        rst_n <= 1;
        traffic_setting_reset();
        run_traffic(second, 1);
        traffic_check_drops(second);
        traffic_overrun();
        traffic_fill_ring(second);
      end else begin
        traffic_check_drops(first);
        traffic_overrun();
        traffic_fill_ring(first);
      end

      traffic_check_end();
      $display("outcomes: %0d decoded, %0d CRC failed, %0d not detected, %0d truncated, %0d dropped, %0d rejected",
               traffic_outcomes[ERH_OUTCOME_DECODED], traffic_outcomes[ERH_OUTCOME_CRC_FAILED],
               traffic_outcomes[ERH_OUTCOME_NOT_DETECTED], traffic_outcomes[ERH_OUTCOME_TRUNCATED],
               traffic_outcomes[ERH_OUTCOME_DROPPED], traffic_outcomes[ERH_OUTCOME_REJECTED]);
      $display("%0d of %0d bursts within %.1f dB of their threshold failed their CRC, %0d stalls required a drop",
               traffic_near_failed, traffic_near_total, TRAFFIC_MAY_FAIL_MARGIN_DB, traffic_drops_required);
      $display("%0d bursts cut by tlast were dropped, %0d register reads during traffic", traffic_cut_dropped,
               traffic_polls);
      $display("%0d decoded blocks with one decoder setting in force, %0d with several, %0d samples at a rail",
               traffic_exact_settings, traffic_several_settings, traffic_rail_samples);
      if (traffic_slots_rng != null)
        $display("%0d close pairs of truncations drawn, at most %0d bursts inside the SNR unit at once, %0d first symbols entered with three inside",
                 traffic_slots_drawn, erh_snr_probe_pkg::most_inside, erh_snr_probe_pkg::crowded);
      $display("run ended at cycle %0d, watchdog at %0d", cycle, watchdog_limit);
      if (traffic_model_file != 0) $fflush(traffic_model_file);
    endtask

    // one drawn burst again, alone and repeated, to narrow a stream failure
    task test_traffic_case();
      int modcod;
      int kbits;
      int repeat_count;
      int failed;
      real esn0_db;
      real freq;
      real delay;
      bit [31:0] crc_failed;

      if (!$value$plusargs("ERH_MODCOD=%d", modcod)) modcod = 0;
      if (!$value$plusargs("ERH_K=%d", kbits)) kbits = 1024;
      if (!$value$plusargs("ERH_ESN0=%f", esn0_db)) esn0_db = 8.0;
      if (!$value$plusargs("ERH_FREQ=%f", freq)) freq = 0.0;
      if (!$value$plusargs("ERH_REPEAT=%d", repeat_count)) repeat_count = 1;
      allow_failure = $test$plusargs("ERH_MAY_FAIL");
      verbose_iterations = $test$plusargs("ERH_VERBOSE");
      enable_block();
      settle_floor(LEAD_IN);
      failed = 0;
      for (int n = 0; n < repeat_count; n++) begin
        int failed_before;
        failed_before = failures;
        if (!$value$plusargs("ERH_DELAY=%f", delay)) delay = rng.uniform();
        if ($test$plusargs("ERH_LEAD_MODCOD")) traffic_pair(modcod, kbits, esn0_db, freq, delay);
        else single_burst(modcod, kbits, esn0_db, freq, 40, delay);
        if (failures != failed_before) failed++;
      end
      host.read_ok(ERH_REG_CNT_CRC_FAILED, crc_failed);
      $display("case MODCOD %0d K %0d at %.2f dB, freq %.4f: %0d of %0d bursts failed a check, %0d CRC failures",
               modcod, kbits, esn0_db, freq, failed, repeat_count, crc_failed);
    endtask

    // the burst behind a leading one, gap samples after its end
    task traffic_pair(int modcod, int kbits, real esn0_db, real freq, real delay);
      erh_capture capture;
      erh_burst lead;
      erh_burst burst;
      erh_entry entries[$];
      int lead_modcod;
      int lead_kbits;
      int gap;
      int aperture;
      real lead_esn0;
      real lead_freq;
      longint base;
      longint lead_uw;
      longint uw;
      longint last_time;

      void'($value$plusargs("ERH_LEAD_MODCOD=%d", lead_modcod));
      if (!$value$plusargs("ERH_LEAD_K=%d", lead_kbits)) lead_kbits = 1024;
      if (!$value$plusargs("ERH_LEAD_ESN0=%f", lead_esn0)) lead_esn0 = 14.0;
      if (!$value$plusargs("ERH_LEAD_FREQ=%f", lead_freq)) lead_freq = 0.0;
      if (!$value$plusargs("ERH_GAP=%d", gap)) gap = TRAFFIC_GUARD;
      if (!$value$plusargs("ERH_APERTURE=%d", aperture)) aperture = 128;
      lead = make_burst(lead_modcod, lead_kbits, lead_esn0, lead_freq, rng.uniform());
      burst = make_burst(modcod, kbits, esn0_db, freq, delay);
      base = driver.accepted;
      lead_uw = base + 300;
      uw = lead_uw + lead.length + gap;
      last_time = uw + burst.length + TRAILER;
      capture = make_capture(int'(last_time - base + 1), base);
      place(capture, lead, lead_uw);
      place(capture, burst, uw);
      entries.push_back(entry_of(lead_uw - 40, 128, lead_modcod, lead_kbits, 1));
      entries.push_back(entry_of(uw - aperture / 2, aperture, modcod, kbits, 2));
      run_capture(capture, entries, last_time);
    endtask

