module tb_detect_noise_rise;

  `include "erh_defs.vh"

  localparam MAX_SAMPLES = 1000000;
  localparam MAX_ENTRIES = 4096;
  localparam MAX_LEVELS = 1024;
  localparam QUERY_TO_STEP = 5;
  localparam OCCUPANCY_TAIL = 41;

  // entry kinds
  localparam KIND_MISS = 0;
  localparam KIND_HIT = 1;
  localparam KIND_UNCHECKED = 4;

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

  // stimulus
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

  int unsigned settle_time;
  // allowed floor ratio to the noise level, in percent
  int level_factor;
  int level_count;
  int unsigned level_time[MAX_LEVELS];
  longint level_expected[MAX_LEVELS];
  longint level_seen[MAX_LEVELS];
  bit level_sampled[MAX_LEVELS];

  int error_count;

  task automatic fail(input string message);
    begin
      error_count++;
      $error("%s", message);
    end
  endtask

  task automatic stop_now(input string message);
    begin
      $error("%s", message);
      $display("TEST FAILED");
      $finish;
    end
  endtask

  task automatic read_stimulus(input string folder);
    int fd;
    int code;
    int values[11];
    int config_values[7];
    bit settle_seen;
    string key;
    begin
      fd = $fopen({folder, "/samples.txt"}, "r");
      if (fd == 0) stop_now({"cannot open ", folder, "/samples.txt"});
      sample_count = 0;
      while (!$feof(
          fd
      )) begin
        code = $fscanf(fd, "%d %d %d\n", values[0], values[1], values[2]);
        if (code != 3) break;
        if (sample_count >= MAX_SAMPLES) stop_now("too many samples");
        sample_i[sample_count] = values[0][11:0];
        sample_q[sample_count] = values[1][11:0];
        sample_last[sample_count] = values[2][0];
        sample_count++;
      end
      $fclose(fd);

      fd = $fopen({folder, "/plan.txt"}, "r");
      if (fd == 0) stop_now({"cannot open ", folder, "/plan.txt"});
      entry_count = 0;
      level_count = 0;
      settle_seen = 1'b0;
      while (!$feof(
          fd
      )) begin
        code = $fscanf(fd, "%s", key);
        if (code != 1) break;
        if (key == "config") begin
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d %d\n",
              config_values[0],
              config_values[1],
              config_values[2],
              config_values[3],
              config_values[4],
              config_values[5],
              config_values[6]
          );
          if (code != 7) stop_now("bad config line");
          cfg_floor_init = config_values[0][23:0];
          cfg_det_k = config_values[1][15:0];
          cfg_floor_shift = config_values[2][3:0];
          cfg_floor_gate = config_values[3][7:0];
          cfg_det_energy = config_values[4][7:0];
        end else if (key == "entry") begin
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d\n",
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8],
              values[9],
              values[10]
          );
          if (code != 11) stop_now("bad entry line");
          if (entry_count >= MAX_ENTRIES) stop_now("too many entries");
          entry_slot[entry_count] = values[0];
          entry_start[entry_count] = values[1];
          entry_length[entry_count] = values[2];
          entry_modcod[entry_count] = values[3];
          entry_size[entry_count] = values[4];
          entry_burst_len[entry_count] = values[5];
          entry_kind[entry_count] = values[6];
          entry_uw[entry_count] = values[7];
          entry_tolerance[entry_count] = values[8];
          if (values[6] != KIND_MISS && values[6] != KIND_HIT && values[6] != KIND_UNCHECKED)
            stop_now($sformatf("entry %0d has unknown kind %0d", entry_count, values[6]));
          entry_count++;
        end else if (key == "settle") begin
          code = $fscanf(fd, "%d\n", values[0]);
          if (code != 1) stop_now("bad settle line");
          settle_time = values[0];
          settle_seen = 1'b1;
        end else if (key == "factor") begin
          code = $fscanf(fd, "%d\n", values[0]);
          if (code != 1 || values[0] <= 100) stop_now("bad factor line");
          level_factor = values[0];
        end else if (key == "level") begin
          code = $fscanf(fd, "%d %d\n", values[0], values[1]);
          if (code != 2) stop_now("bad level line");
          if (level_count >= MAX_LEVELS) stop_now("too many level lines");
          level_time[level_count] = values[0];
          level_expected[level_count] = 64'(values[1]);
          level_sampled[level_count] = 1'b0;
          level_count++;
        end else begin
          stop_now({"unknown plan line ", key});
        end
      end
      $fclose(fd);
      if (sample_count == 0 || entry_count == 0 || level_count == 0 || !settle_seen || level_factor == 0)
        stop_now("stimulus lacks samples, entries, levels, the level factor or the settling time");
    end
  endtask

  // samples, one every four clocks
  int next_sample;
  initial begin
    ing_valid = 1'b0;
    ing_i = 12'd0;
    ing_q = 12'd0;
    ing_time = 32'd0;
    ing_last = 1'b0;
    next_sample = 0;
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
      repeat (3) @(posedge clk);
      next_sample++;
    end
  end

  // plan side: entries armed in order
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

  // planned occupancy, from the start to start + aperture + burst + tail
  int occupancy_first;
  function automatic bit occupied(input int unsigned time_value);
    bit hit;
    begin
      hit = 1'b0;
      while (occupancy_first < entry_count &&
             int'(time_value - entry_start[occupancy_first]) >=
             entry_length[occupancy_first] + entry_burst_len[occupancy_first] + OCCUPANCY_TAIL + 4096)
      occupancy_first++;
      for (
          int index = occupancy_first;
          index < entry_count && int'(time_value - entry_start[index]) >= -4096;
          index++
      ) begin
        if (int'(time_value - entry_start[index]) >= 0 &&
            int'(time_value - entry_start[index]) <
            entry_length[index] + entry_burst_len[index] + OCCUPANCY_TAIL)
          hit = 1'b1;
      end
      occupied = hit;
    end
  endfunction

  logic occupied_now;
  logic occupied_s1;
  logic occupied_s2;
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

  // floor updates: never on an occupied sample, counted before and after settling
  int steps_before;
  int steps_after;
  always @(posedge clk) begin
    if (rst_n && det_agc_step) begin
      if (!query_valid_pipe[QUERY_TO_STEP-1])
        fail("floor update without a query five clocks before");
      else if (query_occupied_pipe[QUERY_TO_STEP-1])
        fail($sformatf("floor learned from occupied sample %0d", query_time_pipe[QUERY_TO_STEP-1]));
      else if (int'(query_time_pipe[QUERY_TO_STEP-1] - settle_time) < 0) steps_before++;
      else steps_after++;
    end
  end

  // floor against the noise actually present
  int next_level;
  int level_failures;
  always @(posedge clk) begin
    if (rst_n && det_floor_time_valid && next_level < level_count &&
        det_floor_time == level_time[next_level]) begin
      level_sampled[next_level] = 1'b1;
      level_seen[next_level] = 64'(det_floor);
      if (longint'(det_floor) * level_factor < level_expected[next_level] * 100 ||
          longint'(det_floor) * 100 > level_expected[next_level] * level_factor) begin
        level_failures++;
        if (level_failures <= 5)
          fail($sformatf(
               "floor %0d at %0d, noise gives %0d, outside a factor of %0d%%",
               det_floor,
               det_floor_time,
               level_expected[next_level],
               level_factor
               ));
      end
      next_level++;
    end
  end

  // results against the transmitted truth
  int next_result;
  int delta;
  int unchecked_noise;
  int unchecked_noise_detected;
  int unchecked_bursts;
  int unchecked_bursts_found;
  int false_alarms;
  int missed;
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
            if (det_res_detected) begin
              false_alarms++;
              fail($sformatf(
                   "noise-only entry %0d at %0d detected at %0d",
                   next_result,
                   entry_start[next_result],
                   det_res_uw_time
                   ));
            end
          end
          KIND_HIT: begin
            if (!det_res_detected || delta > entry_tolerance[next_result] ||
                delta < -entry_tolerance[next_result]) begin
              missed++;
              fail($sformatf(
                   "burst entry %0d with uw at %0d: detected %0d at %0d",
                   next_result,
                   entry_uw[next_result],
                   det_res_detected,
                   det_res_uw_time
                   ));
            end
          end
          default: begin
            if (entry_uw[next_result] == 0) begin
              unchecked_noise++;
              if (det_res_detected) unchecked_noise_detected++;
            end else begin
              unchecked_bursts++;
              if (det_res_detected && delta <= entry_tolerance[next_result] &&
                  delta >= -entry_tolerance[next_result])
                unchecked_bursts_found++;
            end
          end
        endcase
      end
      next_result++;
    end
  end

  // run, watchdog and verdict
  longint cycle;
  longint cycle_limit;
  initial begin
    string folder;
    error_count = 0;
    occupancy_first = 0;
    next_result = 0;
    next_level = 0;
    level_failures = 0;
    steps_before = 0;
    steps_after = 0;
    unchecked_noise = 0;
    unchecked_noise_detected = 0;
    unchecked_bursts = 0;
    unchecked_bursts_found = 0;
    false_alarms = 0;
    missed = 0;
    settle_time = 0;
    level_factor = 0;
    cfg_floor_init = 24'd0;
    cfg_det_k = 16'd0;
    cfg_floor_shift = 4'd0;
    cfg_floor_gate = 8'd0;
    cfg_det_energy = 8'd0;
    if (!$value$plusargs("stim=%s", folder)) stop_now("no +stim folder");
    read_stimulus(folder);
    $display("stimulus %s: %0d samples, %0d entries, settled from %0d, floor init %0d", folder,
             sample_count, entry_count, settle_time, cfg_floor_init);

    cycle_limit = 64'd6 * sample_count + 100000;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    cycle = 0;
    while (cycle < cycle_limit && (next_result < entry_count || next_sample < sample_count)) begin
      @(posedge clk);
      cycle++;
    end
    if (next_result < entry_count)
      fail($sformatf("watchdog: %0d of %0d entries resolved", next_result, entry_count));
    if (next_sample < sample_count) fail("watchdog: stimulus not played out");
    repeat (64) @(posedge clk);

    for (int index = 0; index < level_count; index++)
    if (!level_sampled[index]) fail($sformatf("floor never sampled at %0d", level_time[index]));
    if (level_sampled[0])
      $display(
          "floor at %0d: %0d, noise gives %0d", level_time[0], level_seen[0], level_expected[0]
      );
    $display(
        "floor updates %0d before and %0d after settling, %0d of %0d level checks outside %0d%%",
        steps_before, steps_after, level_failures, level_count, level_factor);
    $display("after settling: %0d false alarms, %0d bursts missed or misplaced", false_alarms,
             missed);
    $display("while settling: %0d of %0d noise-only entries detected, %0d of %0d bursts found",
             unchecked_noise_detected, unchecked_noise, unchecked_bursts_found, unchecked_bursts);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
