module tb_detect;

  `include "erh_defs.vh"

  localparam MAX_SAMPLES = 4000000;
  localparam MAX_ENTRIES = 8192;
  localparam MAX_CHECKS = 64;
  localparam OCCUPANCY_TAIL = 41;

  // expectation kinds
  localparam KIND_MISS = 0;
  localparam KIND_HIT = 1;
  localparam KIND_HIT_COUNTED = 2;
  localparam KIND_MISS_COUNTED = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic ing_valid;
  logic [11:0] ing_i;
  logic [11:0] ing_q;
  logic [31:0] ing_time;
  logic ing_last;
  logic det_agc_step;
  logic plan_arm_valid;
  logic det_arm_ready;
  logic [5:0] plan_arm_slot;
  logic [31:0] plan_arm_start;
  logic [15:0] plan_arm_length;
  logic [3:0] plan_arm_modcod;
  logic [4:0] plan_arm_size;
  logic [15:0] plan_arm_burst_len;
  logic det_res_valid;
  logic [5:0] det_res_slot;
  logic det_res_detected;
  logic [31:0] det_res_uw_time;
  logic [31:0] det_res_metric;
  logic [31:0] det_bound;
  logic det_bound_valid;
  logic [31:0] det_search_time;
  logic [31:0] det_floor_time;
  logic det_floor_time_valid;
  logic plan_occupied;
  logic [23:0] det_floor;
  logic det_mf_valid;
  logic [11:0] det_mf_i;
  logic [11:0] det_mf_q;
  logic [31:0] det_mf_time;
  logic det_mf_last;
  logic det_burst_valid;
  logic [5:0] det_burst_slot;
  logic [31:0] det_burst_uw_time;
  logic [31:0] det_burst_stat_early;
  logic [31:0] det_burst_stat_peak;
  logic [31:0] det_burst_stat_late;
  logic [11:0] det_burst_phase;
  logic [3:0] det_burst_modcod;
  logic [4:0] det_burst_size;
  logic [15:0] det_burst_len;
  logic [23:0] cfg_floor_init;
  logic [15:0] cfg_det_k;
  logic [3:0] cfg_floor_shift;
  logic [7:0] cfg_floor_gate;
  logic [7:0] cfg_det_energy;

  erh_detect u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ing_valid(ing_valid),
      .ing_i(ing_i),
      .ing_q(ing_q),
      .ing_time(ing_time),
      .ing_last(ing_last),
      .det_agc_step(det_agc_step),
      .plan_arm_valid(plan_arm_valid),
      .det_arm_ready(det_arm_ready),
      .plan_arm_slot(plan_arm_slot),
      .plan_arm_start(plan_arm_start),
      .plan_arm_length(plan_arm_length),
      .plan_arm_modcod(plan_arm_modcod),
      .plan_arm_size(plan_arm_size),
      .plan_arm_burst_len(plan_arm_burst_len),
      .det_res_valid(det_res_valid),
      .det_res_slot(det_res_slot),
      .det_res_detected(det_res_detected),
      .det_res_uw_time(det_res_uw_time),
      .det_res_metric(det_res_metric),
      .det_bound(det_bound),
      .det_bound_valid(det_bound_valid),
      .det_search_time(det_search_time),
      .det_floor_time(det_floor_time),
      .det_floor_time_valid(det_floor_time_valid),
      .plan_occupied(plan_occupied),
      .det_floor(det_floor),
      .det_mf_valid(det_mf_valid),
      .det_mf_i(det_mf_i),
      .det_mf_q(det_mf_q),
      .det_mf_time(det_mf_time),
      .det_mf_last(det_mf_last),
      .det_burst_valid(det_burst_valid),
      .det_burst_slot(det_burst_slot),
      .det_burst_uw_time(det_burst_uw_time),
      .det_burst_stat_early(det_burst_stat_early),
      .det_burst_stat_peak(det_burst_stat_peak),
      .det_burst_stat_late(det_burst_stat_late),
      .det_burst_phase(det_burst_phase),
      .det_burst_modcod(det_burst_modcod),
      .det_burst_size(det_burst_size),
      .det_burst_len(det_burst_len),
      .cfg_floor_init(cfg_floor_init),
      .cfg_det_k(cfg_det_k),
      .cfg_floor_shift(cfg_floor_shift),
      .cfg_floor_gate(cfg_floor_gate),
      .cfg_det_energy(cfg_det_energy)
  );

  // stimulus tables
  int sample_count;
  logic [11:0] sample_i[MAX_SAMPLES];
  logic [11:0] sample_q[MAX_SAMPLES];
  logic sample_last[MAX_SAMPLES];

  int entry_count;
  int entry_slot[MAX_ENTRIES];
  int unsigned entry_start[MAX_ENTRIES];
  int entry_length[MAX_ENTRIES];
  int entry_modcod[MAX_ENTRIES];
  int entry_size[MAX_ENTRIES];
  int entry_burst_len[MAX_ENTRIES];
  int entry_kind[MAX_ENTRIES];
  int unsigned entry_uw[MAX_ENTRIES];
  int entry_tolerance[MAX_ENTRIES];
  int entry_phase[MAX_ENTRIES];
  int entry_phase_tolerance[MAX_ENTRIES];

  // committed entries that are never armed, with their occupancy only
  int spare_count;
  int unsigned spare_start[MAX_ENTRIES];
  int spare_span[MAX_ENTRIES];

  int check_count;
  int unsigned check_reference[MAX_CHECKS];
  int unsigned check_time[MAX_CHECKS];
  int check_percent[MAX_CHECKS];
  longint check_floor_reference[MAX_CHECKS];
  longint check_floor_value[MAX_CHECKS];
  bit check_reference_seen[MAX_CHECKS];
  bit check_time_seen[MAX_CHECKS];

  int allowed_missed;
  int allowed_false;
  int jitter;
  bit verbose;
  int error_count;

  task automatic fail(input string message);
    begin
      error_count++;
      $error("%s", message);
    end
  endtask

  task automatic read_stimulus(input string folder);
    int fd;
    int code;
    int value_i;
    int value_q;
    int value_last;
    int spare_value[3];
    string key;
    begin
      fd = $fopen({folder, "/samples.txt"}, "r");
      if (fd == 0) begin
        $error("cannot open %s/samples.txt", folder);
        $display("TEST FAILED");
        $finish;
      end
      sample_count = 0;
      while (!$feof(
          fd
      )) begin
        code = $fscanf(fd, "%d %d %d\n", value_i, value_q, value_last);
        if (code != 3) break;
        sample_i[sample_count] = value_i[11:0];
        sample_q[sample_count] = value_q[11:0];
        sample_last[sample_count] = value_last[0];
        sample_count++;
      end
      $fclose(fd);

      fd = $fopen({folder, "/plan.txt"}, "r");
      if (fd == 0) begin
        $error("cannot open %s/plan.txt", folder);
        $display("TEST FAILED");
        $finish;
      end
      entry_count = 0;
      spare_count = 0;
      check_count = 0;
      while (!$feof(
          fd
      )) begin
        code = $fscanf(fd, "%s", key);
        if (code != 1) break;
        if (key == "config") begin
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d %d\n",
              cfg_floor_init,
              cfg_det_k,
              cfg_floor_shift,
              cfg_floor_gate,
              cfg_det_energy,
              allowed_missed,
              allowed_false
          );
          if (code != 7) fail("bad config line");
        end else if (key == "entry") begin
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d\n",
              entry_slot[entry_count],
              entry_start[entry_count],
              entry_length[entry_count],
              entry_modcod[entry_count],
              entry_size[entry_count],
              entry_burst_len[entry_count],
              entry_kind[entry_count],
              entry_uw[entry_count],
              entry_tolerance[entry_count],
              entry_phase[entry_count],
              entry_phase_tolerance[entry_count]
          );
          if (code != 11) fail("bad entry line");
          entry_count++;
        end else if (key == "occupy") begin
          code = $fscanf(fd, "%d %d %d\n", spare_value[0], spare_value[1], spare_value[2]);
          if (code != 3) fail("bad occupy line");
          if (spare_count < MAX_ENTRIES) begin
            spare_start[spare_count] = spare_value[0];
            spare_span[spare_count]  = spare_value[1] + spare_value[2];
            spare_count++;
          end else begin
            fail("too many occupy lines");
          end
        end else if (key == "floor") begin
          code = $fscanf(
              fd,
              "%d %d %d\n",
              check_reference[check_count],
              check_time[check_count],
              check_percent[check_count]
          );
          if (code != 3) fail("bad floor line");
          check_count++;
        end else begin
          fail({"unknown plan line ", key});
        end
      end
      $fclose(fd);
      if (sample_count == 0 || entry_count == 0) fail("empty stimulus");
    end
  endtask

  // sample source, one sample every four clocks or a little slower
  int next_sample;
  int gap;
  int unsigned capture_end_time;
  bit capture_end_seen;

  initial begin
    ing_valid = 1'b0;
    ing_i = 12'd0;
    ing_q = 12'd0;
    ing_time = 32'd0;
    ing_last = 1'b0;
    next_sample = 0;
    capture_end_seen = 1'b0;
    wait (rst_n);
    repeat (3) @(posedge clk);
    while (next_sample < sample_count) begin
      ing_valid <= 1'b1;
      ing_i <= sample_i[next_sample];
      ing_q <= sample_q[next_sample];
      ing_time <= next_sample;
      ing_last <= sample_last[next_sample];
      @(posedge clk);
      ing_valid <= 1'b0;
      ing_last  <= 1'b0;
      gap = 3;
      if (jitter != 0 && $urandom_range(0, 7) == 0) gap = gap + $urandom_range(1, 4);
      repeat (gap) @(posedge clk);
      next_sample++;
    end
  end

  // plan: arm entries in order
  int next_arm;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_arm_valid <= 1'b0;
      plan_arm_slot <= 6'd0;
      plan_arm_start <= 32'd0;
      plan_arm_length <= 16'd0;
      plan_arm_modcod <= 4'd0;
      plan_arm_size <= 5'd0;
      plan_arm_burst_len <= 16'd0;
      next_arm <= 0;
    end else if (plan_arm_valid && det_arm_ready) begin
      plan_arm_valid <= 1'b0;
      next_arm <= next_arm + 1;
    end else if (!plan_arm_valid && next_arm < entry_count) begin
      plan_arm_valid <= 1'b1;
      plan_arm_slot <= entry_slot[next_arm][5:0];
      plan_arm_start <= entry_start[next_arm];
      plan_arm_length <= entry_length[next_arm][15:0];
      plan_arm_modcod <= entry_modcod[next_arm][3:0];
      plan_arm_size <= entry_size[next_arm][4:0];
      plan_arm_burst_len <= entry_burst_len[next_arm][15:0];
    end
  end

  // planned occupancy, answered two clocks after the query; queries come in time order
  int occupancy_first;
  int spare_first;
  function automatic bit occupied(input int unsigned time_value);
    int index;
    int unsigned offset;
    begin
      occupied = 1'b0;
      while (occupancy_first < entry_count &&
             int'(time_value - entry_start[occupancy_first]) >=
             entry_length[occupancy_first] + entry_burst_len[occupancy_first] + OCCUPANCY_TAIL + 4096)
      occupancy_first++;
      for (
          index = occupancy_first;
          index < entry_count && int'(time_value - entry_start[index]) >= -4096;
          index++
      ) begin
        offset = time_value - entry_start[index];
        if (offset < entry_length[index] + entry_burst_len[index] + OCCUPANCY_TAIL) occupied = 1'b1;
      end
      while (spare_first < spare_count &&
             int'(time_value - spare_start[spare_first]) >= spare_span[spare_first] + OCCUPANCY_TAIL + 4096)
      spare_first++;
      for (
          index = spare_first;
          index < spare_count && int'(time_value - spare_start[index]) >= -4096;
          index++
      ) begin
        offset = time_value - spare_start[index];
        if (offset < spare_span[index] + OCCUPANCY_TAIL) occupied = 1'b1;
      end
    end
  endfunction

  logic occupied_now;
  logic occupied_s1;
  logic occupied_s2;
  // the update pulse for a sample follows its query by five clocks
  localparam QUERY_TO_STEP = 5;
  int unsigned query_time_pipe[QUERY_TO_STEP];
  bit query_occupied_pipe[QUERY_TO_STEP];
  bit query_valid_pipe[QUERY_TO_STEP];
  always @(posedge clk) begin
    occupied_now = det_floor_time_valid ? occupied(det_floor_time) : 1'b0;
    occupied_s1 <= occupied_now;
    occupied_s2 <= occupied_s1;
    for (int stage = QUERY_TO_STEP - 1; stage > 0; stage--) begin
      query_time_pipe[stage] <= query_time_pipe[stage-1];
      query_occupied_pipe[stage] <= query_occupied_pipe[stage-1];
      query_valid_pipe[stage] <= query_valid_pipe[stage-1];
    end
    query_time_pipe[0] <= det_floor_time;
    query_occupied_pipe[0] <= occupied_now;
    query_valid_pipe[0] <= det_floor_time_valid;
  end
  assign plan_occupied = occupied_s2;

  // floor-update samples must be outside every planned occupancy
  int agc_steps;
  always @(posedge clk) begin
    if (rst_n && det_agc_step) begin
      agc_steps++;
      if (!query_valid_pipe[QUERY_TO_STEP-1])
        fail("floor update without a query five clocks before");
      else if (query_occupied_pipe[QUERY_TO_STEP-1])
        fail($sformatf("floor learned from occupied sample %0d", query_time_pipe[QUERY_TO_STEP-1]));
    end
  end

  // floor snapshots for the learning checks
  always @(posedge clk) begin
    if (rst_n && det_floor_time_valid) begin
      for (int index = 0; index < check_count; index++) begin
        if (!check_reference_seen[index] && det_floor_time == check_reference[index]) begin
          check_reference_seen[index]  = 1'b1;
          check_floor_reference[index] = det_floor;
        end
        if (!check_time_seen[index] && det_floor_time == check_time[index]) begin
          check_time_seen[index]   = 1'b1;
          check_floor_value[index] = det_floor;
        end
      end
    end
  end

  // matched-filter stream
  int unsigned mf_expected_time;
  bit mf_started;
  always @(posedge clk) begin
    if (rst_n && det_mf_valid) begin
      if (mf_started && det_mf_time != mf_expected_time)
        fail($sformatf("mf time %0d, expected %0d", det_mf_time, mf_expected_time));
      if (det_mf_last != sample_last[det_mf_time])
        fail($sformatf("mf last wrong at %0d", det_mf_time));
      mf_started = 1'b1;
      mf_expected_time = det_mf_time + 1;
    end
  end

  // results
  int next_result;
  int detected_count;
  int missed_counted;
  int false_counted;
  int hits_counted;
  int burst_seen;
  int burst_slot_expected;
  int unsigned burst_uw_expected;
  longint unsigned burst_metric_expected;
  int delta;
  int phase_delta;

  always @(posedge clk) begin
    if (rst_n && det_res_valid) begin
      if (next_result >= entry_count) begin
        fail("result without an armed entry");
      end else begin
        if (det_res_slot != entry_slot[next_result][5:0])
          fail($sformatf("result slot %0d, expected %0d", det_res_slot, entry_slot[next_result]));
        delta = int'(det_res_uw_time - entry_uw[next_result]);
        case (entry_kind[next_result])
          KIND_MISS: begin
            if (det_res_detected)
              fail($sformatf(
                   "entry %0d detected at %0d, expected no detection", next_result, det_res_uw_time
                   ));
          end
          KIND_HIT: begin
            if (!det_res_detected)
              fail($sformatf("entry %0d not detected, uw at %0d", next_result, entry_uw[next_result]
                   ));
            else if (delta > entry_tolerance[next_result] || delta < -entry_tolerance[next_result])
              fail($sformatf(
                   "entry %0d detected at %0d, uw at %0d",
                   next_result,
                   det_res_uw_time,
                   entry_uw[next_result]
                   ));
          end
          KIND_HIT_COUNTED: begin
            hits_counted++;
            if (!det_res_detected || delta > entry_tolerance[next_result] || delta < -entry_tolerance[next_result]) begin
              missed_counted++;
              $display("entry %0d missed (detected %0d at %0d, uw at %0d)", next_result,
                       det_res_detected, det_res_uw_time, entry_uw[next_result]);
            end
          end
          default: begin
            if (det_res_detected) begin
              false_counted++;
              $display("entry %0d false alarm at %0d", next_result, det_res_uw_time);
            end
          end
        endcase
        if (det_res_detected) detected_count++;
        if (det_res_detected != det_burst_valid)
          fail("burst descriptor and detected result disagree");
        if (det_burst_valid) begin
          if (det_burst_slot != det_res_slot || det_burst_uw_time != det_res_uw_time ||
              det_burst_stat_peak != det_res_metric)
            fail("burst descriptor differs from the result");
          if (det_burst_modcod != entry_modcod[next_result][3:0] || det_burst_size != entry_size[next_result][4:0] ||
              det_burst_len != entry_burst_len[next_result][15:0])
            fail("burst descriptor format fields wrong");
          if (entry_phase[next_result] >= 0 && delta == 0) begin
            phase_delta = (int'(det_burst_phase) - entry_phase[next_result] + 6144) % 4096 - 2048;
            if (verbose) $display("entry %0d phase error %0d", next_result, phase_delta);
            if (phase_delta > entry_phase_tolerance[next_result] || phase_delta < -entry_phase_tolerance[next_result])
              fail($sformatf(
                   "entry %0d phase %0d, expected %0d",
                   next_result,
                   det_burst_phase,
                   entry_phase[next_result]
                   ));
          end
        end
      end
      next_result++;
    end
    if (rst_n && det_burst_valid && !det_res_valid) fail("burst descriptor without a result");
  end

  // watchdog and end of test
  longint cycle;
  longint cycle_limit;
  initial begin
    string folder;
    error_count = 0;
    agc_steps = 0;
    occupancy_first = 0;
    spare_first = 0;
    next_result = 0;
    detected_count = 0;
    missed_counted = 0;
    false_counted = 0;
    hits_counted = 0;
    mf_started = 1'b0;
    jitter = 0;
    allowed_missed = 0;
    allowed_false = 0;
    cfg_floor_init = 24'd0;
    cfg_det_k = 16'd0;
    cfg_floor_shift = 4'd0;
    cfg_floor_gate = 8'd0;
    cfg_det_energy = 8'd0;
    for (int index = 0; index < MAX_CHECKS; index++) begin
      check_reference_seen[index] = 1'b0;
      check_time_seen[index] = 1'b0;
    end
    if (!$value$plusargs("stim=%s", folder)) folder = "build/detect-designer/stim_unit";
    void'($value$plusargs("jitter=%d", jitter));
    verbose = $test$plusargs("verbose");
    read_stimulus(folder);
    $display("stimulus %s: %0d samples, %0d entries", folder, sample_count, entry_count);
    cycle_limit = 64'd8 * sample_count + 100000;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    cycle = 0;
    while (cycle < cycle_limit && next_result < entry_count) begin
      @(posedge clk);
      cycle++;
    end
    if (next_result < entry_count)
      fail($sformatf("watchdog: %0d of %0d entries resolved", next_result, entry_count));
    wait (next_sample >= sample_count);
    repeat (64) @(posedge clk);

    for (int index = 0; index < check_count; index++) begin
      if (!check_reference_seen[index] || !check_time_seen[index]) begin
        fail($sformatf("floor check %0d never sampled", index));
      end else begin
        $display("floor check %0d: %0d at %0d, %0d at %0d", index, check_floor_reference[index],
                 check_reference[index], check_floor_value[index], check_time[index]);
        if (check_floor_value[index] * 100 > check_floor_reference[index] * (100 + check_percent[index]) ||
            check_floor_value[index] * 100 < check_floor_reference[index] * (100 - check_percent[index]))
          fail($sformatf("floor moved beyond %0d percent", check_percent[index]));
      end
    end
    $display(
        "results %0d, detected %0d, counted hits %0d missed %0d, counted false alarms %0d, floor steps %0d",
        next_result, detected_count, hits_counted, missed_counted, false_counted, agc_steps);
    if (missed_counted > allowed_missed)
      fail($sformatf("%0d missed, %0d allowed", missed_counted, allowed_missed));
    if (false_counted > allowed_false)
      fail($sformatf("%0d false alarms, %0d allowed", false_counted, allowed_false));
    if (agc_steps == 0) fail("the floor never learned");
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
