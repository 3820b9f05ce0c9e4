module erh_plan_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [  6:0] ring_prod,
    input logic [  6:0] ring_cons,
    input logic         plan_arm_valid,
    input logic         det_arm_ready,
    input logic [  5:0] plan_arm_slot,
    input logic [ 31:0] plan_arm_start,
    input logic [ 15:0] plan_arm_length,
    input logic [  3:0] plan_arm_modcod,
    input logic [  4:0] plan_arm_size,
    input logic [ 15:0] plan_arm_burst_len,
    input logic         det_res_valid,
    input logic [  5:0] det_res_slot,
    input logic         plan_rec_valid,
    input logic         out_rec_ready,
    input logic [160:0] plan_rec,
    input logic         out_done_valid,
    input logic [  5:0] out_done_slot,
    input logic [  2:0] out_done_outcome,
    input logic         det_floor_time_valid,
    input logic         plan_occupied,
    input logic         plan_agc_hold
);

  `include "erh_defs.vh"

  logic [6:0] next_record;
  logic       armed;
  logic [5:0] armed_slot;

  wire  [6:0] pending = ring_prod - ring_cons;
  wire  [5:0] record_slot = plan_rec[ERH_REC_SLOT_LSB+:ERH_SLOT_WIDTH];
  wire  [2:0] record_outcome = plan_rec[ERH_REC_OUTCOME_LSB+:ERH_OUTCOME_WIDTH];
  wire  [6:0] records_ahead = next_record - ring_cons;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_record <= 7'd0;
      armed <= 1'b0;
      armed_slot <= 6'd0;
    end else begin
      if (plan_rec_valid && out_rec_ready) next_record <= next_record + 7'd1;
      if (plan_arm_valid && det_arm_ready) begin
        armed <= 1'b1;
        armed_slot <= plan_arm_slot;
      end else if (det_res_valid) begin
        armed <= 1'b0;
      end
    end
  end

  // ring indices
  assert property (@(posedge clk) disable iff (!rst_n) pending <= 7'd64)
  else $error("PLAN_PROD ahead of PLAN_CONS by more than 64");

  assert property (@(posedge clk) disable iff (!rst_n) records_ahead <= pending)
  else $error("record released for an entry that is not committed");

  assert property (@(posedge clk) disable iff (!rst_n) out_done_valid |-> pending != 7'd0)
  else $error("report finished with an empty ring");

  // one report per entry in ring order
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_rec_valid |-> record_slot == next_record[5:0])
  else $error("record out of ring order");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_done_valid |-> out_done_slot == ring_cons[5:0])
  else $error("report finished out of ring order");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_done_valid |-> out_done_outcome <= ERH_OUTCOME_REJECTED)
  else $error("report finished with an internal outcome");

  assert property (@(posedge clk) disable iff (!rst_n)
      plan_rec_valid |-> record_outcome != 3'd6 && record_outcome != ERH_OUTCOME_DECODED &&
      record_outcome != ERH_OUTCOME_CRC_FAILED)
  else $error("record released with an outcome the plan never writes");

  assert property (@(posedge clk) disable iff (!rst_n)
      plan_rec_valid && !out_rec_ready |=> plan_rec_valid && $stable(
      plan_rec
  ))
  else $error("record changed before it was taken");

  // floor query answers move only two clocks after a query
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {plan_occupied, plan_agc_hold}
  ) |-> $past(
      det_floor_time_valid, 2
  ))
  else $error("occupancy or AGC hold answer changed without a query two clocks before");

  // handshakes
  plan_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> plan_arm_valid !== 1'b1 && plan_rec_valid !== 1'b1)
  else $error("entry offered or record released in reset");

  // An offered entry may be withdrawn without a take, because it can turn late while it waits.
  plan_arm_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_arm_valid && !det_arm_ready |=> !plan_arm_valid || ($stable(
      plan_arm_slot
  ) && $stable(
      plan_arm_start
  ) && $stable(
      plan_arm_length
  ) && $stable(
      plan_arm_modcod
  ) && $stable(
      plan_arm_size
  ) && $stable(
      plan_arm_burst_len
  )))
  else $error("offered entry changed before it was taken");

  // one armed entry at a time, resolved in issue order
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_arm_valid && det_arm_ready |-> !armed || det_res_valid)
  else $error("entry armed while another is armed");

  assert property (@(posedge clk) disable iff (!rst_n)
      det_res_valid |-> armed && det_res_slot == armed_slot)
  else $error("detector resolved an entry that is not armed");

  assert property (@(posedge clk) disable iff (!rst_n)
      plan_arm_valid |-> ((plan_arm_slot - ring_cons[5:0]) & 6'h3f) < pending[5:0] || pending == 7'd64)
  else $error("armed entry is not committed");

endmodule

module erh_plan_ring_checker #(
    parameter int QUEUE_DEPTH = 3
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      cfg_enable,
    input logic [               6:0] prod,
    input logic [               6:0] cons,
    input logic                      host_prod_wr_en,
    input logic [               6:0] host_prod_wr_value,
    input logic                      host_prod_wr_ok,
    input logic [               6:0] issue_ptr,
    input logic                      val_take,
    input logic                      val_s0,
    input logic                      val_s1,
    input logic                      val_s2,
    input logic                      val_s3,
    input logic                      val_redo_s0,
    input logic                      val_redo_s1,
    input logic                      val_redo_s2,
    input logic                      val_redo_s3,
    input logic [               6:0] val_ptr_s0,
    input logic [               6:0] val_ptr_s1,
    input logic [               6:0] val_ptr_s2,
    input logic [               6:0] val_ptr_s3,
    input logic                      val_modcod_bad_s2,
    input logic                      val_size_unlisted_s2,
    input logic                      val_size_above_s2,
    input logic                      val_aplen_zero_s2,
    input logic                      val_aplen_long_s2,
    input logic                      val_order_bad_s2,
    input logic                      val_redo_open_s2,
    input logic                      val_redo_open_s3,
    input logic                      val_pass_s2,
    input logic                      val_pass_s3,
    input logic                      val_reject_s3,
    input logic                      val_shadow_s3,
    input logic [               5:0] val_slot_s3,
    input logic [               3:0] val_reason_s3,
    input logic [              31:0] val_start_s3,
    input logic [              15:0] val_aplen_s3,
    input logic [              31:0] val_end_s3,
    input logic [              31:0] order_start,
    input logic [   QUEUE_DEPTH-1:0] queue_valid,
    input logic [ QUEUE_DEPTH*7-1:0] queue_ptr,
    input logic [ QUEUE_DEPTH*6-1:0] queue_slot,
    input logic [QUEUE_DEPTH*32-1:0] queue_start,
    input logic [QUEUE_DEPTH*32-1:0] queue_end,
    input logic [QUEUE_DEPTH*16-1:0] queue_length,
    input logic [   QUEUE_DEPTH-1:0] queue_over,
    input logic [   QUEUE_DEPTH-1:0] queue_retire,
    input logic [   QUEUE_DEPTH-1:0] queue_leave,
    input logic                      bound_open_s1,
    input logic                      arm_passed,
    input logic                      arm_late,
    input logic                      arm_take,
    input logic                      arm_reject_late,
    input logic                      det_armed,
    input logic                      det_arm_ready,
    input logic                      det_res_valid,
    input logic [               5:0] det_res_slot,
    input logic                      det_res_detected,
    input logic [              31:0] det_search_time,
    input logic                      sync_drop_valid,
    input logic [               5:0] sync_drop_slot,
    input logic                      llr_res_valid,
    input logic [               5:0] llr_res_slot,
    input logic                      llr_res_truncated,
    input logic                      plan_arm_valid,
    input logic [               5:0] plan_arm_slot,
    input logic [              63:0] shadow,
    input logic [              63:0] shadow_hit,
    input logic                      shadow_now_valid,
    input logic [               5:0] shadow_now_slot,
    input logic [   QUEUE_DEPTH-1:0] shadow_place,
    input logic                      shadow_armed,
    input logic                      shadow_armed_resolve,
    input logic                      rewind,
    input logic                      arm_held,
    input logic [               6:0] arm_ptr,
    input logic [              31:0] arm_end,
    input logic                      arm_over,
    input logic [              63:0] rec_resolved,
    input logic [               2:0] rec_outcome         [0:63],
    input logic [               3:0] rec_reason          [0:63],
    input logic                      release_take,
    input logic [               5:0] release_slot,
    input logic                      scan_rd_req,
    input logic                      scan_rd_grant,
    input logic                      host_wr_en,
    input logic                      host_rd_en
);

  `include "erh_defs.vh"

  localparam int SLOTS = 64;

  function automatic logic later(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] difference;
    difference = a - b;
    return difference != 32'd0 && !difference[31];
  endfunction

  // a not before the end of an aperture
  function automatic logic over(input logic [31:0] a, input logic [31:0] end_time);
    logic [31:0] difference;
    difference = a - end_time;
    return !difference[31];
  endfunction

  // ring pointer a lies after b, within one ring
  function automatic logic after(input logic [6:0] a, input logic [6:0] b);
    logic [6:0] difference;
    difference = a - b;
    return difference != 7'd0 && difference <= 7'd64;
  endfunction

  function automatic int places(input logic [QUEUE_DEPTH-1:0] valid);
    return $countones(valid);
  endfunction

  function automatic logic [6:0] place_ptr(input logic [QUEUE_DEPTH*7-1:0] ptrs, input int place);
    return ptrs[7*place+:7];
  endfunction

  // slot committed by a PLAN_PROD write in this clock
  function automatic logic prod_written(input int slot);
    return host_prod_wr_en && host_prod_wr_ok &&
        ({1'b0, 6'(6'(slot) - prod[5:0])} < 7'(host_prod_wr_value - prod));
  endfunction

  // reads and the stages of the checks
  logic        started;
  logic [31:0] search_before;
  logic [ 6:0] next_read;
  logic [ 6:0] frontier;
  logic        stage_valid   [0:3];
  logic [ 6:0] stage_ptr     [0:3];
  logic        stage_redo    [0:3];
  logic        stage_open    [2:3];

  // entries waiting in the queue
  logic [ 6:0] waiting_ptr   [0:QUEUE_DEPTH];
  logic [31:0] waiting_end   [0:QUEUE_DEPTH];
  int          waiting_count;

  // entry last taken or rejected as late at the head
  logic        armed;
  logic [ 6:0] armed_ptr;
  logic [31:0] armed_end;

  // shadowed entries and the entry each one follows
  logic [SLOTS-1:0] shadowed;
  logic [      6:0] leader       [0:SLOTS-1];

  // entry shadowed by the armed entry as its group resolves, resolved one clock later
  logic             late_member;
  logic [      6:0] late_member_ptr;

  // outcomes since the last commit, and records not yet released
  logic [SLOTS-1:0] done;
  logic [SLOTS-1:0] detected;
  logic [SLOTS-1:0] record_open;
  logic [      2:0] outcome      [0:SLOTS-1];
  logic [      3:0] reason       [0:SLOTS-1];

  wire  [      6:0] pending = prod - cons;
  wire  [     31:0] end_s3 = val_start_s3 + 32'(val_aplen_s3);
  wire              taken_now = plan_arm_valid && det_arm_ready;
  wire              first_s3 = val_s3 && !val_redo_s3;
  wire              checks_failed_s2 = val_modcod_bad_s2 || val_size_unlisted_s2 || val_size_above_s2 ||
      val_aplen_zero_s2 || val_aplen_long_s2 || val_order_bad_s2;

  // An entry read again is open while it is committed and has no outcome. The ring judges it at
  // s1, and nothing can resolve it between s1 and s3 because it is held nowhere else.
  wire              reread_open_s1 = 7'(stage_ptr[1] - cons) < pending && !done[stage_ptr[1][5:0]] &&
      !detected[stage_ptr[1][5:0]];

  logic [SLOTS-1:0] armed_members;
  logic [SLOTS-1:0] place_members [0:QUEUE_DEPTH-1];
  logic             armed_group;
  logic             armed_group_resolve;
  logic             expect_rewind;
  logic             tail_valid;
  logic [      6:0] tail_ptr;
  logic [     31:0] tail_end;
  logic             follow_valid;
  logic [      6:0] follow_ptr;
  logic [     31:0] follow_end;
  logic             expect_shadow;
  logic             expect_shadow_now;
  logic             appended;
  int               stay_count;
  logic [SLOTS-1:0] group_resolved;
  logic [SLOTS-1:0] shadow_resolved;
  logic [SLOTS-1:0] resolve_event;
  logic [      2:0] event_count  [0:SLOTS-1];
  logic [      2:0] event_outcome[0:SLOTS-1];
  logic [      3:0] event_reason [0:SLOTS-1];

  // groups, the entry a passing entry follows, and the outcomes of this clock
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      armed_members[slot] = shadowed[slot] && leader[slot] == armed_ptr;
      for (int place = 0; place < QUEUE_DEPTH; place++)
        place_members[place][slot] = place < waiting_count && shadowed[slot] && leader[slot] == waiting_ptr[place];
    end
    armed_group = armed_members != '0;
    armed_group_resolve = armed_group && arm_over && cfg_enable && (det_armed || bound_open_s1);
    expect_rewind = armed_group && cfg_enable && !det_armed && !armed_group_resolve;

    tail_valid = 1'b0;
    tail_ptr = 7'd0;
    tail_end = 32'd0;
    stay_count = 0;
    for (int place = 0; place < QUEUE_DEPTH; place++) begin
      if (place < waiting_count && !queue_leave[place] && !expect_rewind) begin
        tail_valid = 1'b1;
        tail_ptr = waiting_ptr[place];
        tail_end = waiting_end[place];
        stay_count++;
      end
    end

    // An entry that joins the armed group in the clock the group resolves takes no place and gets
    // no shadow bit. It is resolved in the next clock instead.
    follow_valid = 1'b1;
    if (tail_valid) begin
      follow_ptr = tail_ptr;
      follow_end = tail_end;
    end else if (taken_now) begin
      follow_ptr = waiting_ptr[0];
      follow_end = waiting_end[0];
    end else begin
      follow_ptr = armed_ptr;
      follow_end = armed_end;
      follow_valid = armed && !det_res_valid;
    end
    expect_shadow = val_pass_s3 && !expect_rewind && follow_valid && !later(end_s3, follow_end);
    expect_shadow_now = expect_shadow && !tail_valid && armed_group_resolve;
    appended = val_pass_s3 && !expect_rewind && !expect_shadow;

    for (int slot = 0; slot < SLOTS; slot++) begin
      group_resolved[slot] = !expect_rewind && armed_group_resolve && armed_members[slot];
      for (int place = 0; place < QUEUE_DEPTH; place++)
        if (queue_retire[place] && place_members[place][slot] && !expect_rewind) group_resolved[slot] = 1'b1;
      shadow_resolved[slot] = group_resolved[slot] || (late_member && late_member_ptr[5:0] == 6'(slot));
    end

    for (int slot = 0; slot < SLOTS; slot++) begin
      event_count[slot] = 3'd0;
      event_outcome[slot] = ERH_OUTCOME_NOT_DETECTED;
      event_reason[slot] = ERH_REASON_NONE;
      if (val_reject_s3 && val_slot_s3 == 6'(slot)) begin
        event_count[slot]++;
        event_outcome[slot] = ERH_OUTCOME_REJECTED;
        event_reason[slot] = val_reason_s3;
      end
      if (arm_reject_late && queue_slot[5:0] == 6'(slot)) begin
        event_count[slot]++;
        event_outcome[slot] = ERH_OUTCOME_REJECTED;
        event_reason[slot] = ERH_REASON_LATE;
      end
      for (int place = 0; place < QUEUE_DEPTH; place++)
        if (queue_retire[place] && queue_slot[6*place+:6] == 6'(slot)) event_count[slot]++;
      if (shadow_resolved[slot]) event_count[slot]++;
      if (det_res_valid && !det_res_detected && det_res_slot == 6'(slot)) event_count[slot]++;
      if (sync_drop_valid && sync_drop_slot == 6'(slot)) begin
        event_count[slot]++;
        event_outcome[slot] = ERH_OUTCOME_DROPPED;
      end
      if (llr_res_valid && llr_res_slot == 6'(slot)) begin
        event_count[slot]++;
        event_outcome[slot] = llr_res_truncated ? ERH_OUTCOME_TRUNCATED : ERH_OUTCOME_BANKED;
      end
      resolve_event[slot] = event_count[slot] != 3'd0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      search_before <= 32'd0;
      next_read <= 7'd0;
      frontier <= 7'd0;
      for (int stage = 0; stage < 4; stage++) begin
        stage_valid[stage] <= 1'b0;
        stage_ptr[stage] <= 7'd0;
        stage_redo[stage] <= 1'b0;
      end
      waiting_count <= 0;
      armed <= 1'b0;
      armed_ptr <= 7'd0;
      armed_end <= 32'd0;
      shadowed <= '0;
      late_member <= 1'b0;
      late_member_ptr <= 7'd0;
      for (int stage = 2; stage < 4; stage++) stage_open[stage] <= 1'b0;
      done <= '0;
      detected <= '0;
      record_open <= '0;
    end else begin
      int count;
      started <= 1'b1;
      search_before <= det_search_time;

      // reads and stages
      if (stage_valid[3] && !stage_redo[3]) frontier <= stage_ptr[3] + 7'd1;
      if (expect_rewind) begin
        next_read <= armed_ptr + 7'd1;
        for (int stage = 0; stage < 4; stage++) stage_valid[stage] <= 1'b0;
      end else begin
        for (int stage = 1; stage < 4; stage++) begin
          stage_valid[stage] <= stage_valid[stage-1];
          stage_ptr[stage] <= stage_ptr[stage-1];
          stage_redo[stage] <= stage_redo[stage-1];
        end
        stage_valid[0] <= val_take;
        stage_ptr[0] <= next_read;
        stage_redo[0] <= after(frontier, next_read);
        if (val_take) next_read <= next_read + 7'd1;
        stage_open[2] <= reread_open_s1;
        stage_open[3] <= stage_open[2];
      end

      // queue
      count = 0;
      for (int place = 0; place < QUEUE_DEPTH; place++) begin
        if (place < waiting_count && !queue_leave[place] && !expect_rewind) begin
          waiting_ptr[count] <= waiting_ptr[place];
          waiting_end[count] <= waiting_end[place];
          count++;
        end
      end
      if (appended) begin
        waiting_ptr[count] <= stage_ptr[3];
        waiting_end[count] <= end_s3;
        count++;
      end
      waiting_count <= count;

      // head
      if (taken_now || arm_reject_late) begin
        armed_ptr <= waiting_ptr[0];
        armed_end <= waiting_end[0];
      end
      if (taken_now) armed <= 1'b1;
      else if (det_res_valid) armed <= 1'b0;

      // shadows
      for (int slot = 0; slot < SLOTS; slot++)
        if (expect_rewind || shadow_resolved[slot]) shadowed[slot] <= 1'b0;
      if (expect_shadow && !expect_shadow_now) begin
        shadowed[val_slot_s3] <= 1'b1;
        leader[val_slot_s3] <= follow_ptr;
      end
      late_member <= expect_shadow_now;
      late_member_ptr <= stage_ptr[3];

      // outcomes and records
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (prod_written(slot)) begin
          done[slot] <= 1'b0;
        end else if (resolve_event[slot]) begin
          done[slot] <= 1'b1;
          outcome[slot] <= event_outcome[slot];
          reason[slot] <= event_reason[slot];
        end
        if (resolve_event[slot]) record_open[slot] <= 1'b1;
        else if (release_take && release_slot == 6'(slot)) record_open[slot] <= 1'b0;
        if (det_res_valid && det_res_detected && det_res_slot == 6'(slot)) detected[slot] <= 1'b1;
        else if ((sync_drop_valid && sync_drop_slot == 6'(slot)) || (llr_res_valid && llr_res_slot == 6'(slot)))
          detected[slot] <= 1'b0;
      end
    end
  end

  wire [3:0] claimed = 4'(places(
      queue_valid
  )) + 4'(val_s0) + 4'(val_s1) + 4'(val_pass_s2) + 4'(val_pass_s3);

  // Reads go in ring order, after a rewind from the entry after the armed one. An entry read again
  // may already have been released, so only a first read must be of a committed entry.
  ring_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      val_take |-> issue_ptr == next_read && cfg_enable && !rewind &&
      (after(frontier, issue_ptr) || 7'(issue_ptr - cons) < pending))
  else
    $error(
        "plan ring: read of entry %0d, %0d expected next in ring order", $sampled(issue_ptr), $sampled(next_read)
    );

  ring_claims :
  assert property (@(posedge clk) disable iff (!rst_n) claimed <= 4'(QUEUE_DEPTH))
  else $error("plan ring: more entries queued or in the checks than the queue holds");

  ring_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) val_take |-> claimed < 4'(QUEUE_DEPTH))
  else $error("plan ring: entry read with no free place");

  ring_claim_s2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      val_pass_s2 == (val_s2 && (val_redo_s2 ? stage_open[2] : !checks_failed_s2)))
  else $error("plan ring: entry in the checks claims a place against the rule");

  ring_reread_open_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(val_s2 && val_redo_s2) || val_redo_open_s2 == stage_open[2]) &&
      (!(val_s3 && val_redo_s3) || val_redo_open_s3 == stage_open[3]))
  else
    $error(
        "plan ring: open flag of entry %0d read again is %0d at s2 and %0d at s3",
        $sampled(val_s3 ? val_ptr_s3 : val_ptr_s2),
        $sampled(val_redo_open_s2),
        $sampled(val_redo_open_s3)
    );

  for (genvar stage = 0; stage < 4; stage++) begin : g_stage
    wire       valid = stage == 0 ? val_s0 : stage == 1 ? val_s1 : stage == 2 ? val_s2 : val_s3;
    wire       redo = stage == 0 ? val_redo_s0 : stage == 1 ? val_redo_s1 : stage == 2 ? val_redo_s2 : val_redo_s3;
    wire [6:0] ptr = stage == 0 ? val_ptr_s0 : stage == 1 ? val_ptr_s1 : stage == 2 ? val_ptr_s2 : val_ptr_s3;

    ring_stage_model :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid == stage_valid[stage] && (!valid || (ptr == stage_ptr[stage] && redo == stage_redo[stage])))
    else
      $error(
          "plan ring: stage %0d holds entry %0d read again %0d, %0d read again %0d expected",
          stage,
          $sampled(ptr),
          $sampled(redo),
          $sampled(stage_ptr[stage]),
          $sampled(stage_redo[stage])
      );
  end

  // every entry is checked once, except those read again after a rewind
  ring_checked_once :
  assert property (@(posedge clk) disable iff (!rst_n) first_s3 |-> val_ptr_s3 == frontier)
  else
    $error(
        "plan ring: entry %0d checked, %0d is the first not yet checked", $sampled(val_ptr_s3), $sampled(frontier)
    );

  ring_check_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_s3 |-> val_pass_s3 == (val_reason_s3 == ERH_REASON_NONE) && val_reject_s3 == !val_pass_s3)
  else $error("plan ring: check outcome does not follow the reason");

  // an entry read again passes unless it had an outcome or had left the ring when it was at s1
  ring_reread_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      val_s3 && val_redo_s3 |-> !val_reject_s3 && val_pass_s3 == stage_open[3])
  else
    $error(
        "plan ring: entry %0d read again %0s",
        $sampled(val_ptr_s3),
        $sampled(stage_open[3]) ? "dropped" : "passes with an outcome or after its report"
    );

  ring_reread_no_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && !$stable(order_start) |-> $past(first_s3 && val_reason_s3 == ERH_REASON_NONE) &&
      order_start == $past(val_start_s3))
  else $error("plan ring: reference start moved by an entry that did not pass its first check");

  ring_end_s3 :
  assert property (@(posedge clk) disable iff (!rst_n) val_s3 |-> val_end_s3 == end_s3)
  else $error("plan ring: aperture end of the checked entry is not START + APLEN");

  // the queue: in ring order, nothing lost, duplicated or reordered
  ring_queue_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((queue_valid + 1'b1) & queue_valid) == '0)
  else $error("plan ring: gap in the queue");

  ring_queue_model :
  assert property (@(posedge clk) disable iff (!rst_n) places(queue_valid) == waiting_count)
  else
    $error(
        "plan ring: %0d entries queued, %0d expected", places($sampled(queue_valid)), $sampled(waiting_count)
    );

  for (genvar place = 0; place < QUEUE_DEPTH; place++) begin : g_place
    ring_queue_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_valid[place] |-> queue_ptr[7*place+:7] == waiting_ptr[place] &&
        queue_slot[6*place+:6] == waiting_ptr[place][5:0] && queue_end[32*place+:32] == waiting_end[place])
    else
      $error(
          "plan ring: place %0d holds entry %0d, %0d expected",
          place,
          $sampled(queue_ptr[7*place+:7]),
          $sampled(waiting_ptr[place])
      );

    if (place > 0) begin : g_rise
      ring_queue_ends_rise :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_valid[place] |-> later(queue_end[32*place+:32], queue_end[32*place-32+:32]))
      else $error("plan ring: aperture end at place %0d not later than at the place ahead", place);
    end

    // An entry that passes in the clock of the armed entry's result or after it follows no entry,
    // so it can end first. It must then be resolved no later than the shadowed entries.
    ring_queue_after_armed :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_armed && queue_valid[place] |-> later(queue_end[32*place+:32], arm_end) ||
        (!det_armed && (!shadow_armed_resolve || queue_retire[place])))
    else $error("plan ring: place %0d waits behind shadowed entries of an armed entry that ends later", place);
  end

  ring_leave_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_leave & ~queue_valid) == '0 && queue_leave[0] == (arm_take || arm_reject_late || queue_retire[0]) &&
      $onehot0({arm_take, arm_reject_late, queue_retire[0]}) && (queue_leave[QUEUE_DEPTH-1:1] == queue_retire[QUEUE_DEPTH-1:1]))
  else $error("plan ring: an empty place leaves, or the head leaves two ways at once");

  ring_pass_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) appended |-> stay_count < QUEUE_DEPTH)
  else $error("plan ring: entry passed with no free place");

  // a waiting entry whose aperture has passed is resolved while an entry is armed or while it is not late
  for (genvar place = 0; place < QUEUE_DEPTH; place++) begin : g_over
    ring_over_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        started && queue_valid[place] |-> queue_over[place] == over(
        search_before, queue_start[32*place+:32] + 32'(queue_length[16*place+:16])
    ))
    else $error("plan ring: place %0d judged passed on a flag that is not its own", place);

    ring_retire_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_retire[place] == (queue_valid[place] && queue_over[place] && cfg_enable && (det_armed || bound_open_s1) &&
                                (place == 0 || queue_retire[place == 0 ? 0 : place-1])))
    else $error("plan ring: place %0d resolved against the rule, or left waiting with its aperture passed", place);

    ring_retire_recorded :
    assert property (@(posedge clk) disable iff (!rst_n) queue_retire[place] |=> rec_resolved[$past(
        queue_slot[6*place+:6]
    )] && rec_outcome[$past(
        queue_slot[6*place+:6]
    )] == ERH_OUTCOME_NOT_DETECTED && rec_reason[$past(
        queue_slot[6*place+:6]
    )] == ERH_REASON_NONE)
    else $error("plan ring: passed entry at place %0d resolved without its record", place);
  end

  // ends rise along the queue, so the places resolved in one clock are the first ones
  ring_retire_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) ((queue_retire + 1'b1) & queue_retire) == '0)
  else $error("plan ring: a place resolved behind one that stays");

  ring_retire_armed_group :
  assert property (@(posedge clk) disable iff (!rst_n) queue_retire != '0 && shadow_armed |-> shadow_armed_resolve)
  else $error("plan ring: place resolved while the entries shadowed by the armed entry stay");

  // the head is judged on its own START
  ring_head_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && queue_valid[0] |-> arm_passed == later(
      search_before, queue_start[31:0]
  ))
  else $error("plan ring: head judged late on a flag that is not its own");

  ring_offer_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_arm_valid |-> queue_valid[0] && plan_arm_slot == queue_slot[5:0] && !arm_late && !shadow_armed)
  else $error("plan ring: head offered while late or while shadowed entries of the armed entry wait");

  ring_take :
  assert property (@(posedge clk) disable iff (!rst_n) arm_take == taken_now)
  else $error("plan ring: take does not follow the handshake");

  ring_reject_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_reject_late |-> arm_late && cfg_enable && !det_armed && !shadow_armed)
  else
    $error(
        "plan ring: head rejected as late while an entry is armed or shadowed entries wait, with ENABLE 0 or not late"
    );

  // the next entry is offered in the clock after a take or a rejection unless it is late or held back
  ring_next_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_leave[0] && (stay_count != 0 || appended) && cfg_enable |=>
      queue_valid[0] && (plan_arm_valid || arm_late || queue_retire[0] || shadow_armed || !cfg_enable))
  else $error("plan ring: next entry not offered in the clock after the head left");

  ring_passed_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      appended && !queue_valid[0] |=> queue_valid[0] && queue_ptr[6:0] == $past(
      val_ptr_s3
  ) && (plan_arm_valid || arm_late || queue_retire[0] || shadow_armed || !cfg_enable))
  else $error("plan ring: entry passed into an empty queue and not offered in the next clock");

  // an offer is withdrawn only when the head turns late or passes, also when ENABLE falls
  ring_offer_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_arm_valid && !det_arm_ready |=> plan_arm_valid || arm_late || queue_retire[0])
  else $error("plan ring: offer withdrawn with the head not late");

  // an entry once offered is offered again whenever it is not late, until it leaves the head
  logic ring_offer_owed;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_offer_owed <= 1'b0;
    else if (queue_leave[0] || rewind) ring_offer_owed <= 1'b0;
    else if (plan_arm_valid) ring_offer_owed <= 1'b1;
  end

  ring_offer_owed_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_offer_owed && queue_valid[0] && !arm_late && !queue_retire[0] |-> plan_arm_valid)
  else $error("plan ring: an entry offered before is not offered again once it is no longer late");

  ring_armed_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) arm_take |=> det_armed)
  else $error("plan ring: take without the armed flag");

  ring_arm_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_armed == armed && arm_ptr == armed_ptr && arm_end == armed_end)
  else $error("plan ring: armed entry %0d, %0d expected", $sampled(arm_ptr), $sampled(armed_ptr));

  ring_arm_over_flag :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> arm_over == over(search_before, arm_end))
  else $error("plan ring: armed entry judged passed on a flag that is not its own");

  // shadowed entries
  ring_shadow_rule :
  assert property (@(posedge clk) disable iff (!rst_n) val_shadow_s3 == expect_shadow)
  else
    $error(
        "plan ring: entry %0d ending at %0d %0s behind entry %0d ending at %0d",
        $sampled(val_ptr_s3),
        $sampled(end_s3),
        $sampled(val_shadow_s3) ? "shadowed" : "queued",
        $sampled(follow_ptr),
        $sampled(follow_end)
    );

  ring_shadow_end :
  assert property (@(posedge clk) disable iff (!rst_n) val_shadow_s3 |-> follow_valid && !later(end_s3, follow_end))
  else $error("plan ring: shadowed entry %0d ends after the entry it follows", $sampled(val_ptr_s3));

  ring_shadow_model :
  assert property (@(posedge clk) disable iff (!rst_n) shadow == shadowed && shadow_armed == armed_group)
  else $error("plan ring: shadowed entries %h, %h expected", $sampled(shadow), $sampled(shadowed));

  ring_shadow_hit_model :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_hit == group_resolved)
  else $error("plan ring: shadowed entries %h resolved, %h expected", $sampled(shadow_hit), $sampled(group_resolved));

  ring_shadow_now_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_now_valid == late_member && (!late_member || shadow_now_slot == late_member_ptr[5:0]))
  else
    $error(
        "plan ring: entry %0d shadowed as the armed group resolves is not resolved in the next clock",
        $sampled(late_member_ptr)
    );

  for (genvar place = 0; place < QUEUE_DEPTH; place++) begin : g_group
    ring_group_flag :
    assert property (@(posedge clk) disable iff (!rst_n) shadow_place[place] == (place_members[place] != '0))
    else $error("plan ring: group flag of place %0d does not match its shadowed entries", place);
  end

  ring_armed_resolve_rule :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_armed_resolve == armed_group_resolve)
  else $error("plan ring: entries shadowed by the armed entry resolved against the rule");

  // Every shadowed entry lies in the group of the armed entry, between it and the head, or in the
  // group of a waiting entry, between it and the next place. Each flag has at least one entry.
  logic [SLOTS-1:0] shadow_in_group;
  logic armed_flag_live;
  logic [QUEUE_DEPTH-1:0] place_flag_live;

  always_comb begin
    armed_flag_live = 1'b0;
    place_flag_live = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [6:0] ptr;
      ptr = cons + 7'(6'(6'(slot) - cons[5:0]));
      shadow_in_group[slot] = 1'b0;
      if (shadow[slot]) begin
        if (shadow_armed && after(ptr, arm_ptr) && (!queue_valid[0] || after(place_ptr(queue_ptr, 0), ptr))) begin
          shadow_in_group[slot] = 1'b1;
          armed_flag_live = 1'b1;
        end
        for (int place = 0; place < QUEUE_DEPTH; place++) begin
          if (queue_valid[place] && shadow_place[place] && after(ptr, place_ptr(queue_ptr, place)) &&
              (place == QUEUE_DEPTH - 1 || !queue_valid[place+1] || after(place_ptr(queue_ptr, place + 1), ptr))) begin
            shadow_in_group[slot] = 1'b1;
            place_flag_live[place] = 1'b1;
          end
        end
      end
    end
  end

  ring_shadow_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shadow & ~shadow_in_group) == '0 && (!shadow_armed || armed_flag_live) &&
      (shadow_place & ~place_flag_live) == '0 && (shadow_place & ~queue_valid) == '0)
  else $error("plan ring: shadowed entry outside a live group, or a group flag without entries");

  // rewind
  ring_rewind_rule :
  assert property (@(posedge clk) disable iff (!rst_n) rewind == expect_rewind)
  else $error("plan ring: rewind %0d against the rule", $sampled(rewind));

  ring_rewind_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      rewind |=> !val_s0 && !val_s1 && !val_s2 && !val_s3 && queue_valid == '0 && shadow == '0 && shadow_place == '0 &&
      !shadow_armed && !arm_held && issue_ptr == $past(
      arm_ptr
  ) + 7'd1)
  else $error("plan ring: rewind left checks, places or shadowed entries behind");

  ring_rewind_offered :
  assert property (@(posedge clk) disable iff (!rst_n) rewind |-> !ring_offer_owed)
  else $error("plan ring: rewind dropped an entry that was offered");

  // outcomes: one per entry, and every entry waits somewhere until it has one
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    wire [6:0] offset = {1'b0, 6'(6'(slot) - cons[5:0])};
    wire [6:0] ptr = cons + offset;
    wire in_stage = (stage_valid[0] && stage_ptr[0][5:0] == 6'(slot)) ||
        (stage_valid[1] && stage_ptr[1][5:0] == 6'(slot)) || (stage_valid[2] && stage_ptr[2][5:0] == 6'(slot)) ||
        (stage_valid[3] && stage_ptr[3][5:0] == 6'(slot));
    wire in_queue = (waiting_count > 0 && waiting_ptr[0][5:0] == 6'(slot)) ||
        (waiting_count > 1 && waiting_ptr[1][5:0] == 6'(slot)) ||
        (waiting_count > 2 && waiting_ptr[2][5:0] == 6'(slot));
    wire unread = 7'(ptr - next_read) < 7'(prod - next_read);
    wire held = in_stage || in_queue || shadowed[slot] || (late_member && late_member_ptr[5:0] == 6'(slot)) ||
        (armed && armed_ptr[5:0] == 6'(slot));

    ring_entry_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        offset < pending |-> done[slot] || detected[slot] || held || unread)
    else $error("plan ring: entry %0d lost before its outcome", $sampled(ptr));

    ring_resolved_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        resolve_event[slot] |-> event_count[slot] == 3'd1 && !done[slot] &&
        detected[slot] == ((sync_drop_valid && sync_drop_slot == 6'(slot)) ||
                           (llr_res_valid && llr_res_slot == 6'(slot))))
    else $error("plan ring: entry in slot %0d resolved twice", slot);

    ring_record_model :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_resolved[slot] == record_open[slot] &&
        (!record_open[slot] || (rec_outcome[slot] == outcome[slot] && (outcome[slot] != ERH_OUTCOME_REJECTED ||
                                                                       rec_reason[slot] == reason[slot]))))
    else $error("plan ring: record of slot %0d does not match its outcome", slot);

    ring_shadow_recorded :
    assert property (@(posedge clk) disable iff (!rst_n) shadow_resolved[slot] |=> rec_resolved[slot] &&
        rec_outcome[slot] == ERH_OUTCOME_NOT_DETECTED && rec_reason[slot] == ERH_REASON_NONE)
    else $error("plan ring: shadowed entry in slot %0d resolved without its record", slot);
  end

  // every rejection leaves its record
  ring_check_reject_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) val_reject_s3 |=> rec_resolved[$past(
      val_slot_s3
  )] && rec_outcome[$past(
      val_slot_s3
  )] == ERH_OUTCOME_REJECTED && rec_reason[$past(
      val_slot_s3
  )] == $past(
      val_reason_s3
  ))
  else $error("plan ring: rejection at the checks without its record");

  ring_late_reject_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) arm_reject_late |=> rec_resolved[$past(
      queue_slot[5:0]
  )] && rec_outcome[$past(
      queue_slot[5:0]
  )] == ERH_OUTCOME_REJECTED && rec_reason[$past(
      queue_slot[5:0]
  )] == ERH_REASON_LATE)
  else $error("plan ring: late rejection without its record");

  // the occupancy scan waits at most two clocks for the checks and the report release
  logic host_wr_before;
  wire scan_kept_waiting = scan_rd_req && !scan_rd_grant && !host_wr_en && !host_rd_en && !host_wr_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) host_wr_before <= 1'b0;
    else host_wr_before <= host_wr_en;
  end

  ring_scan_wait :
  assert property (@(posedge clk) disable iff (!rst_n) not (scan_kept_waiting [* 3]))
  else $error("plan ring: occupancy read kept waiting by the checks or the report release");

endmodule

// bound here because the plan unit benches list this file but not the bind file
bind erh_plan_ring erh_plan_ring_checker #(.QUEUE_DEPTH(QUEUE_DEPTH)) u_ring_checker (.*);
