// guarded because formal/top_props.f lists this file after the top-level list, which already holds it
`ifndef ERH_FORMAL_PROPS_SV
`define ERH_FORMAL_PROPS_SV

module erh_llrbuf_formal_props (
    input logic       clk,
    input logic       rst_n,
    input logic       llr_bank_ack,
    input logic       llr_bank_ok,
    input logic [1:0] llr_bank_id,
    input logic       demap_llr_valid,
    input logic [2:0] demap_llr_count,
    input logic       demap_llr_first,
    input logic       demap_llr_last,
    input logic       demap_llr_abort,
    input logic [1:0] desc_bank,
    input logic       llr_full_valid,
    input logic [1:0] llr_full_bank,
    input logic       iter_take,
    input logic       iter_release,
    input logic [1:0] iter_release_bank,
    input logic [5:0] llr_bank_state,
    input logic       dep_wr_valid,
    input logic [1:0] dep_wr_bank,
    input logic       dep_tail_valid,
    input logic [1:0] dep_tail_bank,
    input logic [2:0] bank_read,
    input logic [2:0] bank_write
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FILLING = 2'd1;
  localparam logic [1:0] FULL = 2'd2;
  localparam logic [1:0] DECODING = 2'd3;

  function automatic logic [1:0] state_of(input logic [5:0] states, input logic [1:0] bank);
    return (bank == 2'd3) ? 2'd3 : states[bank*2+:2];
  endfunction

  wire        take = iter_take & llr_full_valid;

  // banks granted to bursts not yet ended on the stream, in grant order
  logic [1:0] grant_queue                                                      [0:2];
  logic [1:0] grant_count;
  logic       in_burst;
  logic [2:0] symbol_gap;
  wire        burst_end = (demap_llr_valid & demap_llr_last) | demap_llr_abort;
  wire        granted = llr_bank_ack & llr_bank_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_queue[0] <= 2'd0;
      grant_queue[1] <= 2'd0;
      grant_queue[2] <= 2'd0;
      grant_count <= 2'd0;
      in_burst <= 1'b0;
      symbol_gap <= 3'd4;
    end else begin
      logic [1:0] queue [0:2];
      logic [1:0] count;
      queue = grant_queue;
      count = grant_count;
      if (burst_end && count != 2'd0) begin
        queue[0] = queue[1];
        queue[1] = queue[2];
        count = count - 2'd1;
      end
      if (granted && count != 2'd3) begin
        queue[count] = llr_bank_id;
        count = count + 2'd1;
      end
      grant_queue <= queue;
      grant_count <= count;
      if (burst_end) in_burst <= 1'b0;
      else if (demap_llr_valid) in_burst <= 1'b1;
      symbol_gap <= demap_llr_valid ? 3'd1 : (symbol_gap == 3'd4) ? 3'd4 : symbol_gap + 3'd1;
    end
  end

  // banks held by the decoder
  logic [2:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 3'd0;
    end else begin
      for (int bank = 0; bank < 3; bank++) begin
        if (iter_release && iter_release_bank == bank[1:0]) held[bank] <= 1'b0;
        else if (take && llr_full_bank == bank[1:0]) held[bank] <= 1'b1;
      end
    end
  end

  // FULL banks in fill order, this clock's new FULL bank appended
  logic [5:0] state_before;
  logic [1:0] fill_queue[0:2];
  logic [1:0] fill_count;
  logic [2:0] filled_now;
  logic [1:0] fill_view[0:2];
  logic [1:0] fill_view_count;
  logic [2:0] in_fill_view;

  always_comb begin
    fill_view = fill_queue;
    fill_view_count = fill_count;
    for (int bank = 0; bank < 3; bank++) begin
      filled_now[bank] = state_before[bank*2+:2] == FILLING && llr_bank_state[bank*2+:2] == FULL;
      if (filled_now[bank] && fill_view_count != 2'd3) begin
        fill_view[fill_view_count] = bank[1:0];
        fill_view_count = fill_view_count + 2'd1;
      end
    end
    in_fill_view = 3'd0;
    for (int index = 0; index < 3; index++) begin
      if (index < fill_view_count) in_fill_view[fill_view[index]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_before <= 6'd0;
      fill_queue[0] <= 2'd0;
      fill_queue[1] <= 2'd0;
      fill_queue[2] <= 2'd0;
      fill_count <= 2'd0;
    end else begin
      state_before <= llr_bank_state;
      if (take && fill_view_count != 2'd0) begin
        fill_queue[0] <= fill_view[1];
        fill_queue[1] <= fill_view[2];
        fill_queue[2] <= fill_view[2];
        fill_count <= fill_view_count - 2'd1;
      end else begin
        fill_queue <= fill_view;
        fill_count <= fill_view_count;
      end
    end
  end

  // interface contract
  llr_contract_spacing :
  assume property (@(posedge clk) disable iff (!rst_n) !demap_llr_valid || symbol_gap == 3'd4)
  else $error("llrbuf contract: symbols closer than four clocks");

  llr_contract_granted :
  assume property (@(posedge clk) disable iff (!rst_n)
      !(demap_llr_valid || demap_llr_abort) || (grant_count != 2'd0 && desc_bank == grant_queue[0]))
  else $error("llrbuf contract: stream for a bank that was not granted");

  llr_contract_count :
  assume property (@(posedge clk) disable iff (!rst_n)
      !demap_llr_valid || (demap_llr_count >= 3'd2 && demap_llr_count <= 3'd4))
  else $error("llrbuf contract: symbol with a bad LLR count");

  llr_contract_first :
  assume property (@(posedge clk) disable iff (!rst_n)
      !demap_llr_valid || demap_llr_first == !in_burst)
  else $error("llrbuf contract: first flag out of place");

  llr_contract_abort :
  assume property (@(posedge clk) disable iff (!rst_n) !(demap_llr_abort && demap_llr_valid))
  else $error("llrbuf contract: abort with a symbol");

  llr_contract_take :
  assume property (@(posedge clk) disable iff (!rst_n) !iter_take || llr_full_valid)
  else $error("llrbuf contract: take with no FULL bank");

  llr_contract_release :
  assume property (@(posedge clk) disable iff (!rst_n)
      !iter_release || (iter_release_bank != 2'd3 && held[iter_release_bank]))
  else $error("llrbuf contract: release of a bank the decoder does not hold");

  // ownership
  llr_write_filling :
  assert property (@(posedge clk) disable iff (!rst_n) !dep_wr_valid || state_of(
      llr_bank_state, dep_wr_bank
  ) == FILLING)
  else $error("llrbuf: position written to a bank that is not FILLING");

  llr_tail_filling :
  assert property (@(posedge clk) disable iff (!rst_n) !dep_tail_valid || state_of(
      llr_bank_state, dep_tail_bank
  ) == FILLING)
  else $error("llrbuf: tail written to a bank that is not FILLING");

  for (genvar bank = 0; bank < 3; bank++) begin : g_bank
    llr_memory_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        !bank_write[bank] || llr_bank_state[bank*2+:2] == FILLING)
    else $error("llrbuf: bank %0d memories written outside FILLING", bank);

    llr_memory_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        !bank_read[bank] || llr_bank_state[bank*2+:2] == DECODING)
    else $error("llrbuf: bank %0d memories read outside DECODING", bank);

    llr_decoder_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        held[bank] == (llr_bank_state[bank*2+:2] == DECODING))
    else $error("llrbuf: bank %0d DECODING does not match the decoder's hold", bank);

    llr_stream_owner :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank < grant_count) || state_of(
        llr_bank_state, grant_queue[bank]
    ) == FILLING)
    else $error("llrbuf: bank granted to a burst on the stream is not FILLING");

    llr_fill_order_member :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_fill_view[bank] == (llr_bank_state[bank*2+:2] == FULL))
    else $error("llrbuf: bank %0d FULL without a fill, or filled and not FULL", bank);
  end

  llr_stream_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_count < 2'd2 || grant_queue[0] != grant_queue[1]) &&
      (grant_count < 2'd3 || (grant_queue[0] != grant_queue[2] && grant_queue[1] != grant_queue[2])))
  else $error("llrbuf: one bank granted to two bursts");

  // grants
  llr_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) !granted || (state_of(
      state_before, llr_bank_id
  ) == FREE && state_of(
      llr_bank_state, llr_bank_id
  ) == FILLING))
  else $error("llrbuf: bank granted that was not FREE");

  llr_grant_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !granted || ((llr_bank_id == 2'd0 || state_before[1:0] != FREE) &&
                   (llr_bank_id != 2'd2 || state_before[3:2] != FREE)))
  else $error("llrbuf: grant skipped a lower FREE bank");

  llr_refuse_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(llr_bank_ack && !llr_bank_ok) ||
      (state_before[1:0] != FREE && state_before[3:2] != FREE && state_before[5:4] != FREE))
  else $error("llrbuf: request refused with a FREE bank");

  // fill order
  llr_one_fill :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(filled_now) <= 1)
  else $error("llrbuf: two banks filled in one clock");

  llr_full_presented :
  assert property (@(posedge clk) disable iff (!rst_n) llr_full_valid == (fill_view_count != 2'd0))
  else $error("llrbuf: FULL bank presence does not match the fills");

  llr_full_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !llr_full_valid || llr_full_bank == fill_view[0])
  else $error("llrbuf: FULL bank presented out of fill order");

endmodule

bind erh_llrbuf erh_llrbuf_formal_props u_llrbuf_formal_props (
    .clk(clk),
    .rst_n(rst_n),
    .llr_bank_ack(llr_bank_ack),
    .llr_bank_ok(llr_bank_ok),
    .llr_bank_id(llr_bank_id),
    .demap_llr_valid(demap_llr_valid),
    .demap_llr_count(demap_llr_count),
    .demap_llr_first(demap_llr_first),
    .demap_llr_last(demap_llr_last),
    .demap_llr_abort(demap_llr_abort),
    .desc_bank(demap_desc[16:15]),
    .llr_full_valid(llr_full_valid),
    .llr_full_bank(llr_full_bank),
    .iter_take(iter_take),
    .iter_release(iter_release),
    .iter_release_bank(iter_release_bank),
    .llr_bank_state(llr_bank_state),
    .dep_wr_valid(dep_wr_valid),
    .dep_wr_bank(dep_wr_bank),
    .dep_tail_valid(dep_tail_valid),
    .dep_tail_bank(dep_tail_bank),
    .bank_read({g_bank[2].llr_bank_read, g_bank[1].llr_bank_read, g_bank[0].llr_bank_read}),
    .bank_write({g_bank[2].llr_bank_write, g_bank[1].llr_bank_write, g_bank[0].llr_bank_write})
);

module erh_plan_formal_props (
    input logic         clk,
    input logic         rst_n,
    input logic         host_prod_wr_en,
    input logic [  6:0] host_prod_wr_value,
    input logic         host_prod_wr_ok,
    input logic [  6:0] ring_prod,
    input logic [  6:0] ring_cons,
    input logic         plan_arm_valid,
    input logic         det_arm_ready,
    input logic [  5:0] plan_arm_slot,
    input logic         det_res_valid,
    input logic [  5:0] det_res_slot,
    input logic         det_res_detected,
    input logic         sync_drop_valid,
    input logic [  5:0] sync_drop_slot,
    input logic         llr_res_valid,
    input logic [  5:0] llr_res_slot,
    input logic         llr_res_truncated,
    input logic         val_reject_s3,
    input logic [  5:0] val_slot_s3,
    input logic         arm_reject_late,
    input logic [  5:0] arm_slot,
    input logic [ 63:0] retire_hit,
    input logic         plan_rec_valid,
    input logic         out_rec_ready,
    input logic [160:0] plan_rec,
    input logic         out_done_valid,
    input logic [  6:0] release_ptr,
    input logic [  6:0] issue_ptr,
    input logic [  6:0] redo_ptr,
    input logic         redo_active,
    input logic [ 63:0] rec_resolved,
    input logic [  2:0] rec_outcome       [0:63],
    input logic         release_wait,
    input logic         val_s0,
    input logic         val_s1,
    input logic         val_s2,
    input logic         val_s3,
    input logic [  5:0] val_slot_s0,
    input logic [  5:0] val_slot_s1,
    input logic [  5:0] val_slot_s2,
    input logic         val_redo_s0,
    input logic         val_redo_s1,
    input logic         val_redo_s2,
    input logic         val_redo_s3,
    input logic         val_pass_s2,
    input logic         val_pass_s3,
    input logic [  2:0] queue_valid,
    input logic [ 17:0] queue_slot,
    input logic         det_armed
);

  `include "erh_defs.vh"

  localparam int SLOTS = ERH_RING_DEPTH;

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
      retired[slot] = retire_hit[slot];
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
        end else if ((val_reject_s3 && val_slot_s3 == 6'(slot)) ||
                     (arm_reject_late && arm_slot == 6'(slot))) begin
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

  wire head_committed = (taken - ring_cons) < pending;

  // interface contract of the units around the ring
  plan_contract_arm :
  assume property (@(posedge clk) disable iff (!rst_n) !det_arm_ready || !armed || det_res_valid)
  else $error("plan contract: detector ready while an entry is armed");

  plan_contract_resolve :
  assume property (@(posedge clk) disable iff (!rst_n)
      !det_res_valid || (armed && det_res_slot == armed_slot))
  else $error("plan contract: detector resolved an entry that is not armed");

  plan_contract_drop :
  assume property (@(posedge clk) disable iff (!rst_n) !sync_drop_valid || detected[sync_drop_slot])
  else $error("plan contract: drop for an entry with no detected burst");

  plan_contract_bank :
  assume property (@(posedge clk) disable iff (!rst_n) !llr_res_valid || detected[llr_res_slot])
  else $error("plan contract: LLR result for an entry with no detected burst");

  plan_contract_one_result :
  assume property (@(posedge clk) disable iff (!rst_n)
      !(sync_drop_valid && llr_res_valid && sync_drop_slot == llr_res_slot))
  else $error("plan contract: drop and LLR result for one burst");

  plan_contract_done :
  assume property (@(posedge clk) disable iff (!rst_n) !out_done_valid || taken != ring_cons)
  else $error("plan contract: report finished with no record taken");

  // report order
  plan_pending_limit :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= 7'd64)
  else $error("plan: more than 64 entries pending");

  plan_cons_behind_prod :
  assert property (@(posedge clk) disable iff (!rst_n) !out_done_valid || pending != 7'd0)
  else $error("plan: PLAN_CONS would pass PLAN_PROD");

  plan_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) !plan_rec_valid || record_slot == taken[5:0])
  else $error("plan: record out of ring order");

  plan_record_committed :
  assert property (@(posedge clk) disable iff (!rst_n) !plan_rec_valid || head_committed)
  else $error("plan: record for an entry that is not committed");

  plan_record_resolved :
  assert property (@(posedge clk) disable iff (!rst_n) !plan_rec_valid || resolved[record_slot])
  else $error("plan: record for an entry that is not resolved");

  plan_record_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      !plan_rec_valid || record_outcome == outcome[record_slot])
  else $error("plan: record carries an outcome its entry was not given");

  plan_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_rec_valid && !out_rec_ready |=> plan_rec_valid && $stable(
      record_slot
  ) && $stable(
      record_outcome
  ))
  else $error("plan: record withdrawn or changed before it was taken");

  plan_writers_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !val_reject_s3 || !((det_res_valid && val_slot_s3 == det_res_slot) ||
                          (sync_drop_valid && val_slot_s3 == sync_drop_slot) ||
                          (llr_res_valid && val_slot_s3 == llr_res_slot) ||
                          (arm_reject_late && val_slot_s3 == arm_slot)))
  else $error("plan: reject and another outcome for one entry in one clock");

  plan_late_writer_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !arm_reject_late || !((det_res_valid && arm_slot == det_res_slot) ||
                            (sync_drop_valid && arm_slot == sync_drop_slot) ||
                            (llr_res_valid && arm_slot == llr_res_slot)))
  else $error("plan: late reject and another outcome for one entry in one clock");

  // waiting and shadowed entries resolved with their aperture passed
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_retire
    plan_retire_writer_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        !retire_hit[slot] || !((val_reject_s3 && 6'(slot) == val_slot_s3) ||
                               (arm_reject_late && 6'(slot) == arm_slot) ||
                               (det_res_valid && 6'(slot) == det_res_slot) ||
                               (sync_drop_valid && 6'(slot) == sync_drop_slot) ||
                               (llr_res_valid && 6'(slot) == llr_res_slot)))
    else $error("plan: waiting entry %0d resolved and given another outcome in one clock", slot);
  end

  // ring state that the unbounded proof relies on
  wire [6:0] released = release_ptr - ring_cons;
  // entries read again after a rewind count as issued up to the end of the earlier reads
  wire [6:0] issue_offset = issue_ptr - ring_cons;
  wire [6:0] issued = redo_active ? redo_ptr - ring_cons : issue_offset;
  wire [2:0] stages = 3'(val_s0) + 3'(val_s1) + 3'(val_s2) + 3'(val_s3);
  wire [2:0] claimed = 3'(queue_valid[0]) + 3'(queue_valid[1]) + 3'(queue_valid[2]) + 3'(val_s0) + 3'(val_s1) +
      3'(val_pass_s2) + 3'(val_pass_s3);
  wire [5:0] stage_slot[0:3];
  wire [3:0] stage_valid = {val_s3, val_s2, val_s1, val_s0};
  wire [3:0] stage_redo = {val_redo_s3, val_redo_s2, val_redo_s1, val_redo_s0};

  assign stage_slot[0] = val_slot_s0;
  assign stage_slot[1] = val_slot_s1;
  assign stage_slot[2] = val_slot_s2;
  assign stage_slot[3] = val_slot_s3;

  // per slot, so that the assertions below sample them
  logic [6:0] slot_offset[0:SLOTS-1];
  logic [SLOTS-1:0] slot_issued;
  logic [SLOTS-1:0] slot_open;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_offset[slot] = {1'b0, 6'(6'(slot) - ring_cons[5:0])};
      slot_issued[slot] = slot_offset[slot] >= released && slot_offset[slot] < issued;
      slot_open[slot]   = slot_issued[slot] && !resolved[slot] && !detected[slot];
    end
  end

  ring_release_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken + {6'd0, plan_rec_valid} + {6'd0, release_wait} == release_ptr && !(plan_rec_valid && release_wait))
  else $error("plan ring: release index does not match the records taken");

  ring_index_order :
  assert property (@(posedge clk) disable iff (!rst_n) released <= issued && issued <= pending)
  else $error("plan ring: release, issue and commit indices out of order");

  ring_claim_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      claimed <= 3'd3 && (!queue_valid[1] || queue_valid[0]) && (!queue_valid[2] || queue_valid[1]))
  else $error("plan ring: queue and checks hold more than three entries that may wait");

  ring_armed_flag :
  assert property (@(posedge clk) disable iff (!rst_n) det_armed == armed)
  else $error("plan ring: armed flag does not match the detector handshake");

  // the stages hold the last entries issued, the youngest in s0
  for (genvar stage = 0; stage < 4; stage++) begin : g_stage
    wire [2:0] younger = stage == 0 ? 3'd0 : 3'($countones(stage_valid & ((4'd1 << stage) - 4'd1)));

    ring_stage_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[stage] |-> stage_slot[stage] == 6'(issue_ptr - 7'd1 - 7'(younger)) &&
        slot_issued[stage_slot[stage]] && (slot_open[stage_slot[stage]] || stage_redo[stage]) &&
        (!armed || armed_slot != stage_slot[stage]))
    else
      $error(
          "plan ring: entry in check stage %0d is not the one issued, or already has a result",
          stage
      );
  end

  // the queue in ring order, ahead of the stages and behind the armed entry
  for (genvar place = 0; place < 3; place++) begin : g_place
    wire [5:0] slot = queue_slot[6*place+:6];
    wire [5:0] slot_ahead = place == 0 ? armed_slot : queue_slot[6*place-6+:6];
    wire ahead_valid = place == 0 ? armed : 1'b1;

    ring_queued_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_valid[place] |-> slot_open[slot] && slot_offset[slot] < issue_offset - 7'(stages) &&
        (!ahead_valid || slot_offset[slot_ahead] < slot_offset[slot]))
    else $error("plan ring: queued entry %0d is not open or out of ring order", place);
  end

  ring_armed_open :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> slot_open[armed_slot])
  else $error("plan ring: armed entry is not open");

  ring_record_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_rec_valid || release_wait |-> record_slot == 6'(release_ptr - 7'd1) &&
      {1'b0, 6'(record_slot - ring_cons[5:0])} < released && resolved[record_slot] &&
      record_outcome == outcome[record_slot])
  else $error("plan ring: record in release is not the last entry released");

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    wire [6:0] offset = {1'b0, 6'(6'(slot) - ring_cons[5:0])};
    wire in_window = offset >= released && offset < issued;

    ring_slot_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_window |-> rec_resolved[slot] == resolved[slot] && !(detected[slot] && resolved[slot]) &&
        (!rec_resolved[slot] || rec_outcome[slot] == outcome[slot]))
    else $error("plan ring: open entry %0d does not match its model", slot);

    ring_slot_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_window |-> !rec_resolved[slot] && !detected[slot])
    else $error("plan ring: entry %0d has a result or a burst outside the issued entries", slot);

    ring_slot_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        offset >= issued && offset < pending |-> !resolved[slot])
    else $error("plan ring: committed entry %0d has a result before it was issued", slot);

    ring_slot_released :
    assert property (@(posedge clk) disable iff (!rst_n) offset < released |-> resolved[slot])
    else $error("plan ring: released entry %0d has no result", slot);
  end

endmodule

bind erh_plan_ring erh_plan_formal_props u_plan_formal_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .host_prod_wr_en   (host_prod_wr_en),
    .host_prod_wr_value(host_prod_wr_value),
    .host_prod_wr_ok   (host_prod_wr_ok),
    .ring_prod         (ring_prod),
    .ring_cons         (ring_cons),
    .plan_arm_valid    (plan_arm_valid),
    .det_arm_ready     (det_arm_ready),
    .plan_arm_slot     (plan_arm_slot),
    .det_res_valid     (det_res_valid),
    .det_res_slot      (det_res_slot),
    .det_res_detected  (det_res_detected),
    .sync_drop_valid   (sync_drop_valid),
    .sync_drop_slot    (sync_drop_slot),
    .llr_res_valid     (llr_res_valid),
    .llr_res_slot      (llr_res_slot),
    .llr_res_truncated (llr_res_truncated),
    .val_reject_s3     (val_reject_s3),
    .val_slot_s3       (val_slot_s3),
    .arm_reject_late   (arm_reject_late),
    .arm_slot          (arm_slot),
    .retire_hit        (retire_hit),
    .plan_rec_valid    (plan_rec_valid),
    .out_rec_ready     (out_rec_ready),
    .plan_rec          (plan_rec),
    .out_done_valid    (out_done_valid),
    .release_ptr       (release_ptr),
    .issue_ptr         (issue_ptr),
    .redo_ptr          (redo_ptr),
    .redo_active       (redo_active),
    .rec_resolved      (rec_resolved),
    .rec_outcome       (rec_outcome),
    .release_wait      (release_wait),
    .val_s0            (val_s0),
    .val_s1            (val_s1),
    .val_s2            (val_s2),
    .val_s3            (val_s3),
    .val_slot_s0       (val_ptr_s0[5:0]),
    .val_slot_s1       (val_ptr_s1[5:0]),
    .val_slot_s2       (val_ptr_s2[5:0]),
    .val_redo_s0       (val_redo_s0),
    .val_redo_s1       (val_redo_s1),
    .val_redo_s2       (val_redo_s2),
    .val_redo_s3       (val_redo_s3),
    .val_pass_s2       (val_pass_s2),
    .val_pass_s3       (val_pass_s3),
    .queue_valid       (queue_valid),
    .queue_slot        (queue_slot),
    .det_armed         (det_armed)
);

`endif
