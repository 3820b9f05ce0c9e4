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
    input logic [               6:0] issue_ptr,
    input logic                      val_take,
    input logic                      val_s0,
    input logic                      val_s1,
    input logic                      val_s2,
    input logic                      val_s3,
    input logic                      val_pass_s2,
    input logic                      val_pass_s3,
    input logic                      val_reject_s3,
    input logic [               5:0] val_slot_s3,
    input logic [               3:0] val_reason_s3,
    input logic [   QUEUE_DEPTH-1:0] queue_valid,
    input logic [ QUEUE_DEPTH*6-1:0] queue_slot,
    input logic [QUEUE_DEPTH*32-1:0] queue_start,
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
    input logic [              31:0] det_search_time,
    input logic                      plan_arm_valid,
    input logic [               5:0] plan_arm_slot,
    input logic [              63:0] rec_resolved,
    input logic [               2:0] rec_outcome    [0:63],
    input logic [               3:0] rec_reason     [0:63],
    input logic                      scan_rd_req,
    input logic                      scan_rd_grant,
    input logic                      host_wr_en,
    input logic                      host_rd_en
);

  `include "erh_defs.vh"

  function automatic logic later(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] difference;
    difference = a - b;
    return difference != 32'd0 && !difference[31];
  endfunction

  // a not before start + aplen
  function automatic logic over(input logic [31:0] a, input logic [31:0] start, input logic [15:0] aplen);
    logic [31:0] difference;
    difference = a - (start + 32'(aplen));
    return !difference[31];
  endfunction

  function automatic int places(input logic [QUEUE_DEPTH-1:0] valid);
    return $countones(valid);
  endfunction

  // slots in the order they were issued and checked, and the passed ones waiting
  logic [6:0] checked;
  logic [5:0] waiting[0:QUEUE_DEPTH];
  int waiting_count;
  logic started;

  wire [3:0] in_flight = 4'(val_s0) + 4'(val_s1) + 4'(val_s2) + 4'(val_s3);
  wire [3:0] claimed = 4'(places(
      queue_valid
  )) + 4'(val_s0) + 4'(val_s1) + 4'(val_pass_s2) + 4'(val_pass_s3);
  wire [QUEUE_DEPTH-1:0] queue_stay = queue_valid & ~queue_leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked <= 7'd0;
      waiting_count <= 0;
      started <= 1'b0;
    end else begin
      int count;
      started <= 1'b1;
      if (val_s3) checked <= checked + 7'd1;
      count = 0;
      for (int index = 0; index < waiting_count; index++) begin
        if (!queue_leave[index]) begin
          waiting[count] <= waiting[index];
          count++;
        end
      end
      if (val_pass_s3) begin
        waiting[count] <= val_slot_s3;
        count++;
      end
      waiting_count <= count;
    end
  end

  // checks in ring order, a read only while a place is free for every entry that may pass
  ring_checked_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      7'(issue_ptr - checked) == 7'(in_flight) && (!val_s3 || val_slot_s3 == checked[5:0]))
  else $error("plan ring: entry checked out of ring order");

  ring_claims :
  assert property (@(posedge clk) disable iff (!rst_n) claimed <= 4'(QUEUE_DEPTH))
  else $error("plan ring: more entries queued or in the checks than the queue holds");

  ring_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) val_take |-> claimed < 4'(QUEUE_DEPTH) && cfg_enable)
  else $error("plan ring: entry read with no free place or with ENABLE 0");

  // the queue: in ring order, nothing lost, duplicated or reordered
  ring_queue_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((queue_valid + 1'b1) & queue_valid) == '0)
  else $error("plan ring: gap in the queue");

  ring_queue_model :
  assert property (@(posedge clk) disable iff (!rst_n) places(queue_valid) == waiting_count)
  else
    $error(
        "plan ring: %0d entries queued, %0d passed and not taken",
        places(
            queue_valid
        ),
        waiting_count
    );

  for (genvar place = 0; place < QUEUE_DEPTH; place++) begin : g_place
    ring_queue_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_valid[place] |-> queue_slot[6*place+:6] == waiting[place])
    else
      $error(
          "plan ring: place %0d holds slot %0d, %0d expected",
          place,
          queue_slot[6*place+:6],
          waiting[place]
      );
  end

  ring_leave_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_leave & ~queue_valid) == '0 && queue_leave[0] == (arm_take || arm_reject_late || queue_retire[0]) &&
      $onehot0({arm_take, arm_reject_late, queue_retire[0]}) && (queue_leave[QUEUE_DEPTH-1:1] == queue_retire[QUEUE_DEPTH-1:1]))
  else $error("plan ring: an empty place leaves, or the head leaves two ways at once");

  // a waiting entry whose aperture has passed is resolved while an entry is armed or while it is not late
  for (genvar place = 0; place < QUEUE_DEPTH; place++) begin : g_over
    ring_over_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        started && queue_valid[place] |-> queue_over[place] == over(
        $past(det_search_time), queue_start[32*place+:32], queue_length[16*place+:16]
    ))
    else $error("plan ring: place %0d judged passed on a flag that is not its own", place);

    ring_retire_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_retire[place] == (queue_valid[place] && queue_over[place] && cfg_enable && (det_armed || bound_open_s1)))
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

  // the head is judged on its own START
  ring_head_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && queue_valid[0] |-> arm_passed == later(
      $past(det_search_time), queue_start[31:0]
  ))
  else $error("plan ring: head judged late on a flag that is not its own");

  ring_offer_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_arm_valid |-> queue_valid[0] && plan_arm_slot == queue_slot[5:0] && !arm_late)
  else $error("plan ring: head offered while late");

  ring_reject_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_reject_late |-> arm_late && cfg_enable && !det_armed)
  else
    $error("plan ring: head rejected as late while an entry is armed, with ENABLE 0 or not late");

  // the next entry is offered in the clock after a take or a rejection when it is not late
  ring_next_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_leave[0] && (queue_stay != '0 || val_pass_s3) && cfg_enable |=>
      queue_valid[0] && (plan_arm_valid || arm_late || queue_retire[0] || !cfg_enable))
  else $error("plan ring: next entry not offered in the clock after the head left");

  ring_passed_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      val_pass_s3 && !queue_valid[0] |=> queue_valid[0] && queue_slot[5:0] == $past(
      val_slot_s3
  ) && (plan_arm_valid || arm_late || queue_retire[0] || !cfg_enable))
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
    else if (queue_leave[0]) ring_offer_owed <= 1'b0;
    else if (plan_arm_valid) ring_offer_owed <= 1'b1;
  end

  ring_offer_owed_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_offer_owed && queue_valid[0] && !arm_late && !queue_retire[0] |-> plan_arm_valid)
  else $error("plan ring: an entry offered before is not offered again once it is no longer late");

  ring_armed_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) arm_take |=> det_armed)
  else $error("plan ring: take without the armed flag");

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

  ring_pass_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) val_pass_s3 |-> places(
      queue_stay
  ) < QUEUE_DEPTH)
  else $error("plan ring: entry passed with no free place");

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
