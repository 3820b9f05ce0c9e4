module tb_detect;

  `include "erh_defs.vh"

  localparam MAX_SAMPLES = 12000000;
  localparam MAX_ENTRIES = 8192;
  localparam MAX_CHECKS = 64;
  localparam MAX_LEVELS = 1024;
  localparam MAX_FLOOR_CHECKS = 65536;
  localparam MAX_GAINS = 256;
  localparam int UNITY_GAIN = 256;
  // a gain change lands two clocks after the query of its step, clear of the step's own block
  localparam GAIN_DELAY = 2;
  localparam RESULT_FIELDS = 11;
  localparam QUERY_TO_STEP = 5;
  localparam int AGC_LEAD = 192;
  // the floor seen at a query may come from any of the last few steps
  localparam FLOOR_WINDOW = 6;

  // checking modes, chosen with +mode
  localparam MODE_TRUTH = 0;
  localparam MODE_MODEL = 1;
  localparam MODE_NOISE = 2;

  // entry kinds
  localparam KIND_MISS = 0;
  localparam KIND_HIT = 1;
  localparam KIND_HIT_COUNTED = 2;
  localparam KIND_MISS_COUNTED = 3;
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
  logic plan_agc_hold;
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
  logic [ERH_REF_WIDTH-1:0] det_ref;
  logic det_ref_ready;
  logic [11:0] ing_gain;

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
      .plan_agc_hold(plan_agc_hold),
      .ing_gain(ing_gain),
      .det_floor(det_floor),
      .det_ref(det_ref),
      .det_ref_ready(det_ref_ready),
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
  int entry_phase[MAX_ENTRIES];
  int entry_phase_tolerance[MAX_ENTRIES];

  // committed entries that are never armed, with their occupancy only
  int spare_count;
  int unsigned spare_start[MAX_ENTRIES];
  int spare_span[MAX_ENTRIES];

  // floor held within a percentage between two samples
  int check_count;
  int unsigned check_reference[MAX_CHECKS];
  int unsigned check_time[MAX_CHECKS];
  int check_percent[MAX_CHECKS];
  longint check_floor_reference[MAX_CHECKS];
  longint check_floor_value[MAX_CHECKS];
  bit check_reference_seen[MAX_CHECKS];
  bit check_time_seen[MAX_CHECKS];

  // AGC gain from the floor step of each change on
  int gain_count;
  int unsigned gain_step[MAX_GAINS];
  int gain_value[MAX_GAINS];

  // floor against the noise level after settling
  int unsigned settle_time;
  bit settle_seen;
  // allowed floor ratio to the noise level, in percent
  int level_factor;
  int level_count;
  int unsigned level_time[MAX_LEVELS];
  longint level_expected[MAX_LEVELS];
  longint level_seen[MAX_LEVELS];
  bit level_sampled[MAX_LEVELS];

  // model expectations
  int expect_count;
  longint unsigned expect_field[MAX_ENTRIES][RESULT_FIELDS];
  int floor_check_count;
  int unsigned floor_check_time[MAX_FLOOR_CHECKS];
  int floor_check_value[MAX_FLOOR_CHECKS][FLOOR_WINDOW];
  int next_floor_check;
  int ref_check_count;
  longint ref_check_value[MAX_FLOOR_CHECKS];
  bit ref_check_ready[MAX_FLOOR_CHECKS];
  // reference ready at a query: 0 or 1, or 2 when the model's last few steps hold both
  int ready_check_count;
  int unsigned ready_check_time[MAX_FLOOR_CHECKS];
  int ready_check_code[MAX_FLOOR_CHECKS];

  int mode;
  int allowed_missed;
  int allowed_false;
  int occupancy_tail;
  int jitter;
  bit verbose;
  int error_count;
  int dump_fd;
  int trace_fd;

  // failures are printed and raised once at the end, because the coverage build stops at its first $error
  task automatic fail(input string message);
    begin
      error_count++;
      $display("check failed: %s", message);
    end
  endtask

  task automatic stop_now(input string message);
    begin
      fail(message);
      $display("TEST FAILED");
      $error("%0d checks failed", error_count);
      $finish;
    end
  endtask

  // the eleven numbers of an entry or a result line
  function automatic int scan_fields(input int fd, output longint fields[RESULT_FIELDS]);
    return $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d\n",
        fields[0],
        fields[1],
        fields[2],
        fields[3],
        fields[4],
        fields[5],
        fields[6],
        fields[7],
        fields[8],
        fields[9],
        fields[10]
    );
  endfunction

  task automatic read_stimulus(input string folder);
    int fd;
    int code;
    int values[7];
    longint fields[RESULT_FIELDS];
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
      spare_count = 0;
      check_count = 0;
      level_count = 0;
      gain_count  = 0;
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
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6]
          );
          if (code != 7) stop_now("bad config line");
          cfg_floor_init = values[0][23:0];
          cfg_det_k = values[1][15:0];
          cfg_floor_shift = values[2][3:0];
          cfg_floor_gate = values[3][7:0];
          cfg_det_energy = values[4][7:0];
          allowed_missed = values[5];
          allowed_false = values[6];
        end else if (key == "entry") begin
          code = scan_fields(fd, fields);
          if (code != RESULT_FIELDS) stop_now("bad entry line");
          if (entry_count >= MAX_ENTRIES) stop_now("too many entries");
          entry_slot[entry_count] = fields[0];
          entry_start[entry_count] = fields[1];
          entry_length[entry_count] = fields[2];
          entry_modcod[entry_count] = fields[3];
          entry_size[entry_count] = fields[4];
          entry_burst_len[entry_count] = fields[5];
          entry_kind[entry_count] = fields[6];
          entry_uw[entry_count] = fields[7];
          entry_tolerance[entry_count] = fields[8];
          entry_phase[entry_count] = fields[9];
          entry_phase_tolerance[entry_count] = fields[10];
          if (mode == MODE_NOISE && fields[6] != KIND_MISS && fields[6] != KIND_HIT &&
              fields[6] != KIND_UNCHECKED)
            stop_now($sformatf("entry %0d has unknown kind %0d", entry_count, fields[6]));
          entry_count++;
        end else if (key == "occupy") begin
          code = $fscanf(fd, "%d %d %d\n", values[0], values[1], values[2]);
          if (code != 3) stop_now("bad occupy line");
          if (spare_count >= MAX_ENTRIES) stop_now("too many occupy lines");
          spare_start[spare_count] = values[0];
          spare_span[spare_count]  = values[1] + values[2];
          spare_count++;
        end else if (key == "floor") begin
          code = $fscanf(fd, "%d %d %d\n", values[0], values[1], values[2]);
          if (code != 3) stop_now("bad floor line");
          if (check_count >= MAX_CHECKS) stop_now("too many floor lines");
          check_reference[check_count] = values[0];
          check_time[check_count] = values[1];
          check_percent[check_count] = values[2];
          check_count++;
        end else if (key == "gain") begin
          code = $fscanf(fd, "%d %d\n", values[0], values[1]);
          if (code != 2) stop_now("bad gain line");
          if (gain_count >= MAX_GAINS) stop_now("too many gain lines");
          if (gain_count > 0 && int'(values[0] - gain_step[gain_count-1]) <= 0)
            stop_now("gain lines out of step order");
          gain_step[gain_count]  = values[0];
          gain_value[gain_count] = values[1];
          gain_count++;
        end else if (key == "settle") begin
          code = $fscanf(fd, "%d\n", values[0]);
          if (code != 1) stop_now("bad settle line");
          settle_time = values[0];
          settle_seen = 1'b1;
        end else if (key == "factor") begin
          code = $fscanf(fd, "%d\n", values[0]);
          if (code != 1) stop_now("bad factor line");
          level_factor = values[0];
        end else if (key == "level") begin
          code = $fscanf(fd, "%d %d\n", values[0], values[1]);
          if (code != 2) stop_now("bad level line");
          // level lines matter only to the noise mode, which keeps at most MAX_LEVELS
          if (level_count < MAX_LEVELS) begin
            level_time[level_count] = values[0];
            level_expected[level_count] = 64'(values[1]);
            level_sampled[level_count] = 1'b0;
            level_count++;
          end else if (mode == MODE_NOISE) begin
            stop_now("too many level lines");
          end
        end else begin
          stop_now({"unknown plan line ", key});
        end
      end
      $fclose(fd);
      if (sample_count == 0 || entry_count == 0) stop_now("empty stimulus");
      if (mode == MODE_NOISE && (level_count == 0 || !settle_seen || level_factor <= 100))
        stop_now("stimulus lacks levels, a level factor above 100 or the settling time");
    end
  endtask

  task automatic read_expected(input string path);
    int fd;
    int code;
    longint values[RESULT_FIELDS];
    int floor_time;
    int floor_values[FLOOR_WINDOW];
    string key;
    begin
      fd = $fopen(path, "r");
      if (fd == 0) stop_now({"cannot open ", path});
      expect_count = 0;
      floor_check_count = 0;
      ref_check_count = 0;
      ready_check_count = 0;
      while (!$feof(
          fd
      )) begin
        code = $fscanf(fd, "%s", key);
        if (code != 1) break;
        if (key == "result") begin
          code = scan_fields(fd, values);
          if (code != RESULT_FIELDS) stop_now("bad result line in the expected file");
          if (expect_count >= MAX_ENTRIES) stop_now("too many expected results");
          for (int field = 0; field < RESULT_FIELDS; field++)
          expect_field[expect_count][field] = values[field];
          expect_count++;
        end else if (key == "floorwin") begin
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d %d\n",
              floor_time,
              floor_values[0],
              floor_values[1],
              floor_values[2],
              floor_values[3],
              floor_values[4],
              floor_values[5]
          );
          if (code != 1 + FLOOR_WINDOW) stop_now("bad floorwin line in the expected file");
          if (floor_check_count >= MAX_FLOOR_CHECKS) stop_now("too many floor checks");
          floor_check_time[floor_check_count] = floor_time;
          for (int lag = 0; lag < FLOOR_WINDOW; lag++)
          floor_check_value[floor_check_count][lag] = floor_values[lag];
          floor_check_count++;
        end else if (key == "readywin") begin
          code = $fscanf(fd, "%d %d\n", floor_time, values[0]);
          if (code != 2) stop_now("bad readywin line in the expected file");
          if (ready_check_count >= MAX_FLOOR_CHECKS) stop_now("too many ready checks");
          ready_check_time[ready_check_count] = floor_time;
          ready_check_code[ready_check_count] = int'(values[0]);
          ready_check_count++;
        end else if (key == "refblock") begin
          code = $fscanf(fd, "%d %d\n", values[0], values[1]);
          if (code != 2) stop_now("bad refblock line in the expected file");
          if (ref_check_count >= MAX_FLOOR_CHECKS) stop_now("too many reference checks");
          ref_check_value[ref_check_count] = values[0];
          ref_check_ready[ref_check_count] = values[1] != 0;
          ref_check_count++;
        end else begin
          stop_now({"unknown line in the expected file: ", key});
        end
      end
      $fclose(fd);
    end
  endtask

  // samples, one every four clocks, or uneven with +jitter
  int next_sample;
  int gap;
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
      gap = 3;
      if (jitter != 0 && $urandom_range(0, 7) == 0) gap = gap + $urandom_range(1, 4);
      repeat (gap) @(posedge clk);
      next_sample++;
    end
  end

  // AGC gain, changed a fixed delay after the query of its floor step
  int next_gain;
  int gain_countdown;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_gain <= 12'(UNITY_GAIN);
      next_gain <= 0;
      gain_countdown <= 0;
    end else if (gain_countdown > 0) begin
      gain_countdown <= gain_countdown - 1;
      if (gain_countdown == 1) begin
        ing_gain  <= 12'(gain_value[next_gain]);
        next_gain <= next_gain + 1;
      end
    end else if (det_floor_time_valid && next_gain < gain_count &&
                 int'(det_floor_time - gain_step[next_gain]) >= 0) begin
      if (det_floor_time != gain_step[next_gain])
        stop_now($sformatf("no floor query at gain step %0d", gain_step[next_gain]));
      gain_countdown <= GAIN_DELAY;
    end
  end

  // plan side, entries armed in order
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
  // answered two clocks after the query, and queries come in time order
  int occupancy_first;
  int spare_first;
  function automatic bit occupied(input int unsigned time_value);
    bit hit;
    begin
      hit = 1'b0;
      while (occupancy_first < entry_count &&
             int'(time_value - entry_start[occupancy_first]) >=
             entry_length[occupancy_first] + entry_burst_len[occupancy_first] + occupancy_tail + 4096)
      occupancy_first++;
      for (
          int index = occupancy_first;
          index < entry_count && int'(time_value - entry_start[index]) >= -4096;
          index++
      ) begin
        if (int'(time_value - entry_start[index]) >= 0 &&
            int'(time_value - entry_start[index]) <
            entry_length[index] + entry_burst_len[index] + occupancy_tail)
          hit = 1'b1;
      end
      while (spare_first < spare_count &&
             int'(time_value - spare_start[spare_first]) >= spare_span[spare_first] + occupancy_tail + 4096)
      spare_first++;
      for (
          int index = spare_first;
          index < spare_count && int'(time_value - spare_start[index]) >= -4096;
          index++
      ) begin
        if (int'(time_value - spare_start[index]) >= 0 &&
            int'(time_value - spare_start[index]) < spare_span[index] + occupancy_tail)
          hit = 1'b1;
      end
      occupied = hit;
    end
  endfunction

  // AGC hold, every committed entry whose START lies 1 to 192 samples after the sample, armed or
  // not; called after occupied(), which moves the first indices on
  function automatic bit agc_hold(input int unsigned time_value);
    bit hit;
    begin
      hit = 1'b0;
      for (
          int index = occupancy_first;
          index < entry_count && int'(time_value - entry_start[index]) >= -4096;
          index++
      ) begin
        if (entry_start[index] - time_value >= 1 && entry_start[index] - time_value <= AGC_LEAD)
          hit = 1'b1;
      end
      for (
          int index = spare_first;
          index < spare_count && int'(time_value - spare_start[index]) >= -4096;
          index++
      ) begin
        if (spare_start[index] - time_value >= 1 && spare_start[index] - time_value <= AGC_LEAD)
          hit = 1'b1;
      end
      agc_hold = hit;
    end
  endfunction

  // the update pulse for a sample follows its query by five clocks
  logic occupied_now;
  logic occupied_s1;
  logic occupied_s2;
  logic hold_s1;
  logic hold_s2;
  int unsigned query_time_pipe[QUERY_TO_STEP];
  bit query_occupied_pipe[QUERY_TO_STEP];
  bit query_valid_pipe[QUERY_TO_STEP];
  bit query_hold_pipe[QUERY_TO_STEP];
  bit hold_now;
  int held_queries;
  int held_free_queries;
  always @(posedge clk) begin
    occupied_now = det_floor_time_valid ? occupied(det_floor_time) : 1'b0;
    hold_now = det_floor_time_valid ? agc_hold(det_floor_time) : 1'b0;
    occupied_s1 <= occupied_now;
    occupied_s2 <= occupied_s1;
    hold_s1 <= hold_now;
    hold_s2 <= hold_s1;
    if (hold_now) held_queries++;
    if (hold_now && !occupied_now) held_free_queries++;
    for (int stage = QUERY_TO_STEP - 1; stage > 0; stage--) begin
      query_time_pipe[stage] <= query_time_pipe[stage-1];
      query_occupied_pipe[stage] <= query_occupied_pipe[stage-1];
      query_valid_pipe[stage] <= query_valid_pipe[stage-1];
      query_hold_pipe[stage] <= query_hold_pipe[stage-1];
    end
    query_hold_pipe[0] <= hold_now;
    query_time_pipe[0] <= det_floor_time;
    query_occupied_pipe[0] <= occupied_now;
    query_valid_pipe[0] <= det_floor_time_valid;
  end
  assign plan_occupied = occupied_s2;
  assign plan_agc_hold = hold_s2;

  // floor updates never on an occupied sample
  int agc_steps;
  int steps_before;
  int steps_after;
  always @(posedge clk) begin
    if (rst_n && det_agc_step) begin
      agc_steps++;
      if (query_valid_pipe[QUERY_TO_STEP-1] && query_hold_pipe[QUERY_TO_STEP-1])
        fail($sformatf("AGC step at sample %0d, 192 or fewer samples before a committed START",
                       query_time_pipe[QUERY_TO_STEP-1]));
      if (mode != MODE_MODEL) begin
        if (!query_valid_pipe[QUERY_TO_STEP-1])
          fail("floor update without a query five clocks before");
        else if (query_occupied_pipe[QUERY_TO_STEP-1])
          fail($sformatf("floor learned from occupied sample %0d", query_time_pipe[QUERY_TO_STEP-1]
               ));
        else if (int'(query_time_pipe[QUERY_TO_STEP-1] - settle_time) < 0) steps_before++;
        else steps_after++;
      end
    end
  end

  // floor checks of every mode, and the trace for the model comparison
  int floor_mismatch_count;
  int floor_checked;
  bit floor_match;
  int next_level;
  int level_failures;
  always @(posedge clk) begin
    if (rst_n && det_floor_time_valid) begin
      if (trace_fd != 0) $fdisplay(trace_fd, "query %0d %0d", det_floor_time, det_floor);
      if (trace_fd != 0 && hold_now) $fdisplay(trace_fd, "hold %0d", det_floor_time);

      // snapshots for the held-floor checks
      if (mode == MODE_TRUTH) begin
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

      // model floor within the last few steps
      while (next_floor_check < floor_check_count &&
             int'(det_floor_time - floor_check_time[next_floor_check]) > 0)
      next_floor_check++;
      if (next_floor_check < floor_check_count && det_floor_time == floor_check_time[next_floor_check]) begin
        floor_match = 1'b0;
        for (int lag = 0; lag < FLOOR_WINDOW; lag++)
        if (floor_check_value[next_floor_check][lag] == int'(det_floor)) floor_match = 1'b1;
        floor_checked++;
        if (!floor_match) begin
          floor_mismatch_count++;
          if (floor_mismatch_count <= 10)
            fail($sformatf(
                 "floor %0d at query %0d, model %0d after step %0d",
                 det_floor,
                 det_floor_time,
                 floor_check_value[next_floor_check][0],
                 det_floor_time
                 ));
        end
        next_floor_check++;
      end

      // floor against the noise actually present
      if (mode == MODE_NOISE && next_level < level_count && det_floor_time == level_time[next_level]) begin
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
    if (rst_n && det_agc_step && trace_fd != 0) begin
      if (!query_valid_pipe[QUERY_TO_STEP-1]) $fdisplay(trace_fd, "step none");
      else $fdisplay(trace_fd, "step %0d", query_time_pipe[QUERY_TO_STEP-1]);
    end
  end

  // reference ready at sampled queries against the model's last few steps
  int next_ready_check;
  int ready_checked;
  int ready_mismatch_count;
  always @(posedge clk) begin
    if (rst_n && det_floor_time_valid && mode == MODE_MODEL) begin
      while (next_ready_check < ready_check_count &&
             int'(det_floor_time - ready_check_time[next_ready_check]) > 0)
      next_ready_check++;
      if (next_ready_check < ready_check_count && det_floor_time == ready_check_time[next_ready_check]) begin
        ready_checked++;
        if (ready_check_code[next_ready_check] != 2 &&
            int'(det_ref_ready) != ready_check_code[next_ready_check]) begin
          ready_mismatch_count++;
          if (ready_mismatch_count <= 10)
            fail($sformatf(
                 "reference ready %0d at query %0d, model %0d",
                 det_ref_ready,
                 det_floor_time,
                 ready_check_code[next_ready_check]
                 ));
        end
        next_ready_check++;
      end
    end
  end

  // noise reference after every completed block against the model
  // the block strobe is internal, and the reference is read a clock after it
  int ref_checked;
  int ref_extra;
  int ref_mismatch_count;
  logic ref_block_done;
  always @(posedge clk) begin
    ref_block_done <= rst_n && u_dut.u_floor.det_floor_block_done_s7;
    if (rst_n && ref_block_done && mode == MODE_MODEL) begin
      if (ref_checked >= ref_check_count) begin
        ref_extra++;
      end else begin
        if (longint'(det_ref) != ref_check_value[ref_checked] ||
            det_ref_ready != ref_check_ready[ref_checked]) begin
          ref_mismatch_count++;
          if (ref_mismatch_count <= 10)
            fail($sformatf(
                 "reference after block %0d: design %0d ready %0d, model %0d ready %0d",
                 ref_checked,
                 det_ref,
                 det_ref_ready,
                 ref_check_value[ref_checked],
                 ref_check_ready[ref_checked]
                 ));
        end
        ref_checked++;
      end
    end
  end

  // matched-filter stream
  int unsigned mf_expected_time;
  bit mf_started;
  always @(posedge clk) begin
    if (rst_n && det_mf_valid && mode == MODE_TRUTH) begin
      if (mf_started && det_mf_time != mf_expected_time)
        fail($sformatf("mf time %0d, expected %0d", det_mf_time, mf_expected_time));
      if (det_mf_last != sample_last[det_mf_time])
        fail($sformatf("mf last wrong at %0d", det_mf_time));
      mf_started = 1'b1;
      mf_expected_time = det_mf_time + 1;
    end
  end

  // results against the transmitted truth
  int detected_count;
  int missed_counted;
  int false_counted;
  int hits_counted;
  int delta;
  int phase_delta;

  task automatic check_truth(input int index);
    begin
      if (det_res_slot != entry_slot[index][5:0])
        fail($sformatf("result slot %0d, expected %0d", det_res_slot, entry_slot[index]));
      delta = int'(det_res_uw_time - entry_uw[index]);
      case (entry_kind[index])
        KIND_MISS: begin
          if (det_res_detected)
            fail($sformatf(
                 "entry %0d detected at %0d, expected no detection", index, det_res_uw_time));
        end
        KIND_HIT: begin
          if (!det_res_detected)
            fail($sformatf("entry %0d not detected, uw at %0d", index, entry_uw[index]));
          else if (delta > entry_tolerance[index] || delta < -entry_tolerance[index])
            fail($sformatf(
                 "entry %0d detected at %0d, uw at %0d", index, det_res_uw_time, entry_uw[index]));
        end
        KIND_HIT_COUNTED: begin
          hits_counted++;
          if (!det_res_detected || delta > entry_tolerance[index] || delta < -entry_tolerance[index]) begin
            missed_counted++;
            $display("entry %0d missed (detected %0d at %0d, uw at %0d)", index, det_res_detected,
                     det_res_uw_time, entry_uw[index]);
          end
        end
        default: begin
          if (det_res_detected) begin
            false_counted++;
            $display("entry %0d false alarm at %0d", index, det_res_uw_time);
          end
        end
      endcase
      if (det_res_detected) detected_count++;
      if (det_burst_valid) begin
        if (det_burst_stat_peak != det_res_metric) fail("burst descriptor differs from the result");
        if (det_burst_modcod != entry_modcod[index][3:0] || det_burst_size != entry_size[index][4:0] ||
            det_burst_len != entry_burst_len[index][15:0])
          fail("burst descriptor format fields wrong");
        if (entry_phase[index] >= 0 && delta == 0) begin
          phase_delta = (int'(det_burst_phase) - entry_phase[index] + 6144) % 4096 - 2048;
          if (verbose) $display("entry %0d phase error %0d", index, phase_delta);
          if (phase_delta > entry_phase_tolerance[index] || phase_delta < -entry_phase_tolerance[index])
            fail($sformatf(
                 "entry %0d phase %0d, expected %0d", index, det_burst_phase, entry_phase[index]));
        end
      end
    end
  endtask

  // results bit-exact against the model, and the dump
  int mismatch_count;
  longint unsigned seen[RESULT_FIELDS];

  task automatic check_model(input int index);
    begin
      seen[0]  = 64'(det_res_slot);
      seen[1]  = 64'(det_res_detected);
      seen[2]  = 64'(det_res_uw_time);
      seen[3]  = 64'(det_res_metric);
      seen[4]  = det_burst_valid ? 64'(det_burst_stat_early) : 64'd0;
      seen[5]  = det_burst_valid ? 64'(det_burst_stat_peak) : 64'd0;
      seen[6]  = det_burst_valid ? 64'(det_burst_stat_late) : 64'd0;
      seen[7]  = det_burst_valid ? 64'(det_burst_phase) : 64'd0;
      seen[8]  = det_burst_valid ? 64'(det_burst_modcod) : 64'(entry_modcod[index]);
      seen[9]  = det_burst_valid ? 64'(det_burst_size) : 64'(entry_size[index]);
      seen[10] = det_burst_valid ? 64'(det_burst_len) : 64'(entry_burst_len[index]);
      if (dump_fd != 0)
        $fdisplay(
            dump_fd,
            "result %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            seen[0],
            seen[1],
            seen[2],
            seen[3],
            seen[4],
            seen[5],
            seen[6],
            seen[7],
            seen[8],
            seen[9],
            seen[10]
        );
      if (index >= expect_count) begin
        fail("more results than the model gives");
      end else begin
        for (int field = 0; field < RESULT_FIELDS; field++) begin
          if (seen[field] != expect_field[index][field]) begin
            mismatch_count++;
            if (mismatch_count <= 10)
              fail($sformatf(
                   "entry %0d field %0d: design %0d, model %0d",
                   index,
                   field,
                   seen[field],
                   expect_field[index][field]
                   ));
          end
        end
      end
    end
  endtask

  // results of the noise-change runs, checked after settling only
  int unchecked_noise;
  int unchecked_noise_detected;
  int unchecked_bursts;
  int unchecked_bursts_found;
  int false_alarms;
  int missed;

  task automatic check_noise(input int index);
    begin
      if (det_res_slot != entry_slot[index][5:0])
        fail($sformatf("result slot %0d, expected %0d", det_res_slot, entry_slot[index]));
      delta = int'(det_res_uw_time - entry_uw[index]);
      case (entry_kind[index])
        KIND_MISS: begin
          if (det_res_detected) begin
            false_alarms++;
            fail($sformatf(
                 "noise-only entry %0d at %0d detected at %0d",
                 index,
                 entry_start[index],
                 det_res_uw_time
                 ));
          end
        end
        KIND_HIT: begin
          if (!det_res_detected || delta > entry_tolerance[index] || delta < -entry_tolerance[index]) begin
            missed++;
            fail($sformatf(
                 "burst entry %0d with uw at %0d: detected %0d at %0d",
                 index,
                 entry_uw[index],
                 det_res_detected,
                 det_res_uw_time
                 ));
          end
        end
        default: begin
          if (entry_uw[index] == 0) begin
            unchecked_noise++;
            if (det_res_detected) unchecked_noise_detected++;
          end else begin
            unchecked_bursts++;
            if (det_res_detected && delta <= entry_tolerance[index] && delta >= -entry_tolerance[index])
              unchecked_bursts_found++;
          end
        end
      endcase
    end
  endtask

  int next_result;
  always @(posedge clk) begin
    if (rst_n && det_res_valid) begin
      if (mode == MODE_MODEL) check_model(next_result);
      else if (next_result >= entry_count) fail("result without an armed entry");
      else if (mode == MODE_TRUTH) check_truth(next_result);
      else check_noise(next_result);
      if (mode != MODE_NOISE) begin
        if (det_burst_valid != det_res_detected)
          fail("burst descriptor and detected result disagree");
        if (det_burst_valid && (det_burst_slot != det_res_slot || det_burst_uw_time != det_res_uw_time))
          fail("burst descriptor slot or time differs from the result");
      end
      next_result++;
    end
    if (rst_n && det_burst_valid && !det_res_valid && mode != MODE_NOISE)
      fail("burst descriptor without a result");
  end

  // run, watchdog and verdict
  longint cycle;
  longint cycle_limit;
  initial begin
    string folder;
    string path;
    string mode_name;
    error_count = 0;
    agc_steps = 0;
    held_queries = 0;
    held_free_queries = 0;
    steps_before = 0;
    steps_after = 0;
    occupancy_first = 0;
    spare_first = 0;
    next_result = 0;
    detected_count = 0;
    missed_counted = 0;
    false_counted = 0;
    hits_counted = 0;
    mismatch_count = 0;
    floor_mismatch_count = 0;
    floor_checked = 0;
    next_floor_check = 0;
    ref_checked = 0;
    ref_extra = 0;
    ref_mismatch_count = 0;
    next_ready_check = 0;
    ready_checked = 0;
    ready_mismatch_count = 0;
    ready_check_count = 0;
    gain_count = 0;
    expect_count = 0;
    floor_check_count = 0;
    next_level = 0;
    level_failures = 0;
    unchecked_noise = 0;
    unchecked_noise_detected = 0;
    unchecked_bursts = 0;
    unchecked_bursts_found = 0;
    false_alarms = 0;
    missed = 0;
    settle_time = 0;
    level_factor = 0;
    mf_started = 1'b0;
    jitter = 0;
    allowed_missed = 0;
    allowed_false = 0;
    dump_fd = 0;
    trace_fd = 0;
    occupancy_tail = 41;
    cfg_floor_init = 24'd0;
    cfg_det_k = 16'd0;
    cfg_floor_shift = 4'd0;
    cfg_floor_gate = 8'd0;
    cfg_det_energy = 8'd0;
    for (int index = 0; index < MAX_CHECKS; index++) begin
      check_reference_seen[index] = 1'b0;
      check_time_seen[index] = 1'b0;
    end

    mode = MODE_TRUTH;
    if ($value$plusargs("mode=%s", mode_name)) begin
      if (mode_name == "model") mode = MODE_MODEL;
      else if (mode_name == "noise") mode = MODE_NOISE;
      else if (mode_name != "truth") stop_now({"unknown +mode ", mode_name});
    end
    if (!$value$plusargs("stim=%s", folder)) stop_now("no +stim folder");
    void'($value$plusargs("jitter=%d", jitter));
    void'($value$plusargs("tail=%d", occupancy_tail));
    verbose = $test$plusargs("verbose");
    read_stimulus(folder);
    if (mode == MODE_MODEL) begin
      if (!$value$plusargs("expect=%s", path)) stop_now("no +expect file from the model");
      read_expected(path);
      if (expect_count != entry_count)
        stop_now($sformatf("model gives %0d results for %0d entries", expect_count, entry_count));
    end
    if ($value$plusargs("dump=%s", path)) begin
      dump_fd = $fopen(path, "w");
      if (dump_fd == 0) stop_now({"cannot write ", path});
    end
    if ($value$plusargs("trace=%s", path)) begin
      trace_fd = $fopen(path, "w");
      if (trace_fd == 0) stop_now({"cannot write ", path});
    end
    $display("stimulus %s: %0d samples, %0d entries, %0d expected results, %0d floor checks",
             folder, sample_count, entry_count, expect_count, floor_check_count);

    // the noise runs have no jitter, so their limit is tighter
    cycle_limit = (mode == MODE_NOISE ? 64'd6 : 64'd8) * sample_count + 100000;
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
    if (dump_fd != 0) $fclose(dump_fd);
    if (trace_fd != 0) $fclose(trace_fd);

    case (mode)
      MODE_TRUTH: begin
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
        $display("AGC hold on %0d queries, %0d of them outside the occupancy", held_queries,
                 held_free_queries);
        if (entry_count + spare_count > 0 && held_free_queries == 0)
          fail("no AGC hold outside the occupancy, so the hold was never tested");
      end
      MODE_MODEL: begin
        $display("results %0d, field mismatches %0d, floor checks %0d with %0d mismatches",
                 next_result, mismatch_count, floor_checked, floor_mismatch_count);
        if (floor_check_count > 0 && floor_checked == 0) fail("no floor check was reached");
        $display("reference after %0d of %0d model blocks, %0d mismatches, %0d more in the design",
                 ref_checked, ref_check_count, ref_mismatch_count, ref_extra);
        if (ref_checked < ref_check_count) fail("fewer reference blocks than the model");
        $display("reference ready at %0d queries, %0d mismatches, %0d gain changes of %0d applied",
                 ready_checked, ready_mismatch_count, next_gain, gain_count);
        if (ready_check_count > 0 && ready_checked == 0) fail("no ready check was reached");
        if (next_gain < gain_count) fail("not every gain change was applied");
      end
      default: begin
        for (int index = 0; index < level_count; index++)
        if (!level_sampled[index]) fail($sformatf("floor never sampled at %0d", level_time[index]));
        if (level_sampled[0])
          $display(
              "floor at %0d: %0d, noise gives %0d, settled from %0d",
              level_time[0],
              level_seen[0],
              level_expected[0],
              settle_time
          );
        $display(
            "floor updates %0d before and %0d after settling, %0d of %0d level checks outside %0d%%",
            steps_before, steps_after, level_failures, level_count, level_factor);
        $display("after settling: %0d false alarms, %0d bursts missed or misplaced", false_alarms,
                 missed);
        $display("while settling: %0d of %0d noise-only entries detected, %0d of %0d bursts found",
                 unchecked_noise_detected, unchecked_noise, unchecked_bursts_found,
                 unchecked_bursts);
      end
    endcase
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d checks failed", error_count);
    end
    $finish;
  end

endmodule
