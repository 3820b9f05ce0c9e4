module erh_sync_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        det_mf_valid,
    input logic        det_burst_valid,
    input logic        sync_bank_req,
    input logic        llr_bank_ack,
    input logic        sync_drop_valid,
    input logic        sync_sym_valid,
    input logic [ 1:0] sync_sym_kind,
    input logic        sync_sym_first,
    input logic        sync_sym_last,
    input logic        sync_sym_abort,
    input logic [31:0] sync_write_end,
    input logic [31:0] sync_fetch_time,
    input logic        sync_tim_busy,
    input logic        sync_tim_read,
    input logic        sync_pre_read,
    input logic        sync_cap_empty,
    input logic [31:0] sync_cap_head,
    input logic        sync_truncated,
    input logic        sync_tsym_valid,
    input logic        sync_queue_full,
    input logic        sync_queue_empty,
    input logic        sync_queue_pop,
    input logic [31:0] sync_head_uw_time,
    input logic        sync_job_valid,
    input logic        sync_job_full,
    input logic        sync_main_start,
    input logic [ 2:0] sync_hold_blocks,
    input logic [ 2:0] sync_held,
    input logic        sync_choice_busy,
    input logic        sync_track
);

  // the sample buffer holds 4,096 samples, the main pass must stay well inside it
  localparam int LAG_LIMIT = 3800;
  localparam int SYMBOL_GAP = 4;
  localparam int MF_HALF_SPAN = 12;
  // a truncated main pass reads, interpolates or releases at least every hold of about 25 clocks
  localparam int ABORT_LIMIT = 64;
  // the frequency choice of a hold stops the main pass for up to 2,373 clocks
  localparam int CHOICE_LIMIT = 2373;

  logic in_burst;
  int   symbol_gap;
  int   sample_gap;
  int   truncated_clocks;
  int   choice_clocks;
  logic head_served;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_burst <= 1'b0;
      symbol_gap <= SYMBOL_GAP;
      sample_gap <= SYMBOL_GAP;
      truncated_clocks <= 0;
      choice_clocks <= 0;
      head_served <= 1'b0;
    end else begin
      // the main pass of a truncated burst waits on the choice of its hold like any other
      truncated_clocks <= (sync_tim_busy && sync_truncated && !sync_tim_read && !sync_tsym_valid && !sync_sym_valid &&
                           !sync_choice_busy) ? truncated_clocks + 1 : 0;
      choice_clocks <= sync_choice_busy ? choice_clocks + 1 : 0;
      // the head stays queued until its main pass has ended, so it only waits until its pass starts
      if (sync_queue_pop) head_served <= 1'b0;
      else if (sync_tim_busy) head_served <= 1'b1;
      if (sync_sym_valid && sync_sym_first) in_burst <= 1'b1;
      if ((sync_sym_valid && sync_sym_last) || sync_sym_abort) in_burst <= 1'b0;
      symbol_gap <= sync_sym_valid ? 1 : symbol_gap + 1;
      sample_gap <= det_mf_valid ? 1 : sample_gap + 1;
    end
  end

  property p_symbol_spacing;
    @(posedge clk) disable iff (!rst_n) sync_sym_valid |-> symbol_gap >= SYMBOL_GAP;
  endproperty
  a_symbol_spacing :
  assert property (p_symbol_spacing)
  else $error("sync symbols closer than four clocks");

  property p_sample_spacing;
    @(posedge clk) disable iff (!rst_n) det_mf_valid |-> sample_gap >= SYMBOL_GAP;
  endproperty
  a_sample_spacing :
  assert property (p_sample_spacing)
  else $error("matched-filter samples closer than four clocks");

  property p_bank_answer;
    @(posedge clk) disable iff (!rst_n) sync_bank_req |=> llr_bank_ack;
  endproperty
  a_bank_answer :
  assert property (p_bank_answer)
  else $error("bank request without an answer one clock later");

  property p_abort_alone;
    @(posedge clk) disable iff (!rst_n) sync_sym_abort |-> !sync_sym_valid;
  endproperty
  a_abort_alone :
  assert property (p_abort_alone)
  else $error("abort together with a symbol");

  property p_kind_legal;
    @(posedge clk) disable iff (!rst_n) sync_sym_valid |-> sync_sym_kind != 2'd3;
  endproperty
  a_kind_legal :
  assert property (p_kind_legal)
  else $error("illegal symbol kind");

  property p_first_opens;
    @(posedge clk) disable iff (!rst_n) sync_sym_valid && sync_sym_first |-> !in_burst;
  endproperty
  a_first_opens :
  assert property (p_first_opens)
  else $error("first symbol inside a burst");

  property p_inside_burst;
    @(posedge clk) disable iff (!rst_n) sync_sym_valid && !sync_sym_first |-> in_burst;
  endproperty
  a_inside_burst :
  assert property (p_inside_burst)
  else $error("symbol outside a burst");

  // between bursts the fetch time still holds the last read of the previous burst, zero after reset
  property p_lag;
    @(posedge clk) disable iff (!rst_n) sync_tim_busy |-> (sync_write_end - sync_fetch_time) < LAG_LIMIT;
  endproperty
  a_lag :
  assert property (p_lag)
  else $error("main pass about to fall out of the sample buffer");

  // a waiting detection needs its samples from two before the uw time on, whether or not a main pass runs
  property p_queue_lag;
    @(posedge clk) disable iff (!rst_n) !sync_queue_empty && !head_served && !sync_tim_busy |-> (sync_write_end - (sync_head_uw_time - 32'd2)) <
        LAG_LIMIT;
  endproperty
  a_queue_lag :
  assert property (p_queue_lag)
  else $error("queued detection about to fall out of the sample buffer");

  // the main pass is granted the port without looking at the pre-pass
  property p_one_reader;
    @(posedge clk) disable iff (!rst_n) !(sync_tim_read && sync_pre_read);
  endproperty
  a_one_reader :
  assert property (p_one_reader)
  else $error("pre-pass and main pass read the sample buffer together");

  // only samples up to the capture end minus the filter half-span exist without further input
  property p_no_read_past_capture;
    @(posedge clk) disable iff (!rst_n) sync_tim_read && !sync_cap_empty |-> $signed(
        sync_cap_head - 32'(MF_HALF_SPAN) - sync_fetch_time
    ) >= 0;
  endproperty
  a_no_read_past_capture :
  assert property (p_no_read_past_capture)
  else $error("main pass reads a sample that needs input after the capture end");

  property p_truncated_ends;
    @(posedge clk) disable iff (!rst_n) truncated_clocks < ABORT_LIMIT;
  endproperty
  a_truncated_ends :
  assert property (p_truncated_ends)
  else $error("truncated main pass stalled");

  property p_choice_ends;
    @(posedge clk) disable iff (!rst_n) choice_clocks <= CHOICE_LIMIT;
  endproperty
  a_choice_ends :
  assert property (p_choice_ends)
  else $error("frequency choice longer than its stop of the main pass");

  property p_abort_after_first;
    @(posedge clk) disable iff (!rst_n) sync_sym_abort |-> in_burst;
  endproperty
  a_abort_after_first :
  assert property (p_abort_after_first)
  else $error("abort without a first symbol of its burst");

  property p_queue_room;
    @(posedge clk) disable iff (!rst_n) det_burst_valid |-> !sync_queue_full;
  endproperty
  a_queue_room :
  assert property (p_queue_room)
  else $error("fifth detection while four are queued");

  property p_job_room;
    @(posedge clk) disable iff (!rst_n) sync_job_valid |-> !sync_job_full;
  endproperty
  a_job_room :
  assert property (p_job_room)
  else $error("release job queue overflow");

  // the symbol buffer holds the uw and four pilot periods of a burst
  property p_hold_clamped;
    @(posedge clk) disable iff (!rst_n) (!sync_main_start || sync_hold_blocks <= 3'd4) && sync_held <= 3'd4;
  endproperty
  a_hold_clamped :
  assert property (p_hold_clamped)
  else $error("held pilot blocks beyond the symbol buffer");

  // the held symbols are scored as they stand, so no symbol may reach the phase loop meanwhile
  property p_choice_quiet;
    @(posedge clk) disable iff (!rst_n) sync_choice_busy |-> !sync_track;
  endproperty
  a_choice_quiet :
  assert property (p_choice_quiet)
  else $error("symbol tracked during the frequency choice");

  property p_drop_alone;
    @(posedge clk) disable iff (!rst_n) sync_drop_valid |-> !sync_bank_req;
  endproperty
  a_drop_alone :
  assert property (p_drop_alone)
  else $error("drop and bank request together");

endmodule

bind erh_sync erh_sync_checker u_sync_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .det_mf_valid   (det_mf_valid),
    .det_burst_valid(det_burst_valid),
    .sync_bank_req  (sync_bank_req),
    .llr_bank_ack   (llr_bank_ack),
    .sync_drop_valid(sync_drop_valid),
    .sync_sym_valid (sync_sym_valid),
    .sync_sym_kind  (sync_sym_kind),
    .sync_sym_first (sync_sym_first),
    .sync_sym_last  (sync_sym_last),
    .sync_sym_abort (sync_sym_abort),
    .sync_write_end (sync_write_end),
    .sync_fetch_time(sync_fetch_time),
    .sync_tim_busy  (sync_tim_busy),
    .sync_tim_read  (sync_tim_read),
    .sync_pre_read  (sync_pre_read),
    .sync_cap_empty (sync_cap_empty),
    .sync_cap_head  (sync_cap_head),
    .sync_truncated (sync_truncated),
    .sync_tsym_valid(sync_tsym_valid),
    .sync_queue_full(sync_queue_full),
    .sync_queue_empty(sync_queue_empty),
    .sync_queue_pop (sync_queue_pop),
    .sync_head_uw_time(sync_head_uw_time),
    .sync_job_valid (sync_job_valid),
    .sync_job_full  (sync_job_full),
    .sync_main_start(sync_main_start),
    .sync_hold_blocks(sync_hold_blocks),
    .sync_held      (u_phase.u_jobs.ph_held),
    .sync_choice_busy(u_phase.u_freq.fq_busy),
    .sync_track     (u_phase.ph_track)
);

module erh_sync_timing_lag_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       tim_w_pop,
    input logic       tim_w_push,
    input logic [1:0] tim_w_count
);

  property p_w_ready;
    @(posedge clk) disable iff (!rst_n) tim_w_pop |-> tim_w_count != 2'd0;
  endproperty
  a_w_ready :
  assert property (p_w_ready)
  else $error("timing correction due before it was computed");

  property p_w_room;
    @(posedge clk) disable iff (!rst_n) tim_w_push && !tim_w_pop |-> tim_w_count != 2'd3;
  endproperty
  a_w_room :
  assert property (p_w_room)
  else $error("timing correction queue overflow");

endmodule

module erh_sync_phase_lag_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       ph_start,
    input logic       ph_track,
    input logic       ph_err_push,
    input logic       ph_err_from_queue,
    input logic [1:0] ph_err_count,
    input logic [2:0] ph_err_gap
);

  logic [1:0] tracked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tracked <= 2'd0;
    else if (ph_start) tracked <= 2'd0;
    else if (ph_track && tracked != 2'd2) tracked <= tracked + 2'd1;
  end

  // symbol n takes its phase with the errors up to symbol n - 3 applied and none later
  property p_err_lag;
    @(posedge clk) disable iff (!rst_n) ph_track |-> ph_err_gap == {1'b0, tracked};
  endproperty
  a_err_lag :
  assert property (p_err_lag)
  else $error("phase error not applied exactly three symbols later");

  property p_err_room;
    @(posedge clk) disable iff (!rst_n) ph_err_push && !ph_err_from_queue |-> ph_err_count != 2'd2;
  endproperty
  a_err_room :
  assert property (p_err_room)
  else $error("phase error queue overflow");

endmodule

bind erh_sync_timing_loop erh_sync_timing_lag_checker u_lag_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .tim_w_pop  (tim_w_pop),
    .tim_w_push (tim_w_push),
    .tim_w_count(tim_w_count)
);

bind erh_sync_phase_loop erh_sync_phase_lag_checker u_lag_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ph_start         (lp_start),
    .ph_track         (lp_track),
    .ph_err_push      (lp_err_push),
    .ph_err_from_queue(lp_err_from_queue),
    .ph_err_count     (lp_err_count),
    .ph_err_gap       (lp_err_gap)
);
