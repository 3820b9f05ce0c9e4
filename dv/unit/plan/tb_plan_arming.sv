`timescale 1ns / 1ps
module tb_plan_arming #(
    parameter int MAX_K = 6144
);
  `include "erh_defs.vh"
  `include "erh_regmap.vh"

  localparam int MAX_ENTRIES = 1024;
  localparam int NEVER = 1 << 30;
  localparam int WAITING = 3;
  localparam int CHECK_CLOCKS = 5;
  // clock after the read in which a failed or a shadowed entry stops counting
  localparam int FAILED_CLOCKS = 3;
  localparam int SHADOW_CLOCKS = 5;
  // a late rejection that no result paces (ring head late with nothing armed, checks still running, ENABLE
  // just set) has no specified clock, so it is allowed up to two clocks after the earliest one
  localparam int LATE_ALLOWANCE = 2;
  localparam int RANDOM_ENTRIES = 300;
  localparam int STREAM_ENTRIES = 200;
  localparam int NESTED_ENTRIES = 500;
  // a detection is declared after a quiet run of 128 candidates and resolved 17 clocks later
  localparam int QUIET_RUN = 128;
  localparam int PHASE_CLOCKS = 17;
  localparam int SYNC_CLOCKS = 3;
  // the search lags the last input sample by the UW span when a capture ends
  localparam int CAPTURE_LAG = 60;

  // why the entries behind a head were dropped and read again
  localparam int BY_DETECTION = 1;
  localparam int BY_CAPTURE = 2;
  localparam int BY_LATE = 3;
  localparam int BY_RESULT = 4;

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
  logic [31:0] det_res_uw_time = 0, det_res_metric = 0;
  logic sync_drop_valid = 0;
  logic [5:0] sync_drop_slot = 0;
  logic [31:0] det_search_time = 0, det_bound = 0;
  logic det_bound_valid = 0;
  logic plan_occupied, plan_agc_hold;
  logic plan_rec_valid, out_rec_ready = 0;
  logic [160:0] plan_rec;
  logic out_done_valid = 0;
  logic [5:0] out_done_slot = 0;
  logic [2:0] out_done_outcome = 0;
  int errors = 0;
  int seed = 1;
  bit enable_held = 0;

  erh_plan #(.ENGINES(8), .MAX_K(MAX_K), .LLR_WIDTH(6)) dut (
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
      .det_res_uw_time(det_res_uw_time), .det_res_metric(det_res_metric), .det_bound(det_bound),
      .det_bound_valid(det_bound_valid), .det_search_time(det_search_time), .det_floor_time(32'd0),
      .det_floor_time_valid(1'b0), .plan_occupied(plan_occupied), .plan_agc_hold(plan_agc_hold),
      .det_floor(24'h0),
      .sync_drop_valid(sync_drop_valid), .sync_drop_slot(sync_drop_slot), .llr_res_valid(1'b0),
      .llr_res_slot(6'd0), .llr_res_truncated(1'b0), .llr_bank_state(6'b000000),
      .iter_busy(1'b0), .plan_rec_valid(plan_rec_valid), .out_rec_ready(out_rec_ready), .plan_rec(plan_rec),
      .out_done_valid(out_done_valid), .out_done_slot(out_done_slot), .out_done_outcome(out_done_outcome));

  bind erh_plan erh_plan_checker u_plan_checker (.*);
  bind erh_plan erh_axil_checker u_axil_checker (.*);
  bind erh_plan_entries tb_plan_arming_probe u_arming_probe (.*);

  int shown = 0;

  function automatic void fail(input string message);
    if (shown < 40) $display("check failed: %s", message);
    shown++;
    errors++;
  endfunction

  // missed offers are shown up to ten for each rule that required them
  int missed_shown[7];

  function automatic void fail_missed(input int rule, input string message);
    if (missed_shown[rule] < 10) $display("check failed: %s", message);
    missed_shown[rule]++;
    errors++;
  endfunction

  `include "erh_plan_axil_tasks.svh"

  // air interface tables
  function automatic int block_size(input int index);
    case (index)
      0: return 256;     1: return 320;     2: return 384;     3: return 448;
      4: return 512;     5: return 576;     6: return 640;     7: return 768;
      8: return 896;     9: return 1024;    10: return 1152;   11: return 1280;
      12: return 1408;   13: return 1536;   14: return 1792;   15: return 2048;
      16: return 2304;   17: return 2560;   18: return 2816;   19: return 3072;
      20: return 3328;   21: return 3584;   22: return 3840;   23: return 4096;
      24: return 4352;   25: return 4608;   26: return 4864;   27: return 5120;
      28: return 5376;   29: return 5632;   30: return 5888;   default: return 6144;
    endcase
  endfunction

  function automatic int size_index(input int kbits);
    for (int index = 0; index < 32; index++) if (block_size(index) == kbits) return index;
    return -1;
  endfunction

  function automatic int kept(input int kbits, input int period, input int phase);
    return (kbits - phase + period - 1) / period;
  endfunction

  function automatic int burst_samples(input int kbits, input int modcod);
    int period;
    int bits;
    int coded;
    int symbols;
    bits = modcod < 5 ? 2 : modcod < 9 ? 3 : 4;
    case (modcod)
      0: period = 1;
      1, 5: period = 2;
      2, 6, 9: period = 4;
      3, 7, 10: period = 6;
      default: period = 8;
    endcase
    if (period == 1) coded = 3 * kbits + 12;
    else coded = kbits + kept(kbits, period, 0) + kept(kbits, period, period / 2) + 12;
    symbols = (coded + bits - 1) / bits;
    return 2 * (64 + symbols + 8 * (symbols / 256));
  endfunction

  // sample times modulo 2^32
  function automatic bit later(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] ahead;
    ahead = a - b;
    return ahead != 0 && !ahead[31];
  endfunction

  function automatic bit is_late(input logic [31:0] search, input logic [31:0] bound, input bit bound_valid,
                                 input logic [31:0] start);
    return later(search, start) && (!bound_valid || later(search, bound));
  endfunction

  // entries in ring order since the last reset
  logic [31:0] entry_start[MAX_ENTRIES];
  logic [15:0] entry_length[MAX_ENTRIES];
  logic [15:0] entry_kbits[MAX_ENTRIES];
  logic [3:0] entry_modcod[MAX_ENTRIES];
  logic [15:0] entry_terminal[MAX_ENTRIES];
  logic [3:0] entry_reason[MAX_ENTRIES];
  int entry_hold[MAX_ENTRIES];
  logic [31:0] entry_end_search[MAX_ENTRIES];
  logic [31:0] entry_end_bound[MAX_ENTRIES];
  bit entry_end_bound_valid[MAX_ENTRIES];
  int entry_mid_after[MAX_ENTRIES];
  logic [31:0] entry_mid_search[MAX_ENTRIES];
  int entry_commit[MAX_ENTRIES];
  int entry_read[MAX_ENTRIES];
  int entry_taken[MAX_ENTRIES];
  int entry_resolved[MAX_ENTRIES];
  int entry_gone[MAX_ENTRIES];
  int entry_gone_latest[MAX_ENTRIES];
  bit entry_late[MAX_ENTRIES];
  bit entry_missed[MAX_ENTRIES];
  bit entry_read_missed[MAX_ENTRIES];
  bit entry_early[MAX_ENTRIES];
  bit entry_retired[MAX_ENTRIES];
  int entry_last_offer[MAX_ENTRIES];
  int entry_first_offer[MAX_ENTRIES];
  bit entry_late_over_clear[MAX_ENTRIES];
  logic [2:0] entry_outcome[MAX_ENTRIES];
  logic [3:0] entry_reported_reason[MAX_ENTRIES];

  // queue places: an entry that passed waits, or lies in the aperture of the entry it follows
  bit entry_arrived[MAX_ENTRIES];
  int entry_follows[MAX_ENTRIES];
  int entry_cleared[MAX_ENTRIES];
  int entry_reads[MAX_ENTRIES];
  bit entry_skip[MAX_ENTRIES];
  bit entry_optional[MAX_ENTRIES];
  int entry_drop_cause[MAX_ENTRIES];
  int entry_dropped_at[MAX_ENTRIES];

  // detector outcomes
  bit entry_detect[MAX_ENTRIES];
  logic [31:0] entry_uw[MAX_ENTRIES];
  logic [31:0] entry_metric[MAX_ENTRIES];
  bit entry_detected[MAX_ENTRIES];
  bit entry_left_early[MAX_ENTRIES];
  int entry_sync[MAX_ENTRIES];
  bit entry_capture[MAX_ENTRIES];
  logic [31:0] entry_capture_search[MAX_ENTRIES];
  int entry_capture_gap[MAX_ENTRIES];
  bit entry_by_capture[MAX_ENTRIES];
  int entry_reach[MAX_ENTRIES];

  // host side
  int staged = 0;
  logic [31:0] planned_bound = 0;
  bit reference_valid = 0;
  logic [31:0] reference_start = 0;

  // entry word port, mirrored by the probe bound into erh_plan_entries
  logic probe_read = 0;
  logic [5:0] probe_read_slot = 0;
  logic probe_scan_request = 0;
  logic probe_scan_grant = 0;
  logic probe_host_write = 0;
  bit scan_request_1 = 0, scan_request_2 = 0, host_write_1 = 0;

  // detector modes: a search time that jumps at results, or one that steps every four clocks
  bit stream = 0;
  int step_phase = 0;
  bit detector_hold = 0;
  bit preset = 0;
  logic [31:0] preset_search = 0;
  logic [31:0] preset_bound = 0;
  bit preset_bound_valid = 0;
  int declare_at = NEVER;
  bit capture_kept = 0;
  logic [31:0] capture_time = 0;
  int pause_until = 0;

  // the read of this entry fixes the clock of the armed entry's result, and the detector may be ready in it
  int timed_entry = -1;
  int timed_delay = 0;
  int timed_read = NEVER;
  bit ready_with_result = 0;

  // synchronizer drops of detected bursts, in detection order
  int sync_slot[64];
  int sync_at[64];
  int sync_head = 0;
  int sync_count = 0;

  // entries that must be offered before the candidate at their START arrives
  int claims[64];
  int claim_count = 0;

  // model, updated in the clock where each event is seen
  int cycle = 0;
  int committed = 0;
  int reported = 0;
  int done = 0;
  bit enable = 0;
  int enable_on = 0;
  int enable_off = 0;
  int next_check = 0;
  int high_read = 0;
  int last_left = -1;
  int last_left_clock = -NEVER;
  int last_left_latest = -NEVER;
  bit last_left_take = 0;
  bit last_left_exact = 0;
  int last_resolution = 0;
  int armed = -1;
  int resolve_at = NEVER;
  int mid_at = NEVER;
  int unsure_until = -NEVER;
  int late_chain = 0;
  int late_chain_from = 0;
  int held = -1;
  bit held_was_late = 0;
  bit bvalid_before = 0;
  logic [31:0] search_before = 0, bound_before = 0;
  bit bound_valid_before = 0;
  int drop_clock = -NEVER;
  int drop_first = -1;
  int stale_pointer = 0;
  int stale_until = -NEVER;
  bit miss_pending = 0;
  int miss_index = 0;
  int miss_count = 0;

  // what the run has shown
  int takes = 0;
  int reads = 0;
  int excused_reads = 0;
  int required_after_take = 0;
  int met_after_take = 0;
  int required_after_checks = 0;
  int required_at_enable = 0;
  int late_rejections = 0;
  int exact_late_rejections = 0;
  int check_rejections = 0;
  int required_after_late = 0;
  int enable_clears = 0;
  int held_at_clear = 0;
  int held_takes = 0;
  int held_late_clocks = 0;
  int held_late_takes = 0;
  int retired_armed = 0;
  int retired_open = 0;
  int retired_on_arrival = 0;
  int retired_place[4];
  int several_clocks = 0;
  int resolved_now = 0;
  int late_passed = 0;
  int required_after_retire = 0;
  int shadowed = 0;
  int shadows_armed = 0;
  int shadows_waiting = 0;
  int shadows_left = 0;
  int required_after_shadows = 0;
  int drops = 0;
  int drop_causes[5];
  int dropped_entries = 0;
  int reread_entries = 0;
  int passed_over = 0;
  int stale_reads = 0;
  int required_after_drop = 0;
  int rereads_in_time = 0;
  int detections = 0;
  int early_detections = 0;
  int captures = 0;
  int claims_met = 0;

  task automatic model_reset();
    committed = 0;
    reported = 0;
    done = 0;
    enable = 0;
    enable_on = 0;
    enable_off = 0;
    next_check = 0;
    high_read = 0;
    last_left = -1;
    last_left_clock = -NEVER;
    last_left_latest = -NEVER;
    last_left_take = 0;
    last_left_exact = 0;
    last_resolution = cycle;
    armed = -1;
    resolve_at = NEVER;
    mid_at = NEVER;
    unsure_until = -NEVER;
    late_chain = 0;
    held = -1;
    held_was_late = 0;
    bvalid_before = 0;
    step_phase = 0;
    detector_hold = 0;
    declare_at = NEVER;
    capture_kept = 0;
    pause_until = 0;
    sync_head = 0;
    sync_count = 0;
    claim_count = 0;
    drop_clock = -NEVER;
    drop_first = -1;
    stale_until = -NEVER;
    miss_pending = 0;
  endtask

  function automatic logic [31:0] aperture_end(input int index);
    return entry_start[index] + 32'(entry_length[index]);
  endfunction

  function automatic bit has_passed(input logic [31:0] search, input int index);
    return !later(aperture_end(index), search);
  endfunction

  function automatic bit bound_open(input logic [31:0] search, input logic [31:0] bound, input bit bound_valid);
    return bound_valid && !later(search, bound);
  endfunction

  function automatic bit departed(input int index);
    return entry_taken[index] != NEVER || entry_late[index] || entry_retired[index];
  endfunction

  function automatic bit is_waiting(input int index);
    return entry_reason[index] == 0 && entry_arrived[index] && entry_follows[index] < 0 && !departed(index);
  endfunction

  // next entry that passed checks 1 to 6, is not shadowed and is neither taken, rejected as late nor resolved
  function automatic int waiting_after(input int index);
    for (int next = index + 1; next < committed; next++)
      if (entry_reason[next] == 0 && !entry_late[next] && !entry_retired[next] && entry_follows[next] < 0)
        return next;
    return -1;
  endfunction

  function automatic int shadow_open(input int head);
    if (head < 0) return -1;
    for (int index = head + 1; index < next_check; index++)
      if (entry_follows[index] == head && !entry_retired[index]) return index;
    return -1;
  endfunction

  function automatic int next_to_read();
    int index;
    index = next_check;
    while (index < committed && entry_skip[index]) index++;
    return index;
  endfunction

  // entries that wait or are under check and may still pass
  function automatic int counted(input int clock);
    int count;
    count = 0;
    for (int index = last_left + 1; index < next_check; index++) begin
      if (entry_skip[index] || entry_read[index] == NEVER || entry_read[index] >= clock) continue;
      if (entry_reason[index] != 0) begin
        if (clock < entry_read[index] + FAILED_CLOCKS) count++;
        continue;
      end
      if (entry_retired[index] && entry_gone[index] < clock) continue;
      if (entry_follows[index] >= 0 && clock >= entry_read[index] + SHADOW_CLOCKS) continue;
      count++;
    end
    return count;
  endfunction

  // a late rejection still open when ENABLE fell can wait until ENABLE is set again
  task automatic stretch_late_rejections();
    int order;
    order = 0;
    for (int index = latest_of(last_left - 3, 0); index <= last_left; index++)
      if (entry_late_over_clear[index]) begin
        entry_gone_latest[index] = latest_of(entry_gone_latest[index], cycle + LATE_ALLOWANCE + order);
        if (index == last_left) last_left_latest = latest_of(last_left_latest, entry_gone_latest[index]);
        if (entry_gone_latest[index] > unsure_until) unsure_until = entry_gone_latest[index];
        entry_late_over_clear[index] = 0;
        order++;
      end
  endtask

  task automatic observe_writes();
    if (bvalid && !bvalid_before && bresp == 2'b00) begin
      if (awaddr == ERH_REG_PLAN_PROD) begin
        if (wdata[6:0] != 7'(staged % 128)) fail("PLAN_PROD written with an unexpected value");
        while (committed < staged) begin
          entry_commit[committed] = cycle;
          committed++;
        end
      end else if (awaddr == ERH_REG_CTRL) begin
        if (wdata[0] && !enable) begin
          enable_on = cycle;
          held = -1;
          stretch_late_rejections();
        end
        // the head entry is held over the clear if it was ever offered
        if (!wdata[0] && enable) begin
          held = waiting_after(last_left);
          if (held >= 0 && entry_last_offer[held] == NEVER) held = -1;
          enable_off = cycle;
          held_was_late = 0;
          if (held >= 0) held_at_clear++;
          enable_clears++;
          for (int index = latest_of(last_left - 3, 0); index <= last_left; index++)
            if (entry_late[index] && entry_gone_latest[index] >= cycle) entry_late_over_clear[index] = 1;
        end
        enable = wdata[0];
      end
    end
    bvalid_before = bvalid;
  endtask

  // reads for the checks, in ring order, whenever fewer than three entries count
  task automatic observe_read();
    int count;
    int expected;
    int after;
    bit excused;
    count = counted(cycle);
    expected = next_to_read();
    miss_pending = 0;
    if (probe_read) begin
      if (!enable) fail($sformatf("slot %0d read for its checks in clock %0d while ENABLE is 0", probe_read_slot, cycle));

      // the old checks may run on until a late rejection whose clock is not fixed drops them
      if (cycle <= stale_until && stale_pointer < committed && probe_read_slot == 6'(stale_pointer % 64) &&
          (expected >= committed || probe_read_slot != 6'(expected % 64))) begin
        stale_pointer++;
        stale_reads++;
        return;
      end
      if (expected >= committed) begin
        fail($sformatf("slot %0d read for its checks in clock %0d with no committed entry left", probe_read_slot,
                       cycle));
        return;
      end

      // after a drop an entry rejected or resolved before still takes its read, so a skipped read fails
      if (probe_read_slot != 6'(expected % 64)) begin
        after = expected;
        while (after < committed && (entry_optional[after] || entry_skip[after]) &&
               probe_read_slot != 6'(after % 64))
          after++;
        if (after < committed && after != expected && probe_read_slot == 6'(after % 64)) begin
          for (int index = expected; index < after; index++)
            if (entry_optional[index]) begin
              entry_skip[index] = 1;
              entry_optional[index] = 0;
              passed_over++;
              fail($sformatf("slot %0d, %s before the drop, not read again, slot %0d read in clock %0d", index % 64,
                             entry_reason[index] != 0 ? "rejected" : "resolved", probe_read_slot, cycle));
            end
          expected = after;
        end
      end
      if (probe_read_slot != 6'(expected % 64))
        fail($sformatf("slot %0d read for its checks in clock %0d, slot %0d expected", probe_read_slot, cycle,
                       expected % 64));
      else if (count >= WAITING)
        fail($sformatf("slot %0d read for its checks in clock %0d with %0d entries waiting or under check",
                       probe_read_slot, cycle, count));
      entry_read[expected] = cycle;
      entry_reads[expected]++;
      if (entry_reads[expected] > 1) reread_entries++;
      entry_optional[expected] = 0;
      next_check = expected + 1;
      if (next_check > high_read) high_read = next_check;
      stale_until = -NEVER;
      reads++;
    end else if (enable && expected < committed && count < WAITING) begin
      // a host write takes the port for two clocks, and an occupancy read that waited two clocks goes first
      excused = probe_host_write || host_write_1 || (probe_scan_grant && scan_request_1 && scan_request_2) ||
          cycle <= unsure_until;
      if (excused) excused_reads++;
      else if (!entry_read_missed[expected]) begin
        miss_pending = 1;
        miss_index = expected;
        miss_count = count;
      end
    end
  endtask

  // what the plan may have counted against the rule, for the message of a missed read
  function automatic string miss_cause();
    for (int index = last_left + 1; index < next_check; index++) begin
      if (entry_reason[index] != 0 && entry_reads[index] > 1 && entry_read[index] + FAILED_CLOCKS == cycle)
        return $sformatf(" (slot %0d, rejected by check %0d and read again after a drop in clock %0d)", index % 64,
                         entry_reason[index], entry_read[index]);
      if (entry_follows[index] >= 0 && entry_read[index] + SHADOW_CLOCKS == cycle)
        return $sformatf(" (slot %0d, read in clock %0d, shadowed by slot %0d in this clock)", index % 64,
                         entry_read[index], entry_follows[index] % 64);
    end
    return "";
  endfunction

  task automatic time_result();
    if (timed_entry < 0 || !probe_read || entry_read[timed_entry] != cycle) return;
    if (armed < 0) fail($sformatf("slot %0d read in clock %0d with no entry armed to time", timed_entry % 64, cycle));
    else resolve_at = cycle + timed_delay;
    timed_read = cycle;
    timed_entry = -1;
  endtask

  // the clock of a drop reads nothing for the checks
  task automatic finish_read_check();
    if (!miss_pending) return;
    miss_pending = 0;
    if (drop_clock == cycle) begin
      excused_reads++;
      return;
    end
    fail_missed(0, $sformatf("slot %0d not read for its checks in clock %0d with %0d entries waiting or under check%s",
                             miss_index % 64, cycle, miss_count, miss_cause()));
    entry_read_missed[miss_index] = 1;
  endtask

  // an entry that passed is judged in the fifth clock after its read against the queue as it stood
  task automatic arrive();
    int followed;
    for (int index = last_left + 1; index < next_check; index++) begin
      if (entry_reason[index] != 0 || entry_skip[index] || entry_arrived[index] || departed(index) ||
          entry_read[index] == NEVER || entry_read[index] + CHECK_CLOCKS != cycle)
        continue;
      entry_arrived[index] = 1;
      followed = -1;
      for (int ahead = index - 1; ahead > last_left && followed < 0; ahead--) if (is_waiting(ahead)) followed = ahead;
      if (followed < 0) followed = armed;
      if (followed >= 0 && !later(aperture_end(index), aperture_end(followed))) begin
        entry_follows[index] = followed;
        shadowed++;
      end
    end
  endtask

  task automatic resolve();
    if (armed < 0) fail("resolution without an armed entry");
    else begin
      entry_resolved[armed] = cycle;
      entry_left_early[armed] = !has_passed(det_search_time, armed);
      if (det_res_detected) begin
        entry_detected[armed] = 1;
        detections++;
        if (entry_left_early[armed]) early_detections++;
        sync_slot[(sync_head + sync_count) % 64] = armed;
        sync_at[(sync_head + sync_count) % 64] = cycle + SYNC_CLOCKS;
        sync_count++;
      end
      last_resolution = cycle;
      armed = -1;
      resolve_at = NEVER;
      mid_at = NEVER;
    end
  endtask

  task automatic resolve_shadow(input int index, input int kind);
    resolved_now++;
    entry_retired[index] = 1;
    entry_gone[index] = cycle;
    entry_gone_latest[index] = cycle;
    case (kind)
      0: shadows_armed++;
      1: shadows_waiting++;
      default: shadows_left++;
    endcase
  endtask

  task automatic clear_shadows(input int head, input int kind);
    for (int index = head + 1; index < next_check; index++)
      if (entry_follows[index] == head && !entry_retired[index]) resolve_shadow(index, kind);
    entry_cleared[head] = cycle;
  endtask

  // everything behind the head that left goes back to the checks, from the entry after it
  task automatic drop(input int cause);
    int restart;
    restart = last_left + 1;
    drops++;
    drop_causes[cause]++;
    drop_clock = cycle;
    stale_pointer = next_check;
    stale_until = cycle;

    // after a late rejection the first read again may also come one clock later
    if (entry_late[last_left]) begin
      stale_until = latest_of(entry_gone_latest[last_left], cycle + 1);
      unsure_until = latest_of(unsure_until, cycle + 1);
    end
    for (int index = restart; index < high_read; index++) begin
      if (entry_read[index] == NEVER && !entry_skip[index]) continue;

      // rejected or resolved before, read again or passed over
      if (entry_retired[index] || entry_reason[index] != 0) begin
        entry_skip[index] = 0;
        entry_optional[index] = 1;
        continue;
      end
      entry_read[index] = NEVER;
      entry_arrived[index] = 0;
      entry_follows[index] = -1;
      entry_drop_cause[index] = cause;
      entry_dropped_at[index] = cycle;
      entry_missed[index] = 0;
      entry_read_missed[index] = 0;
      entry_early[index] = 0;
      dropped_entries++;
    end
    next_check = restart;
    drop_first = next_to_read();
  endtask

  // entries shadowed by the armed entry, or by the head that has left
  task automatic settle_shadows();
    int head;
    bit armed_window;
    int cause;
    head = last_left;
    if (shadow_open(head) < 0) return;
    armed_window = armed != -1 || last_resolution == cycle;
    if (enable && has_passed(search_before, head) &&
        (armed_window || bound_open(search_before, bound_before, bound_valid_before))) begin
      clear_shadows(head, armed_window ? 0 : 2);
      return;
    end
    if (!enable || armed_window) return;
    cause = BY_RESULT;
    if (entry_late[head]) cause = BY_LATE;
    else if (entry_left_early[head] && entry_detected[head]) cause = BY_DETECTION;
    else if (entry_left_early[head] && entry_by_capture[head]) cause = BY_CAPTURE;
    drop(cause);
  endtask

  task automatic retire(input int index, input bit by_armed, input int place);
    resolved_now++;
    entry_retired[index] = 1;
    entry_gone[index] = cycle;
    entry_gone_latest[index] = cycle;
    if (cycle == entry_read[index] + CHECK_CLOCKS) retired_on_arrival++;
    if (by_armed) retired_armed++;
    else retired_open++;
    if (place < 4) retired_place[place]++;
    clear_shadows(index, 1);
  endtask

  // waiting entries whose aperture the previous clock's search has passed
  task automatic settle_passed();
    bit armed_window;
    bit open;
    bit pass;
    int place;
    // armed from the clock after the take through the clock of its result
    armed_window = armed != -1 || last_resolution == cycle;
    open = bound_open(search_before, bound_before, bound_valid_before);
    place = 0;
    for (int index = last_left + 1; index < next_check; index++) begin
      if (entry_reason[index] != 0 || entry_follows[index] >= 0 || departed(index) || entry_read[index] == NEVER ||
          entry_read[index] >= cycle)
        continue;
      place++;

      // an entry under check is judged only once it waits, from the fifth clock after its read
      if (!entry_arrived[index]) continue;
      pass = enable && (armed_window || open) && has_passed(search_before, index);
      if (!pass) continue;

      retire(index, armed_window, place);
    end
  endtask

  // late rejection of the first waiting entry, judged on the previous clock's search and bound
  task automatic settle_late();
    int next;
    bit exact;
    int latest;
    if (!enable || armed != -1 || last_resolution >= cycle || shadow_open(last_left) >= 0) return;
    next = waiting_after(last_left);
    if (next < 0 || !entry_arrived[next]) return;
    if (!is_late(search_before, bound_before, bound_valid_before, entry_start[next])) return;
    exact = entry_read[next] + CHECK_CLOCKS <= cycle && enable_on < cycle &&
        (cycle == last_resolution + 1 && last_left_take ||
         !last_left_take && last_left_exact && cycle == last_left_clock + 1);
    latest = exact ? cycle : latest_of(cycle + LATE_ALLOWANCE, last_left_latest + 1);
    entry_late[next] = 1;
    entry_gone[next] = cycle;
    entry_gone_latest[next] = latest;
    if (has_passed(search_before, next)) late_passed++;
    if (last_left_take) begin
      late_chain = 0;
      late_chain_from = last_resolution;
    end
    late_chain++;
    last_left = next;
    last_left_clock = cycle;
    last_left_latest = latest;
    last_left_take = 0;
    last_left_exact = exact;
    if (exact) exact_late_rejections++;
    else if (latest > unsure_until) unsure_until = latest;

    // its shadowed entries cannot be resolved, so everything behind it is dropped and read again
    if (shadow_open(next) >= 0) drop(BY_LATE);
  endtask

  function automatic int latest_of(input int a, input int b);
    return a > b ? a : b;
  endfunction

  function automatic bit offer_is(input int index);
    return plan_arm_valid && plan_arm_slot == 6'(index % 64) && plan_arm_start == entry_start[index] &&
        plan_arm_length == entry_length[index] && plan_arm_modcod == entry_modcod[index] &&
        plan_arm_size == 5'(size_index(int'(entry_kbits[index]))) &&
        plan_arm_burst_len == 16'(burst_samples(int'(entry_kbits[index]), int'(entry_modcod[index])));
  endfunction

  // earliest clock of an offer, and the clock by which it is due, never while the head's shadows are open
  task automatic offer_window(input int index, output int from, output int due, output int kind);
    from = entry_read[index] + CHECK_CLOCKS;
    due = from;
    kind = 1;
    if (shadow_open(last_left) >= 0) begin
      from = NEVER;
      due = NEVER;
      kind = 6;
      return;
    end
    if (enable_on > from) begin
      from = enable_on;
      due = from;
      kind = 2;
    end
    if (last_left >= 0) begin
      if (last_left_clock + 1 >= from) begin
        from = last_left_clock + 1;
        kind = last_left_take ? 3 : 4;
      end
      due = latest_of(due, last_left_latest + 1);
      if (entry_cleared[last_left] + 1 >= from) begin
        from = entry_cleared[last_left] + 1;
        kind = 6;
      end
    end
    for (int ahead = last_left + 1; ahead < index; ahead++)
      if (entry_retired[ahead] && entry_follows[ahead] != last_left) begin
        if (entry_gone[ahead] + 1 >= from) begin
          from = entry_gone[ahead] + 1;
          kind = 5;
        end
        due = latest_of(due, entry_gone_latest[ahead] + 1);
      end
    due = latest_of(due, from);
  endtask

  task automatic check_offer();
    int expected;
    bit waiting;
    int from;
    int due;
    int kind;
    int open;
    bit late;
    // the held entry may drop out only while it is late, and a late one never goes to a ready detector
    if (!enable && held >= 0) begin
      late = is_late(search_before, bound_before, bound_valid_before, entry_start[held]);
      if (late) begin
        held_was_late = 1;
        held_late_clocks++;
      end
      if (offer_is(held)) begin
        if (late && det_arm_ready)
          fail($sformatf("slot %0d, held over the clear of ENABLE, offered to a ready detector in clock %0d while late",
                         held % 64, cycle));
      end else if (plan_arm_valid)
        fail($sformatf("slot %0d offered in clock %0d while ENABLE is 0, slot %0d was held over the clear",
                       plan_arm_slot, cycle, held % 64));
      else if (!late && !entry_missed[held]) begin
        fail($sformatf("slot %0d, held over the clear of ENABLE, not offered in clock %0d and not late", held % 64,
                       cycle));
        entry_missed[held] = 1;
      end
      return;
    end
    if (!plan_arm_valid) return;
    if (!enable) begin
      fail($sformatf("slot %0d offered in clock %0d while ENABLE is 0, no offered entry headed the queue when it fell",
                     plan_arm_slot, cycle));
      return;
    end
    expected = waiting_after(last_left);
    waiting = expected >= 0 && entry_read[expected] != NEVER;
    if (!waiting || !offer_is(expected)) begin
      // an entry that left in this clock may still be offered, unless the detector could take it
      for (int index = latest_of(last_left - 3, 0); index < (expected < 0 ? committed : expected); index++)
        if ((entry_late[index] || entry_retired[index]) && plan_arm_slot == 6'(index % 64)) begin
          if (cycle > entry_gone_latest[index])
            fail($sformatf("slot %0d offered in clock %0d after it %s", index % 64, cycle,
                           entry_late[index] ? "turned late" : "was resolved as passed"));
          else if (entry_retired[index] && det_arm_ready)
            fail($sformatf("slot %0d offered to a ready detector in clock %0d, resolved as passed from clock %0d",
                           index % 64, cycle, entry_gone[index]));
          return;
        end
      if (!waiting) begin
        fail($sformatf("slot %0d offered in clock %0d with no entry waiting", plan_arm_slot, cycle));
        return;
      end
      fail($sformatf({"clock %0d: offered slot %0d start %h length %0d MODCOD %0d size %0d burst %0d, ",
                      "expected slot %0d start %h length %0d MODCOD %0d size %0d burst %0d"},
                     cycle, plan_arm_slot, plan_arm_start, plan_arm_length, plan_arm_modcod, plan_arm_size,
                     plan_arm_burst_len, expected % 64, entry_start[expected], entry_length[expected],
                     entry_modcod[expected], size_index(int'(entry_kbits[expected])),
                     burst_samples(int'(entry_kbits[expected]), int'(entry_modcod[expected]))));
      return;
    end
    offer_window(expected, from, due, kind);
    open = shadow_open(last_left);
    if (open >= 0 && !entry_early[expected]) begin
      fail($sformatf("slot %0d offered in clock %0d while slot %0d, shadowed by slot %0d, is unresolved",
                     expected % 64, cycle, open % 64, last_left % 64));
      entry_early[expected] = 1;
    end else if (cycle < from && !entry_early[expected]) begin
      fail($sformatf("slot %0d offered in clock %0d, before clock %0d", expected % 64, cycle, from));
      entry_early[expected] = 1;
    end
    // an offer may stay up after it turns late, but only while the detector cannot take it
    if (det_arm_ready && is_late(search_before, bound_before, bound_valid_before, entry_start[expected]))
      fail($sformatf("slot %0d offered to a ready detector in clock %0d, late against the clock before",
                     expected % 64, cycle));
  endtask

  // the entry that must be offered, and from which clock
  task automatic require_offer();
    int next;
    int from;
    int due;
    int kind;
    string rule;
    next = waiting_after(last_left);
    if (!enable || next < 0 || entry_read[next] == NEVER || !entry_arrived[next]) return;
    if (is_late(search_before, bound_before, bound_valid_before, entry_start[next])) return;
    offer_window(next, from, due, kind);
    if (from == NEVER) return;
    case (kind)
      1: rule = $sformatf("its read in clock %0d", entry_read[next]);
      2: rule = "ENABLE set";
      3: rule = $sformatf("the take of slot %0d", last_left % 64);
      5: rule = "the resolution of the entries ahead as passed";
      6: rule = $sformatf("the resolution of the entries shadowed by slot %0d", last_left % 64);
      default:
        rule = $sformatf("%0d late rejections after the resolution in clock %0d", late_chain, late_chain_from);
    endcase
    if (cycle < due) return;
    if (cycle == due) begin
      if (kind == 1) begin
        required_after_checks++;
        if (next == drop_first && due == entry_dropped_at[next] + CHECK_CLOCKS + 1) required_after_drop++;
      end else if (kind == 2) required_at_enable++;
      else if (kind == 3) required_after_take++;
      else if (kind == 5) begin
        if (due == from) required_after_retire++;
      end else if (kind == 6) required_after_shadows++;
      else if (due == from) required_after_late++;
    end
    if (offer_is(next)) begin
      if (cycle == due && kind == 3) met_after_take++;
      return;
    end
    if (!entry_missed[next])
      fail_missed(kind, $sformatf("slot %0d not offered in clock %0d, required from clock %0d by %s", next % 64, cycle,
                                  due, rule));
    entry_missed[next] = 1;
  endtask

  // entries read again after a detection or a capture end are offered before their first candidate
  task automatic note_offer();
    int index;
    logic [31:0] first;
    if (!plan_arm_valid) return;
    index = !enable && held >= 0 ? held : waiting_after(last_left);
    if (index < 0 || !offer_is(index)) return;
    entry_last_offer[index] = cycle;
    if (entry_first_offer[index] != NEVER) return;
    entry_first_offer[index] = cycle;
    if (entry_drop_cause[index] != BY_DETECTION && entry_drop_cause[index] != BY_CAPTURE) return;
    first = entry_start[index];
    if (det_bound_valid && later(det_bound, first)) first = det_bound;
    if (later(det_search_time, first))
      fail($sformatf("slot %0d, read again after a %s, first offered in clock %0d with the search at %h, past %h",
                     index % 64, entry_drop_cause[index] == BY_DETECTION ? "detection" : "capture end", cycle,
                     det_search_time, first));
    else rereads_in_time++;
  endtask

  task automatic take();
    int index;
    if (!enable && held >= 0) index = held;
    else index = waiting_after(last_left);
    if (index < 0 || !offer_is(index)) begin
      fail($sformatf("clock %0d: detector took slot %0d, which is not the waiting entry", cycle, plan_arm_slot));
      index = -1;
      for (int candidate = last_left + 1; candidate < committed; candidate++)
        if (6'(candidate % 64) == plan_arm_slot) begin
          index = candidate;
          break;
        end
      if (index < 0) return;
    end
    if (entry_taken[index] != NEVER) fail($sformatf("slot %0d armed twice", index % 64));
    if (entry_retired[index]) fail($sformatf("slot %0d armed in clock %0d, resolved as passed from clock %0d",
                                             index % 64, cycle, entry_gone[index]));
    for (int skipped = last_left + 1; skipped < index; skipped++)
      if (entry_reason[skipped] == 0 && !entry_late[skipped] && !entry_retired[skipped]) begin
        if (entry_follows[skipped] >= 0)
          fail($sformatf("slot %0d armed in clock %0d while slot %0d, shadowed by slot %0d, is unresolved", index % 64,
                         cycle, skipped % 64, entry_follows[skipped] % 64));
        else fail($sformatf("slot %0d passed over without a late rejection", skipped % 64));
        entry_late[skipped] = entry_follows[skipped] < 0;
        entry_retired[skipped] = entry_follows[skipped] >= 0;
        entry_gone[skipped] = cycle;
        entry_gone_latest[skipped] = cycle;
      end
    if (index == held) begin
      if (!enable) held_takes++;
      if (!enable && held_was_late) held_late_takes++;
      held = -1;
    end
    entry_taken[index] = cycle;
    entry_gone[index] = cycle;
    entry_gone_latest[index] = cycle;
    last_left = index;
    last_left_clock = cycle;
    last_left_latest = cycle;
    last_left_take = 1;
    last_left_exact = 1;
    armed = index;
    resolve_at = stream ? NEVER : cycle + entry_hold[index];
    mid_at = !stream && entry_mid_after[index] > 0 && entry_mid_after[index] < entry_hold[index] ?
        cycle + entry_mid_after[index] : NEVER;
    takes++;
  endtask

  task automatic check_record();
    int index;
    logic [2:0] outcome;
    logic [3:0] reason;
    logic [2:0] want_outcome;
    logic [3:0] want_reason;
    logic [31:0] want_uw;
    logic [31:0] want_metric;
    if (!(plan_rec_valid && out_rec_ready)) return;
    index = reported;
    reported++;
    if (index >= committed) begin
      fail($sformatf("record of slot %0d in clock %0d with no committed entry left", plan_rec[ERH_REC_SLOT_LSB+:6],
                     cycle));
      return;
    end
    outcome = plan_rec[ERH_REC_OUTCOME_LSB+:3];
    reason = plan_rec[ERH_REC_REASON_LSB+:4];
    if (plan_rec[ERH_REC_SLOT_LSB+:6] != 6'(index % 64) || plan_rec[ERH_REC_START_LSB+:32] != entry_start[index] ||
        plan_rec[ERH_REC_APLEN_LSB+:16] != entry_length[index] ||
        plan_rec[ERH_REC_TERMINAL_LSB+:16] != entry_terminal[index] ||
        plan_rec[ERH_REC_KBITS_LSB+:16] != entry_kbits[index] || plan_rec[ERH_REC_MODCOD_LSB+:4] != entry_modcod[index])
      fail($sformatf("record in clock %0d is slot %0d start %h, expected slot %0d start %h as committed", cycle,
                     plan_rec[ERH_REC_SLOT_LSB+:6], plan_rec[ERH_REC_START_LSB+:32], index % 64, entry_start[index]));
    entry_outcome[index] = outcome;
    entry_reported_reason[index] = reason;
    want_uw = 0;
    want_metric = 0;
    if (entry_reason[index] != 0) begin
      want_outcome = ERH_OUTCOME_REJECTED;
      want_reason = entry_reason[index];
      if (entry_read[index] == NEVER || entry_read[index] + 2 >= cycle)
        fail($sformatf("slot %0d reported rejected in clock %0d without its checks", index % 64, cycle));
      check_rejections++;
    end else if (entry_retired[index]) begin
      want_outcome = ERH_OUTCOME_NOT_DETECTED;
      want_reason = ERH_REASON_NONE;
      if (entry_gone[index] >= cycle)
        fail($sformatf("record of slot %0d in clock %0d before its resolution as passed", index % 64, cycle));
    end else if (entry_taken[index] != NEVER) begin
      want_outcome = entry_detected[index] ? ERH_OUTCOME_DROPPED : ERH_OUTCOME_NOT_DETECTED;
      want_reason = ERH_REASON_NONE;
      if (entry_resolved[index] >= cycle)
        fail($sformatf("record of slot %0d in clock %0d before its resolution", index % 64, cycle));
      if (entry_detected[index]) begin
        want_uw = entry_uw[index];
        want_metric = entry_metric[index];
        if (entry_sync[index] >= cycle)
          fail($sformatf("record of slot %0d in clock %0d before the drop of its burst", index % 64, cycle));
      end
    end else begin
      want_outcome = ERH_OUTCOME_REJECTED;
      want_reason = ERH_REASON_LATE;
      if (!entry_late[index] || entry_gone[index] >= cycle)
        fail($sformatf("slot %0d reported in clock %0d, neither armed nor late", index % 64, cycle));
      late_rejections++;
    end
    if (plan_rec[ERH_REC_UW_TIME_LSB+:32] != want_uw || plan_rec[ERH_REC_METRIC_LSB+:32] != want_metric)
      fail($sformatf("slot %0d reported in clock %0d with UW_TIME %h and METRIC %h, %h and %h expected", index % 64,
                     cycle, plan_rec[ERH_REC_UW_TIME_LSB+:32], plan_rec[ERH_REC_METRIC_LSB+:32], want_uw,
                     want_metric));
    if (outcome != want_outcome || reason != want_reason)
      fail($sformatf("slot %0d outcome %0d reason %0d, expected %0d reason %0d", index % 64, outcome, reason,
                     want_outcome, want_reason));
  endtask

  // offers and records of one slot, counted while a case watches it
  int watched = -1;
  int watched_offers = 0;
  int watched_records = 0;

  task automatic watch_slot();
    if (watched < 0) return;
    if (plan_arm_valid && plan_arm_slot == 6'(watched % 64)) watched_offers++;
    if (plan_rec_valid && out_rec_ready && plan_rec[ERH_REC_SLOT_LSB+:6] == 6'(watched % 64)) watched_records++;
  endtask

  // detected bursts are dropped by the synchronizer a few clocks after their result
  task automatic drive_sync();
    sync_drop_valid <= 0;
    if (sync_count == 0 || sync_at[sync_head] != cycle + 1) return;
    sync_drop_valid <= 1;
    sync_drop_slot <= 6'(sync_slot[sync_head] % 64);
    entry_sync[sync_slot[sync_head]] = cycle + 1;
    sync_head = (sync_head + 1) % 64;
    sync_count--;
  endtask

  // a UW the detector can no longer see when the entry is taken, before the search or under the bound
  task automatic check_uw(input logic [31:0] search, input logic [31:0] bound, input bit bound_valid);
    if (!entry_detect[armed]) return;
    if (later(search, entry_uw[armed]) || (bound_valid && later(bound, entry_uw[armed])) ||
        !later(aperture_end(armed), entry_uw[armed]) || later(entry_start[armed], entry_uw[armed]))
      entry_detect[armed] = 0;
  endtask

  // detector, one entry at a time, resolved after its hold with the search time and bound it was given, or in
  // stream mode when its last candidate has been evaluated, its detection declared or its capture ended
  task automatic drive_detector();
    logic [31:0] search;
    logic [31:0] bound;
    bit bound_valid;
    bit result;
    bit detected;
    bit capture;
    bit declare;
    bit step;
    bit mid;
    det_res_valid <= 0;
    det_res_detected <= 0;
    det_arm_ready <= armed == -1;
    search = det_search_time;
    bound = det_bound;
    bound_valid = det_bound_valid;
    result = 0;
    detected = 0;
    capture = 0;
    declare = 0;
    step = 0;
    mid = 0;
    if (armed >= 0 && entry_taken[armed] == cycle) check_uw(det_search_time, det_bound, det_bound_valid);
    if (stream) begin
      step = step_phase >= 3 && cycle >= pause_until;
      if (step) search = search + 1;
      if (armed >= 0) begin
        if (capture_kept && !later(entry_start[armed], capture_time)) result = 1;
        else if (entry_capture[armed] && !later(entry_capture_search[armed], search)) begin
          result = 1;
          capture = 1;
        end else if (declare_at != NEVER) begin
          result = cycle + 1 == declare_at;
          detected = result;
        end else if (entry_detect[armed] &&
                     (!later(entry_uw[armed] + QUIET_RUN + 1, search) || has_passed(search, armed)))
          declare = 1;
        else result = has_passed(search, armed);
      end
    end else if (armed >= 0 && cycle + 1 == resolve_at) begin
      result = 1;
      detected = entry_detect[armed];
      search = entry_end_search[armed];
    end else if (armed >= 0 && cycle + 1 == mid_at) begin
      mid = 1;
      search = entry_mid_search[armed];
    end
    if (later(det_search_time, search)) search = det_search_time;
    if (result) begin
      if (detected) begin
        bound = entry_uw[armed] + 32'(burst_samples(int'(entry_kbits[armed]), int'(entry_modcod[armed])));
        bound_valid = 1;
      end else if (capture) begin
        bound = search + CAPTURE_LAG + 1;
        bound_valid = 1;
      end else begin
        bound = entry_end_bound[armed];
        bound_valid = entry_end_bound_valid[armed];
      end
      if (!capture && bound_valid && det_bound_valid && later(det_bound, bound)) bound = det_bound;
      if (!capture && capture_kept && bound_valid && later(bound, capture_time)) bound = capture_time + 1;
    end

    if (!(step || result || mid || declare)) begin
      if (stream) step_phase++;
      return;
    end

    // changes wait while the host clears ENABLE
    if (detector_hold) begin
      if (resolve_at == cycle + 1) resolve_at++;
      if (mid_at == cycle + 1) mid_at++;
      if (declare_at == cycle + 1) declare_at++;
      return;
    end

    if (declare) declare_at = cycle + 1 + PHASE_CLOCKS;
    if (capture) begin
      capture_kept = 1;
      capture_time = search + CAPTURE_LAG;
      pause_until = cycle + entry_capture_gap[armed];
      entry_by_capture[armed] = 1;
      captures++;
    end
    if (capture_kept && later(search, capture_time)) capture_kept = 0;
    if (result) begin
      det_res_valid <= 1;
      det_res_slot <= 6'(armed % 64);
      det_res_detected <= detected;
      det_res_uw_time <= detected ? entry_uw[armed] : 32'd0;
      det_res_metric <= detected ? entry_metric[armed] : 32'd0;
      declare_at = NEVER;
      if (ready_with_result) begin
        det_arm_ready <= 1;
        ready_with_result = 0;
      end
    end
    det_search_time <= search;
    det_bound <= bound;
    det_bound_valid <= bound_valid;
    if (stream) step_phase = step ? 0 : step_phase + 1;
  endtask

  // entries the search has passed, or may pass before a clear of ENABLE is in force, that are not yet judged
  function automatic bit exposed();
    logic [31:0] reach;
    reach = det_search_time + 1;
    if (!stream && armed >= 0) begin
      if (later(entry_end_search[armed], reach)) reach = entry_end_search[armed];
      if (mid_at != NEVER && later(entry_mid_search[armed], reach)) reach = entry_mid_search[armed];
    end
    if (last_left >= 0 && armed != last_left && shadow_open(last_left) >= 0) return 1;
    for (int index = last_left + 1; index < committed; index++) begin
      if (entry_reason[index] != 0 || departed(index)) continue;
      if (entry_follows[index] >= 0) begin
        if (has_passed(reach, entry_follows[index])) return 1;
        continue;
      end
      if ((entry_read[index] == NEVER || entry_read[index] + CHECK_CLOCKS + 1 >= cycle) && has_passed(reach, index))
        return 1;
    end
    return 0;
  endfunction

  // the clock in which the search time first shows the START of a claimed entry
  task automatic watch_claims();
    for (int n = 0; n < claim_count; n++)
      if (entry_reach[claims[n]] == NEVER && !later(entry_start[claims[n]], det_search_time))
        entry_reach[claims[n]] = cycle;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
      det_arm_ready <= 0;
      det_res_valid <= 0;
      sync_drop_valid <= 0;
    end else begin
      resolved_now = 0;
      observe_writes();
      arrive();
      observe_read();
      time_result();
      if (det_res_valid) resolve();
      settle_shadows();
      settle_passed();
      settle_late();
      if (resolved_now > 1) several_clocks++;
      finish_read_check();
      check_offer();
      require_offer();
      note_offer();
      if (plan_arm_valid && det_arm_ready) take();
      check_record();
      watch_slot();
      if (out_done_valid) done++;
      drive_sync();
      if (preset) begin
        det_search_time <= preset_search;
        det_bound <= preset_bound;
        det_bound_valid <= preset_bound_valid;
        det_res_valid <= 0;
        det_arm_ready <= armed == -1;
        preset = 0;
      end else drive_detector();
      watch_claims();
    end
    search_before = det_search_time;
    bound_before = det_bound;
    bound_valid_before = det_bound_valid;
    scan_request_2 = scan_request_1;
    scan_request_1 = probe_scan_request;
    host_write_1 = probe_host_write;
  end
  // output side, with stalls, or at once in every clock while output_fast is set
  bit output_on = 1;
  bit output_fast = 0;

  // report whose last beat waits for the next read of its slot for the checks
  int held_report = -1;
  int held_report_delay = 0;
  int held_report_read = NEVER;
  int held_report_done = NEVER;

  // the last beat is given in the low half of the clock, so it can fall in the clock of the read it waits for
  task automatic hold_report(input logic [5:0] slot, output bit cut);
    int after;
    int clocks;
    cut = 0;
    after = -1;
    clocks = 0;
    held_report_read = NEVER;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        cut = 1;
        break;
      end
      if (after < 0 && probe_read && probe_read_slot == slot) begin
        after = 0;
        held_report_read = cycle + 1;
      end
      if (after == held_report_delay || clocks == 1000) break;
      if (after >= 0) after++;
      clocks++;
    end
    held_report_done = cycle + 1;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed + 101);
    forever begin
      @(posedge clk);
      out_done_valid <= 0;
      out_rec_ready <= rst_n && output_on && ($urandom_range(0, 3) != 0 || output_fast);
      if (plan_rec_valid && out_rec_ready && rst_n) begin
        logic [5:0] slot;
        logic [2:0] outcome;
        bit cut;
        slot = plan_rec[ERH_REC_SLOT_LSB+:6];
        outcome = plan_rec[ERH_REC_OUTCOME_LSB+:3];
        cut = 0;
        out_rec_ready <= 0;
        if (held_report >= 0 && slot == 6'(held_report % 64)) hold_report(slot, cut);
        else
          repeat (output_fast ? 1 : $urandom_range(1, 4)) begin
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

  // host
  function automatic logic [3:0] checks_reason(input logic [31:0] start, input int length, input int kbits,
                                               input int modcod);
    if (modcod >= 12) return ERH_REASON_MODCOD;
    if (size_index(kbits) < 0) return ERH_REASON_SIZE_UNLISTED;
    if (kbits > MAX_K) return ERH_REASON_SIZE_ABOVE_MAX;
    if (length == 0) return ERH_REASON_APLEN_ZERO;
    if (length > ERH_APERTURE_MAX) return ERH_REASON_APLEN_LONG;
    if (reference_valid && !later(start, reference_start)) return ERH_REASON_ORDER;
    return ERH_REASON_NONE;
  endfunction

  task automatic stage(input logic [31:0] start, input int length, input int kbits, input int modcod,
                       input int hold, output int index);
    int slot;
    while (staged - done >= 64) @(posedge clk);
    index = staged;
    slot = index % 64;
    entry_start[index] = start;
    entry_length[index] = 16'(length);
    entry_kbits[index] = 16'(kbits);
    entry_modcod[index] = 4'(modcod);
    entry_terminal[index] = 16'(index) ^ 16'h5a00;
    entry_reason[index] = checks_reason(start, length, kbits, modcod);
    if (entry_reason[index] == 0) begin
      reference_valid = 1;
      reference_start = start;
    end
    entry_hold[index] = hold;
    entry_end_search[index] = start + length;
    entry_end_bound[index] = start + length;
    entry_end_bound_valid[index] = 1;
    entry_mid_after[index] = 0;
    entry_mid_search[index] = 0;
    entry_commit[index] = NEVER;
    entry_read[index] = NEVER;
    entry_taken[index] = NEVER;
    entry_resolved[index] = NEVER;
    entry_gone[index] = NEVER;
    entry_gone_latest[index] = NEVER;
    entry_late[index] = 0;
    entry_missed[index] = 0;
    entry_read_missed[index] = 0;
    entry_early[index] = 0;
    entry_retired[index] = 0;
    entry_last_offer[index] = NEVER;
    entry_first_offer[index] = NEVER;
    entry_late_over_clear[index] = 0;
    entry_outcome[index] = 3'd7;
    entry_reported_reason[index] = 4'd15;
    entry_arrived[index] = 0;
    entry_follows[index] = -1;
    entry_cleared[index] = -NEVER;
    entry_reads[index] = 0;
    entry_skip[index] = 0;
    entry_optional[index] = 0;
    entry_drop_cause[index] = 0;
    entry_dropped_at[index] = -NEVER;
    entry_detect[index] = 0;
    entry_uw[index] = 0;
    entry_metric[index] = $urandom | 1;
    entry_detected[index] = 0;
    entry_left_early[index] = 0;
    entry_sync[index] = NEVER;
    entry_capture[index] = 0;
    entry_capture_search[index] = 0;
    entry_capture_gap[index] = 0;
    entry_by_capture[index] = 0;
    entry_reach[index] = NEVER;
    write_reg(ERH_REG_PLAN_BASE + 12'(slot * 16), start);
    write_reg(ERH_REG_PLAN_BASE + 12'(slot * 16 + 4), 32'(length));
    write_reg(ERH_REG_PLAN_BASE + 12'(slot * 16 + 8), {12'd0, 4'(modcod), 16'(kbits)});
    write_reg(ERH_REG_PLAN_BASE + 12'(slot * 16 + 12), {16'd0, entry_terminal[index]});
    staged++;
  endtask

  function automatic int valid_size();
    return block_size($urandom_range(0, MAX_K >= 6144 ? 31 : 15));
  endfunction

  task automatic stage_valid(input logic [31:0] start, input int length, input int hold, output int index);
    stage(start, length, valid_size(), $urandom_range(0, 11), hold, index);
  endtask

  task automatic commit();
    write_reg(ERH_REG_PLAN_PROD, 32'(staged % 128));
  endtask

  task automatic set_enable(input bit value);
    write_reg(ERH_REG_CTRL, {31'd0, value});
  endtask

  task automatic wait_settled();
    int guard;
    guard = 0;
    while ((reported < staged || armed != -1) && guard < 40000) begin
      @(posedge clk);
      guard++;
    end
    if (reported < staged) fail($sformatf("%0d of %0d entries reported", reported, staged));
    repeat (8) @(posedge clk);
  endtask

  task automatic wait_taken(input int index);
    int guard;
    guard = 0;
    while (entry_taken[index] == NEVER && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (entry_taken[index] == NEVER) fail($sformatf("slot %0d never armed", index % 64));
  endtask

  // the detector outputs have one driver, so the host's setting is applied by the clocked block
  task automatic set_detector(input logic [31:0] search, input logic [31:0] bound, input bit bound_valid);
    @(posedge clk);
    preset_search = search;
    preset_bound = bound;
    preset_bound_valid = bound_valid;
    preset = 1;
    do @(posedge clk); while (preset);
    @(posedge clk);
  endtask

  task automatic do_reset();
    @(posedge clk);
    rst_n <= 0;
    staged = 0;
    reference_valid = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);
  endtask

  task automatic expect_reg(input [11:0] address, input [31:0] expected, input string what);
    logic [31:0] data;
    read_reg(address, data);
    if (data !== expected) fail($sformatf("%s reads %h, expected %h", what, data, expected));
  endtask

  // next START well ahead of everything planned
  logic [31:0] plan_time;

  function automatic logic [31:0] ahead(input int gap);
    plan_time = plan_time + gap;
    return plan_time;
  endfunction

  task automatic start_stream(input logic [31:0] search, input logic [31:0] bound, input bit bound_valid);
    set_detector(search, bound, bound_valid);
    planned_bound = search;
    step_phase = 0;
    stream = 1;
  endtask

  task automatic stop_stream();
    stream = 0;
    @(posedge clk);
    if (later(det_search_time, plan_time)) plan_time = det_search_time;
  endtask

  task automatic wait_search(input logic [31:0] search);
    int guard;
    guard = 0;
    while (later(search, det_search_time) && guard < 40000) begin
      @(posedge clk);
      guard++;
    end
    if (later(search, det_search_time)) fail($sformatf("search time never reached %h", search));
  endtask

  // the detector holds still from a clock in which no passed entry is left to judge until the clear is in force
  task automatic clear_enable_quietly();
    int guard;
    guard = 0;
    while (exposed() && guard < 4000) begin
      @(posedge clk);
      guard++;
    end
    detector_hold = 1;
    set_enable(0);
    @(posedge clk);
    detector_hold = 0;
  endtask

  function automatic bit reported_as(input int index, input logic [2:0] outcome, input logic [3:0] reason);
    return entry_outcome[index] == outcome && entry_reported_reason[index] == reason;
  endfunction

  // scenarios
  task automatic chain(input int count, input int first_hold);
    int index;
    for (int n = 0; n < count; n++)
      stage_valid(ahead(200), $urandom_range(1, 5), n == 0 ? first_hold : $urandom_range(4, 8), index);
    commit();
    wait_settled();
  endtask

  task automatic chain_with_rejects();
    int index;
    stage_valid(ahead(200), 5, 60, index);
    stage_valid(ahead(200), 3, 5, index);
    stage(ahead(200), 4, 1024, 12, 5, index);
    stage_valid(ahead(200), 1, 6, index);
    stage(ahead(200), 4, 300, 3, 5, index);
    stage_valid(ahead(200), 2, 4, index);
    stage(ahead(200), 0, 512, 1, 5, index);
    stage(ahead(200), 2049, 512, 1, 5, index);
    stage_valid(ahead(200), 5, 8, index);
    stage_valid(plan_time, 4, 5, index);
    stage_valid(ahead(200), 4, 7, index);
    stage(ahead(200), 4, 6400, 0, 5, index);
    stage(ahead(200), 4, 256, 15, 5, index);
    if (MAX_K < 6144) stage(ahead(200), 4, 4096, 2, 5, index);
    stage_valid(ahead(200), 3, 4, index);
    stage_valid(ahead(200), 3, 8, index);
    stage_valid(plan_time - 50, 4, 5, index);
    stage_valid(ahead(200), 1, 6, index);
    stage(ahead(200), 65535, 384, 4, 5, index);
    stage_valid(ahead(200), 5, 5, index);
    stage_valid(ahead(200), 5, 4, index);
    commit();
    wait_settled();
  endtask

  task automatic late_entries();
    int first;
    int index;
    logic [31:0] base;

    // late at the resolution alone, then three in a row behind a search that moved while held
    base = ahead(1000);
    stage_valid(base, 100, 20, first);
    entry_end_search[first] = base + 150;
    stage_valid(base + 120, 8, 5, index);
    stage_valid(base + 400, 8, 6, index);
    base = ahead(1000);
    stage_valid(base, 64, 14, first);
    entry_end_search[first] = base + 300;
    entry_mid_after[first] = 6;
    entry_mid_search[first] = base + 300;
    stage_valid(base + 100, 8, 5, index);
    stage_valid(base + 150, 8, 5, index);
    stage_valid(base + 299, 8, 5, index);
    stage_valid(base + 300, 8, 6, index);
    stage_valid(base + 600, 8, 5, index);

    // no bound in force, and an entry out of order behind a late one
    base = ahead(1200);
    stage_valid(base, 10, 6, first);
    entry_end_search[first] = base + 40;
    entry_end_bound_valid[first] = 0;
    stage_valid(base + 20, 4, 5, index);
    stage_valid(base + 20, 4, 5, index);
    stage_valid(base + 30, 4, 5, index);
    stage_valid(base + 500, 4, 5, index);
    plan_time = base + 500;
    commit();
    wait_settled();

    // late against the bound in force while held, not against the new one
    base = ahead(1000);
    stage_valid(base, 2000, 40, first);
    entry_mid_after[first] = 10;
    entry_mid_search[first] = base + 500;
    stage_valid(base + 300, 4, 6, index);
    stage_valid(base + 2500, 4, 6, index);
    plan_time = base + 2500;
    commit();
    wait_settled();

    // late at the ring head with nothing armed
    base = ahead(1000);
    set_detector(base + 100, base + 50, 1);
    stage_valid(base + 60, 4, 5, index);
    stage_valid(base + 80, 4, 5, index);
    stage_valid(base + 400, 4, 5, index);
    plan_time = base + 400;
    commit();
    wait_settled();

    // runs of late entries whose apertures are still open, each ended by one that is not late
    for (int run = 0; run < 4; run++) begin
      base = ahead(1000);
      stage_valid(base, 50, 12, first);
      entry_end_search[first] = base + 200;
      for (int late = 0; late <= run % 2; late++) stage_valid(base + 60 + 20 * late, 300, 5, index);
      stage_valid(base + 400, 8, 5, index);
      plan_time = base + 400;
      commit();
      wait_settled();
    end
  endtask

  task automatic enable_toggles();
    int first;
    int index;
    logic [31:0] base;

    // ENABLE cleared with three entries waiting behind a held one
    stage_valid(ahead(500), 5, 150, first);
    stage_valid(ahead(200), 4, 5, index);
    stage_valid(ahead(200), 4, 6, index);
    stage_valid(ahead(200), 4, 7, index);
    stage(ahead(200), 4, 1024, 12, 5, index);
    stage_valid(ahead(200), 4, 5, index);
    stage(ahead(200), 0, 1024, 2, 5, index);
    stage_valid(ahead(200), 4, 5, index);
    commit();
    wait_taken(first);
    repeat (40) @(posedge clk);
    set_enable(0);
    stage_valid(ahead(200), 4, 5, index);
    stage(ahead(200), 4, 300, 2, 5, index);
    stage_valid(ahead(200), 4, 5, index);
    commit();
    while (entry_resolved[first] == NEVER) @(posedge clk);
    repeat (60) @(posedge clk);
    set_enable(1);
    wait_settled();

    // rejections at the ring head wait for ENABLE
    set_enable(0);
    base = ahead(1000);
    set_detector(base + 100, base + 50, 1);
    stage(base + 10, 4, 1024, 13, 5, index);
    stage_valid(base + 60, 4, 5, index);
    stage_valid(base + 400, 4, 5, index);
    plan_time = base + 400;
    commit();
    repeat (100) @(posedge clk);
    if (reported != staged - 3) fail("a report left while ENABLE was 0");
    set_enable(1);
    wait_settled();

    // ENABLE falls after the take while the entry behind is under check, six rejections behind the armed one,
    // so that entry is first offered when ENABLE returns
    for (int round = 0; round < 2; round++) begin
      stage_valid(ahead(500), 5, 60, first);
      for (int n = 0; n < 6; n++) stage(ahead(20), 4, 1024, 12 + n % 4, 5, index);
      stage_valid(ahead(200), 4, 5, index);
      commit();
      while (entry_taken[first] == NEVER) @(posedge clk);
      set_enable(0);
      @(posedge clk);
      if (entry_read[index] == NEVER || entry_read[index] >= enable_off || entry_read[index] + CHECK_CLOCKS < enable_off)
        fail($sformatf("slot %0d read in clock %0d, not under check when ENABLE fell in clock %0d", index % 64,
                       entry_read[index], enable_off));
      while (entry_resolved[first] == NEVER) @(posedge clk);
      repeat (20) @(posedge clk);
      set_enable(1);
      wait_settled();
      if (entry_first_offer[index] != enable_on)
        fail($sformatf("slot %0d, under check when ENABLE fell, first offered in clock %0d, expected in clock %0d",
                       index % 64, entry_first_offer[index], enable_on));
    end
  endtask

  // Z holds the detector past the START of A, which heads the queue when ENABLE falls, and its result
  // either moves the bound beyond the search time or leaves A late
  task automatic held_turns_late(input int variant);
    int z;
    int a;
    int b;
    int clocks;
    logic [31:0] base;
    logic [31:0] bound;
    bound = variant == 2 ? 1064 : 1063 + burst_samples(256, 0);

    base = ahead(4000);
    set_detector(base + 900, base + 900, 0);
    stage(base + 1000, 64, 256, 0, 135, z);
    entry_mid_after[z] = 60;
    entry_mid_search[z] = base + 1065;
    entry_end_search[z] = base + 1065;
    entry_end_bound[z] = base + bound;
    stage(base + 1064, 2000, 256, 0, 10, a);
    stage_valid(base + 3100, 4, 5, b);
    plan_time = base + 3100;
    commit();
    wait_taken(z);

    // in variant 4 ENABLE falls only after the offer of A was withdrawn as late
    repeat (10) @(posedge clk);
    if (variant == 4) while (cycle < entry_taken[z] + 70) @(posedge clk);
    set_enable(0);
    @(posedge clk);
    if (held != a)
      fail($sformatf("variant %0d: slot %0d not held over the clear of ENABLE in clock %0d", variant, a % 64,
                     enable_off));
    if (variant == 4 && entry_last_offer[a] + 1 >= enable_off)
      fail($sformatf("variant 4: slot %0d still offered in clock %0d, ENABLE fell in clock %0d", a % 64,
                     entry_last_offer[a], enable_off));

    // A late behind the search time of Z
    while (cycle < entry_taken[z] + 70) @(posedge clk);
    if (armed != z || !is_late(det_search_time, det_bound, det_bound_valid, entry_start[a]))
      fail($sformatf("variant %0d: slot %0d not late with slot %0d armed in clock %0d", variant, a % 64, z % 64,
                     cycle));
    if (variant == 3) begin
      set_enable(1);
      if (armed != z) fail($sformatf("variant 3: slot %0d resolved before ENABLE was set", z % 64));
    end

    clocks = 0;
    while (entry_resolved[z] == NEVER && clocks < 200) begin
      @(posedge clk);
      clocks++;
    end
    repeat (40) @(posedge clk);
    if (variant == 2) begin
      if (entry_taken[a] != NEVER) fail($sformatf("variant 2: late slot %0d armed", a % 64));
    end else if (entry_taken[a] == NEVER)
      fail($sformatf("variant %0d: slot %0d not armed by clock %0d, expected in clock %0d after the result", variant,
                     a % 64, cycle, entry_resolved[z] + 1));
    else if (entry_taken[a] != entry_resolved[z] + 1)
      fail($sformatf("variant %0d: slot %0d armed in clock %0d, expected in clock %0d after the result", variant,
                     a % 64, entry_taken[a], entry_resolved[z] + 1));

    if (variant != 3) set_enable(1);
    wait_settled();
    if (variant == 2 && !entry_late[a]) fail($sformatf("variant 2: slot %0d not rejected as late", a % 64));
    if (entry_taken[b] == NEVER) fail($sformatf("variant %0d: slot %0d never armed", variant, b % 64));
  endtask

  function automatic int gap_of(input int n, input int gap0, input int gap1, input int gap2);
    return n == 0 ? gap0 : n == 1 ? gap1 : gap2;
  endfunction

  task automatic claim(input int index);
    if (claim_count >= 64) fail("more than 64 claims open at once");
    else begin
      claims[claim_count] = index;
      claim_count++;
    end
  endtask

  // candidate e arrives three clocks after the search time shows e, so the offer is due by the second clock
  task automatic check_claim(input int index, input string what);
    if (entry_reach[index] == NEVER)
      fail($sformatf("%s: search time never showed %h, the START of slot %0d", what, entry_start[index], index % 64));
    else if (entry_first_offer[index] == NEVER)
      fail($sformatf("%s: slot %0d, starting at %h, never offered", what, index % 64, entry_start[index]));
    else if (entry_first_offer[index] > entry_reach[index] + 2)
      fail($sformatf("%s: slot %0d, starting at %h, first offered in clock %0d, after the clock %0d before candidate %h arrives",
                     what, index % 64, entry_start[index], entry_first_offer[index], entry_reach[index] + 2,
                     entry_start[index]));
    else if (entry_taken[index] == NEVER || entry_taken[index] > entry_reach[index] + 2)
      fail($sformatf("%s: slot %0d, starting at %h, armed in clock %0d, offered in clock %0d to a ready detector",
                     what, index % 64, entry_start[index], entry_taken[index], entry_first_offer[index]));
    else claims_met++;
  endtask

  // the entries inside Z are resolved by the second clock after candidate e - 1, the clock after e shows
  task automatic expect_cleared(input int z, input int b);
    if (entry_cleared[z] == -NEVER || entry_reach[b] == NEVER || entry_cleared[z] > entry_reach[b] + 1)
      fail($sformatf("entries inside slot %0d resolved in clock %0d, the search time showed its end in clock %0d", z % 64,
                     entry_cleared[z], entry_reach[b]));
  endtask

  // Z ends at e and B starts there, behind entries inside Z that end the given number of samples before e
  task automatic edge_chain(input int count, input int gap0, input int gap1, input int gap2);
    int z;
    int b;
    int contained[3];
    logic [31:0] base;
    logic [31:0] boundary;
    base = det_search_time + 200 + 6 * (count + 2);
    if (!later(base, reference_start)) base = reference_start + 1;
    stage_valid(base, 64, 0, z);
    boundary = base + 64;
    for (int n = 0; n < count; n++)
      stage_valid(base + 4 + 4 * n, 60 - 4 * n - gap_of(n, gap0, gap1, gap2), 0, contained[n]);
    stage_valid(boundary, 8, 0, b);
    claim(b);
    commit();
    wait_settled();

    for (int n = 0; n < count; n++) expect_passed_unarmed(contained[n]);
    expect_cleared(z, b);
    check_claim(b, $sformatf("edge chain of %0d", count));
    if (entry_reach[b] != NEVER && entry_taken[b] != NEVER)
      $display("edge chain of %0d: slot %0d armed %0d clocks after the search time showed its start", count, b % 64,
               entry_taken[b] - entry_reach[b]);
    claim_count = 0;
  endtask

  // as above with many entries inside Z, ending at e - 2, e - 1 and e in turn or all at e - 2, and entries
  // rejected by check 1 spread among them
  task automatic edge_nested(input int count, input int rejections, input bit all_early);
    int z;
    int b;
    int index;
    int made;
    int nested[40];
    logic [31:0] base;
    logic [31:0] boundary;
    base = det_search_time + 200 + 6 * (count + rejections + 2);
    if (!later(base, reference_start)) base = reference_start + 1;
    stage_valid(base, 64, 0, z);
    boundary = base + 64;
    made = 0;
    for (int n = 0; n < count; n++) begin
      while (made < rejections && (made + 1) * count <= n * (rejections + 1)) begin
        stage(base + 1 + n, 8, valid_size(), 12 + made % 4, 0, index);
        made++;
      end
      stage_valid(base + 1 + n, 63 - n - (all_early ? 2 : n % 3), 0, nested[n]);
    end
    while (made < rejections) begin
      stage(boundary - 1, 8, valid_size(), 12 + made % 4, 0, index);
      made++;
    end
    stage_valid(boundary, 8, 0, b);
    claim(b);
    commit();
    wait_settled();

    for (int n = 0; n < count; n++) expect_passed_unarmed(nested[n]);
    expect_cleared(z, b);
    check_claim(b, $sformatf("%0d entries nested in slot %0d with %0d rejections", count, z % 64, rejections));
    if (entry_reach[b] != NEVER && entry_taken[b] != NEVER)
      $display("%0d nested entries%s and %0d rejections: slot %0d armed %0d clocks after the search time showed its start",
               count, all_early ? " ending at e - 2" : "", rejections, b % 64, entry_taken[b] - entry_reach[b]);
    claim_count = 0;
  endtask

  // A starts inside Z and ends at f, the entries nested in A end near the end of Z or near f, and B starts at f
  task automatic nested_in_waiting(input int count);
    int z;
    int across;
    int b;
    int nested[12];
    logic [31:0] base;
    logic [31:0] last;
    base = det_search_time + 200 + 6 * (count + 3);
    if (!later(base, reference_start)) base = reference_start + 1;
    stage_valid(base, 64, 0, z);
    stage_valid(base + 40, 64, 0, across);
    for (int n = 0; n < count; n++) begin
      last = n % 2 == 0 ? base + 64 - n % 3 : base + 104 - n % 3;
      stage_valid(base + 41 + n, last - (base + 41 + n), 0, nested[n]);
    end
    stage_valid(base + 104, 8, 0, b);
    claim(b);
    commit();
    wait_settled();

    for (int n = 0; n < count; n++) expect_passed_unarmed(nested[n]);
    if (entry_taken[across] != entry_resolved[z] + 1)
      fail($sformatf("slot %0d armed in clock %0d, expected in clock %0d after the result of slot %0d", across % 64,
                     entry_taken[across], entry_resolved[z] + 1, z % 64));
    check_claim(b, $sformatf("%0d entries nested in slot %0d, which covers the end of slot %0d", count, across % 64,
                             z % 64));
    claim_count = 0;
  endtask

  // Z holds entries of its own, and the entry across its end holds entries that end before, at and after e
  task automatic nested_out_of_order();
    int z;
    int contained[5];
    int across;
    int next;
    logic [31:0] base;
    base = det_search_time + 200;
    if (!later(base, reference_start)) base = reference_start + 1;
    stage_valid(base, 80, 0, z);
    stage_valid(base + 5, 20, 0, contained[0]);
    stage_valid(base + 10, 15, 0, contained[1]);
    stage_valid(base + 30, 60, 0, across);
    stage_valid(base + 40, 10, 0, contained[2]);
    stage_valid(base + 60, 20, 0, contained[3]);
    stage_valid(base + 85, 4, 0, contained[4]);
    stage_valid(base + 90, 6, 0, next);
    commit();
    wait_settled();

    // the result comes with the search time at e, so the two entries inside Z are resolved in the next clock
    foreach (contained[n]) expect_passed_unarmed(contained[n]);
    if (entry_cleared[z] != entry_resolved[z] + 1)
      fail($sformatf("entries shadowed by slot %0d resolved in clock %0d, expected in clock %0d after its result",
                     z % 64, entry_cleared[z], entry_resolved[z] + 1));
    if (entry_taken[across] != entry_cleared[z] + 1)
      fail($sformatf("slot %0d armed in clock %0d, expected in clock %0d after the entries inside slot %0d", across % 64,
                     entry_taken[across], entry_cleared[z] + 1, z % 64));
    if (entry_cleared[across] == -NEVER)
      fail($sformatf("entries shadowed by slot %0d never resolved with it", across % 64));
    if (entry_taken[next] == NEVER) fail($sformatf("slot %0d never armed", next % 64));
  endtask

  // an entry whose aperture passed while it waited: never armed, reported as not detected
  task automatic expect_passed_unarmed(input int entry);
    if (entry_taken[entry] != NEVER)
      fail($sformatf("slot %0d armed in clock %0d after its aperture had passed", entry % 64, entry_taken[entry]));
    if (!reported_as(entry, ERH_OUTCOME_NOT_DETECTED, ERH_REASON_NONE))
      fail($sformatf("slot %0d reported with outcome %0d reason %0d, not detected expected", entry % 64,
                     entry_outcome[entry], entry_reported_reason[entry]));
  endtask

  // X contained H passes while H is armed with ENABLE clear, and ENABLE returns once the search is past X and H
  task automatic nested_enable(input bit bound_ahead);
    int z;
    int h;
    int x;
    int y;
    logic [31:0] base;
    base = det_search_time + 150;
    if (!later(base, reference_start)) base = reference_start + 1;
    stage_valid(base, 16, 0, z);
    stage_valid(base + 16, 16, 0, h);
    if (bound_ahead) entry_end_bound[h] = base + 160;
    stage_valid(base + 20, 8, 0, x);
    stage_valid(base + 200, 8, 0, y);
    commit();
    wait_taken(z);
    set_enable(0);
    wait_search(base + 40);
    set_enable(1);
    wait_settled();

    if (entry_taken[h] == NEVER) fail($sformatf("slot %0d, offered when ENABLE fell, never armed", h % 64));
    if (entry_taken[x] != NEVER) fail($sformatf("slot %0d armed in clock %0d after its aperture had passed", x % 64,
                                                entry_taken[x]));
    if (bound_ahead && !reported_as(x, ERH_OUTCOME_NOT_DETECTED, ERH_REASON_NONE))
      fail($sformatf("slot %0d reported with outcome %0d reason %0d with the bound ahead, not detected expected",
                     x % 64, entry_outcome[x], entry_reported_reason[x]));
    if (!bound_ahead && !reported_as(x, ERH_OUTCOME_REJECTED, ERH_REASON_LATE))
      fail($sformatf("slot %0d reported with outcome %0d reason %0d past the bound, rejected as late expected",
                     x % 64, entry_outcome[x], entry_reported_reason[x]));
    if (entry_taken[y] == NEVER) fail($sformatf("slot %0d never armed", y % 64));
  endtask

  // a bound ahead of the search, as after a detected burst, with entries that have passed coming from the checks
  task automatic passed_at_checks();
    int contained[3];
    int armed_first;
    int after;
    logic [31:0] base;
    base = ahead(1000);
    set_detector(base + 500, base + 900, 1);
    stage_valid(base + 100, 50, 5, contained[0]);
    stage_valid(base + 200, 300, 5, contained[1]);
    stage_valid(base + 450, 100, 8, armed_first);
    stage_valid(base + 460, 20, 5, contained[2]);
    stage_valid(base + 1000, 4, 5, after);
    plan_time = base + 1000;
    commit();
    wait_settled();

    foreach (contained[n]) expect_passed_unarmed(contained[n]);
    if (entry_taken[armed_first] == NEVER) fail($sformatf("slot %0d never armed", armed_first % 64));
    if (entry_taken[after] == NEVER) fail($sformatf("slot %0d never armed", after % 64));
  endtask

  // a START the given distance ahead of the search, past the reference start and any bound in force
  function automatic logic [31:0] fresh_start(input int distance);
    logic [31:0] start;
    start = det_search_time + distance;
    if (det_bound_valid && later(det_bound + 1, start)) start = det_bound + 1;
    if (!later(start, reference_start)) start = reference_start + 1;
    return start;
  endfunction

  task automatic plan_detection(input int index, input logic [31:0] uw);
    entry_detect[index] = 1;
    entry_uw[index] = uw;
    planned_bound = uw + 32'(burst_samples(int'(entry_kbits[index]), int'(entry_modcod[index])));
  endtask

  // a UW from this time on is not hidden under the bound of an earlier detection
  function automatic bit beyond_bounds(input logic [31:0] start);
    return later(start, planned_bound) && (!det_bound_valid || later(start, det_bound));
  endfunction

  task automatic expect_armed(input int index, input string what);
    if (entry_taken[index] == NEVER) fail($sformatf("%s: slot %0d never armed", what, index % 64));
  endtask

  // the entries behind a head that left are dropped in the given clock and the first is offered six clocks later
  task automatic expect_drop(input int first, input int clock, input int cause, input string what);
    if (entry_drop_cause[first] != cause || entry_dropped_at[first] != clock)
      fail($sformatf("%s: slot %0d dropped in clock %0d for cause %0d, expected in clock %0d for cause %0d", what,
                     first % 64, entry_dropped_at[first], entry_drop_cause[first], clock, cause));
    else if (entry_first_offer[first] != clock + CHECK_CLOCKS + 1)
      fail($sformatf("%s: slot %0d, read again first, offered in clock %0d, expected in clock %0d", what, first % 64,
                     entry_first_offer[first], clock + CHECK_CLOCKS + 1));
  endtask

  function automatic bit armed_in_order(input int first, input int second);
    return entry_taken[first] != NEVER && entry_taken[second] != NEVER && entry_taken[first] < entry_taken[second];
  endfunction

  // Z detects a burst early in its aperture, and the entries inside Z, some past the burst's bound and one
  // rejected by the checks, are read again
  task automatic detected_with_shadows();
    int z;
    int index;
    int w;
    int w2;
    int inner[6];
    logic [31:0] base;
    base = fresh_start(300);
    stage(base, 1300, 256, 0, 0, z);
    plan_detection(z, base + 100);
    stage_valid(base + 260, 100, 0, inner[0]);
    stage_valid(base + 400, 100, 0, inner[1]);
    stage(base + 410, 8, 1024, 12, 0, index);
    stage_valid(base + 420, 30, 0, inner[2]);
    stage_valid(base + 1050, 100, 0, inner[3]);
    stage_valid(base + 1060, 40, 0, inner[4]);
    stage_valid(base + 1160, 100, 0, inner[5]);
    stage_valid(base + 1300, 50, 0, w);
    stage_valid(base + 1400, 8, 0, w2);
    commit();
    wait_settled();

    // the burst of 924 samples puts the bound at base + 1024
    if (!entry_detected[z]) fail($sformatf("detection: slot %0d not detected", z % 64));
    else expect_drop(inner[0], entry_resolved[z] + 1, BY_DETECTION, "detection");
    if (!armed_in_order(inner[0], inner[1]) || !armed_in_order(inner[1], inner[3]) ||
        !armed_in_order(inner[3], inner[5]) || !armed_in_order(inner[5], w))
      fail($sformatf("detection: slots %0d, %0d, %0d, %0d and %0d armed in clocks %0d, %0d, %0d, %0d and %0d",
                     inner[0] % 64, inner[1] % 64, inner[3] % 64, inner[5] % 64, w % 64, entry_taken[inner[0]],
                     entry_taken[inner[1]], entry_taken[inner[3]], entry_taken[inner[5]], entry_taken[w]));
    expect_passed_unarmed(inner[2]);
    expect_passed_unarmed(inner[4]);
    expect_armed(w2, "detection");
  endtask

  // a capture end resolves Z before its aperture's end, with entries inside Z on both sides of the capture end
  task automatic capture_with_shadows();
    int z;
    int w;
    int inner[3];
    logic [31:0] base;
    base = fresh_start(300);
    stage_valid(base, 800, 0, z);
    entry_capture[z] = 1;
    entry_capture_search[z] = base + 150;
    entry_capture_gap[z] = 200;
    stage_valid(base + 180, 100, 0, inner[0]);
    stage_valid(base + 300, 100, 0, inner[1]);
    stage_valid(base + 320, 40, 0, inner[2]);
    stage_valid(base + 800, 20, 0, w);
    commit();
    wait_settled();

    // the capture's last sample is base + 210
    if (!entry_by_capture[z]) fail($sformatf("capture end: slot %0d not resolved by the capture end", z % 64));
    else expect_drop(inner[0], entry_resolved[z] + 1, BY_CAPTURE, "capture end");
    if (!armed_in_order(inner[0], inner[1]) || !armed_in_order(inner[1], w))
      fail($sformatf("capture end: slots %0d, %0d and %0d armed in clocks %0d, %0d and %0d", inner[0] % 64,
                     inner[1] % 64, w % 64, entry_taken[inner[0]], entry_taken[inner[1]], entry_taken[w]));
    if (!reported_as(inner[0], ERH_OUTCOME_NOT_DETECTED, ERH_REASON_NONE))
      fail($sformatf("capture end: slot %0d reported with outcome %0d reason %0d, not detected expected",
                     inner[0] % 64, entry_outcome[inner[0]], entry_reported_reason[inner[0]]));
    expect_passed_unarmed(inner[2]);
  endtask

  // W turns late at the result of Z, with two entries inside it, one late as well and one that starts after the search
  task automatic late_with_shadows();
    int z;
    int w;
    int w2;
    int inner[2];
    logic [31:0] base;
    base = ahead(1000);
    stage_valid(base, 64, 20, z);
    entry_end_search[z] = base + 150;
    stage_valid(base + 100, 150, 5, w);
    stage_valid(base + 110, 20, 5, inner[0]);
    stage_valid(base + 160, 80, 6, inner[1]);
    stage_valid(base + 400, 8, 5, w2);
    plan_time = base + 400;
    commit();
    wait_settled();

    if (!reported_as(w, ERH_OUTCOME_REJECTED, ERH_REASON_LATE) || entry_gone[w] != entry_resolved[z] + 1)
      fail($sformatf("late head: slot %0d reported with outcome %0d reason %0d, rejected as late in clock %0d expected",
                     w % 64, entry_outcome[w], entry_reported_reason[w], entry_resolved[z] + 1));
    if (entry_drop_cause[inner[0]] != BY_LATE || entry_dropped_at[inner[0]] != entry_resolved[z] + 1)
      fail($sformatf("late head: slot %0d dropped in clock %0d for cause %0d, expected in clock %0d with the late rejection",
                     inner[0] % 64, entry_dropped_at[inner[0]], entry_drop_cause[inner[0]], entry_resolved[z] + 1));
    else if (entry_read[inner[0]] < entry_resolved[z] + 2 || entry_read[inner[0]] > entry_resolved[z] + 3)
      fail($sformatf("late head: slot %0d read again in clock %0d, expected in clock %0d or %0d", inner[0] % 64,
                     entry_read[inner[0]], entry_resolved[z] + 2, entry_resolved[z] + 3));
    else $display("late head: slot %0d read again %0d clocks after the late rejection of slot %0d", inner[0] % 64,
                  entry_read[inner[0]] - entry_gone[w], w % 64);
    if (!reported_as(inner[0], ERH_OUTCOME_REJECTED, ERH_REASON_LATE))
      fail($sformatf("late head: slot %0d reported with outcome %0d reason %0d, rejected as late expected",
                     inner[0] % 64, entry_outcome[inner[0]], entry_reported_reason[inner[0]]));
    expect_armed(inner[1], "late head");
    expect_armed(w2, "late head");
  endtask

  // ENABLE falls while Z is armed with entries inside it, Z's result comes while ENABLE is 0, and ENABLE returns.
  // Variant 1 detects at the end of Z with the bound beyond the search, variant 2 detects early in Z, and
  // variant 3 resolves Z as not detected and ENABLE returns past its bound.
  task automatic enable_with_shadows(input int variant);
    int z;
    int w;
    int w2;
    int inner[2];
    logic [31:0] base;
    base = fresh_start(250);
    stage(base, 300, 256, 0, 0, z);
    if (variant == 1) plan_detection(z, base + 250);
    if (variant == 2) plan_detection(z, base + 20);
    stage_valid(base + 150, 100, 0, inner[0]);
    stage_valid(base + 260, 40, 0, inner[1]);
    stage_valid(base + 400, 20, 0, w);
    stage_valid(base + 600, 8, 0, w2);
    commit();
    wait_taken(z);
    wait_search(base + (variant == 2 ? 100 : 200));
    set_enable(0);
    while (entry_resolved[z] == NEVER) @(posedge clk);
    wait_search(base + (variant == 2 ? 200 : 320));
    set_enable(1);
    wait_settled();

    case (variant)
      1: begin
        foreach (inner[n]) begin
          expect_passed_unarmed(inner[n]);
          if (entry_gone[inner[n]] != enable_on)
            fail($sformatf("ENABLE variant 1: slot %0d resolved in clock %0d, expected in clock %0d when ENABLE was set",
                           inner[n] % 64, entry_gone[inner[n]], enable_on));
        end
        if (entry_taken[w] != enable_on + 1)
          fail($sformatf("ENABLE variant 1: slot %0d armed in clock %0d, expected in clock %0d", w % 64, entry_taken[w],
                         enable_on + 1));
      end
      2: begin
        expect_drop(inner[0], enable_on, BY_DETECTION, "ENABLE variant 2");
        if (!armed_in_order(inner[0], inner[1]) || !armed_in_order(inner[1], w))
          fail($sformatf("ENABLE variant 2: slots %0d, %0d and %0d armed in clocks %0d, %0d and %0d", inner[0] % 64,
                         inner[1] % 64, w % 64, entry_taken[inner[0]], entry_taken[inner[1]], entry_taken[w]));
      end
      default: begin
        if (entry_drop_cause[inner[0]] != BY_RESULT || entry_dropped_at[inner[0]] != enable_on)
          fail($sformatf("ENABLE variant 3: slot %0d dropped in clock %0d for cause %0d, expected in clock %0d",
                         inner[0] % 64, entry_dropped_at[inner[0]], entry_drop_cause[inner[0]], enable_on));
        foreach (inner[n])
          if (!reported_as(inner[n], ERH_OUTCOME_REJECTED, ERH_REASON_LATE))
            fail($sformatf("ENABLE variant 3: slot %0d reported with outcome %0d reason %0d, rejected as late expected",
                           inner[n] % 64, entry_outcome[inner[n]], entry_reported_reason[inner[n]]));
        expect_armed(w, "ENABLE variant 3");
      end
    endcase
    expect_armed(w2, $sformatf("ENABLE variant %0d", variant));
  endtask

  // an entry rejected by the checks lies behind Z when the entries after Z are dropped, and must never be armed
  // nor reported twice. In variant 0 Z leaves early and the rejected entry starts after the search. In variant 1
  // the search passes Z's bound and the entry inside Z is rejected as late once read again, after which the
  // entry that next takes the rejected one's slot must be reported as armed. The reports leave at once, or
  // wait until the entries have been read again.
  task automatic rejected_read_again(input int variant, input bit hold_reports);
    int z;
    int x;
    int held_in;
    int w;
    int index;
    logic [31:0] base;
    base = ahead(1000);
    stage_valid(base, 100, 20, z);
    if (variant == 0) begin
      entry_end_search[z] = base + 50;
      stage(base + 60, 4, 1024, 12, 5, x);
      stage_valid(base + 70, 8, 5, held_in);
    end else begin
      entry_end_search[z] = base + 130;
      stage_valid(base - 10, 1, 5, x);
      stage_valid(base + 20, 8, 5, held_in);
    end
    stage_valid(base + 300, 50, 5, w);
    plan_time = base + 300;

    output_on = !hold_reports;
    output_fast = !hold_reports;
    commit();
    while (entry_resolved[z] == NEVER) @(posedge clk);
    repeat (20) @(posedge clk);
    output_on = 1;
    wait_settled();

    if (entry_drop_cause[held_in] == 0) fail($sformatf("rejected read again: slot %0d never dropped", held_in % 64));
    if (entry_taken[x] != NEVER)
      fail($sformatf("rejected read again: slot %0d, rejected by check %0d, armed in clock %0d", x % 64, entry_reason[x],
                     entry_taken[x]));
    if (variant == 0) expect_armed(held_in, "rejected read again");
    else if (!reported_as(held_in, ERH_OUTCOME_REJECTED, ERH_REASON_LATE))
      fail($sformatf("rejected read again: slot %0d reported with outcome %0d reason %0d, rejected as late expected",
                     held_in % 64, entry_outcome[held_in], entry_reported_reason[held_in]));
    expect_armed(w, "rejected read again");

    // the ring goes round once, committed in groups so that the slot is owned again before its report is due
    output_fast = variant == 1 && !hold_reports;
    if (variant == 1) begin
      while (staged <= x + 64) begin
        stage_valid(ahead(100), 4, 5, index);
        if (staged % 8 == 0) commit();
      end
      commit();
      wait_settled();
      output_fast = 0;
      if (!reported_as(x + 64, ERH_OUTCOME_NOT_DETECTED, ERH_REASON_NONE))
        fail($sformatf("rejected read again: slot %0d, committed again after the rejection, reported with outcome %0d reason %0d, not detected expected",
                       x % 64, entry_outcome[x + 64], entry_reported_reason[x + 64]));
    end
  endtask

  // the search passes the end of the armed Z before its result, as while a detection at its last candidate is
  // resolved, and two entries inside Z, the second ending later, finish their checks in consecutive clocks
  task automatic shadowed_on_arrival();
    int z;
    int first;
    int second;
    int index;
    logic [31:0] base;
    base = ahead(1000);
    stage_valid(base, 100, 300, z);
    entry_mid_after[z] = 5;
    entry_mid_search[z] = base + 120;
    commit();
    wait_taken(z);
    repeat (10) @(posedge clk);
    stage_valid(base + 10, 20, 5, first);
    stage_valid(base + 20, 40, 5, second);
    for (int n = 0; n < 3; n++) stage_valid(base + 300 + 100 * n, 8, 5, index);
    plan_time = base + 500;
    commit();
    wait_settled();

    expect_passed_unarmed(first);
    expect_passed_unarmed(second);
    if (entry_follows[second] != z || entry_gone[second] != entry_read[second] + CHECK_CLOCKS)
      fail($sformatf("shadowed on arrival: slot %0d not resolved with slot %0d in the fifth clock after its read",
                     second % 64, z % 64));
  endtask

  // entries across the end of Z with rising ends, whose apertures the search passes while they wait, either
  // while Z is held or at its result with the bound beyond the search, and the entry behind them offered next
  task automatic passed_while_waiting(input bit at_result, input int run);
    int z;
    int after;
    int across[3];
    logic [31:0] base;
    base = ahead(1000);
    stage_valid(base, 64, 30, z);
    for (int n = 0; n < run; n++) stage_valid(base + 10 + n, 60 + 10 * n, 5, across[n]);
    stage_valid(base + 200, 8, 5, after);
    entry_end_search[z] = base + 100;
    if (at_result) entry_end_bound[z] = base + 150;
    else begin
      entry_mid_after[z] = 10;
      entry_mid_search[z] = base + 100;
    end
    plan_time = base + 200;
    commit();
    wait_settled();

    for (int n = 0; n < run; n++) begin
      expect_passed_unarmed(across[n]);
      if (entry_gone[across[n]] != entry_gone[across[0]])
        fail($sformatf("slots %0d and %0d resolved as passed in clocks %0d and %0d, one clock expected", across[0] % 64,
                       across[n] % 64, entry_gone[across[0]], entry_gone[across[n]]));
    end
    if (run < 3 && entry_first_offer[after] != entry_gone[across[0]] + 1)
      fail($sformatf("slot %0d first offered in clock %0d, expected in clock %0d after the entries ahead were resolved",
                     after % 64, entry_first_offer[after], entry_gone[across[0]] + 1));
    expect_armed(after, "passed while waiting");
  endtask

  // Z is resolved early while ENABLE is 0 with two entries inside it and two rejected by check 1 behind it. The
  // reports of Z and the rejected entries leave, and with wrap set their slots are committed again before ENABLE
  // returns. Without it the first rejected slot is written and left uncommitted.
  task automatic released_read_again(input bit wrap);
    int z;
    int rejected[2];
    int inner[2];
    int w;
    int index;
    int drop_clock_seen;
    int guard;
    string name;
    logic [31:0] base;
    logic [11:0] free_slot;
    name = wrap ? "released and committed again" : "released";
    base = ahead(1000);
    stage_valid(base, 400, 150, z);
    entry_end_search[z] = base + 60;
    stage(base + 20, 8, 1024, 12, 0, rejected[0]);
    stage(base + 30, 8, 1024, 15, 0, rejected[1]);
    stage_valid(base + 100, 50, 6, inner[0]);
    stage_valid(base + 200, 60, 5, inner[1]);
    stage_valid(base + 600, 20, 5, w);
    plan_time = base + 600;
    commit();
    wait_taken(z);
    while (entry_read[w] == NEVER || cycle <= entry_read[w] + CHECK_CLOCKS) @(posedge clk);
    foreach (inner[n])
      if (entry_follows[inner[n]] != z)
        fail($sformatf("%s: slot %0d not shadowed by slot %0d when ENABLE falls", name, inner[n] % 64, z % 64));
    set_enable(0);
    if (entry_resolved[z] != NEVER)
      fail($sformatf("%s: slot %0d resolved in clock %0d, before ENABLE fell", name, z % 64, entry_resolved[z]));
    while (entry_resolved[z] == NEVER) @(posedge clk);

    // only the reports ahead of the shadowed entries can leave
    guard = 0;
    while (done <= rejected[1] && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    repeat (30) @(posedge clk);
    if (done != rejected[1] + 1)
      fail($sformatf("%s: %0d reports finished with ENABLE 0, %0d expected", name, done, rejected[1] + 1));
    expect_reg(ERH_REG_PLAN_CONS, 32'((rejected[1] + 1) % 128), $sformatf("%s: PLAN_CONS with ENABLE 0", name));

    // the slots of the rejected entries hold new entries, one valid and one with APLEN 0
    if (wrap) begin
      while (staged <= rejected[1] + 64) begin
        if (staged == rejected[0] + 64) stage_valid(ahead(200), 16, 6, index);
        else if (staged == rejected[1] + 64) stage(ahead(200), 0, 1024, 3, 0, index);
        else stage_valid(ahead(200), 4, 5, index);
      end
    end else begin
      for (int n = 0; n < 3; n++) stage_valid(ahead(200), 4, 5, index);
      free_slot = ERH_REG_PLAN_BASE + 12'((rejected[0] % 64) * 16);
      write_reg(free_slot, plan_time + 100);
      write_reg(free_slot + 12'd4, 32'd8);
      write_reg(free_slot + 12'd8, {12'd0, 4'd1, 16'd1024});
    end
    commit();
    repeat (20) @(posedge clk);
    if (reported != rejected[1] + 1)
      fail($sformatf("%s: %0d records released with ENABLE 0, %0d expected", name, reported, rejected[1] + 1));
    set_enable(1);
    wait_settled();

    // passed over in one clock each, so the first entry inside Z is read in the third clock after the drop
    drop_clock_seen = entry_dropped_at[inner[0]];
    if (entry_drop_cause[inner[0]] != BY_RESULT || drop_clock_seen != enable_on)
      fail($sformatf("%s: slot %0d dropped in clock %0d for cause %0d, expected in clock %0d when ENABLE was set",
                     name, inner[0] % 64, drop_clock_seen, entry_drop_cause[inner[0]], enable_on));
    else begin
      foreach (rejected[n])
        if (entry_reads[rejected[n]] != 2 || entry_read[rejected[n]] != drop_clock_seen + 1 + n)
          fail($sformatf("%s: slot %0d read %0d times, last in clock %0d, expected read again once in clock %0d",
                         name, rejected[n] % 64, entry_reads[rejected[n]], entry_read[rejected[n]],
                         drop_clock_seen + 1 + n));
      if (entry_read[inner[0]] != drop_clock_seen + 3 ||
          entry_first_offer[inner[0]] != drop_clock_seen + 3 + CHECK_CLOCKS)
        fail($sformatf("%s: slot %0d read again in clock %0d and offered in clock %0d, expected %0d and %0d", name,
                       inner[0] % 64, entry_read[inner[0]], entry_first_offer[inner[0]], drop_clock_seen + 3,
                       drop_clock_seen + 3 + CHECK_CLOCKS));
    end
    foreach (inner[n]) expect_armed(inner[n], name);
    expect_armed(w, name);
    if (!armed_in_order(inner[0], inner[1]) || !armed_in_order(inner[1], w))
      fail($sformatf("%s: slots %0d, %0d and %0d armed in clocks %0d, %0d and %0d", name, inner[0] % 64,
                     inner[1] % 64, w % 64, entry_taken[inner[0]], entry_taken[inner[1]], entry_taken[w]));
    if (!wrap) return;

    // the new entries in those slots are checked once, in ring order
    for (index = z + 64; index <= rejected[1] + 64; index++)
      if (entry_reads[index] != 1 || entry_read[index] <= entry_read[index - 1])
        fail($sformatf("%s: slot %0d, committed again, read %0d times, last in clock %0d after clock %0d", name,
                       index % 64, entry_reads[index], entry_read[index], entry_read[index - 1]));
    if (!armed_in_order(w, z + 64) || !armed_in_order(z + 64, rejected[0] + 64))
      fail($sformatf("%s: slots %0d and %0d, committed again, armed in clocks %0d and %0d", name, z % 64,
                     rejected[0] % 64, entry_taken[z + 64], entry_taken[rejected[0] + 64]));
    if (!reported_as(rejected[0] + 64, ERH_OUTCOME_NOT_DETECTED, ERH_REASON_NONE))
      fail($sformatf("%s: slot %0d, committed again, reported with outcome %0d reason %0d, not detected expected",
                     name, rejected[0] % 64, entry_outcome[rejected[0] + 64],
                     entry_reported_reason[rejected[0] + 64]));
    if (!reported_as(rejected[1] + 64, ERH_OUTCOME_REJECTED, ERH_REASON_APLEN_ZERO))
      fail($sformatf("%s: slot %0d, committed again with APLEN 0, reported with outcome %0d reason %0d", name,
                     rejected[1] % 64, entry_outcome[rejected[1] + 64], entry_reported_reason[rejected[1] + 64]));
  endtask

  // the entries of released_read_again without the wrap, but the output has taken the records of Z and of the
  // first rejected entry X and holds the last beat of X's report, so PLAN_CONS still points at X when ENABLE
  // returns and the drop reads X again. X must be passed over. Its report ends the given number of clocks after
  // that read, and with two rejected entries the second one's record is not taken before ENABLE returns.
  task automatic leaving_read_again(input int delay, input int rejections);
    int z;
    int x;
    int rejected[2];
    int inner[2];
    int w;
    int dropped;
    int guard;
    string name;
    logic [31:0] base;
    name = $sformatf("report leaving with %0d rejected, last beat %0d clocks after the read", rejections, delay);
    base = ahead(1000);
    stage_valid(base, 400, 150, z);
    entry_end_search[z] = base + 60;
    for (int n = 0; n < rejections; n++) stage(base + 20 + 10 * n, 8, 1024, 12 + 3 * n, 0, rejected[n]);
    x = rejected[0];
    stage_valid(base + 100, 50, 6, inner[0]);
    stage_valid(base + 200, 60, 5, inner[1]);
    stage_valid(base + 600, 20, 5, w);
    plan_time = base + 600;
    held_report = x;
    held_report_delay = delay;
    held_report_read = NEVER;
    held_report_done = NEVER;
    commit();
    wait_taken(z);
    while (entry_read[w] == NEVER || cycle <= entry_read[w] + CHECK_CLOCKS) @(posedge clk);
    set_enable(0);
    if (entry_resolved[z] != NEVER)
      fail($sformatf("%s: slot %0d resolved in clock %0d, before ENABLE fell", name, z % 64, entry_resolved[z]));
    while (entry_resolved[z] == NEVER) @(posedge clk);

    // Z's report finishes and X's record is taken
    guard = 0;
    while ((done < x || reported <= x) && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    repeat (30) @(posedge clk);
    if (done != x || reported != x + 1)
      fail($sformatf("%s: %0d reports finished and %0d records taken with ENABLE 0, %0d and %0d expected", name, done,
                     reported, x, x + 1));
    expect_reg(ERH_REG_PLAN_CONS, 32'(x % 128), $sformatf("%s: PLAN_CONS with ENABLE 0", name));
    watched = x;
    watched_offers = 0;
    watched_records = 0;
    set_enable(1);
    wait_settled();
    watched = -1;
    held_report = -1;

    if (held_report_read == NEVER || held_report_read != entry_read[x] ||
        held_report_done != held_report_read + delay)
      fail($sformatf("%s: report of slot %0d ended in clock %0d, the output saw its read in clock %0d, the model in clock %0d",
                     name, x % 64, held_report_done, held_report_read, entry_read[x]));
    if (watched_offers != 0 || watched_records != 0 || entry_taken[x] != NEVER)
      fail($sformatf("%s: slot %0d offered in %0d clocks, armed in clock %0d and recorded %0d more times after ENABLE returned",
                     name, x % 64, watched_offers, entry_taken[x], watched_records));
    for (int n = 0; n < rejections; n++)
      if (!reported_as(rejected[n], ERH_OUTCOME_REJECTED, ERH_REASON_MODCOD))
        fail($sformatf("%s: slot %0d reported with outcome %0d reason %0d, rejected by check 1 expected", name,
                       rejected[n] % 64, entry_outcome[rejected[n]], entry_reported_reason[rejected[n]]));

    // one read for each rejected entry, then the first entry inside Z
    dropped = entry_dropped_at[inner[0]];
    if (entry_drop_cause[inner[0]] != BY_RESULT || dropped != enable_on)
      fail($sformatf("%s: slot %0d dropped in clock %0d for cause %0d, expected in clock %0d when ENABLE was set",
                     name, inner[0] % 64, dropped, entry_drop_cause[inner[0]], enable_on));
    else begin
      for (int n = 0; n < rejections; n++)
        if (entry_reads[rejected[n]] != 2 || entry_read[rejected[n]] != dropped + 1 + n)
          fail($sformatf("%s: slot %0d read %0d times, last in clock %0d, expected read again once in clock %0d",
                         name, rejected[n] % 64, entry_reads[rejected[n]], entry_read[rejected[n]], dropped + 1 + n));
      if (entry_read[inner[0]] != dropped + 1 + rejections ||
          entry_first_offer[inner[0]] != dropped + 1 + rejections + CHECK_CLOCKS)
        fail($sformatf("%s: slot %0d read again in clock %0d and offered in clock %0d, expected %0d and %0d", name,
                       inner[0] % 64, entry_read[inner[0]], entry_first_offer[inner[0]], dropped + 1 + rejections,
                       dropped + 1 + rejections + CHECK_CLOCKS));

      // a rejected entry passed over stops counting in the third clock after its read, so no read is skipped
      if (entry_read[inner[1]] != entry_read[inner[0]] + 1 || entry_read[w] != entry_read[inner[0]] + 2)
        fail($sformatf("%s: slots %0d and %0d read again in clocks %0d and %0d, expected %0d and %0d", name,
                       inner[1] % 64, w % 64, entry_read[inner[1]], entry_read[w], entry_read[inner[0]] + 1,
                       entry_read[inner[0]] + 2));
    end
    foreach (inner[n]) expect_armed(inner[n], name);
    expect_armed(w, name);
    if (!armed_in_order(inner[0], inner[1]) || !armed_in_order(inner[1], w))
      fail($sformatf("%s: slots %0d, %0d and %0d armed in clocks %0d, %0d and %0d", name, inner[0] % 64,
                     inner[1] % 64, w % 64, entry_taken[inner[0]], entry_taken[inner[1]], entry_taken[w]));
    $display("%s: slot %0d read again %0d clocks after the drop in clock %0d, its report ended in clock %0d", name,
             x % 64, entry_read[x] - dropped, dropped, held_report_done);
  endtask

  // X, inside the armed Z and with no entry waiting, passes its checks in the clock of Z's result (variants 0 to 3)
  // or one clock before it (4 and 5). An entry passes in the fourth clock after its read and waits from the fifth.
  // Z detects early in 0 and 4 and is not detected at its end otherwise, with the search past Z's bound in 2. In 3
  // the detector is ready in the result clock and takes W, which waits behind Z.
  task automatic passed_at_result(input int variant);
    int z;
    int w;
    int x;
    int y;
    int result;
    bit detected;
    string name;
    logic [31:0] base;
    name = $sformatf("passed at the result, variant %0d", variant);
    detected = variant == 0 || variant == 4;
    base = ahead(1000);
    w = -1;
    if (detected) begin
      stage(base, 1300, 256, 0, 400, z);
      plan_detection(z, base + 100);
      entry_end_search[z] = base + 260;
    end else begin
      stage_valid(base, 300, 400, z);
      if (variant == 2) entry_end_search[z] = base + 350;
    end
    if (variant == 3) stage_valid(base + 200, 200, 6, w);
    commit();
    wait_taken(z);
    if (w >= 0) begin
      while (entry_first_offer[w] == NEVER && cycle < entry_taken[z] + 100) @(posedge clk);
      if (entry_first_offer[w] == NEVER) fail($sformatf("%s: slot %0d never offered behind slot %0d", name, w % 64,
                                                        z % 64));
    end

    if (detected) stage_valid(base + 400, 100, 6, x);
    else stage_valid(base + 240, 60, 6, x);
    stage_valid(detected ? base + 1400 : base + 500, 8, 5, y);
    plan_time = entry_start[y];
    timed_entry = x;
    timed_read = NEVER;
    timed_delay = variant >= 4 ? CHECK_CLOCKS : CHECK_CLOCKS - 1;
    ready_with_result = variant == 3;
    commit();
    wait_settled();
    timed_entry = -1;

    result = entry_resolved[z];
    if (timed_read == NEVER || result != timed_read + (variant >= 4 ? CHECK_CLOCKS : CHECK_CLOCKS - 1)) begin
      fail($sformatf("%s: result of slot %0d in clock %0d, slot %0d first read in clock %0d", name, z % 64, result,
                     x % 64, timed_read));
      return;
    end
    if (detected != entry_detected[z])
      fail($sformatf("%s: slot %0d detected %0d, expected %0d", name, z % 64, entry_detected[z], detected));
    if (entry_reads[x] != (variant == 4 ? 2 : 1))
      fail($sformatf("%s: slot %0d read %0d times", name, x % 64, entry_reads[x]));
    case (variant)
      0: begin
        if (entry_follows[x] != -1 || entry_first_offer[x] != result + 1 || entry_taken[x] != result + 1)
          fail($sformatf("%s: slot %0d follows %0d, offered in clock %0d and armed in clock %0d, expected no entry and clock %0d",
                         name, x % 64, entry_follows[x], entry_first_offer[x], entry_taken[x], result + 1));
        if (!reported_as(x, ERH_OUTCOME_NOT_DETECTED, ERH_REASON_NONE))
          fail($sformatf("%s: slot %0d reported with outcome %0d reason %0d, not detected expected", name, x % 64,
                         entry_outcome[x], entry_reported_reason[x]));
        if (!armed_in_order(x, y)) fail($sformatf("%s: slot %0d not armed after slot %0d", name, y % 64, x % 64));
      end
      1, 2: begin
        if (entry_follows[x] != -1 || entry_gone[x] != result + 1 || entry_taken[x] != NEVER ||
            entry_first_offer[x] != NEVER || (variant == 1 ? !entry_retired[x] : !entry_late[x]))
          fail($sformatf("%s: slot %0d follows %0d, offered in clock %0d, left in clock %0d, expected a place and %s in clock %0d",
                         name, x % 64, entry_follows[x], entry_first_offer[x], entry_gone[x],
                         variant == 1 ? "resolution as passed" : "late rejection", result + 1));
        if ((variant == 1 && !reported_as(x, ERH_OUTCOME_NOT_DETECTED, ERH_REASON_NONE)) ||
            (variant == 2 && !reported_as(x, ERH_OUTCOME_REJECTED, ERH_REASON_LATE)))
          fail($sformatf("%s: slot %0d reported with outcome %0d reason %0d", name, x % 64, entry_outcome[x],
                         entry_reported_reason[x]));
        if (entry_first_offer[y] != result + 2)
          fail($sformatf("%s: slot %0d first offered in clock %0d, expected in clock %0d", name, y % 64,
                         entry_first_offer[y], result + 2));
      end
      3: begin
        if (entry_taken[w] != result)
          fail($sformatf("%s: slot %0d armed in clock %0d, expected with the result in clock %0d", name, w % 64,
                         entry_taken[w], result));
        if (entry_follows[x] != w || entry_taken[x] != NEVER || entry_first_offer[x] != NEVER ||
            !entry_retired[x] || entry_gone[x] != entry_resolved[w] + 1)
          fail($sformatf("%s: slot %0d follows %0d and left in clock %0d, expected shadowed by slot %0d and resolved in clock %0d",
                         name, x % 64, entry_follows[x], entry_gone[x], w % 64, entry_resolved[w] + 1));
        expect_passed_unarmed(x);
      end
      4: begin
        expect_drop(x, result + 1, BY_DETECTION, name);
        expect_armed(x, name);
      end
      default: begin
        if (entry_follows[x] != z || !entry_retired[x] || entry_gone[x] != result + 1)
          fail($sformatf("%s: slot %0d follows %0d and left in clock %0d, expected shadowed by slot %0d and resolved in clock %0d",
                         name, x % 64, entry_follows[x], entry_gone[x], z % 64, result + 1));
        expect_passed_unarmed(x);
        if (entry_first_offer[y] != result + 2)
          fail($sformatf("%s: slot %0d first offered in clock %0d, expected in clock %0d", name, y % 64,
                         entry_first_offer[y], result + 2));
      end
    endcase
    expect_armed(y, name);
  endtask

  task automatic nested_entries();
    int counts[4] = '{3, 6, 12, 30};
    logic [31:0] base;
    base = ahead(200);
    start_stream(base, base, 1);
    edge_chain(2, 1, 0, 0);
    edge_chain(2, 0, 0, 0);
    edge_chain(2, 1, 1, 0);
    edge_chain(1, 0, 0, 0);
    edge_chain(3, 2, 1, 0);
    edge_chain(3, 1, 1, 1);
    for (int n = 1; n < 4; n++) edge_nested(counts[n], 0, 0);
    edge_nested(6, 0, 1);
    foreach (counts[n]) edge_nested(counts[n], 4, 0);
    nested_in_waiting(4);
    nested_in_waiting(12);
    nested_out_of_order();
    nested_enable(0);
    nested_enable(1);
    detected_with_shadows();
    capture_with_shadows();
    for (int variant = 1; variant <= 3; variant++) enable_with_shadows(variant);
    stop_stream();
    passed_at_checks();
    late_with_shadows();
    for (int n = 0; n < 4; n++) rejected_read_again(n % 2, n >= 2);
    shadowed_on_arrival();
    for (int n = 0; n < 6; n++) passed_while_waiting(n % 2 == 1, n < 4 ? 2 : 3);
  endtask

  // from a reset, placed so that the slots committed again in the ring wrap case straddle the wrap of the 7-bit index
  task automatic result_and_release();
    int index;
    do_reset();
    plan_time = 32'h0020_0000;
    set_detector(plan_time, plan_time, 0);
    set_enable(1);
    for (int variant = 0; variant < 6; variant++) passed_at_result(variant);
    released_read_again(0);
    while (staged % 64 != 62) stage_valid(ahead(200), 4, 5, index);
    commit();
    wait_settled();
    released_read_again(1);
    leaving_read_again(0, 1);
    leaving_read_again(1, 1);
    leaving_read_again(60, 1);
    leaving_read_again(60, 2);
  endtask

  task automatic reset_with_entries();
    int first;
    int index;
    int clocks;
    stage_valid(ahead(500), 5, 300, first);
    stage_valid(ahead(200), 4, 5, index);
    stage_valid(ahead(200), 4, 5, index);
    stage_valid(ahead(200), 4, 5, index);
    stage(ahead(200), 0, 1024, 2, 5, index);
    commit();
    wait_taken(first);
    repeat (40) @(posedge clk);

    // the first write is presented in the first clock after the reset
    @(posedge clk);
    rst_n <= 0;
    staged = 0;
    reference_valid = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    awvalid <= 1;
    awaddr <= ERH_REG_PLAN_BASE;
    wvalid <= 1;
    wdata <= 32'h1234_5678;
    wstrb <= 4'hf;
    clocks = 0;
    fork
      begin
        do begin
          @(posedge clk);
          clocks++;
        end while (!awready);
        awvalid <= 0;
      end
      begin
        do @(posedge clk); while (!wready);
        wvalid <= 0;
      end
    join
    bready <= 1;
    do @(posedge clk); while (!bvalid);
    if (bresp !== 2'b00) fail($sformatf("first write after the reset answered %0d", bresp));
    bready <= 0;
    $display("first write after the reset taken %0d clocks after the release", clocks);
    expect_reg(ERH_REG_PLAN_BASE, 32'h1234_5678, "entry 0 START written after the reset");
    expect_reg(ERH_REG_PLAN_PROD, 32'd0, "PLAN_PROD after the reset");
    expect_reg(ERH_REG_PLAN_CONS, 32'd0, "PLAN_CONS after the reset");
    expect_reg(ERH_REG_PLAN_BASE + 12'h34, 32'd0, "entry 3 APLEN after the reset");

    // nothing is offered until entries are committed again
    set_enable(1);
    repeat (100) @(posedge clk);
    if (reported != 0) fail("a report left after the reset");
    stage_valid(ahead(500), 4, 6, index);
    stage_valid(ahead(200), 4, 5, index);
    stage_valid(ahead(200), 4, 5, index);
    commit();
    wait_settled();
  endtask

  // an entry contained the aperture of another, ending contained it, at its end, one sample before or past it
  task automatic stage_inside(input int outer, input int hold, input int beyond, output int index);
    logic [31:0] outer_end;
    logic [31:0] start;
    logic [31:0] last;
    outer_end = aperture_end(outer);
    start = reference_start + $urandom_range(1, outer_end - reference_start - 1);
    case ($urandom_range(0, 9))
      0, 1, 2, 3, 4: last = start + $urandom_range(1, outer_end - start);
      5, 6: last = outer_end;
      7: last = outer_end - 1 == start ? outer_end : outer_end - 1;
      default: last = outer_end + $urandom_range(1, beyond);
    endcase
    if (last - start > ERH_APERTURE_MAX) last = start + ERH_APERTURE_MAX;
    stage_valid(start, last - start, hold, index);
  endtask

  // a second entry starting after the last one and ending with it
  task automatic stage_same_end(input int last, input int hold, output int index);
    logic [31:0] start;
    start = reference_start + $urandom_range(1, aperture_end(last) - reference_start - 1);
    stage_valid(start, aperture_end(last) - start, hold, index);
  endtask

  task automatic random_traffic(input int count);
    logic [31:0] origin;
    logic [31:0] search;
    int previous;
    bit previous_late;
    int outer;
    int nested;
    int batch_first;
    int made;
    origin = seed % 2 == 1 ? 32'h0040_0000 : 32'hfffe_0000;
    do_reset();
    set_detector(origin, origin, 0);
    set_enable(1);
    plan_time = origin + 1000;
    search = origin;
    previous = -1;
    previous_late = 0;
    made = 0;
    while (made < count) begin
      int batch;
      bit late_open;
      batch = $urandom_range(1, 12);
      batch_first = staged;
      late_open = 0;
      outer = -1;
      nested = 0;
      for (int n = 0; n < batch && made < count; n++) begin
        int kind;
        int index;
        int hold;
        int pick;
        kind = $urandom_range(0, 99);
        pick = $urandom_range(0, 9);
        hold = pick == 0 ? $urandom_range(1, 3) : pick < 8 ? $urandom_range(4, 8) : $urandom_range(9, 80);
        if (kind < 12) begin
          case ($urandom_range(0, MAX_K < 6144 ? 4 : 3))
            0: stage(plan_time + 7, 16, valid_size(), $urandom_range(12, 15), hold, index);
            1: stage(plan_time + 7, 16, 256 + 64 * $urandom_range(0, 3) + 1, 1, hold, index);
            2: stage(plan_time + 7, 0, valid_size(), 3, hold, index);
            3: stage(plan_time + 7, $urandom_range(2049, 65535), valid_size(), 4, hold, index);
            default: stage(plan_time + 7, 16, block_size($urandom_range(16, 31)), 5, hold, index);
          endcase
        end else if (kind < 17 && reference_valid) begin
          stage_valid(reference_start - $urandom_range(0, 300), $urandom_range(1, 64), hold, index);
        end else if (kind < 30 && !late_open && previous >= batch_first && !previous_late) begin
          // the entry before ends its search past its own bound, and this one starts contained that gap
          entry_end_search[previous] = entry_end_bound[previous] + $urandom_range(2, 300);
          if ($urandom_range(0, 1) == 1) begin
            entry_mid_after[previous] = $urandom_range(1, 20);
            entry_mid_search[previous] = entry_end_search[previous];
          end
          search = entry_end_search[previous];
          previous_late = 1;
          outer = -1;
          stage_valid(reference_start + $urandom_range(1, search - reference_start - 1), $urandom_range(1, 64), hold,
                      index);
          late_open = reference_start + 1 != search;
        end else if (kind < 45 && late_open) begin
          stage_valid(reference_start + $urandom_range(1, search - reference_start - 1), $urandom_range(1, 64), hold,
                      index);
          late_open = reference_start + 1 != search;
        end else if (kind >= 45 && kind < 60 && outer >= 0 && later(aperture_end(outer), reference_start + 1)) begin
          stage_inside(outer, hold, 40, index);
          if (later(aperture_end(index), search)) search = aperture_end(index);
          if (entry_mid_after[outer] == 0 && entry_hold[outer] > 2) begin
            entry_mid_after[outer] = $urandom_range(1, entry_hold[outer] - 1);
            entry_mid_search[outer] = entry_start[outer] +
                $urandom_range((int'(entry_length[outer]) + 1) / 2, int'(entry_length[outer]));
          end
          nested++;
          if (n + 1 < batch && made + 1 < count && $urandom_range(0, 1) == 0 &&
              later(aperture_end(index), reference_start + 1)) begin
            stage_same_end(index, hold, index);
            n++;
            made++;
          end
        end else if (kind >= 66 && kind < 80 && previous >= batch_first && previous == staged - 1 && !previous_late &&
                     n + 1 < batch && made + 1 < count) begin
          // entries across the end of the previous one, with rising ends and now and then one inside each, which
          // the search passes before they are armed, while the previous one is held or at its result with its
          // bound beyond the search
          logic [31:0] last;
          last = aperture_end(previous);
          for (int run = $urandom_range(1, 6) / 2 + 1; run > 0 && n < batch && made < count; run--) begin
            logic [31:0] start;
            start = reference_start + $urandom_range(1, 4);
            last = last + $urandom_range(1, 20);
            if (!later(last, start)) last = start + 1;
            stage_valid(start, last - start, hold, index);
            if (last - start >= 3 && n + 1 < batch && made + 1 < count && $urandom_range(0, 1) == 0) begin
              stage_valid(start + 1, $urandom_range(1, last - start - 1), hold, index);
              n++;
              made++;
            end
            n++;
            made++;
          end
          n--;
          made--;
          if (entry_hold[previous] > 1 && $urandom_range(0, 1) == 0) begin
            entry_mid_after[previous] = $urandom_range(1, entry_hold[previous] - 1);
            entry_mid_search[previous] = last + $urandom_range(0, 10);
            entry_end_search[previous] = entry_mid_search[previous];
          end else begin
            entry_end_search[previous] = last + $urandom_range(0, 10);
            entry_end_bound[previous] = entry_end_search[previous] + $urandom_range(0, 200);
          end
          search = entry_end_search[previous];
          previous = -1;
          previous_late = 0;
          late_open = 0;
          outer = -1;
          nested = 0;
        end else if (kind >= 60 && kind < 66 && outer >= 0 && nested > 0) begin
          stage_valid(aperture_end(outer), $urandom_range(1, 64), hold, index);
          if (later(entry_end_search[index], search)) search = entry_end_search[index];
          previous = index;
          previous_late = 0;
          late_open = 0;
          outer = entry_length[index] >= 3 ? index : -1;
          nested = 0;
        end else begin
          logic [31:0] start;
          start = later(search, reference_start) ? search : reference_start + 1;
          start = start + $urandom_range(0, 300);
          stage_valid(start, $urandom_range(0, 1) == 1 ? $urandom_range(1, 8) : $urandom_range(1, 2048), hold, index);
          search = entry_end_search[index];
          previous = index;
          previous_late = 0;
          late_open = 0;
          outer = entry_length[index] >= 3 ? index : -1;
          nested = 0;
        end
        plan_time = later(search, reference_start) ? search : reference_start;
        made++;
      end
      commit();
      if ($urandom_range(0, 7) == 0) begin
        repeat ($urandom_range(0, 40)) @(posedge clk);
        clear_enable_quietly();
        repeat ($urandom_range(0, 60)) @(posedge clk);
        set_enable(1);
      end
      if ($urandom_range(0, 5) == 0) begin
        output_on = 0;
        repeat ($urandom_range(10, 200)) @(posedge clk);
        output_on = 1;
      end
      repeat ($urandom_range(0, 3) == 0 ? $urandom_range(0, 150) : 0) @(posedge clk);
    end

    // late rejections at a result, each with an entry behind it that is not late
    for (int n = 0; n < 3; n++) begin
      int first;
      int index;
      logic [31:0] base;
      base = plan_time + 300;
      stage_valid(base, 100, 20, first);
      entry_end_search[first] = base + 150;
      stage_valid(base + 120, 8, 5, index);
      stage_valid(base + 400, 8, 6, index);
      plan_time = base + 408;
    end
    commit();

    // entries inside the armed one that the search passes before its result
    for (int n = 0; n < 3; n++) begin
      int first;
      int index;
      logic [31:0] base;
      base = plan_time + 300;
      stage_valid(base, 64, 12, first);
      entry_mid_after[first] = 4;
      entry_mid_search[first] = base + 64;
      stage_valid(base + 10, 20, 5, index);
      stage_valid(base + 30, 34, 5, index);
      stage_valid(base + 200, 8, 5, index);
      plan_time = base + 208;
    end
    commit();

    // entries across the end of the armed one, one with an entry inside, that the search passes before its result
    for (int n = 0; n < 2; n++) begin
      int first;
      int index;
      logic [31:0] base;
      base = plan_time + 300;
      stage_valid(base, 20, 24, first);
      entry_mid_after[first] = 16;
      entry_mid_search[first] = base + 60;
      entry_end_search[first] = base + 60;
      stage_valid(base + 5, 25, 5, index);
      stage_valid(base + 10, 30, 5, index);
      stage_valid(base + 12, 26, 5, index);
      stage_valid(base + 200, 8, 5, index);
      plan_time = base + 208;
    end
    commit();

    // the same passed by the result alone, with its bound beyond the search
    for (int n = 0; n < 2; n++) begin
      int first;
      int index;
      logic [31:0] base;
      base = plan_time + 300;
      stage_valid(base, 20, 24, first);
      entry_end_search[first] = base + 60;
      entry_end_bound[first] = base + 260;
      stage_valid(base + 5, 25, 5, index);
      stage_valid(base + 10, 30, 5, index);
      stage_valid(base + 12, 26, 5, index);
      stage_valid(base + 200, 8, 5, index);
      plan_time = base + 208;
    end
    commit();
    wait_settled();
  endtask

  // entries planned as they come, a few apertures ahead of a search time that steps every four clocks
  task automatic random_stream(input int count);
    logic [31:0] origin;
    int made;
    origin = seed % 2 == 1 ? 32'h0080_0000 : 32'hffff_ff00;
    do_reset();
    start_stream(origin, origin, 0);
    set_enable(1);
    made = 0;
    while (made < count) begin
      int batch;
      int outer;
      int nested;
      logic [31:0] cursor;
      batch = $urandom_range(1, 8);

      // now and then the batch comes after the detector has gone idle and the search has moved on
      if ($urandom_range(0, 5) == 0) begin
        wait_settled();
        repeat ($urandom_range(20, 200)) @(posedge clk);
        cursor = det_search_time - $urandom_range(10, 80);
      end else if ($urandom_range(0, 2) == 0) cursor = det_search_time - $urandom_range(0, 80);
      else cursor = det_search_time + $urandom_range(40, 120);
      if (reference_valid && !later(cursor, reference_start)) cursor = reference_start + 1;
      outer = -1;
      nested = 0;
      for (int n = 0; n < batch && made < count; n++) begin
        int kind;
        int index;
        kind = $urandom_range(0, 99);
        if (kind < 8) begin
          case ($urandom_range(0, 2))
            0: stage(cursor, 16, valid_size(), $urandom_range(12, 15), 0, index);
            1: stage(cursor, 0, valid_size(), 3, 0, index);
            default: stage(reference_valid ? reference_start : cursor, 8, valid_size(), 2, 0, index);
          endcase
        end else if (kind < 50 && outer >= 0 && later(aperture_end(outer), reference_start + 1)) begin
          stage_inside(outer, 0, 10, index);
          nested++;
          if (n + 1 < batch && made + 1 < count && $urandom_range(0, 2) == 0 &&
              later(aperture_end(index), reference_start + 1)) begin
            stage_same_end(index, 0, index);
            n++;
            made++;
          end
        end else if (kind < 62 && outer >= 0 && nested > 0) begin
          stage_valid(aperture_end(outer), $urandom_range(0, 2) == 0 ? $urandom_range(1, 3) : $urandom_range(1, 24), 0,
                      index);
          outer = entry_length[index] >= 3 ? index : -1;
          nested = 0;
          cursor = aperture_end(index);
        end else begin
          logic [31:0] start;
          start = cursor + $urandom_range(0, 12);
          if (reference_valid && !later(start, reference_start)) start = reference_start + 1;

          // a detection that no earlier bound hides puts the bound a short burst beyond its UW, and its result
          // comes four samples after its last candidate, past the end of the short entries that may follow it
          if (beyond_bounds(start) && later(start, det_search_time + 40) && $urandom_range(0, 1) == 0) begin
            stage(start, $urandom_range(5, 40), 256, $urandom_range(9, 11), 0, index);
            plan_detection(index, start + $urandom_range(0, entry_length[index] - 1));
            if (n + 1 < batch && made + 1 < count) begin
              logic [31:0] last;
              last = aperture_end(index);
              for (int run = $urandom_range(1, 3); run > 0 && n + 1 < batch && made + 1 < count; run--) begin
                last = last + 1;
                stage_valid(reference_start + 1, last - reference_start - 1, 0, index);
                n++;
                made++;
              end
            end
          end else
            stage_valid(start, $urandom_range(0, 3) == 0 ? $urandom_range(1, 4) : $urandom_range(5, 40), 0, index);
          outer = entry_length[index] >= 3 ? index : -1;
          nested = 0;
          cursor = aperture_end(index);
        end
        made++;
      end
      commit();
      if ($urandom_range(0, 6) == 0) begin
        repeat ($urandom_range(0, 40)) @(posedge clk);
        clear_enable_quietly();
        repeat ($urandom_range(0, 400)) @(posedge clk);
        set_enable(1);
      end
      repeat ($urandom_range(0, 2) == 0 ? $urandom_range(0, 200) : 0) @(posedge clk);
    end

    // detections at the end of a short aperture, with entries across its end that the search passes while it
    // is armed and one beyond them
    for (int n = 0; n < 2; n++) begin
      int first;
      int index;
      logic [31:0] start;
      logic [31:0] last;
      wait_settled();
      start = fresh_start(120);
      if (!later(start, planned_bound)) start = planned_bound + 1;
      stage(start, 20, 256, 9 + n, 0, first);
      plan_detection(first, start + 15);
      last = aperture_end(first);
      for (int run = 0; run < 3; run++) begin
        last = last + 1;
        stage_valid(reference_start + 1, last - reference_start - 1, 0, index);
      end
      stage_valid(last + 40, 8, 0, index);
      commit();

      // entries behind the search time while the burst's bound is still ahead, with none armed
      wait_settled();
      wait_search(reference_start + 40);
      if (bound_open(det_search_time + 40, det_bound, det_bound_valid)) begin
        logic [31:0] base;
        base = det_search_time - 30;
        for (int k = 0; k < 3; k++) stage_valid(base + 8 * k, 4, 0, index);
        stage_valid(det_search_time + 100, 8, 0, index);
        commit();
      end
    end

    // entries planned behind the search time with no bound in force, ahead of one that is not late
    for (int n = 0; n < 2; n++) begin
      int index;
      wait_settled();
      if (det_bound_valid) wait_search(det_bound + 20);
      wait_search(reference_start + 40);
      stage_valid(det_search_time - 12, 4, 0, index);
      stage_valid(det_search_time + 200, 8, 0, index);
      commit();
    end
    wait_settled();
    stream = 0;
  endtask

  task automatic stage_rejected(input logic [31:0] start, output int index);
    case ($urandom_range(0, MAX_K < 6144 ? 5 : 4))
      0: stage(start, 16, valid_size(), $urandom_range(12, 15), 0, index);
      1: stage(start, 16, 256 + 64 * $urandom_range(0, 3) + 1, 1, 0, index);
      2: stage(start, 0, valid_size(), 3, 0, index);
      3: stage(start, $urandom_range(2049, 65535), valid_size(), 4, 0, index);
      4: stage_valid(reference_start, 8, 0, index);
      default: stage(start, 16, block_size($urandom_range(16, 31)), 5, 0, index);
    endcase
  endtask

  // chains of apertures end to end, with up to 40 entries nested in each, rejections among them and detections
  // early or late in the outer apertures, each chain committed at once a safe distance ahead of the search
  task automatic random_nested(input int count);
    logic [31:0] origin;
    int made;
    int aimed;
    origin = seed % 2 == 1 ? 32'h00c0_0000 : 32'hffff_f000;
    do_reset();
    start_stream(origin, origin, 0);
    set_enable(1);
    made = 0;
    aimed = 0;
    while (made < count || aimed < 4) begin
      int aim;
      int outers;
      int inner[4];
      int rejects[4];
      int length[4];
      int outer_of[5];
      int detection[4];
      int nested_first[4];
      int nested_last[4];
      int total;
      bit detected_ahead;
      logic [31:0] cursor;

      // the last chains are aimed: two single apertures with entries inside and a detection early in them, then
      // two runs of three apertures without detections, whose ends are claimed
      aim = made < count ? 0 : aimed + 1;
      outers = aim == 0 ? $urandom_range(1, 3) : aim <= 2 ? 1 : 3;
      total = 1;
      for (int k = 0; k < outers; k++) begin
        case ($urandom_range(0, 3))
          0: inner[k] = $urandom_range(0, 4);
          1: inner[k] = $urandom_range(5, 15);
          default: inner[k] = $urandom_range(16, 40);
        endcase
        if (aim > 0 && inner[k] < 3) inner[k] = 3;
        rejects[k] = $urandom_range(0, 2) == 0 ? $urandom_range(1, 4) : 0;
        if (total + inner[k] + rejects[k] + 1 > 58) inner[k] = latest_of(0, 58 - total - rejects[k] - 1);
        length[k] = inner[k] + rejects[k] + $urandom_range(3, 80);
        case ($urandom_range(0, 7))
          0, 1: detection[k] = 0;
          2: detection[k] = 1;
          default: detection[k] = 2;
        endcase
        if (aim > 0) detection[k] = aim <= 2 ? 0 : 2;
        if (detection[k] == 0) length[k] += 150;
        total += inner[k] + rejects[k] + 1;
      end
      wait_settled();
      cursor = fresh_start(260 + 6 * total);

      for (int k = 0; k < outers; k++) begin
        int index;
        int made_rejects;
        logic [31:0] e;
        logic [31:0] start;
        logic [31:0] last;
        // a detected outer entry carries one of the shortest bursts, 294 to 326 samples
        e = cursor + length[k];
        if (detection[k] < 2) stage(cursor, length[k], 256, $urandom_range(9, 11), 0, outer_of[k]);
        else stage_valid(cursor, length[k], 0, outer_of[k]);
        if (detection[k] == 0) plan_detection(outer_of[k], cursor + $urandom_range(0, length[k] - QUIET_RUN - 10));
        if (detection[k] == 1) plan_detection(outer_of[k], e - $urandom_range(1, 3));
        made_rejects = 0;
        nested_first[k] = staged;
        for (int n = 0; n < inner[k]; n++) begin
          while (made_rejects < rejects[k] && (made_rejects + 1) * inner[k] <= n * (rejects[k] + 1)) begin
            stage_rejected(cursor + 1 + n, index);
            made_rejects++;
          end
          start = cursor + 1 + 32'(n * (length[k] - 2) / inner[k]);
          if ($urandom_range(0, 9) < 6) begin
            last = e - $urandom_range(0, 2);
            if (!later(last, start)) last = start + 1;
          end else last = start + $urandom_range(1, e - start);
          stage_valid(start, last - start, 0, index);
        end
        while (made_rejects < rejects[k]) begin
          stage_rejected(e - 1, index);
          made_rejects++;
        end
        nested_last[k] = staged;
        cursor = e;
      end
      stage_valid(cursor, $urandom_range(1, 40), 0, outer_of[outers]);

      // an entry at the end of an outer aperture is claimed unless a detection lies ahead of it
      detected_ahead = 0;
      for (int k = 0; k < outers; k++) begin
        detected_ahead |= entry_detect[outer_of[k]];
        if (!detected_ahead) claim(outer_of[k + 1]);
      end
      commit();
      for (int n = 0; n < claim_count; n++)
        if (later(det_search_time + 192, entry_start[claims[n]]))
          fail($sformatf("random nested chain: slot %0d committed %0d samples before its START", claims[n] % 64,
                         entry_start[claims[n]] - det_search_time));
      wait_settled();

      for (int n = 0; n < claim_count; n++) check_claim(claims[n], "random nested chain");
      claim_count = 0;
      detected_ahead = 0;
      for (int k = 0; k < outers; k++) begin
        detected_ahead |= entry_left_early[outer_of[k]];
        if (!detected_ahead)
          for (int index = nested_first[k]; index < nested_last[k]; index++)
            if (entry_reason[index] == 0) expect_passed_unarmed(index);
      end
      if (aim > 0) aimed++;
      else made += total;
    end
    wait_settled();
    stream = 0;
  endtask

  // what each random phase produced
  int phase_counts[3][8];
  int phase_from[8];
  string phase_names[3] = '{"random traffic", "random stream traffic", "random nested chains"};

  task automatic random_phase(input int phase);
    int now[8];
    now = '{retired_armed, retired_open, several_clocks, late_passed, shadowed, drops, early_detections, claims_met};
    if (phase > 0) begin
      for (int n = 0; n < 8; n++) phase_counts[phase - 1][n] = now[n] - phase_from[n];
      $display("%s: %0d entries resolved as passed with an entry armed, %0d with none armed, %0d clocks with two or more, %0d late rejections of passed entries",
               phase_names[phase - 1], phase_counts[phase - 1][0], phase_counts[phase - 1][1],
               phase_counts[phase - 1][2], phase_counts[phase - 1][3]);
      $display("%s: %0d entries shadowed, %0d drops, %0d detections before the aperture's end, %0d entries offered in time at an aperture's end",
               phase_names[phase - 1], phase_counts[phase - 1][4], phase_counts[phase - 1][5],
               phase_counts[phase - 1][6], phase_counts[phase - 1][7]);
    end
    phase_from = now;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    enable_held = $test$plusargs("enable_held");
    process::self().srandom(seed);
    do_reset();
    plan_time = 32'h0010_0000;
    set_detector(plan_time, plan_time, 0);
    set_enable(1);

    if (enable_held) begin
      held_turns_late(1);
      held_turns_late(2);
      held_turns_late(3);
      held_turns_late(4);
    end else begin
      // chains behind a long first search, and from an empty queue
      chain(16, 60);
      chain(12, 6);
      chain(20, 40);
      chain_with_rejects();
      chain_with_rejects();
      late_entries();
      enable_toggles();
      nested_entries();
      reset_with_entries();
      random_phase(0);
      random_traffic(RANDOM_ENTRIES);
      random_phase(1);
      random_stream(STREAM_ENTRIES);
      random_phase(2);
      random_nested(NESTED_ENTRIES);
      random_phase(3);

      // last, so that the random phases draw as before
      result_and_release();
    end

    $display("%0d reads for the checks, %0d clocks without a read excused by a host write or an occupancy read",
             reads, excused_reads);
    $display("%0d takes, %0d offers required in the clock after a take, %0d of them made then",
             takes, required_after_take, met_after_take);
    $display("%0d offers required in the fifth clock after the read, %0d in the clock ENABLE was set",
             required_after_checks, required_at_enable);
    $display("%0d check rejections, %0d late rejections, %0d of them in a clock fixed by a result",
             check_rejections, late_rejections, exact_late_rejections);
    $display("%0d offers required in the clock after a late rejection", required_after_late);
    $display("%0d ENABLE clears, %0d with an offered entry at the head, %0d such entries armed while ENABLE was 0",
             enable_clears, held_at_clear, held_takes);
    $display("%0d clocks with that entry late while ENABLE was 0, %0d such entries armed after turning late",
             held_late_clocks, held_late_takes);
    $display("%0d entries resolved as passed with an entry armed, %0d with the bound open and none armed",
             retired_armed, retired_open);
    $display("%0d of them in the fifth clock after the read, %0d at place 1, %0d at place 2, %0d at place 3",
             retired_on_arrival, retired_place[1], retired_place[2], retired_place[3]);
    $display("%0d clocks resolving two or more", several_clocks);
    $display("%0d late rejections of entries whose aperture had passed, %0d offers required in the clock after a resolution",
             late_passed, required_after_retire);
    $display("%0d entries shadowed, resolved %0d with the armed entry, %0d with a waiting entry, %0d after the entry they follow left",
             shadowed, shadows_armed, shadows_waiting, shadows_left);
    $display("%0d offers required in the clock after the entries shadowed by the armed entry were resolved",
             required_after_shadows);
    $display("%0d drops, %0d after a detection, %0d after a capture end, %0d after a late rejection, %0d after another result",
             drops, drop_causes[BY_DETECTION], drop_causes[BY_CAPTURE], drop_causes[BY_LATE], drop_causes[BY_RESULT]);
    $display("%0d entries dropped, %0d reads of entries read before, %0d rejected or resolved entries whose read was skipped, %0d reads of the old checks after a drop",
             dropped_entries, reread_entries, passed_over, stale_reads);
    $display("%0d offers required in the sixth clock after a drop, %0d entries read again offered before their first candidate",
             required_after_drop, rereads_in_time);
    $display("%0d detections, %0d before the aperture's end, %0d capture ends, %0d entries offered in time at an aperture's end",
             detections, early_detections, captures, claims_met);
    if (enable_held) begin
      if (held_late_takes < 1) fail("no entry held over the clear of ENABLE was armed after turning late");
      if (late_rejections < 1) fail("no late rejection after ENABLE returned");
    end else begin
      if (required_after_take < 150) fail($sformatf("only %0d offers required in the clock after a take",
                                                    required_after_take));
      if (required_after_checks < 20) fail($sformatf("only %0d offers required after the read",
                                                     required_after_checks));
      if (late_rejections < 20) fail($sformatf("only %0d late rejections", late_rejections));
      if (exact_late_rejections < 10) fail($sformatf("only %0d late rejections in a clock fixed by a result",
                                                     exact_late_rejections));
      if (check_rejections < 30) fail($sformatf("only %0d check rejections", check_rejections));
      if (required_after_late < 10) fail($sformatf("only %0d offers required after late rejections",
                                                   required_after_late));
      if (required_at_enable < 2) fail($sformatf("only %0d offers required at ENABLE", required_at_enable));
      if (held_takes < 1) fail("no entry held over the clear of ENABLE was armed while ENABLE was 0");
      if (retired_place[2] < 3) fail($sformatf("only %0d entries resolved as passed at place 2", retired_place[2]));
      if (retired_place[3] < 1) fail("no entry resolved as passed at place 3");
      if (required_after_retire < 10) fail($sformatf("only %0d offers required after a resolution as passed",
                                                     required_after_retire));
      if (shadows_armed < 5) fail($sformatf("only %0d entries resolved with the armed entry they follow", shadows_armed));
      if (shadows_waiting < 3) fail($sformatf("only %0d entries resolved with the waiting entry they follow",
                                              shadows_waiting));
      if (shadows_left < 2) fail($sformatf("only %0d entries resolved after the entry they follow left", shadows_left));
      if (required_after_shadows < 20) fail($sformatf("only %0d offers required after the resolution of shadowed entries",
                                                      required_after_shadows));
      if (drop_causes[BY_DETECTION] < 3) fail($sformatf("only %0d drops after a detection", drop_causes[BY_DETECTION]));
      if (drop_causes[BY_CAPTURE] < 1) fail("no drop after a capture end");
      if (drop_causes[BY_LATE] < 1) fail("no drop after a late rejection");
      if (drop_causes[BY_RESULT] < 2) fail($sformatf("only %0d drops after a result with ENABLE 0 or the bound passed",
                                                     drop_causes[BY_RESULT]));
      if (required_after_drop < 3) fail($sformatf("only %0d offers required in the sixth clock after a drop",
                                                  required_after_drop));
      if (rereads_in_time < 5) fail($sformatf("only %0d entries read again after an early result offered",
                                              rereads_in_time));
      if (phase_counts[2][4] < 100) fail($sformatf("%s: only %0d entries shadowed", phase_names[2], phase_counts[2][4]));
      if (phase_counts[2][6] < 2) fail($sformatf("%s: only %0d detections before the aperture's end", phase_names[2],
                                                 phase_counts[2][6]));
      if (phase_counts[2][7] < 5) fail($sformatf("%s: only %0d entries offered in time at an aperture's end",
                                                 phase_names[2], phase_counts[2][7]));
      for (int phase = 0; phase < 2; phase++) begin
        if (phase_counts[phase][0] < 3)
          fail($sformatf("%s: only %0d entries resolved as passed with an entry armed", phase_names[phase],
                         phase_counts[phase][0]));
        if (phase_counts[phase][1] < 3)
          fail($sformatf("%s: only %0d entries resolved as passed with none armed", phase_names[phase],
                         phase_counts[phase][1]));
        if (phase_counts[phase][2] < 1)
          fail($sformatf("%s: no clock resolving two or more entries as passed", phase_names[phase]));
        if (phase_counts[phase][3] < 1)
          fail($sformatf("%s: no late rejection of an entry whose aperture had passed", phase_names[phase]));
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $display("%0d checks failed", errors);
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (2000000) @(posedge clk);
    $error("watchdog");
    $display("TEST FAILED");
    $finish;
  end
endmodule

// mirrors the entry word port of the plan into the testbench
module tb_plan_arming_probe (
    input logic host_wr_en,
    input logic val_rd_req,
    input logic val_rd_grant,
    input logic [5:0] val_rd_slot,
    input logic scan_rd_req,
    input logic scan_rd_grant
);
  always @* begin
    tb_plan_arming.probe_read = val_rd_req && val_rd_grant;
    tb_plan_arming.probe_read_slot = val_rd_slot;
    tb_plan_arming.probe_scan_request = scan_rd_req;
    tb_plan_arming.probe_scan_grant = scan_rd_grant;
    tb_plan_arming.probe_host_write = host_wr_en;
  end
endmodule
