module erh_plan_formal #(
    parameter int MAX_K = 2048
) (
    input logic        clk,
    input logic        cfg_enable,
    input logic        host_wr_en,
    input logic [ 5:0] host_wr_slot,
    input logic [ 1:0] host_wr_word,
    input logic [31:0] host_wr_data,
    input logic [ 3:0] host_wr_strb,
    input logic        host_prod_wr_en,
    input logic [ 6:0] host_prod_wr_value,
    input logic        host_rd_en,
    input logic [ 5:0] host_rd_slot,
    input logic [ 1:0] host_rd_word,
    input logic        det_arm_ready,
    input logic        det_res_valid,
    input logic [ 5:0] det_res_slot,
    input logic        det_res_detected,
    input logic [31:0] det_res_uw_time,
    input logic [31:0] det_res_metric,
    input logic [31:0] det_bound,
    input logic        det_bound_valid,
    input logic [31:0] det_search_time,
    input logic [31:0] det_floor_time,
    input logic        det_floor_time_valid,
    input logic        sync_drop_valid,
    input logic [ 5:0] sync_drop_slot,
    input logic        llr_res_valid,
    input logic [ 5:0] llr_res_slot,
    input logic        llr_res_truncated,
    input logic        out_rec_ready,
    input logic        out_done_valid
);

  `include "erh_defs.vh"

  localparam int SLOTS = ERH_RING_DEPTH;

  logic in_reset = 1'b1;
  always_ff @(posedge clk) in_reset <= 1'b0;
  wire          rst_n = ~in_reset;

  logic         host_wr_owned;
  logic         host_prod_wr_ok;
  logic         host_rd_ready;
  logic [ 31:0] host_rd_data;
  logic [  6:0] ring_prod;
  logic [  6:0] ring_cons;
  logic [  6:0] ring_pending;
  logic         ring_armed;
  logic         ring_empty_event;
  logic         plan_arm_valid;
  logic [  5:0] plan_arm_slot;
  logic [ 31:0] plan_arm_start;
  logic [ 15:0] plan_arm_length;
  logic [  3:0] plan_arm_modcod;
  logic [  4:0] plan_arm_size;
  logic [ 15:0] plan_arm_burst_len;
  logic         plan_occupied;
  logic         plan_rec_valid;
  logic [160:0] plan_rec;

  erh_plan_ring #(
      .MAX_K(MAX_K)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_enable          (cfg_enable),
      .host_wr_en          (host_wr_en),
      .host_wr_slot        (host_wr_slot),
      .host_wr_word        (host_wr_word),
      .host_wr_data        (host_wr_data),
      .host_wr_strb        (host_wr_strb),
      .host_wr_owned       (host_wr_owned),
      .host_prod_wr_en     (host_prod_wr_en),
      .host_prod_wr_value  (host_prod_wr_value),
      .host_prod_wr_ok     (host_prod_wr_ok),
      .host_rd_en          (host_rd_en),
      .host_rd_slot        (host_rd_slot),
      .host_rd_ready       (host_rd_ready),
      .host_rd_word        (host_rd_word),
      .host_rd_data        (host_rd_data),
      .ring_prod           (ring_prod),
      .ring_cons           (ring_cons),
      .ring_pending        (ring_pending),
      .ring_armed          (ring_armed),
      .ring_empty_event    (ring_empty_event),
      .plan_arm_valid      (plan_arm_valid),
      .det_arm_ready       (det_arm_ready),
      .plan_arm_slot       (plan_arm_slot),
      .plan_arm_start      (plan_arm_start),
      .plan_arm_length     (plan_arm_length),
      .plan_arm_modcod     (plan_arm_modcod),
      .plan_arm_size       (plan_arm_size),
      .plan_arm_burst_len  (plan_arm_burst_len),
      .det_res_valid       (det_res_valid),
      .det_res_slot        (det_res_slot),
      .det_res_detected    (det_res_detected),
      .det_res_uw_time     (det_res_uw_time),
      .det_res_metric      (det_res_metric),
      .det_bound           (det_bound),
      .det_bound_valid     (det_bound_valid),
      .det_search_time     (det_search_time),
      .det_floor_time      (det_floor_time),
      .det_floor_time_valid(det_floor_time_valid),
      .plan_occupied       (plan_occupied),
      .sync_drop_valid     (sync_drop_valid),
      .sync_drop_slot      (sync_drop_slot),
      .llr_res_valid       (llr_res_valid),
      .llr_res_slot        (llr_res_slot),
      .llr_res_truncated   (llr_res_truncated),
      .plan_rec_valid      (plan_rec_valid),
      .out_rec_ready       (out_rec_ready),
      .plan_rec            (plan_rec),
      .out_done_valid      (out_done_valid)
  );

  // rejects are the plan's own outcome, at the checks and as late at the head of the queue
  wire              check_reject = u_dut.val_reject_s3;
  wire  [      5:0] check_slot = u_dut.val_slot_s3;
  wire              late_reject = u_dut.arm_reject_late;
  wire  [      5:0] late_slot = u_dut.arm_slot;

  // waiting entries whose aperture has passed, resolved as not detected in any place of the queue
  wire  [      2:0] retire = u_dut.queue_retire;
  wire  [      5:0] retire_slot[0:2];

  assign retire_slot[0] = u_dut.queue_slot[5:0];
  assign retire_slot[1] = u_dut.queue_slot[11:6];
  assign retire_slot[2] = u_dut.queue_slot[17:12];

  // shadowed entries resolved with the entry they follow, also as not detected, and an entry that
  // the checks pass as its group resolves, resolved in the next clock
  wire  [     63:0] shadow_hit = u_dut.shadow_hit;
  wire              shadow_now = u_dut.shadow_now_valid;
  wire  [      5:0] shadow_now_slot = u_dut.shadow_now_slot;

  wire  [      5:0] record_slot = plan_rec[ERH_REC_SLOT_LSB+:ERH_SLOT_WIDTH];
  wire  [      2:0] record_outcome = plan_rec[ERH_REC_OUTCOME_LSB+:ERH_OUTCOME_WIDTH];
  wire              record_taken = plan_rec_valid & out_rec_ready;
  wire              prod_written = host_prod_wr_en & host_prod_wr_ok;
  wire  [      6:0] pending = ring_prod - ring_cons;

  // detector, synchronizer, LLR buffer and output as seen by the ring
  logic             armed;
  logic [      5:0] armed_slot;
  logic [SLOTS-1:0] detected;
  logic [      6:0] taken;

  // outcome written since the entry was last committed
  logic [SLOTS-1:0] resolved;
  logic [      2:0] outcome                                                           [0:SLOTS-1];
  logic [SLOTS-1:0] committing;
  logic [SLOTS-1:0] retired;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      committing[slot] = prod_written &&
          ({1'b0, 6'(slot - ring_prod[5:0])} < 7'(host_prod_wr_value - ring_prod));
      retired[slot] = shadow_hit[slot] || (shadow_now && shadow_now_slot == 6'(slot));
      for (int place = 0; place < 3; place++) begin
        if (retire[place] && retire_slot[place] == 6'(slot)) retired[slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      armed_slot <= 6'd0;
      detected <= '0;
      taken <= 7'd0;
      resolved <= '0;
      for (int slot = 0; slot < SLOTS; slot++) outcome[slot] <= 3'd0;
    end else begin
      if (plan_arm_valid && det_arm_ready) begin
        armed <= 1'b1;
        armed_slot <= plan_arm_slot;
      end else if (det_res_valid) begin
        armed <= 1'b0;
      end
      if (record_taken) taken <= taken + 7'd1;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (det_res_valid && det_res_slot == 6'(slot) && det_res_detected) detected[slot] <= 1'b1;
        else if ((sync_drop_valid && sync_drop_slot == 6'(slot)) ||
                 (llr_res_valid && llr_res_slot == 6'(slot)))
          detected[slot] <= 1'b0;

        if (committing[slot]) begin
          resolved[slot] <= 1'b0;
        end else if ((check_reject && check_slot == 6'(slot)) || (late_reject && late_slot == 6'(slot))) begin
          resolved[slot] <= 1'b1;
          outcome[slot]  <= ERH_OUTCOME_REJECTED;
        end else if (retired[slot] || (det_res_valid && det_res_slot == 6'(slot) && !det_res_detected)) begin
          resolved[slot] <= 1'b1;
          outcome[slot]  <= ERH_OUTCOME_NOT_DETECTED;
        end else if (sync_drop_valid && sync_drop_slot == 6'(slot)) begin
          resolved[slot] <= 1'b1;
          outcome[slot]  <= ERH_OUTCOME_DROPPED;
        end else if (llr_res_valid && llr_res_slot == 6'(slot)) begin
          resolved[slot] <= 1'b1;
          outcome[slot]  <= llr_res_truncated ? ERH_OUTCOME_TRUNCATED : ERH_OUTCOME_BANKED;
        end
      end
    end
  end

  // the record shown while it waits
  wire head_committed = (taken - ring_cons) < pending;
  logic [5:0] record_slot_before;
  logic [2:0] record_outcome_before;
  logic record_held_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_held_before <= 1'b0;
      record_slot_before <= 6'd0;
      record_outcome_before <= 3'd0;
    end else begin
      record_held_before <= plan_rec_valid && !out_rec_ready;
      record_slot_before <= record_slot;
      record_outcome_before <= record_outcome;
    end
  end

  // interface contract of the units around the ring
  always_comb begin
    if (rst_n) begin
      if (det_arm_ready) assume (!armed || det_res_valid);
      if (det_res_valid) assume (armed && det_res_slot == armed_slot);
      if (sync_drop_valid) assume (detected[sync_drop_slot]);
      if (llr_res_valid) assume (detected[llr_res_slot]);
      if (sync_drop_valid && llr_res_valid) assume (sync_drop_slot != llr_res_slot);
      if (out_done_valid) assume (taken != ring_cons);
    end
  end

  // report order
  always_comb begin
    if (rst_n) begin
      assert (pending <= 7'd64);
      assert (!out_done_valid || pending != 7'd0);
      assert (!plan_rec_valid || record_slot == taken[5:0]);
      assert (!plan_rec_valid || head_committed);
      assert (!plan_rec_valid || resolved[record_slot]);
      assert (!plan_rec_valid || record_outcome == outcome[record_slot]);
      assert (!record_held_before || (plan_rec_valid && record_slot == record_slot_before &&
                                      record_outcome == record_outcome_before));
      assert (!(check_reject && det_res_valid && check_slot == det_res_slot));
      assert (!(check_reject && sync_drop_valid && check_slot == sync_drop_slot));
      assert (!(check_reject && llr_res_valid && check_slot == llr_res_slot));
      assert (!(check_reject && late_reject && check_slot == late_slot));
      assert (!(late_reject && det_res_valid && late_slot == det_res_slot));
      assert (!(late_reject && sync_drop_valid && late_slot == sync_drop_slot));
      assert (!(late_reject && llr_res_valid && late_slot == llr_res_slot));
      for (int place = 0; place < 3; place++) begin
        if (retire[place]) begin
          assert (!(check_reject && check_slot == retire_slot[place]));
          assert (!(late_reject && late_slot == retire_slot[place]));
          assert (!(det_res_valid && det_res_slot == retire_slot[place]));
          assert (!(sync_drop_valid && sync_drop_slot == retire_slot[place]));
          assert (!(llr_res_valid && llr_res_slot == retire_slot[place]));
          assert (!shadow_hit[retire_slot[place]]);
        end
      end
      if (shadow_now) begin
        assert (!(check_reject && check_slot == shadow_now_slot));
        assert (!(late_reject && late_slot == shadow_now_slot));
        assert (!(det_res_valid && det_res_slot == shadow_now_slot));
        assert (!(sync_drop_valid && sync_drop_slot == shadow_now_slot));
        assert (!(llr_res_valid && llr_res_slot == shadow_now_slot));
        assert (!shadow_hit[shadow_now_slot]);
        for (int place = 0; place < 3; place++) begin
          assert (!(retire[place] && retire_slot[place] == shadow_now_slot));
        end
      end
      assert (!(check_reject && shadow_hit[check_slot]));
      assert (!(late_reject && shadow_hit[late_slot]));
      assert (!(det_res_valid && shadow_hit[det_res_slot]));
      assert (!(sync_drop_valid && shadow_hit[sync_drop_slot]));
      assert (!(llr_res_valid && shadow_hit[llr_res_slot]));
    end
  end


  // ring state that the proof relies on, itself proven
  wire [6:0] release_ptr = u_dut.release_ptr;
  wire [6:0] issue_ptr = u_dut.issue_ptr;
  wire [6:0] arm_ptr = u_dut.arm_ptr;
  wire [6:0] redo_ptr = u_dut.redo_ptr;
  wire redo_active = u_dut.redo_active;
  wire [SLOTS-1:0] rec_resolved = u_dut.rec_resolved;
  wire [SLOTS-1:0] shadow = u_dut.shadow;
  wire shadow_armed = u_dut.shadow_armed;
  wire [2:0] shadow_place = u_dut.shadow_place;
  wire release_wait = u_dut.release_wait;
  wire [3:0] stage_valid = {u_dut.val_s3, u_dut.val_s2, u_dut.val_s1, u_dut.val_s0};
  wire [3:0] stage_redo = {u_dut.val_redo_s3, u_dut.val_redo_s2, u_dut.val_redo_s1, u_dut.val_redo_s0};
  wire [6:0] stage_ptr[0:3];
  wire [2:0] queue_valid = u_dut.queue_valid;
  wire [20:0] queue_ptr = u_dut.queue_ptr;
  wire [17:0] queue_slot = u_dut.queue_slot;
  wire [2:0] stages = 3'($countones(stage_valid));
  wire [2:0] claimed = 3'($countones(
      queue_valid
  )) + 3'(u_dut.val_s0) + 3'(u_dut.val_s1) + 3'(u_dut.val_pass_s2) + 3'(u_dut.val_pass_s3);

  // Entries up to redo_ptr have been checked once while entries behind it are read again, so the
  // entries read so far end there and not at issue_ptr. A stage keeps its redo flag when it empties,
  // and the ring reads the flags without their valid bits, so the proof does the same.
  wire redo_flags = redo_active || stage_redo != 4'd0;
  wire [6:0] reach_ptr = redo_active ? redo_ptr : issue_ptr;
  wire [6:0] stage_base = issue_ptr - 7'(stages);
  wire [6:0] released = release_ptr - ring_cons;
  wire [6:0] reached = reach_ptr - ring_cons;
  logic [6:0] slot_offset[0:SLOTS-1];
  logic [6:0] slot_ptr[0:SLOTS-1];
  logic [SLOTS-1:0] slot_queued;
  logic [SLOTS-1:0] slot_held;
  logic [SLOTS-1:0] slot_reread;

  // the open flag of an entry read again, judged in s1 and carried to s2 and s3
  wire [3:0] stage_open = {u_dut.val_redo_open_s3, u_dut.val_redo_open_s2, 2'b00};

  assign stage_ptr[0] = u_dut.val_ptr_s0;
  assign stage_ptr[1] = u_dut.val_ptr_s1;
  assign stage_ptr[2] = u_dut.val_ptr_s2;
  assign stage_ptr[3] = u_dut.val_ptr_s3;

  // ring pointer a lies after b, within one ring
  function automatic logic after(input logic [6:0] a, input logic [6:0] b);
    logic [6:0] difference;
    difference = a - b;
    return difference != 7'd0 && difference <= 7'd64;
  endfunction

  // entries that the ring holds between issue and result
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_offset[slot] = {1'b0, 6'(6'(slot) - ring_cons[5:0])};
      slot_ptr[slot] = ring_cons + slot_offset[slot];
      slot_queued[slot] = 1'b0;
      for (int place = 0; place < 3; place++) begin
        if (queue_valid[place] && queue_slot[6*place+:6] == 6'(slot)) slot_queued[slot] = 1'b1;
      end
      slot_held[slot] = slot_queued[slot] || shadow[slot] || (armed && armed_slot == 6'(slot)) ||
          (shadow_now && shadow_now_slot == 6'(slot));
      for (int stage = 0; stage < 4; stage++) begin
        if (stage_valid[stage] && stage_ptr[stage] == slot_ptr[slot]) slot_held[slot] = 1'b1;
      end
      slot_reread[slot] = redo_active && after(slot_ptr[slot] + 7'd1, issue_ptr) && after(redo_ptr, slot_ptr[slot]);
    end
  end

  function automatic logic issued_open(input logic [5:0] slot);
    return slot_offset[slot] >= released && slot_offset[slot] < reached && !resolved[slot] && !detected[slot];
  endfunction

  always_comb begin
    if (rst_n) begin
      assert (taken + {6'd0, plan_rec_valid} + {6'd0, release_wait} == release_ptr);
      assert (!(plan_rec_valid && release_wait));
      assert (released <= reached && reached <= pending);
      assert (claimed <= 3'd3);
      assert ((!queue_valid[1] || queue_valid[0]) && (!queue_valid[2] || queue_valid[1]));
      assert (u_dut.det_armed == armed);

      // checks: consecutive entries, those read again ahead of those read for the first time
      for (int stage = 0; stage < 4; stage++) begin
        if (stage_valid[stage]) begin
          assert (stage_ptr[stage] == 7'(issue_ptr - 7'd1 - 7'($countones(
              stage_valid & ((4'd1 << stage) - 4'd1)
          ))));
          if (armed || shadow_armed) assert (after(stage_ptr[stage], arm_ptr));
          if (stage_redo[stage]) begin
            assert (after(redo_ptr, stage_ptr[stage]));
            assert (((stage_valid & ~stage_redo) >> stage) == 4'd0);
            // from s2 on, its open flag says whether it is still open
            if (stage >= 2) begin
              if (stage_open[stage]) assert (issued_open(6'(stage_ptr[stage])));
              else assert (after(release_ptr, stage_ptr[stage]) || resolved[6'(stage_ptr[stage])]);
            end
            // one that has been released is passed over, any other is still open or resolved
            if (!after(release_ptr, stage_ptr[stage])) begin
              assert (stage_ptr[stage] == slot_ptr[6'(stage_ptr[stage])]);
              assert (!detected[6'(stage_ptr[stage])] && !shadow[6'(stage_ptr[stage])] &&
                      !slot_queued[6'(stage_ptr[stage])]);
              assert (!(armed && armed_slot == 6'(stage_ptr[stage])));
            end
          end else begin
            assert (issued_open(6'(stage_ptr[stage])) && stage_ptr[stage] == slot_ptr[6'(stage_ptr[stage])]);
            assert (!shadow[6'(stage_ptr[stage])]);
            if (redo_flags) assert (!after(redo_ptr, stage_ptr[stage]));
            // it has overwritten the flags of the stages it passed
            assert ((stage_redo & ((4'd2 << stage) - 4'd1)) == 4'd0);
          end
        end
      end
      if (redo_active) begin
        assert ((stage_valid & ~stage_redo) == 4'd0 && after(redo_ptr, issue_ptr));
      end else if (redo_flags) begin
        assert (issue_ptr - 7'($countones(stage_valid & ~stage_redo)) == redo_ptr);
        if ((stage_valid & stage_redo) == 4'd0) assert (u_dut.checked_ptr == redo_ptr);
      end else begin
        assert (u_dut.checked_ptr == stage_base);
      end

      // queue in ring order behind the armed entry and ahead of the checks
      for (int place = 0; place < 3; place++) begin
        if (queue_valid[place]) begin
          assert (issued_open(queue_slot[6*place+:6]));
          assert (queue_ptr[7*place+:7] == slot_ptr[queue_slot[6*place+:6]]);
          assert (after(stage_base, queue_ptr[7*place+:7]));
          assert (!shadow[queue_slot[6*place+:6]]);
          if (armed || shadow_armed) assert (after(queue_ptr[7*place+:7], arm_ptr));
          if (place > 0) assert (after(queue_ptr[7*place+:7], queue_ptr[7*place-7+:7]));
        end
      end
      if (armed) begin
        assert (issued_open(armed_slot));
        assert (arm_ptr == slot_ptr[armed_slot]);
        assert (after(stage_base, arm_ptr));
        assert (!shadow[armed_slot]);
      end

      // Every shadowed entry is open, lies ahead of the checks and after arm_ptr, where a rewind
      // reads again, and falls in a group whose flag is set: that of the armed entry up to the
      // head, else that of the waiting entry it follows.
      if (shadow_armed) assert (after(reach_ptr, arm_ptr) && after(stage_base, arm_ptr));
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (shadow[slot]) begin
          assert (issued_open(6'(slot)));
          assert (after(stage_base, slot_ptr[slot]));
          if (armed || shadow_armed) assert (after(slot_ptr[slot], arm_ptr));
          if (!queue_valid[0] || after(queue_ptr[6:0], slot_ptr[slot])) assert (shadow_armed);
          for (int place = 0; place < 3; place++) begin
            if (queue_valid[place] && after(slot_ptr[slot], queue_ptr[7*place+:7]) &&
                (place == 2 || !queue_valid[place+1] || after(queue_ptr[7*place+7+:7], slot_ptr[slot])))
              assert (shadow_place[place]);
          end
        end
      end

      // an entry shadowed as its group resolved waits one clock for its record, outside the queue
      if (shadow_now) begin
        assert (issued_open(shadow_now_slot));
        assert (after(stage_base, slot_ptr[shadow_now_slot]));
        assert (!shadow[shadow_now_slot] && !slot_queued[shadow_now_slot]);
        assert (!(armed && armed_slot == shadow_now_slot));
        for (int stage = 0; stage < 4; stage++) begin
          assert (!(stage_valid[stage] && stage_ptr[stage] == slot_ptr[shadow_now_slot]));
        end
      end

      if (plan_rec_valid || release_wait) begin
        assert (record_slot == 6'(release_ptr - 7'd1) && slot_offset[record_slot] < released);
        assert (record_outcome == outcome[record_slot] && resolved[record_slot]);
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_offset[slot] >= released && slot_offset[slot] < reached) begin
          assert (rec_resolved[slot] == resolved[slot]);
          assert (!rec_resolved[slot] || u_dut.rec_outcome[slot] == outcome[slot]);
          assert (!(detected[slot] && resolved[slot]));
          // nothing read is lost on its way to a result, except entries waiting to be read again
          assert (resolved[slot] || detected[slot] || slot_held[slot] || slot_reread[slot]);
        end else begin
          assert (!rec_resolved[slot] && !detected[slot]);
        end
        // a burst is detected only for the armed entry, so every entry still waiting lies after it
        if (detected[slot]) begin
          assert (!after(slot_ptr[slot], arm_ptr));
          for (int place = 0; place < 3; place++) begin
            if (queue_valid[place]) assert (after(queue_ptr[7*place+:7], slot_ptr[slot]));
          end
          for (int stage = 0; stage < 4; stage++) begin
            if (stage_valid[stage] && !after(release_ptr, stage_ptr[stage]))
              assert (after(stage_ptr[stage], slot_ptr[slot]));
          end
        end
        if (slot_reread[slot]) assert (!detected[slot] && !slot_held[slot]);
        if (slot_offset[slot] >= reached && slot_offset[slot] < pending) begin
          assert (!resolved[slot]);
        end
        if (slot_offset[slot] < released) begin
          assert (resolved[slot]);
        end
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      cover (plan_rec_valid && record_outcome == ERH_OUTCOME_BANKED);
      cover (plan_rec_valid && record_outcome == ERH_OUTCOME_REJECTED);
      cover (pending == 7'd64 && plan_rec_valid);
      cover (taken == 7'd2 && ring_cons == 7'd1);
      cover (retire != 3'd0);
      cover (shadow_hit != 64'd0);
      cover (u_dut.rewind);
      cover (shadow_now);
      cover (u_dut.val_s3 && u_dut.val_redo_s3 && u_dut.val_pass_s3);
    end
  end

endmodule
