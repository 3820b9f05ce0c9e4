`timescale 1ns / 1ps

module tb_sync;

  `include "erh_defs.vh"
  `include "erh_sync_dump.svh"

  localparam int MAX_SAMPLES = 400000;
  localparam int MAX_BURSTS = 64;
  localparam int MAX_SYMS = 200000;
  localparam int MAX_POINTS = 16;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int SCALE = 16384;
  localparam real PI = 3.14159265358979;
  // worst start behind a four-block QPSK choice that ends with the burst before, as the specification computes it
  localparam int START_LIMIT = 1467;
  localparam int FREQ_TOLERANCE = 131;
  localparam int TIMING_TOLERANCE = 819;
  localparam int PHASE_WINDOW = 32;
  localparam int MF_HALF_SPAN = 12;
  // clocks from a capture end to the end of every burst before it, when no input follows
  localparam int END_LIMIT = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic ing_valid = 1'b0;
  logic ing_last = 1'b0;
  logic [31:0] ing_time = '0;
  logic det_mf_valid = 1'b0;
  logic [11:0] det_mf_i = '0;
  logic [11:0] det_mf_q = '0;
  logic [31:0] det_mf_time = '0;
  logic det_mf_last = 1'b0;
  logic det_burst_valid = 1'b0;
  logic [5:0] det_burst_slot = '0;
  logic [31:0] det_burst_uw_time = '0;
  logic [11:0] det_burst_phase = '0;
  logic [3:0] det_burst_modcod = '0;
  logic [4:0] det_burst_size = '0;
  logic [15:0] det_burst_len = '0;
  logic sync_bank_req;
  logic llr_bank_ack = 1'b0;
  logic llr_bank_ok = 1'b0;
  logic [1:0] llr_bank_id = '0;
  logic sync_drop_valid;
  logic [5:0] sync_drop_slot;
  logic sync_sym_valid;
  logic [11:0] sync_sym_i;
  logic [11:0] sync_sym_q;
  logic [1:0] sync_sym_kind;
  logic sync_sym_first;
  logic sync_sym_last;
  logic sync_sym_abort;
  logic [65:0] sync_desc;
  logic [15:0] cfg_sync_timing;
  logic [15:0] cfg_sync_phase;
  logic [7:0] cfg_fade_level;
  logic [47:0] cfg_freq_pilots;

  always #1 clk = ~clk;

  erh_sync u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sync_timing     (cfg_sync_timing),
      .cfg_sync_phase      (cfg_sync_phase),
      .cfg_fade_level      (cfg_fade_level),
      .cfg_freq_pilots     (cfg_freq_pilots),
      .ing_valid           (ing_valid),
      .ing_last            (ing_last),
      .ing_time            (ing_time),
      .det_mf_valid        (det_mf_valid),
      .det_mf_i            (det_mf_i),
      .det_mf_q            (det_mf_q),
      .det_mf_time         (det_mf_time),
      .det_mf_last         (det_mf_last),
      .det_burst_valid     (det_burst_valid),
      .det_burst_slot      (det_burst_slot),
      .det_burst_uw_time   (det_burst_uw_time),
      .det_burst_stat_early(32'd0),
      .det_burst_stat_peak (32'd0),
      .det_burst_stat_late (32'd0),
      .det_burst_phase     (det_burst_phase),
      .det_burst_modcod    (det_burst_modcod),
      .det_burst_size      (det_burst_size),
      .det_burst_len       (det_burst_len),
      .sync_bank_req       (sync_bank_req),
      .llr_bank_ack        (llr_bank_ack),
      .llr_bank_ok         (llr_bank_ok),
      .llr_bank_id         (llr_bank_id),
      .sync_drop_valid     (sync_drop_valid),
      .sync_drop_slot      (sync_drop_slot),
      .sync_sym_valid      (sync_sym_valid),
      .sync_sym_i          (sync_sym_i),
      .sync_sym_q          (sync_sym_q),
      .sync_sym_kind       (sync_sym_kind),
      .sync_sym_first      (sync_sym_first),
      .sync_sym_last       (sync_sym_last),
      .sync_sym_abort      (sync_sym_abort),
      .sync_desc           (sync_desc)
  );

  // stimulus tables
  int mf_i[MAX_SAMPLES];
  int mf_q[MAX_SAMPLES];
  int mf_last[MAX_SAMPLES];
  int mf_pause[MAX_SAMPLES];
  int sample_count;

  int b_release[MAX_BURSTS];
  int b_slot[MAX_BURSTS];
  int b_t0[MAX_BURSTS];
  int b_phase[MAX_BURSTS];
  int b_modcod[MAX_BURSTS];
  int b_size[MAX_BURSTS];
  int b_len[MAX_BURSTS];
  int b_bank_ok[MAX_BURSTS];
  int b_truncated[MAX_BURSTS];
  int b_offset[MAX_BURSTS];
  int b_freq[MAX_BURSTS];
  int b_symbols[MAX_BURSTS];
  int b_points[MAX_BURSTS];
  int b_first_sym[MAX_BURSTS];
  int b_ser_limit[MAX_BURSTS];
  int b_mer_limit[MAX_BURSTS];
  int b_phase_limit[MAX_BURSTS];
  int burst_count;

  int s_kind[MAX_SYMS];
  int s_re[MAX_SYMS];
  int s_im[MAX_SYMS];
  int p_re[MAX_BURSTS][MAX_POINTS];
  int p_im[MAX_BURSTS][MAX_POINTS];

  int errors = 0;
  string stim_dir;
  string dump_path;
  int dump_fd = 0;

  // model's expected stream, one block per detection
  localparam int MISMATCH_LINES = 3;
  string expect_path;
  bit expect_loaded = 0;
  bit truth_report = 0;
  int e_dropped[MAX_BURSTS];
  int e_truncated[MAX_BURSTS];
  int e_count[MAX_BURSTS];
  int e_first[MAX_BURSTS];
  logic [65:0] e_desc[MAX_BURSTS];
  int e_kind[MAX_SYMS];
  int e_i[MAX_SYMS];
  int e_q[MAX_SYMS];
  int model_compared = 0;
  int model_equal = 0;
  int model_cases = 0;
  int burst_mismatches[MAX_BURSTS];

  // stop at the first mismatch, the simulators differ in what $error does next
  task automatic fail(input string message);
    errors++;
    if ($test$plusargs("survey")) begin
      $display("survey: %s", message);
      return;
    end
    $display("TEST FAILED");
    $error("%s", message);
    $finish;
  endtask

  // a check against the transmitted truth, only reported where the model comparison decides
  int truth_misses = 0;
  task automatic truth_fail(input string message);
    if (truth_report) begin
      truth_misses++;
      $display("truth: %s", message);
    end else fail(message);
  endtask

  task automatic load();
    int fd;
    int count;
    int a, b, c, d, e, f, g, h, i, j, k, l, m, n, o, r, v;
    int total_syms;
    fd = $fopen({stim_dir, "/stim_mf.txt"}, "r");
    if (fd == 0) begin
      $error("cannot open the sample file");
      $display("TEST FAILED");
      $finish;
    end
    sample_count = 0;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%d %d %d %d\n", a, b, c, d);
      if (count == 4) begin
        mf_i[sample_count] = a;
        mf_q[sample_count] = b;
        mf_last[sample_count] = c;
        mf_pause[sample_count] = d;
        sample_count++;
      end else if (count > 0) begin
        $error("sample file line %0d unreadable", sample_count + 1);
        $display("TEST FAILED");
        $finish;
      end
    end
    $fclose(fd);

    fd = $fopen({stim_dir, "/stim_bursts.txt"}, "r");
    burst_count = 0;
    total_syms = 0;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n", a, b, c, d, e, f, g, h, i, j, k, l, m,
                      n, o, r, v);
      if (count == 17) begin
        b_phase_limit[burst_count] = r;
        b_ser_limit[burst_count] = n;
        b_mer_limit[burst_count] = o;
        b_release[burst_count] = a;
        b_slot[burst_count] = b;
        b_t0[burst_count] = c;
        b_phase[burst_count] = d;
        b_modcod[burst_count] = e;
        b_size[burst_count] = f;
        b_len[burst_count] = g;
        b_bank_ok[burst_count] = h;
        b_truncated[burst_count] = i;
        b_offset[burst_count] = j;
        b_freq[burst_count] = k;
        b_symbols[burst_count] = l;
        b_points[burst_count] = m;
        b_first_sym[burst_count] = total_syms;
        total_syms += l;
        burst_count++;
      end
    end
    $fclose(fd);

    fd = $fopen({stim_dir, "/stim_syms.txt"}, "r");
    for (int index = 0; index < total_syms; index++) begin
      count = $fscanf(fd, "%d %d %d\n", a, b, c);
      if (count != 3) begin
        $display("TEST FAILED");
        $error("short symbol file");
        $finish;
      end
      s_kind[index] = a;
      s_re[index]   = b;
      s_im[index]   = c;
    end
    $fclose(fd);

    fd = $fopen({stim_dir, "/stim_points.txt"}, "r");
    for (int burst = 0; burst < burst_count; burst++) begin
      for (int p = 0; p < b_points[burst]; p++) begin
        count = $fscanf(fd, "%d %d", a, b);
        if (count != 2) begin
          $display("TEST FAILED");
          $error("short constellation file");
          $finish;
        end
        p_re[burst][p] = a;
        p_im[burst][p] = b;
      end
    end
    $fclose(fd);
    if (sample_count == 0 || burst_count == 0) fail("empty stimulus");
    $display("loaded %0d samples, %0d bursts, %0d symbols", sample_count, burst_count, total_syms);
  endtask

  task automatic load_expected();
    int fd;
    int count;
    int a, b, c, d;
    logic [65:0] desc;
    int total;
    fd = $fopen(expect_path, "r");
    if (fd == 0) begin
      $display("TEST FAILED");
      $error("cannot open the expected-output file");
      $finish;
    end
    total = 0;
    for (int burst = 0; burst < burst_count; burst++) begin
      count = $fscanf(fd, "%d %d %d %d %h\n", a, b, c, d, desc);
      if (count != 5 || a != burst || total + d > MAX_SYMS) begin
        $display("TEST FAILED");
        $error("expected-output header of burst %0d unreadable", burst);
        $finish;
      end
      e_dropped[burst] = b;
      e_truncated[burst] = c;
      e_count[burst] = d;
      e_first[burst] = total;
      e_desc[burst] = desc;
      for (int n = 0; n < d; n++) begin
        count = $fscanf(fd, "%d %d %d\n", a, b, c);
        if (count != 3) begin
          $display("TEST FAILED");
          $error("expected-output symbol %0d of burst %0d unreadable", n, burst);
          $finish;
        end
        e_kind[total] = a;
        e_i[total] = b;
        e_q[total] = c;
        total++;
      end
      if ((e_dropped[burst] != 0) != (b_bank_ok[burst] == 0) || e_truncated[burst] != b_truncated[burst])
        fail($sformatf("burst %0d: model and stimulus disagree on drop or truncation", burst));
    end
    $fclose(fd);
    expect_loaded = 1;
    $display("loaded the model's %0d symbols", total);
  endtask

  task automatic model_case(input int burst, input string message);
    model_cases++;
    burst_mismatches[burst]++;
    if (burst_mismatches[burst] <= MISMATCH_LINES) $display("model mismatch: burst %0d %s", burst, message);
  endtask

  // one released symbol against the model, and the descriptor on the first and last
  task automatic compare_symbol(input int burst, input int index);
    int at;
    int seen_i;
    int seen_q;
    bit same;
    if (index >= e_count[burst]) begin
      model_case(burst, $sformatf("symbol %0d: the model has %0d symbols", index, e_count[burst]));
      return;
    end
    at = e_first[burst] + index;
    seen_i = int'($signed(sync_sym_i));
    seen_q = int'($signed(sync_sym_q));
    same = sync_sym_kind == 2'(e_kind[at]) && seen_i == e_i[at] && seen_q == e_q[at];
    model_compared++;
    if (same) model_equal++;
    else
      model_case(burst, $sformatf(
                 "symbol %0d: kind %0d (%0d, %0d), model kind %0d (%0d, %0d)",
                 index,
                 sync_sym_kind,
                 seen_i,
                 seen_q,
                 e_kind[at],
                 e_i[at],
                 e_q[at]
                 ));
    if (index == 0 || sync_sym_last) begin
      if (sync_desc != e_desc[burst])
        model_case(burst, $sformatf("symbol %0d: descriptor %017h, model %017h", index, sync_desc, e_desc[burst]));
    end
  endtask

  // LLR bank answers, one clock after each request
  int requests = 0;
  always @(posedge clk) begin
    llr_bank_ack <= 1'b0;
    llr_bank_ok  <= 1'b0;
    if (sync_bank_req) begin
      llr_bank_ack <= 1'b1;
      llr_bank_ok  <= b_bank_ok[requests] != 0;
      llr_bank_id  <= 2'(requests % 3);
      requests++;
    end
  end

  // output monitor
  int current = 0;
  int position = 0;
  int last_valid_cycle = -100;
  int cycle = 0;
  bit resolved[MAX_BURSTS];
  real rx_re[MAX_SYMS];
  real rx_im[MAX_SYMS];
  int worst_lag = 0;
  real worst_window = 0.0;
  bit marker_seen = 0;

  always @(posedge clk) cycle++;

  int completed_bursts = 0;
  int slipped_bursts = 0;
  real slip_limit = -1.0;

  function automatic real wrap_pi(input real angle);
    while (angle > PI) angle -= 2.0 * PI;
    while (angle < -PI) angle += 2.0 * PI;
    return angle;
  endfunction

  task automatic check_burst(input int b);
    int base;
    real amp_num, amp_den, amp;
    real err_power, sig_power, mer;
    int errors_sym, payload;
    real window_re, window_im, window_phase;
    int  window_count;
    real previous_phase, turned;
    bit  slipped;
    real rms_sum;
    int freq_est, timing_est;
    base = b_first_sym[b];
    amp_num = 0.0;
    amp_den = 0.0;
    for (int n = 0; n < b_symbols[b]; n++) begin
      if (s_kind[base+n] == int'(ERH_SYM_UW)) begin
        amp_num += rx_re[n] * s_re[base+n] + rx_im[n] * s_im[base+n];
        amp_den += real'(s_re[base+n]) * s_re[base+n] + real'(s_im[base+n]) * s_im[base+n];
      end
    end
    amp = amp_num / amp_den;
    if (amp <= 0.0) begin
      truth_fail($sformatf("burst %0d: UW does not correlate", b));
      return;
    end
    err_power = 0.0;
    sig_power = 0.0;
    errors_sym = 0;
    payload = 0;
    window_re = 0.0;
    window_im = 0.0;
    window_count = 0;
    rms_sum = 0.0;
    previous_phase = 0.0;
    turned = 0.0;
    slipped = 0;
    for (int n = 0; n < b_symbols[b]; n++) begin
      real yr, yi, dr, di, phase_err, best, distance;
      int choice;
      yr = rx_re[n] / amp;
      yi = rx_im[n] / amp;
      dr = yr - s_re[base+n];
      di = yi - s_im[base+n];
      err_power += dr * dr + di * di;
      sig_power += real'(s_re[base+n]) * s_re[base+n] + real'(s_im[base+n]) * s_im[base+n];
      phase_err = $atan2(yi * s_re[base+n] - yr * s_im[base+n], yr * s_re[base+n] + yi * s_im[base+n]);
      rms_sum += phase_err * phase_err;
      // phase of the window's correlation with the transmitted symbols
      window_re += yr * s_re[base+n] + yi * s_im[base+n];
      window_im += yi * s_re[base+n] - yr * s_im[base+n];
      window_count++;
      if (window_count == PHASE_WINDOW) begin
        window_phase = $atan2(window_im, window_re);
        // a whole-turn slip ramps the window phases through half a turn and beyond
        turned += wrap_pi(window_phase - previous_phase);
        previous_phase = window_phase;
        if (turned > PI || turned < -PI) slipped = 1;
        if (window_phase > worst_window) worst_window = window_phase;
        if (-window_phase > worst_window) worst_window = -window_phase;
        if (window_phase * 1000.0 > b_phase_limit[b] || -window_phase * 1000.0 > b_phase_limit[b])
          truth_fail($sformatf(
                     "burst %0d: phase error %f rad over the %0d symbols up to %0d", b, window_phase, PHASE_WINDOW, n));
        window_re = 0.0;
        window_im = 0.0;
        window_count = 0;
      end
      if (s_kind[base+n] == int'(ERH_SYM_PAYLOAD)) begin
        best   = 1.0e30;
        choice = 0;
        for (int p = 0; p < b_points[b]; p++) begin
          distance = (yr - p_re[b][p]) * (yr - p_re[b][p]) + (yi - p_im[b][p]) * (yi - p_im[b][p]);
          if (distance < best) begin
            best   = distance;
            choice = p;
          end
        end
        payload++;
        if (p_re[b][choice] != s_re[base+n] || p_im[b][choice] != s_im[base+n]) errors_sym++;
      end
    end
    mer = 10.0 * $log10(sig_power / err_power);
    completed_bursts++;
    if (slipped) begin
      slipped_bursts++;
      $display("burst %0d: whole-turn slip, window phase unwrapped to %0.2f rad", b, turned);
    end
    freq_est = int'($signed(sync_desc[ERH_DESC_FREQ_LSB+:16]));
    timing_est = int'($signed(sync_desc[ERH_DESC_TIMING_LSB+:16]));
    $display(
        "burst %0d: modcod %0d, %0d symbols, MER %0.2f dB, %0d of %0d payload decisions wrong, rms phase %0.3f rad, freq %0d (true %0d), timing %0d (true %0d)",
        b, b_modcod[b], b_symbols[b], mer, errors_sym, payload, $sqrt(rms_sum / b_symbols[b]), freq_est, b_freq[b],
        timing_est, b_offset[b]);
    if (mer * 100.0 < b_mer_limit[b]) truth_fail($sformatf("burst %0d: MER %f dB", b, mer));
    if (errors_sym * 1000 > payload * b_ser_limit[b])
      truth_fail($sformatf("burst %0d: %0d wrong decisions", b, errors_sym));
    if (freq_est - b_freq[b] > FREQ_TOLERANCE || b_freq[b] - freq_est > FREQ_TOLERANCE)
      truth_fail($sformatf("burst %0d: frequency %0d, true %0d", b, freq_est, b_freq[b]));
    if (timing_est - b_offset[b] > TIMING_TOLERANCE || b_offset[b] - timing_est > TIMING_TOLERANCE)
      truth_fail($sformatf("burst %0d: timing %0d, true %0d", b, timing_est, b_offset[b]));
  endtask

  // every output event for the model comparison
  always @(posedge clk) begin
    if (rst_n && dump_fd != 0) begin
      erh_sync_dump_write(dump_fd, sync_drop_valid, sync_drop_slot, sync_sym_valid, sync_sym_kind,
                          sync_sym_i, sync_sym_q, sync_sym_first, sync_sym_last, sync_sym_abort, sync_desc);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // a drop may overtake the symbols of the burst before it, which leave after a hold
      if (sync_drop_valid) begin
        int target;
        target = current;
        while (target < burst_count && (resolved[target] || b_bank_ok[target] != 0)) target++;
        if (target >= burst_count || sync_drop_slot != 6'(b_slot[target]))
          fail($sformatf("unexpected drop of slot %0d", sync_drop_slot));
        else begin
          $display("burst %0d: dropped as expected", target);
          resolved[target] = 1;
          if (target == current) begin
            while (current < burst_count && resolved[current]) current++;
            position = 0;
          end
        end
      end
      if (sync_sym_valid) begin
        if (cycle - last_valid_cycle < 4) fail("symbols closer than four clocks");
        last_valid_cycle = cycle;
        if (current >= burst_count) fail("symbol after the last burst");
        else if (b_bank_ok[current] == 0) fail($sformatf("symbol for dropped burst %0d", current));
        else if (marker_seen) fail($sformatf("burst %0d: symbol after the zero payload that leads an abort", current));
        else if (b_truncated[current] != 0 && sync_sym_kind == 2'(ERH_SYM_PAYLOAD) && sync_sym_i == '0 &&
                 sync_sym_q == '0) begin
          // an abort before any payload of its burst is led by one zero payload symbol
          if (sync_sym_first != (position == 0)) fail($sformatf("burst %0d: first flag of the abort lead", current));
          if (sync_desc[ERH_DESC_SLOT_LSB+:6] != 6'(b_slot[current]))
            fail($sformatf("burst %0d: descriptor slot with the abort lead", current));
          marker_seen = 1;
        end else begin
          if (sync_sym_kind != 2'(s_kind[b_first_sym[current]+position]))
            fail($sformatf(
                 "burst %0d symbol %0d: kind %0d, expected %0d",
                 current,
                 position,
                 sync_sym_kind,
                 s_kind[b_first_sym[current]+position]
                 ));
          if (sync_sym_first != (position == 0)) fail($sformatf("burst %0d symbol %0d: first flag", current, position));
          if (sync_sym_last != (position == b_symbols[current] - 1))
            fail($sformatf("burst %0d symbol %0d: last flag", current, position));
          if (sync_desc[ERH_DESC_SLOT_LSB+:6] != 6'(b_slot[current]) ||
              sync_desc[ERH_DESC_MODCOD_LSB+:4] != 4'(b_modcod[current]) ||
              sync_desc[ERH_DESC_SIZE_LSB+:5] != 5'(b_size[current]))
            fail($sformatf("burst %0d: descriptor fields", current));
          rx_re[position] = $signed(sync_sym_i);
          rx_im[position] = $signed(sync_sym_q);
          if (expect_loaded) compare_symbol(current, position);
          position++;
          if (sync_sym_last) begin
            if (b_truncated[current] != 0) fail($sformatf("burst %0d: completed, expected an abort", current));
            // the fade flag belongs to the SNR unit, a faded pilot stays inside the synchronizer
            if (sync_desc[ERH_DESC_FADE_BIT])
              fail($sformatf("burst %0d: fade flag set by the synchronizer", current));
            check_burst(current);
            resolved[current] = 1;
            while (current < burst_count && resolved[current]) current++;
            position = 0;
          end
        end
      end
      if (sync_sym_abort) begin
        if (sync_sym_valid) fail("abort with valid");
        if (current >= burst_count || b_truncated[current] == 0)
          fail($sformatf("unexpected abort at burst %0d", current));
        else begin
          if (sync_desc[ERH_DESC_SLOT_LSB+:6] != 6'(b_slot[current])) fail("abort descriptor slot");
          if (expect_loaded && (sync_desc[ERH_DESC_FREQ_LSB-1:0] != e_desc[current][ERH_DESC_FREQ_LSB-1:0] ||
                                sync_desc[ERH_DESC_TIMING_LSB+:16] != e_desc[current][ERH_DESC_TIMING_LSB+:16]))
            model_case(current, $sformatf("abort descriptor %017h, model %017h", sync_desc, e_desc[current]));
          if (position == 0 && !marker_seen) fail($sformatf("burst %0d: abort without a first symbol", current));
          $display("burst %0d: aborted as expected after %0d symbols%s", current, position,
                   marker_seen ? " and the zero payload lead" : "");
          marker_seen = 0;
          resolved[current] = 1;
          while (current < burst_count && resolved[current]) current++;
          position = 0;
        end
      end
    end
  end

  // input and matched-filter driver, each filtered sample follows the input sample it needs last
  int next_release = 0;
  int worst_end = -1;
  // +gap_seed= draws the input gaps from its own sequence, +gap_max= makes them up to that many clocks
  bit own_gaps = 0;
  int unsigned gap_state = 0;
  int gap_max = 1;

  function automatic int next_gap();
    if (!own_gaps) return ($urandom % 4 == 0) ? 1 : 0;
    gap_state = gap_state * 1103515245 + 12345;
    if (((gap_state >> 16) & 3) != 0) return 0;
    return 1 + int'((gap_state >> 18) % int'(gap_max));
  endfunction

  task automatic drive();
    int gap;
    int t;
    for (int k = 0; k < sample_count; k++) begin
      t = k - MF_HALF_SPAN;
      @(posedge clk);
      ing_valid <= 1'b1;
      ing_time  <= 32'(k);
      ing_last  <= mf_last[k] != 0;
      @(posedge clk);
      ing_valid <= 1'b0;
      ing_last  <= 1'b0;
      if (t >= 0) begin
        det_mf_valid <= 1'b1;
        det_mf_i <= 12'(mf_i[t]);
        det_mf_q <= 12'(mf_q[t]);
        det_mf_time <= 32'(t);
        det_mf_last <= mf_last[t] != 0;
      end
      @(posedge clk);
      det_mf_valid <= 1'b0;
      det_mf_last  <= 1'b0;
      if (t >= 0 && next_release < burst_count && b_release[next_release] <= t) begin
        det_burst_valid <= 1'b1;
        det_burst_slot <= 6'(b_slot[next_release]);
        det_burst_uw_time <= 32'(b_t0[next_release]);
        det_burst_phase <= 12'(b_phase[next_release]);
        det_burst_modcod <= 4'(b_modcod[next_release]);
        det_burst_size <= 5'(b_size[next_release]);
        det_burst_len <= 16'(b_len[next_release]);
        next_release++;
      end
      @(posedge clk);
      det_burst_valid <= 1'b0;
      gap = next_gap();
      repeat (gap) @(posedge clk);
      if (mf_pause[k] != 0) capture_pause(k, mf_pause[k]);
    end
  endtask

  // no input after a capture end: every burst that started before it must end in time
  task automatic capture_pause(input int capture_end, input int clocks);
    int start;
    int waited;
    bit open;
    start  = cycle;
    waited = 0;
    open   = 1;
    while (open && waited < clocks) begin
      @(posedge clk);
      waited++;
      open = 0;
      for (int b = 0; b < next_release; b++) begin
        if (b_t0[b] < capture_end && !resolved[b]) open = 1;
      end
    end
    if (open) begin
      fail($sformatf("capture end at %0d: a burst before it is still open after %0d clocks", capture_end, clocks));
      return;
    end
    $display("capture end at %0d: every burst before it ended %0d clocks later", capture_end, waited);
    if (waited > worst_end) worst_end = waited;
    if (waited > END_LIMIT)
      fail($sformatf(
           "capture end at %0d: bursts before it ended %0d clocks later, limit %0d", capture_end, waited, END_LIMIT));
    repeat (clocks - waited) @(posedge clk);
  endtask

  // a main pass must start soon after its detection, or lag is carrying over from the burst before
  int detect_cycle[MAX_BURSTS];
  int detected = 0;
  int started = 0;
  int worst_start = 0;
  logic [1:0] timing_state_prev = '0;
  always @(posedge clk) begin
    timing_state_prev <= u_dut.u_timing.tim_state;
    if (det_burst_valid) begin
      detect_cycle[detected] = cycle;
      detected++;
    end
    if (u_dut.sync_main_start) begin
      while (started < burst_count && b_bank_ok[started] == 0) started++;
      if (cycle - detect_cycle[started] > worst_start) worst_start = cycle - detect_cycle[started];
      if (cycle - detect_cycle[started] > START_LIMIT)
        fail($sformatf(
             "burst %0d: main pass starts %0d clocks after its detection", started, cycle - detect_cycle[started]));
      started++;
    end
    if (u_dut.u_timing.tim_state == 2'd2 && timing_state_prev == 2'd1) begin
      int lag;
      lag = int'(u_dut.sync_write_end - u_dut.u_timing.tim_fetch);
      if (lag > worst_lag) worst_lag = lag;
    end
  end

  initial begin
    if (!$value$plusargs("stim_dir=%s", stim_dir)) stim_dir = "build/tests/sync_unit";
    cfg_sync_timing = 16'h120a;
    cfg_sync_phase  = 16'h0c06;
    cfg_fade_level  = 8'd64;
    cfg_freq_pilots = 48'd0;
    void'($value$plusargs("freq_pilots=%h", cfg_freq_pilots));
    void'($value$plusargs("sync_timing=%h", cfg_sync_timing));
    void'($value$plusargs("sync_phase=%h", cfg_sync_phase));
    void'($value$plusargs("slip_limit=%f", slip_limit));
    own_gaps = $value$plusargs("gap_seed=%d", gap_state);
    void'($value$plusargs("gap_max=%d", gap_max));
    if (gap_max < 1) gap_max = 1;
    load();
    truth_report = $test$plusargs("truth_report");
    if ($value$plusargs("expect=%s", expect_path)) load_expected();
    if ($value$plusargs("dump=%s", dump_path)) begin
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) fail("cannot open the dump file");
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    drive();
    repeat (20000) @(posedge clk);
    for (int b = 0; b < burst_count; b++) begin
      if (!resolved[b]) fail($sformatf("burst %0d never resolved", b));
    end
    $display("worst lag at a main-pass end %0d samples, worst start %0d clocks after detection", worst_lag,
             worst_start);
    $display("worst phase error over %0d symbols %0.3f rad", PHASE_WINDOW, worst_window);
    if (worst_end >= 0) $display("worst end after a silent capture end %0d clocks", worst_end);
    if (dump_fd != 0) $fclose(dump_fd);
    if (truth_report) $display("%0d checks against the transmitted truth missed, reported only", truth_misses);
    $display("whole-turn slips: %0d of %0d completed bursts", slipped_bursts, completed_bursts);
    // +slip_limit= is the largest fraction of completed bursts allowed to slip, exclusive
    if (slip_limit >= 0.0) begin
      if (completed_bursts == 0) fail("no completed burst to count slips on");
      else if (real'(slipped_bursts) >= slip_limit * real'(completed_bursts) && slipped_bursts > 0)
        fail($sformatf("%0d whole-turn slips in %0d bursts, limit under %0.2f%%", slipped_bursts, completed_bursts,
                       100.0 * slip_limit));
    end
    if (expect_loaded) begin
      $display("model comparison: %0d of %0d symbols equal, %0d mismatches", model_equal, model_compared, model_cases);
      for (int b = 0; b < burst_count; b++) begin
        if (burst_mismatches[b] != 0)
          $display("model comparison: burst %0d has %0d mismatches", b, burst_mismatches[b]);
      end
      if (model_compared == 0) fail("no symbol compared with the model");
      if (model_cases != 0) fail("released symbols differ from the model");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
