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
  assert property (@(posedge clk) disable iff (!rst_n)
      !$stable({plan_occupied, plan_agc_hold}) |-> $past(det_floor_time_valid, 2))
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
