module erh_detect_checker (
    input logic clk,
    input logic rst_n,
    input logic ing_valid,
    input logic [31:0] ing_time,
    input logic ing_last,
    input logic plan_arm_valid,
    input logic det_arm_ready,
    input logic [5:0] plan_arm_slot,
    input logic [31:0] plan_arm_start,
    input logic [15:0] plan_arm_length,
    input logic det_res_valid,
    input logic [5:0] det_res_slot,
    input logic det_res_detected,
    input logic [31:0] det_res_uw_time,
    input logic [31:0] det_bound,
    input logic det_bound_valid,
    input logic [31:0] det_search_time,
    input logic det_floor_time_valid,
    input logic plan_agc_hold,
    input logic det_agc_step,
    input logic det_mf_valid,
    input logic det_burst_valid,
    input logic [5:0] det_burst_slot,
    input logic det_corr_pre_valid,
    input logic [29:0] det_corr_pre_energy,
    input logic [28:0] det_corr_pre_half,
    input logic det_corr_cand_valid,
    input logic det_floor_pass_valid,
    input logic det_floor_pass
);

  // input spacing
  property spaced(logic strobe);
    @(posedge clk) disable iff (!rst_n) strobe |=> !strobe [* 3];
  endproperty

  assert property (spaced(ing_valid))
  else $error("ing_valid closer than four clocks");
  assert property (spaced(det_mf_valid))
  else $error("det_mf_valid closer than four clocks");
  assert property (spaced(det_floor_time_valid))
  else $error("det_floor_time_valid closer than four clocks");

  // agc step five clocks after its query, never with the hold sampled two clocks after the query
  assert property (@(posedge clk) disable iff (!rst_n) det_agc_step |-> $past(det_floor_time_valid, 5))
  else $error("det_agc_step without a floor query five clocks before");
  assert property (@(posedge clk) disable iff (!rst_n) det_agc_step |-> !$past(plan_agc_hold, 3))
  else $error("det_agc_step for a sample whose AGC hold was set");

  // signal test registers are read six clocks after they are loaded
  assert property (spaced(det_corr_pre_valid))
  else $error("det_corr_pre_valid closer than four clocks");
  assert property (@(posedge clk) disable iff (!rst_n) det_corr_pre_valid |-> ##6 det_corr_cand_valid)
  else $error("candidate not six clocks after its early data");
  assert property (@(posedge clk) disable iff (!rst_n) det_corr_cand_valid |-> $past(
      det_corr_pre_valid, 6
  ))
  else $error("candidate without early data six clocks before");
  assert property (@(posedge clk) disable iff (!rst_n) det_corr_cand_valid |=> det_floor_pass_valid)
  else $error("pass flag not one clock after the candidate");

  // the later half never holds more than the whole window
  assert property (@(posedge clk) disable iff (!rst_n)
                   det_corr_pre_valid |-> {1'b0, det_corr_pre_half} <= det_corr_pre_energy)
  else $error("half-window energy above the window energy");

  assert property (@(posedge clk) disable iff (!rst_n) det_floor_pass_valid |-> $past(
      det_corr_cand_valid
  ))
  else $error("pass flag without a candidate");

  // descriptors only with detected results
  assert property (@(posedge clk) disable iff (!rst_n) det_burst_valid |-> det_res_valid && det_res_detected)
  else $error("det_burst_valid without a detected result");
  assert property (@(posedge clk) disable iff (!rst_n) det_burst_valid |-> det_burst_slot == det_res_slot)
  else $error("burst and result slots differ");
  assert property (@(posedge clk) disable iff (!rst_n) det_res_valid |=> !det_res_valid)
  else $error("det_res_valid longer than one clock");

  // one armed entry, resolved once
  logic armed;
  logic after_reset;
  logic [5:0] armed_slot;
  logic [31:0] armed_start;
  logic [15:0] armed_length;
  logic [31:0] previous_search;
  logic [31:0] previous_bound;
  logic previous_bound_valid;
  logic previous_capture_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      after_reset <= 1'b1;
      armed_slot <= 6'd0;
      armed_start <= 32'd0;
      armed_length <= 16'd0;
      previous_search <= 32'd0;
      previous_bound <= 32'd0;
      previous_bound_valid <= 1'b0;
      previous_capture_end <= 1'b0;
    end else begin
      after_reset <= 1'b0;
      if (plan_arm_valid && det_arm_ready) begin
        armed <= 1'b1;
        armed_slot <= plan_arm_slot;
        armed_start <= plan_arm_start;
        armed_length <= plan_arm_length;
      end else if (det_res_valid) begin
        armed <= 1'b0;
      end
      previous_search <= det_search_time;
      previous_bound <= det_bound;
      previous_bound_valid <= det_bound_valid;
      previous_capture_end <= ing_valid & ing_last;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) after_reset |-> !det_arm_ready)
  else $error("det_arm_ready high in the first clock after reset");
  assert property (@(posedge clk) disable iff (!rst_n) det_arm_ready |-> !armed || det_res_valid)
  else $error("det_arm_ready while an entry is armed");
  assert property (@(posedge clk) disable iff (!rst_n) det_res_valid |-> armed && det_res_slot == armed_slot)
  else $error("result for an entry that is not armed");
  assert property (@(posedge clk) disable iff (!rst_n)
                   det_res_valid && det_res_detected |-> (det_res_uw_time - armed_start) < {16'd0, armed_length})
  else $error("detection outside the armed aperture");

  // search time and bound move forward
  assert property (@(posedge clk) disable iff (!rst_n) !($signed(
      det_search_time - previous_search
  ) < 0))
  else $error("det_search_time moved back");
  assert property (@(posedge clk) disable iff (!rst_n)
                   det_bound_valid && previous_bound_valid && !previous_capture_end |->
                   !($signed(
      det_bound - previous_bound
  ) < 0))
  else $error("det_bound moved back without a capture end");

endmodule

bind erh_detect erh_detect_checker u_detect_checker (.*);

module erh_detect_search_checker (
    input logic clk,
    input logic rst_n,
    input logic [2:0] det_srch_state,
    input logic det_srch_cand,
    input logic det_srch_keep,
    input logic det_srch_take,
    input logic det_srch_kept,
    input logic det_srch_offer_valid,
    input logic det_srch_replay,
    input logic det_srch_replay_next,
    input logic [31:0] det_srch_peak_time,
    input logic [31:0] det_search_time,
    input logic det_arm_ready,
    input logic det_res_valid,
    input logic det_res_detected,
    input logic det_bound_valid,
    input logic [31:0] det_bound,
    input logic det_srch_first,
    input logic det_srch_peak_valid,
    input logic [31:0] plan_arm_start,
    input logic [15:0] plan_arm_length
);

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_LATE = 3'd2;

  // a candidate is kept only while no entry is held, and never on the stale offer after a take
  assert property (@(posedge clk) disable iff (!rst_n) det_srch_keep |-> !det_srch_first)
  else $error("candidate kept on the offer of the entry just taken");
  assert property (@(posedge clk) disable iff (!rst_n) det_srch_kept |-> det_srch_state == STATE_IDLE)
  else $error("kept candidate while an entry is held");

  // an entry that loses its peak to candidate e resolves undetected in that clock, its bound at e at least
  assert property (@(posedge clk) disable iff (!rst_n) det_srch_keep |=> det_res_valid && !det_res_detected)
  else $error("late wait lost without an undetected result in the candidate's clock");
  assert property (@(posedge clk) disable iff (!rst_n) det_srch_keep |=> det_srch_kept && det_arm_ready)
  else $error("beaten peak did not keep its candidate for the next entry");
  assert property (@(posedge clk) disable iff (!rst_n)
                   det_srch_keep |=> det_bound_valid && det_bound == det_srch_peak_time)
  else $error("bound of the lost entry not on the kept candidate");

  // the search time rests on the kept candidate
  assert property (@(posedge clk) disable iff (!rst_n) det_srch_kept |-> det_search_time == det_srch_peak_time)
  else $error("det_search_time moved while a candidate is kept");

  // the kept candidate is replayed or dropped no later than the next live candidate
  assert property (@(posedge clk) disable iff (!rst_n) det_srch_kept && det_srch_cand |=> !det_srch_kept)
  else $error("kept candidate outlived the next candidate");
  assert property (@(posedge clk) disable iff (!rst_n) det_srch_kept && det_srch_take |=> !det_srch_kept)
  else $error("kept candidate outlived the take of the next entry");
  // the entry taken for a replay covers the kept candidate, which becomes its peak
  assert property (@(posedge clk) disable iff (!rst_n)
                   det_srch_replay_next |-> (det_search_time - plan_arm_start) < {16'd0, plan_arm_length})
  else $error("replay to an entry whose aperture does not cover the kept candidate");
  assert property (@(posedge clk) disable iff (!rst_n) det_srch_replay_next |=> det_srch_peak_valid)
  else $error("replayed candidate did not become the peak");

  // a replay moves the search time one past the kept candidate, unless a live candidate moves it on
  assert property (@(posedge clk) disable iff (!rst_n)
                   det_srch_replay && !det_srch_cand |=> det_search_time == $past(det_search_time) + 32'd1)
  else $error("search time not advanced past the replayed candidate");
endmodule

bind erh_detect_search erh_detect_search_checker u_detect_search_checker (.*);
