`timescale 1ns / 1ps

module tb_erh_top;

  import erh_tb_pkg::*;
  import erh_bfm_pkg::*;
  import erh_traffic_pkg::*;

  parameter ENGINES = 8;
  parameter MAX_K = 6144;
  parameter LLR_WIDTH = 6;

  `include "erh_regmap.vh"

  localparam real CLOCK_PERIOD = 2.778;
  localparam int LEAD_IN = 6000;
  localparam int SHORT_LEAD_IN = 600;
  localparam int TRAILER = 800;
  localparam int REPORT_WAIT = 60000;
  localparam int RESPONSE_SLVERR = 2;
  localparam real TIMING_TOLERANCE = 0.25;
  localparam real TIMING_UNIT = 4096.0;
  localparam real CLOCK_MHZ = 360.0;
  localparam bit [31:0] SNR_REF_RESET = 32'h0DE3_6400;
  localparam int REF_BLOCK = 1024;
  localparam int REF_BLOCKS = 8;
  localparam int REF_SEGMENT = 32;
  localparam int REF_TAKE_REACH = 1500;
  localparam real NOMINAL_NOISE_RMS = 181.0;
  localparam real FILTER_POWER_GAIN = 1.79;
  localparam bit [31:0] FLOOR_INIT_RESET = 32'h0001_0000;
  localparam int UNITY_GAIN = 256;
  // two blocks completed after a gain move are skipped, then eight are taken
  localparam int REF_SKIPPED = 2;
  // the floor step behind the sample entering the block, as the detector chapter gives it, with room
  // for the input FIFO either way
  localparam int STEP_LAG_LOW = 50;
  localparam int STEP_LAG_HIGH = 300;
  // relative spread of a block mean of noise, and the spreads a block is held to
  localparam real BLOCK_SPREAD = 0.043;
  localparam real BLOCK_SPREADS = 4.0;

  logic clk = 0;
  logic rst_n = 1;
  logic test_mode = 0;

  erh_axil_if axil (
      .clk  (clk),
      .rst_n(rst_n)
  );
  erh_sample_if samples (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic        out_tvalid;
  logic        out_tready;
  logic [63:0] out_tdata;
  logic [ 7:0] out_tkeep;
  logic        out_tlast;
  logic [ 0:0] out_tuser;
  logic        irq;

  always #(CLOCK_PERIOD / 2.0) clk = ~clk;

  erh_top #(
      .ENGINES  (ENGINES),
      .MAX_K    (MAX_K),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .test_mode           (test_mode),
      .s_axis_sample_tvalid(samples.tvalid),
      .s_axis_sample_tready(samples.tready),
      .s_axis_sample_tdata (samples.tdata),
      .s_axis_sample_tlast (samples.tlast),
      .s_axil_awvalid      (axil.awvalid),
      .s_axil_awready      (axil.awready),
      .s_axil_awaddr       (axil.awaddr),
      .s_axil_awprot       (3'b000),
      .s_axil_wvalid       (axil.wvalid),
      .s_axil_wready       (axil.wready),
      .s_axil_wdata        (axil.wdata),
      .s_axil_wstrb        (axil.wstrb),
      .s_axil_bvalid       (axil.bvalid),
      .s_axil_bready       (axil.bready),
      .s_axil_bresp        (axil.bresp),
      .s_axil_arvalid      (axil.arvalid),
      .s_axil_arready      (axil.arready),
      .s_axil_araddr       (axil.araddr),
      .s_axil_arprot       (3'b000),
      .s_axil_rvalid       (axil.rvalid),
      .s_axil_rready       (axil.rready),
      .s_axil_rdata        (axil.rdata),
      .s_axil_rresp        (axil.rresp),
      .m_axis_out_tvalid   (out_tvalid),
      .m_axis_out_tready   (out_tready),
      .m_axis_out_tdata    (out_tdata),
      .m_axis_out_tkeep    (out_tkeep),
      .m_axis_out_tlast    (out_tlast),
      .m_axis_out_tuser    (out_tuser),
      .irq                 (irq)
  );

  erh_axis_sink u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(out_tvalid),
      .tready(out_tready),
      .tdata (out_tdata),
      .tkeep (out_tkeep),
      .tlast (out_tlast),
      .tuser (out_tuser)
  );

  // test state

  string test_name;
  int seed;
  longint cycle = 0;
  longint watchdog_limit;
  bit watchdog_given;
  int failures = 0;
  int checked_packets = 0;
  int next_slot = 0;
  int dump_file = 0;
  erh_rng rng;
  erh_axil_host host;
  erh_sample_source driver;
  erh_transmitter tx;
  erh_plan_model model;
  erh_expect expected[$];
  erh_expect history[$];
  real floor_settled = -1.0;
  real noise_rms = 181.0;
  longint port_samples = 0;
  longint symbol_cycle[longint];
  longint latency_limit = 0;
  longint worst_latency = -1;
  bit verbose_iterations = 0;
  int demand_iterations = 0;
  bit allow_failure = 0;
  int demand_outcome = -1;
  int demand_esn0_ref = -1;
  bit demand_exact_uw = 0;
  // TIMING against the true centre less the UW_TIME that demand_exact_uw demands, in samples
  real demand_timing_bound = 0.0;
  real esn0_ref_bound_db = 0.0;
  int model_report_file = 0;

  always @(posedge clk) cycle++;

  // clock of each watched sample transfer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_samples <= 0;
    else if (samples.tvalid && samples.tready) begin
      if (symbol_cycle.exists(port_samples)) symbol_cycle[port_samples] = cycle;
      port_samples <= port_samples + 1;
    end
  end

  always @(negedge rst_n) if (driver != null) driver.accepted = 0;

  // register writes as taken, planned occupancy and bursts on air since reset
  bit [11:0] snoop_addr;
  bit [31:0] snoop_data;
  bit [3:0] snoop_strobe;
  bit snoop_performed;
  bit [31:0] snoop_words[4*ERH_RING_DEPTH];
  int snoop_prod = 0;
  bit [31:0] snr_ref_value = SNR_REF_RESET;
  bit front_moved = 0;
  bit [31:0] floor_init_value = FLOOR_INIT_RESET;
  int gain_in_force = UNITY_GAIN;
  // AGC gain moves with the AGC disabled: sample count at the write, new gain, and the floor read
  // after the write by the test that makes it
  longint gain_move_time[$];
  int gain_move_value[$];
  longint gain_move_floor[$];
  real reset_noise_rms = 181.0;
  longint occupied_first[$];
  longint occupied_end[$];
  longint covering_first[$];
  longint covering_end[$];
  bit covering_unsure[$];
  int occupied_reported = 0;
  longint snr_ref_changed = 0;
  longint air_first[$];
  longint air_end[$];
  int ref_checked = 0;
  int ref_set = 0;
  int ref_measured = 0;
  int rejected_early = 0;
  int rejected_unsure = 0;
  int ref_open[string];
  int chain_report_file = 0;

  function automatic bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobe);
    for (int b = 0; b < 4; b++) if (strobe[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function automatic int longest_table_burst();
    int longest;
    longest = 0;
    for (int m = 0; m < ERH_MODCOD_COUNT; m++)
      for (int k = 0; k < 32; k++)
        if (int'(erh_burst_len(4'(m), 5'(k))) > longest) longest = int'(erh_burst_len(4'(m), 5'(k)));
    return longest;
  endfunction

  // an entry occupies START to START + APLEN + B + 41, B the longest burst when its format is invalid
  function automatic void note_commit(int index);
    bit [31:0] format;
    bit [5:0] size;
    longint first;
    int length;
    first = longint'(snoop_words[4*index]);
    format = snoop_words[4*index+2];
    size = erh_size_lookup_valid_index(format[15:0]);
    if (format[19:16] < ERH_MODCOD_COUNT && size[5]) length = int'(erh_burst_len(format[19:16], size[4:0]));
    else length = longest_table_burst();
    occupied_first.push_back(first);
    occupied_end.push_back(first + longint'(snoop_words[4*index+1][15:0]) + length + 41);

    // Samples that arrived before the commit may already have been judged, and an entry
    // behind an unreported one with a later START covers nothing until that START.
    if (driver != null && driver.accepted > first) first = driver.accepted;
    for (int m = occupied_reported; m < occupied_first.size() - 1; m++)
      if (occupied_first[m] > first) first = occupied_first[m];
    covering_first.push_back(first);
    covering_end.push_back(occupied_end[occupied_end.size()-1]);
    covering_unsure.push_back(0);
  endfunction

  // A gain move is placed only with the AGC disabled and when it is more than a 32nd of the gain
  // before it, from reset on, because reset holds the reset gain as the reference's gain. Any other
  // change leaves ESN0_REF open.
  function automatic void note_gain(int value);
    int difference;
    difference = value > gain_in_force ? value - gain_in_force : gain_in_force - value;
    if (front_moved || driver == null || difference <= gain_in_force >> 5) begin
      front_moved = 1;
    end else begin
      gain_move_time.push_back(driver.accepted);
      gain_move_value.push_back(value);
    end
    gain_in_force = value;
  endfunction

  function automatic void snoop_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] value;
    if (addr >= ERH_REG_PLAN_BASE) begin
      value = merge(snoop_words[(addr-ERH_REG_PLAN_BASE)/4], data, strobe);
      snoop_words[(addr-ERH_REG_PLAN_BASE)/4] = value;
      return;
    end
    case (addr & 12'hffc)
      ERH_REG_SNR_REF: begin
        value = merge(snr_ref_value, data, strobe) & 32'h0fff_ffff;
        if (value != snr_ref_value && driver != null) snr_ref_changed = driver.accepted;
        snr_ref_value = value;
      end
      ERH_REG_CTRL: if (strobe[0] && data[1]) front_moved = 1;
      ERH_REG_AGC_CTRL: begin
        value = merge(32'h0100_0008, data, strobe);
        if (int'(value[27:16]) != gain_in_force) note_gain(int'(value[27:16]));
      end
      ERH_REG_FLOOR_INIT: floor_init_value = merge(floor_init_value, data, strobe) & 32'h00ff_ffff;
      ERH_REG_DC_CTRL: if (strobe[0] && data[3:0] != 0) front_moved = 1;
      ERH_REG_PLAN_PROD: begin
        if (strobe[0]) begin
          while (snoop_prod != int'(data[6:0])) begin
            note_commit(snoop_prod % ERH_RING_DEPTH);
            snoop_prod = (snoop_prod + 1) % (2 * ERH_RING_DEPTH);
          end
        end
      end
      default: ;
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_prod = 0;
      snoop_performed = 0;
      foreach (snoop_words[n]) snoop_words[n] = 0;
      snr_ref_value = SNR_REF_RESET;
      front_moved = 0;
      floor_init_value = FLOOR_INIT_RESET;
      gain_in_force = UNITY_GAIN;
      gain_move_time.delete();
      gain_move_value.delete();
      gain_move_floor.delete();
      reset_noise_rms = noise_rms;
      occupied_first.delete();
      occupied_end.delete();
      covering_first.delete();
      covering_end.delete();
      covering_unsure.delete();
      occupied_reported = 0;
      snr_ref_changed = 0;
      air_first.delete();
      air_end.delete();
    end else begin
      if (axil.awvalid && axil.awready) snoop_addr = axil.awaddr;
      if (axil.wvalid && axil.wready) begin
        snoop_data = axil.wdata;
        snoop_strobe = axil.wstrb;
      end

      // a write is in force from the clock bvalid rises, however long the host holds bready low
      if (axil.bvalid && !snoop_performed) begin
        snoop_performed = 1;
        if (axil.bresp == 2'b00) snoop_write(snoop_addr, snoop_data, snoop_strobe);
      end
      if (axil.bvalid && axil.bready) snoop_performed = 0;
    end
  end

  // Reports leave in ring order. An entry that the detector searched had the floor past its
  // START and keeps its whole occupancy. A rejected entry whose report leaves before sample
  // START has entered covers nothing. For any other rejected entry the floor step behind the port
  // is not known, so the entry counts as occupied but is never trusted to cover a burst.
  function automatic void note_report_left(bit searched);
    int n;
    n = occupied_reported;
    if (n >= occupied_end.size()) return;
    occupied_reported++;
    if (searched) return;
    if (driver.accepted <= occupied_first[n]) begin
      occupied_end[n] = occupied_first[n];
      covering_end[n] = covering_first[n];
      rejected_early++;
    end else begin
      covering_unsure[n] = 1;
      rejected_unsure++;
    end
  endfunction

  // the span of a burst's filter response, which a cut burst carries into the next capture
  function automatic void note_air(erh_burst burst, longint capture_end);
    longint last;
    last = burst.uw_time + burst.length + RRC_HALF;
    air_first.push_back(burst.uw_time - RRC_HALF);
    air_end.push_back((last < capture_end + RRC_HALF) ? last : capture_end + RRC_HALF);
  endfunction

  // spans clipped to samples 0 to limit, in order of their first sample
  function automatic void clipped_spans(input longint first[$], input longint last[$], input longint limit,
                                        output longint low[$], output longint high[$]);
    low.delete();
    high.delete();
    foreach (first[n]) begin
      int at;
      if (first[n] >= limit || last[n] <= 0) continue;
      at = 0;
      while (at < low.size() && low[at] <= first[n]) at++;
      low.insert(at, first[n] < 0 ? 0 : first[n]);
      high.insert(at, last[n] > limit ? limit : last[n]);
    end
  endfunction

  // samples before limit covered by the union of the spans
  function automatic longint covered(longint first[$], longint last[$], longint limit);
    longint low[$];
    longint high[$];
    longint total;
    longint reach;
    clipped_spans(first, last, limit, low, high);
    total = 0;
    reach = 0;
    foreach (low[n]) begin
      if (high[n] <= reach) continue;
      total += high[n] - ((low[n] > reach) ? low[n] : reach);
      reach = high[n];
    end
    return total;
  endfunction

  // Blocks of the noise reference that must have been taken before sample limit. Every power
  // reaches a block only after 32 further unoccupied steps and an occupied step discards up to
  // two segments. A block of noise alone is always taken, so the blocks lost are those holding a
  // power of a burst outside the occupancy, which the filter response up to 32 samples ahead of
  // an occupancy never reaches. With trust_unsure set, rejected entries whose floor step is
  // unknown are taken to cover their bursts, which only names the reason for an open report.
  function automatic longint reference_blocks(longint limit, bit trust_unsure = 0);
    longint completed;
    longint lost;
    longint span_first[$];
    longint span_end[$];
    longint cluster_first;
    longint cluster_end;
    longint sure_first[$];
    longint sure_end[$];

    foreach (covering_first[m])
      if (trust_unsure || !covering_unsure[m]) begin
        sure_first.push_back(covering_first[m]);
        sure_end.push_back(covering_end[m]);
      end

    completed = (limit - covered(occupied_first, occupied_end, limit) - REF_SEGMENT
                 - 2 * REF_SEGMENT * occupied_first.size()) / REF_BLOCK;

    // loose bursts as spans of the steps that no entry surely covers
    foreach (air_first[n]) begin
      bit inside_one;
      longint first;
      longint last;
      int at;
      if (air_first[n] >= limit) continue;
      inside_one = 0;
      foreach (sure_first[m])
        if (sure_first[m] <= air_first[n] + REF_SEGMENT && sure_end[m] >= air_end[n]) inside_one = 1;
      if (inside_one) continue;
      first = air_first[n] < 0 ? 0 : air_first[n];
      last = air_end[n] > limit ? limit : air_end[n];
      first -= covered(sure_first, sure_end, first);
      last -= covered(sure_first, sure_end, last);
      if (last <= first) continue;
      at = 0;
      while (at < span_first.size() && span_first[at] <= first) at++;
      span_first.insert(at, first);
      span_end.insert(at, last);
    end

    // Spans count together while that touches fewer blocks. Blocks are filled from these steps
    // in order, so a span of S of them touches at most S / 1024 rounded up, plus one, blocks.
    lost = 0;
    foreach (span_first[n]) begin
      longint apart;
      longint together;
      if (n == 0) begin
        cluster_first = span_first[n];
        cluster_end = span_end[n];
        continue;
      end
      apart = touched(cluster_end - cluster_first) + touched(span_end[n] - span_first[n]);
      together = touched(((span_end[n] > cluster_end) ? span_end[n] : cluster_end) - cluster_first);
      if (together <= apart) begin
        if (span_end[n] > cluster_end) cluster_end = span_end[n];
      end else begin
        lost += touched(cluster_end - cluster_first);
        cluster_first = span_first[n];
        cluster_end = span_end[n];
      end
    end
    if (span_first.size() != 0) lost += touched(cluster_end - cluster_first);
    return completed - lost;
  endfunction

  function automatic longint touched(longint steps);
    return (steps + REF_BLOCK - 1) / REF_BLOCK + 1;
  endfunction

  // Latest step at which a block must have been completed before sample limit, 0 for none.
  // From the 64th step of an unoccupied run a segment is added every 32 steps, so a run of
  // REF_BLOCK + 2 x REF_SEGMENT steps completes a block within its last that many steps.
  function automatic longint last_block_by(longint limit);
    longint low[$];
    longint high[$];
    longint reach;
    longint latest;
    clipped_spans(occupied_first, occupied_end, limit, low, high);
    low.push_back(limit);
    high.push_back(limit);
    reach = 0;
    latest = 0;
    foreach (low[n]) begin
      if (low[n] - reach >= REF_BLOCK + 2 * REF_SEGMENT) latest = low[n] - REF_BLOCK - 2 * REF_SEGMENT;
      if (high[n] > reach) reach = high[n];
    end
    return latest;
  endfunction

  // Blocks completed at floor steps from after_step + 1 to by_step, stepping through the committed
  // occupancy from reset. A segment closes every 32 unoccupied steps, the held one is added when the
  // next closes, and an occupied step discards both, so a block completes with its 32nd added segment.
  function automatic longint blocks_between(longint after_step, longint by_step);
    longint low[$];
    longint high[$];
    longint step;
    longint count;
    int segment_steps;
    bit held;
    int added;
    int span;
    clipped_spans(occupied_first, occupied_end, by_step + 1, low, high);
    count = 0;
    segment_steps = 0;
    held = 0;
    added = 0;
    span = 0;
    for (step = 0; step <= by_step; step++) begin
      while (span < low.size() && high[span] <= step) span++;
      if (span < low.size() && low[span] <= step) begin
        segment_steps = 0;
        held = 0;
        continue;
      end
      segment_steps++;
      if (segment_steps < REF_SEGMENT) continue;
      segment_steps = 0;
      if (held) added++;
      held = 1;
      if (added < REF_BLOCK / REF_SEGMENT) continue;
      added = 0;
      if (step > after_step) count++;
    end
    return count;
  endfunction

  // ESN0_REF of a burst after an AGC gain move, -1 where it stays open. The move is seen at the
  // detector while the floor step lags the write by STEP_LAG_LOW to STEP_LAG_HIGH samples, and the
  // reference is taken between the UW and REF_TAKE_REACH samples after it. The reference holds eight
  // block means once two blocks completed after the move have been skipped and eight more taken, and
  // the blocks are taken while the floor read at the move lets a block of the new gain's noise through
  // the gate of a reference that is not ready.
  function automatic int esn0_ref_after_move(erh_expect want, output string reason);
    int move;
    longint uw;
    longint early;
    longint late;
    real block_mean;
    reason = "";
    uw = want.burst.uw_time;
    move = -1;
    foreach (gain_move_time[n]) if (gain_move_time[n] <= uw + REF_TAKE_REACH) move = n;
    if (move < 0) return -2;
    if (gain_move_time[move] > uw - STEP_LAG_LOW) begin
      reason = "gain move while the reference may be taken";
      return -1;
    end
    if (move >= gain_move_floor.size()) begin
      reason = "floor at the gain move not read";
      return -1;
    end
    foreach (covering_first[m])
      if (covering_unsure[m] || covering_first[m] != occupied_first[m] || covering_end[m] != occupied_end[m]) begin
        reason = "occupancy after the gain move not sure";
        return -1;
      end
    foreach (air_first[n]) begin
      bit inside_one;
      inside_one = 0;
      foreach (occupied_first[m])
        if (occupied_first[m] <= air_first[n] + REF_SEGMENT && occupied_end[m] >= air_end[n]) inside_one = 1;
      if (!inside_one) begin
        reason = "burst outside the occupancy";
        return -1;
      end
    end
    block_mean = noise_rms * noise_rms * FILTER_POWER_GAIN * (real'(gain_move_value[move]) / UNITY_GAIN) ** 2;
    if (8.0 * block_mean * (1.0 + BLOCK_SPREADS * BLOCK_SPREAD) > 10.0 * real'(gain_move_floor[move])) begin
      reason = "blocks after the gain move may fail the gate";
      return -1;
    end
    early = blocks_between(gain_move_time[move] - STEP_LAG_LOW, uw);
    late = blocks_between(gain_move_time[move] - STEP_LAG_HIGH, uw + REF_TAKE_REACH);
    $display("UW %0d: %0d to %0d blocks completed after the gain move at sample %0d", uw, early, late,
             gain_move_time[move]);
    if (early >= REF_SKIPPED + REF_BLOCKS) return 1;
    if (late < REF_SKIPPED + REF_BLOCKS) return 0;
    reason = "eighth block after the skip near the first symbol";
    return -1;
  endfunction

  // Failures are counted and $error is raised once at the end, because a run
  // under Verilator stops at its first $error.
  function automatic void fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    failures++;
  endfunction

  // cycle watchdog

  initial begin
    watchdog_given = $value$plusargs("ERH_WATCHDOG=%d", watchdog_limit);
    if (!watchdog_given) watchdog_limit = 2_000_000;
    // a test may replace the limit once it knows its traffic
    wait (cycle >= watchdog_limit);
    $display("TEST FAILED");
    $error("watchdog: %0d cycles without finishing %s", watchdog_limit, test_name);
    $finish;
  end

  // test steps

  class erh_top_test;

    // reset and configuration

    task apply_reset(int cycles = 8);
      @(posedge clk);
      rst_n <= 0;
      driver.stop = 1;
      repeat (cycles) @(posedge clk);
      rst_n <= 1;
      @(posedge clk);
      model.reset();
      next_slot = 0;
    endtask

    task enable_block();
      host.write_ok(ERH_REG_CTRL, 32'h1);
    endtask

    function int size_index_of(int kbits);
      bit [5:0] found;
      found = erh_size_lookup_valid_index(kbits[15:0]);
      return int'(found[4:0]);
    endfunction

    task write_entry(erh_entry entry, int slot);
      bit [11:0] base;
      base = ERH_REG_PLAN_BASE + 12'(16 * slot);
      host.write_ok(base + 12'(ERH_PLAN_WORD_START), entry.start);
      host.write_ok(base + 12'(ERH_PLAN_WORD_APLEN), {16'd0, entry.aplen});
      host.write_ok(base + 12'(ERH_PLAN_WORD_FORMAT), {12'd0, entry.modcod, entry.kbits});
      host.write_ok(base + 12'(ERH_PLAN_WORD_TERMINAL), {16'd0, entry.terminal});
    endtask

    // writes the entries, commits them and adds their predictions
    task commit_entries(erh_entry entries[$], erh_burst bursts[$]);
      erh_expect prediction;
      foreach (entries[n]) begin
        entries[n].slot = next_slot % ERH_RING_DEPTH;
        write_entry(entries[n], entries[n].slot);
        next_slot++;
      end
      host.write_ok(ERH_REG_PLAN_PROD, 32'(next_slot % (2 * ERH_RING_DEPTH)));
      foreach (entries[n]) begin
        entries[n].commit_time = driver.accepted;
        prediction = model.predict(entries[n], bursts, entries[n].commit_time);
        if (model.problem != "") fail({"test setup: ", model.problem});
        model.problem = "";
        expected.push_back(prediction);
        history.push_back(prediction);
        log_entry(prediction);
        prediction.decode_or_fail = allow_failure;
        if (allow_failure && dump_file != 0)
          $fdisplay(dump_file, "may_fail %0d", prediction.entry.slot);
        if (demand_iterations != 0
            && prediction.outcome inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED})
          expect_iterations(prediction, demand_iterations);
        // a demanded CRC failure leaves the payload uncompared
        if (demand_outcome >= 0 && prediction.burst != null
            && prediction.outcome inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED}) begin
          set_outcome(prediction, 3'(demand_outcome));
          prediction.decode_failed = !prediction.burst.wrong_crc;
          if (prediction.decode_failed && dump_file != 0) $fdisplay(dump_file, "may_fail %0d", prediction.entry.slot);
        end
        if (demand_esn0_ref >= 0) prediction.esn0_ref = demand_esn0_ref;
      end
    endtask

    // bursts and captures

    function erh_burst make_burst(int modcod, int kbits, real esn0_db, real freq, real delay = 0.0,
                                  bit wrong_crc = 0);
      erh_burst burst;
      burst = new(modcod, size_index_of(kbits));
      burst.esn0_db = esn0_db;
      burst.freq = freq;
      burst.delay = delay;
      burst.wrong_crc = wrong_crc;
      burst.fill_random(rng);
      tx.build(burst);
      return burst;
    endfunction

    function erh_capture make_capture(int samples, longint base_time);
      erh_capture capture;
      capture = new(samples, base_time, rng);
      capture.noise_rms = noise_rms;
      return capture;
    endfunction

    // ends the capture with tlast on the sample at last_time
    function void close_capture(erh_capture capture, longint last_time);
      int index;
      index = int'(last_time - capture.base_time);
      capture.last[index] = 1;
      capture.finish();
    endfunction

    // scenario and report dump for the model

    function void log_entry(erh_expect prediction);
      if (dump_file == 0) return;
      $fdisplay(dump_file, "entry %0d %0d %0d %0d %0d %0d %0d", prediction.entry.slot,
                prediction.entry.start, prediction.entry.aplen, prediction.entry.modcod,
                prediction.entry.kbits, prediction.entry.terminal, prediction.entry.commit_time);
    endfunction

    function void log_burst(erh_burst burst);
      string bits;
      if (dump_file == 0) return;
      bits = "";
      for (int n = 0; n < burst.payload.size(); n += 4) begin
        bits = {
          bits,
          $sformatf(
              "%h",
              {
                (n + 3 < burst.payload.size()) ? burst.payload[n+3] : 1'b0,
                (n + 2 < burst.payload.size()) ? burst.payload[n+2] : 1'b0,
                (n + 1 < burst.payload.size()) ? burst.payload[n+1] : 1'b0,
                burst.payload[n]
              }
          )
        };
      end
      $fdisplay(dump_file, "burst %0d %0d %0d %0d %f %f %s %f %0d %0d %0d", burst.uw_time,
                burst.modcod, burst.k, burst.length, burst.esn0_db + burst.power_db, burst.freq,
                bits, burst.delay, burst.wrong_crc, burst.esn0_known, burst.faded);
      if ($test$plusargs("ERH_DUMP_SYMBOLS")) begin
        foreach (burst.sym_i[n])
        $fdisplay(dump_file, "symbol %0d %.5f %.5f", n, burst.sym_i[n], burst.sym_q[n]);
      end
    endfunction

    function void log_event(string what, longint value);
      if (dump_file != 0) $fdisplay(dump_file, "%s %0d", what, value);
    endfunction

    function void log_packet(erh_packet packet);
      string line;
      if (dump_file == 0) return;
      line = "packet";
      foreach (packet.data[b])
      line = {line, $sformatf(" %h:%h:%0d", packet.data[b], packet.keep[b], packet.user[b])};
      $fdisplay(dump_file, "%s", line);
    endfunction

    // scoreboard

    function bit near(real value, real target, real tolerance);
      return (value >= target - tolerance) && (value <= target + tolerance);
    endfunction

    function real signed16(bit [15:0] value);
      return real'($signed(value));
    endfunction

    function void check_report(erh_report report, erh_expect want);
      string tag;
      bit detected;
      real uw_error;
      real timing;
      bit mismatch;

      mismatch = 0;
      tag = $sformatf("slot %0d", want.entry.slot);
      if (report.slot != 6'(want.entry.slot))
        fail($sformatf("%s: report carries slot %0d", tag, report.slot));
      if (report.start != want.entry.start || report.aplen != want.entry.aplen
          || report.terminal != want.entry.terminal || report.kbits != want.entry.kbits
          || report.modcod != want.entry.modcod) begin
        fail($sformatf("%s: entry fields differ: %s", tag, report.text()));
      end

      // a decode that the channel may defeat is held to the outcome it reports
      if (want.decode_or_fail && want.outcome == ERH_OUTCOME_DECODED
          && report.outcome == ERH_OUTCOME_CRC_FAILED) begin
        want.outcome = ERH_OUTCOME_CRC_FAILED;
        want.decode_failed = 1;
      end
      if (!want.any_outcome && report.outcome != want.outcome) begin
        fail($sformatf(
             "%s: outcome %0d, %0d expected (%s)", tag, report.outcome, want.outcome, report.text()
             ));
        if (want.burst != null && report.payload.size() == want.burst.payload.size()) begin
          int errors;
          errors = 0;
          foreach (report.payload[n]) if (report.payload[n] != want.burst.payload[n]) errors++;
          $display("%s: %0d of %0d payload bits differ", tag, errors, report.payload.size());
        end
        mismatch = 1;
      end
      if (report.outcome == ERH_OUTCOME_BANKED || report.outcome == 3'd6) begin
        fail($sformatf("%s: outcome code %0d is not reportable", tag, report.outcome));
      end
      if (report.reason != want.reason && report.outcome == ERH_OUTCOME_REJECTED) begin
        fail($sformatf("%s: reason %0d, %0d expected", tag, report.reason, want.reason));
      end
      if (report.outcome != ERH_OUTCOME_REJECTED && report.reason != 0) begin
        fail($sformatf("%s: reason %0d on outcome %0d", tag, report.reason, report.outcome));
      end
      if (report.crc_ok != (report.outcome == ERH_OUTCOME_DECODED)) begin
        fail($sformatf("%s: CRC_OK %0d on outcome %0d", tag, report.crc_ok, report.outcome));
      end

      detected = report.outcome inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED,
                                        ERH_OUTCOME_TRUNCATED, ERH_OUTCOME_DROPPED};
      if (!detected && (report.uw_time != 0 || report.metric != 0)) begin
        fail($sformatf("%s: UW time or metric set without a detection", tag));
      end
      if (report.outcome != ERH_OUTCOME_DECODED && report.outcome != ERH_OUTCOME_CRC_FAILED
          && (report.fade || report.esn0_ref || report.iterations != 0 || report.esn0 != 0
              || report.freq != 0 || report.timing != 0)) begin
        fail($sformatf("%s: measurement fields set on outcome %0d", tag, report.outcome));
      end
      check_esn0_ref(report, want, tag);
      note_report_left(report.outcome != ERH_OUTCOME_REJECTED);
      if (want.any_outcome) return;

      // UW time within one sample of the sample before the true centre
      if (want.burst != null && detected) begin
        uw_error = real'(longint'(report.uw_time) - longint'(want.burst.uw_time[31:0])) -
            $floor(want.burst.delay);
        if (!near(uw_error, 0.0, 1.0)) begin
          fail($sformatf("%s: UW time %0d, centre %.3f", tag, report.uw_time, want.burst.centre()));
        end
        if (report.metric == 0) fail($sformatf("%s: zero metric on a detection", tag));
        if (demand_exact_uw && report.uw_time != want.burst.uw_time[31:0])
          fail($sformatf("%s: UW time %0d, %0d expected for a centre at %.3f", tag, report.uw_time,
                         want.burst.uw_time, want.burst.centre()));
      end

      if (!(report.outcome inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED}) || mismatch)
        return;
      check_iterations(report, want, tag);
      if (report.payload.size() != want.burst.payload.size()) begin
        fail($sformatf(
             "%s: payload of %0d bits, %0d expected",
             tag,
             report.payload.size(),
             want.burst.payload.size()
             ));
      end else if (want.decode_failed) begin
        int errors;
        errors = 0;
        foreach (report.payload[n]) if (report.payload[n] != want.burst.payload[n]) errors++;
        $display("%s: CRC failed with %0d of %0d payload bits wrong", tag, errors,
                 report.payload.size());
      end else begin
        foreach (report.payload[n]) begin
          if (report.payload[n] != want.burst.payload[n]) begin
            fail($sformatf("%s: payload differs first at bit %0d", tag, n));
            break;
          end
        end
      end

      // Measurements are held to tolerances against the transmitted truth until a
      // bit-exact front-end model exists.
      if (want.burst.esn0_known && !near(
              signed16(report.esn0) / 256.0, want.burst.esn0_db + want.burst.power_db, 1.5
          )) begin
        fail($sformatf(
             "%s: Es/N0 %.2f dB, truth %.2f dB",
             tag,
             signed16(
                 report.esn0
             ) / 256.0,
             want.burst.esn0_db + want.burst.power_db
             ));
      end
      if (esn0_ref_bound_db > 0.0)
        $display("%s: UW %0d, Es/N0 %.2f dB, ESN0_REF %0d", tag, report.uw_time, signed16(report.esn0) / 256.0,
                 report.esn0_ref);
      if (esn0_ref_bound_db > 0.0 && report.esn0_ref && want.burst.esn0_known
          && !near(signed16(report.esn0) / 256.0, want.burst.esn0_db + want.burst.power_db, esn0_ref_bound_db))
        fail($sformatf("%s: Es/N0 %.2f dB with ESN0_REF set, truth %.2f dB, bound %.2f dB", tag,
                       signed16(report.esn0) / 256.0, want.burst.esn0_db + want.burst.power_db, esn0_ref_bound_db));
      if (!near(signed16(report.freq) / 65536.0, want.burst.freq, 0.005)) begin
        fail($sformatf(
             "%s: frequency %.4f, truth %.4f of the symbol rate",
             tag,
             signed16(
                 report.freq
             ) / 65536.0,
             want.burst.freq
             ));
      end
      timing = real'(longint'(report.uw_time) - longint'(want.burst.uw_time[31:0])) +
          signed16(report.timing) / TIMING_UNIT;
      if (!near(timing, want.burst.delay, TIMING_TOLERANCE)) begin
        fail($sformatf(
             "%s: UW_TIME %0d and TIMING %0d put the centre at %.3f, truth %.3f",
             tag,
             report.uw_time,
             signed16(
                 report.timing
             ),
             real'(want.burst.uw_time) + timing,
             want.burst.centre()
             ));
      end
      if (demand_timing_bound > 0.0 && !near(signed16(report.timing), want.burst.delay * TIMING_UNIT,
                                             demand_timing_bound * TIMING_UNIT))
        fail($sformatf("%s: TIMING %0d, %.0f expected within %.0f for UW_TIME %0d", tag, $signed(report.timing),
                       want.burst.delay * TIMING_UNIT, demand_timing_bound * TIMING_UNIT, want.burst.uw_time));
      if (report.fade && !want.burst.faded)
        fail($sformatf("%s: fade flag on a burst without fade", tag));
      if (!report.fade && want.burst.faded)
        fail($sformatf("%s: no fade flag on a burst faded across a pilot block", tag));
    endfunction

    // ESN0_REF where the rules of the report decide it, -1 where they leave it open. The
    // reference is taken with the first symbol, up to REF_TAKE_REACH samples after the UW, and
    // the steps after START lie in the entry's own occupancy until its burst has ended. A noise
    // block passes the block gate whether or not a run of refused blocks is open, and neither
    // the run nor its restart clears the count, so only blocks touched by a loose burst are lost.
    function int esn0_ref_rule(erh_report report, erh_expect want, output string reason);
      longint start;
      longint first;
      longint symbol;
      longint age;
      int reach;
      int n;
      reason = "";
      if (!(report.outcome inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED})) return 0;

      // SNR_REF is read after the last symbol, whose sample the testbench does not know
      start = longint'(want.entry.start);
      if (snr_ref_changed > start) begin
        reason = "SNR_REF written after START";
        return -1;
      end
      if (!snr_ref_value[ERH_SNR_REF_ENABLE_BIT]) return 0;
      if (want.burst == null) begin
        reason = "no burst planned for the entry";
        return -1;
      end

      n = occupied_reported;
      if (n >= occupied_first.size() || occupied_first[n] != start) begin
        reason = "report out of ring order";
        return -1;
      end
      first = covering_first[n];
      symbol = want.burst.uw_time + REF_TAKE_REACH;
      reach = (want.burst.length < REF_TAKE_REACH) ? REF_TAKE_REACH - want.burst.length : 0;
      if (first + reach < symbol) symbol = first + reach;
      if (symbol < REF_BLOCKS * REF_BLOCK + REF_SEGMENT) return 0;

      // the first blocks pass the gate against the floor only when FLOOR_INIT suits the noise
      if (front_moved || noise_rms != reset_noise_rms || !floor_init_suits() || snr_ref_value != SNR_REF_RESET) begin
        reason = "front end, noise or SNR_REF off nominal";
        return -1;
      end
      if (gain_move_time.size() != 0) begin
        int moved;
        moved = esn0_ref_after_move(want, reason);
        if (moved != -2) begin
          if (moved == 1 && (longint'(snr_ref_value[11:0]) < (want.burst.uw_time + REF_TAKE_REACH
              - last_block_by(start)) / REF_BLOCK)) begin
            reason = "age may pass AGE_FULL";
            return -1;
          end
          return moved;
        end
      end

      if (reference_blocks(start) < REF_BLOCKS) begin
        if (reference_blocks(start, 1) >= REF_BLOCKS) reason = "floor step unknown at a rejected report";
        else reason = "fewer than eight sure blocks";
        return -1;
      end

      age = (want.burst.uw_time + REF_TAKE_REACH - last_block_by(start)) / REF_BLOCK;
      if (age > longint'(snr_ref_value[11:0])) begin
        reason = "age may pass AGE_FULL";
        return -1;
      end
      return 1;
    endfunction

    // FLOOR_INIT at its reset value with the nominal noise, or written within 10% of the noise's
    // filter output power
    function bit floor_init_suits();
      real power;
      power = noise_rms * noise_rms * FILTER_POWER_GAIN;
      if (noise_rms == NOMINAL_NOISE_RMS) return 1;
      return real'(floor_init_value) >= 0.9 * power && real'(floor_init_value) <= 1.1 * power;
    endfunction

    function void check_esn0_ref(erh_report report, erh_expect want, string tag);
      int rule;
      int wanted;
      string reason;
      rule = esn0_ref_rule(report, want, reason);
      wanted = rule;
      if (want.esn0_ref >= 0 && report.outcome inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED}) begin
        if (rule != want.esn0_ref)
          fail($sformatf("test setup: %s: ESN0_REF %0d demanded where the rules give %0d", tag, want.esn0_ref,
                         rule));
        wanted = want.esn0_ref;
      end
      if (wanted < 0) begin
        if (ref_open.exists(reason)) ref_open[reason]++;
        else ref_open[reason] = 1;
        return;
      end
      ref_checked++;
      if (report.outcome inside {ERH_OUTCOME_DECODED, ERH_OUTCOME_CRC_FAILED}) ref_measured++;
      if (report.esn0_ref) ref_set++;
      if (report.esn0_ref != wanted)
        fail($sformatf("%s: ESN0_REF %0d on outcome %0d, %0d expected (SNR_REF %h)", tag, report.esn0_ref,
                       report.outcome, wanted, snr_ref_value));
    endfunction

    // the fields of every report for the model chain beside the LLR probe
    function void log_chain_report(erh_report report);
      if (chain_report_file == 0) return;
      $fdisplay(chain_report_file, "fields %0d %0d %0d %0d %0d", report.slot, report.outcome, report.esn0_ref,
                $signed(report.esn0), report.fade);
      $fflush(chain_report_file);
    endfunction

    // The cap comes from the report's own ESN0, whose accuracy is checked on its own.
    // A decoded block may stop after an even half-iteration from 2 to 2N - 2.
    function void check_iterations(erh_report report, erh_expect want, string tag);
      int cap;
      int count;
      bit allowed;
      cap = want.cap_for(int'($signed(report.esn0)));
      count = int'(report.iterations);
      if (report.outcome == ERH_OUTCOME_CRC_FAILED || !want.iter_stop) allowed = count == 2 * cap;
      else allowed = count == 2 * cap || (count % 2 == 1 && count >= 3 && count <= 2 * cap - 1);
      if (verbose_iterations)
        $display("%s: ESN0 %.2f dB, cap %0d, %0d half-iterations, outcome %0d", tag,
                 signed16(report.esn0) / 256.0, cap, count, report.outcome);
      if (!allowed) begin
        fail($sformatf(
             "%s: %0d half-iterations on outcome %0d, cap %0d from ESN0 %0d, stop %0d", tag, count,
             report.outcome, cap, $signed(report.esn0), want.iter_stop));
      end else if (want.iterations != 0 && count != int'(want.iterations)) begin
        fail($sformatf(
             "%s: %0d half-iterations, %0d expected", tag, count, want.iterations));
      end
    endfunction

    // Waits for every predicted packet, counting idle cycles once the input has
    // stopped. A packet that is still missing is reported once and stays
    // expected, so a late one lines up.
    task collect(int wait_cycles = REPORT_WAIT);
      erh_packet packet;
      erh_report report;
      erh_expect want;
      int idle;

      idle = 0;
      while (expected.size() != 0 && idle < wait_cycles) begin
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
        end
      end
      foreach (expected[n]) begin
        bit [31:0] status_word;
        if (expected[n].overdue) continue;
        expected[n].overdue = 1;
        host.read_ok(ERH_REG_STATUS, status_word);
        fail($sformatf(
             "report for slot %0d did not arrive within %0d idle cycles, STATUS %h",
             expected[n].entry.slot,
             wait_cycles,
             status_word
             ));
      end
    endtask
    // last symbol to last byte, for bursts whose last symbol is watched
    function void note_latency(erh_packet packet, erh_expect want);
      longint last_symbol;
      longint latency;
      if (latency_limit == 0 || want.burst == null) return;
      last_symbol = want.burst.uw_time + want.burst.length - ERH_SAMPLES_PER_SYMBOL;
      if (!symbol_cycle.exists(last_symbol) || symbol_cycle[last_symbol] < 0) begin
        fail($sformatf("slot %0d: last symbol transfer not seen", want.entry.slot));
        return;
      end
      latency = packet.end_cycle - symbol_cycle[last_symbol];
      if (latency > worst_latency) worst_latency = latency;
      if (latency > latency_limit) begin
        fail($sformatf(
             "slot %0d: last byte %0d clocks (%.2f us) after the last symbol, limit %0d",
             want.entry.slot,
             latency,
             latency / CLOCK_MHZ,
             latency_limit
             ));
      end
    endfunction

    // no packet may appear within the given cycles
    task expect_silence(int wait_cycles, string why);
      repeat (wait_cycles) @(posedge clk);
      if (u_sink.packets.size() != 0) begin
        fail($sformatf("%s: %0d unexpected packets", why, u_sink.packets.size()));
        u_sink.packets.delete();
      end
    endtask

    task wait_driver();
      wait (!driver.busy);
    endtask

    function int count_outcome(erh_expect list[$], bit [2:0] outcome);
      int total;
      total = 0;
      foreach (list[n]) if (list[n].outcome == outcome && !list[n].any_outcome) total++;
      return total;
    endfunction

    // settles the noise floor once, then reuses it after every reset
    task settle_floor(int samples);
      erh_capture capture;
      bit [31:0] value;
      if (floor_settled >= 0.0) begin
        host.write_ok(ERH_REG_FLOOR_INIT, 32'(longint'(floor_settled)));
        samples = SHORT_LEAD_IN;
      end
      capture = make_capture(samples, driver.accepted);
      capture.finish();
      driver.play(capture);
      repeat (64) @(posedge clk);
      host.read_ok(ERH_REG_FLOOR, value);
      if (floor_settled < 0.0) floor_settled = real'(value);
      $display("noise floor %0d after %0d samples", value, samples);
    endtask

    `include "tb_erh_top_tests.svh"
    `include "erh_random_traffic.svh"

  endclass

  erh_top_test test;

  initial begin
    if (!$value$plusargs("ERH_TEST=%s", test_name)) test_name = "decode_k1024";
    if (!$value$plusargs("ERH_SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("ERH_NOISE_RMS=%f", noise_rms)) noise_rms = 181.0;
    reset_noise_rms = noise_rms;
    begin
      string folder;
      if ($value$plusargs("llr_probe=%s", folder)) begin
        chain_report_file = $fopen({folder, "/report_fields.txt"}, "w");
        if (chain_report_file == 0) $display("TEST FAILED: cannot open %s/report_fields.txt", folder);
      end
    end
    begin
      string dump_path;
      if ($value$plusargs("ERH_DUMP=%s", dump_path)) dump_file = $fopen(dump_path, "w");
      if (dump_file != 0) $fdisplay(dump_file, "build %0d %0d %0d", ENGINES, MAX_K, LLR_WIDTH);
    end
    rng = new(64'(seed));
    host = new(axil);
    driver = new(samples);
    if (!$value$plusargs("ERH_INTERVAL=%d", driver.regular_interval))
      driver.regular_interval = ERH_CLOCKS_PER_SAMPLE;
    tx = new();
    model = new(MAX_K);
    u_sink.reseed(64'(seed) + 64'd77);
    $display("test %s seed %0d ENGINES %0d MAX_K %0d LLR_WIDTH %0d", test_name, seed, ENGINES,
             MAX_K, LLR_WIDTH);

    test = new();
    #0.5 rst_n = 0;
    test.apply_reset(16);
    test.run_test(test_name);
    if (expected.size() != 0) begin
      test.collect(REPORT_WAIT);
      foreach (expected[n]) fail($sformatf("slot %0d never reported", expected[n].entry.slot));
    end

    if (host.errors != 0) failures += host.errors;
    if (dump_file != 0) $fclose(dump_file);
    if (chain_report_file != 0) $fclose(chain_report_file);
    $display("%0d packets checked, ESN0_REF decided on %0d reports (%0d decoded or CRC failed) and set on %0d of them",
             checked_packets, ref_checked, ref_measured, ref_set);
    $display("rejected reports: %0d left before START entered, %0d after", rejected_early, rejected_unsure);
    foreach (ref_open[reason]) $display("ESN0_REF left open on %0d reports: %s", ref_open[reason], reason);
    if (failures == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $error("%0d checks failed", failures);
    end
    $finish;
  end

endmodule
