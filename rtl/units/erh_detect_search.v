module erh_detect_search (
    clk,
    rst_n,
    det_floor_pass_valid,
    det_floor_pass,
    det_corr_cand_time,
    det_corr_cand_stat,
    det_corr_cand_d_i,
    det_corr_cand_d_q,
    ing_valid,
    ing_time,
    ing_last,
    plan_arm_valid,
    det_arm_ready,
    plan_arm_slot,
    plan_arm_start,
    plan_arm_length,
    plan_arm_modcod,
    plan_arm_size,
    plan_arm_burst_len,
    det_res_valid,
    det_res_slot,
    det_res_detected,
    det_res_uw_time,
    det_res_metric,
    det_bound,
    det_bound_valid,
    det_search_time,
    det_burst_valid,
    det_burst_slot,
    det_burst_uw_time,
    det_burst_stat_early,
    det_burst_stat_peak,
    det_burst_stat_late,
    det_burst_phase,
    det_burst_modcod,
    det_burst_size,
    det_burst_len
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire det_floor_pass_valid;
  input wire det_floor_pass;
  input wire [ERH_TIME_WIDTH-1:0] det_corr_cand_time;
  input wire [ERH_METRIC_WIDTH-1:0] det_corr_cand_stat;
  input wire [ERH_CORR_DIFF_WIDTH-1:0] det_corr_cand_d_i;
  input wire [ERH_CORR_DIFF_WIDTH-1:0] det_corr_cand_d_q;
  input wire ing_valid;
  input wire [ERH_TIME_WIDTH-1:0] ing_time;
  input wire ing_last;
  input wire plan_arm_valid;
  output reg det_arm_ready;
  input wire [ERH_SLOT_WIDTH-1:0] plan_arm_slot;
  input wire [ERH_TIME_WIDTH-1:0] plan_arm_start;
  input wire [ERH_APLEN_WIDTH-1:0] plan_arm_length;
  input wire [ERH_MODCOD_WIDTH-1:0] plan_arm_modcod;
  input wire [ERH_SIZE_WIDTH-1:0] plan_arm_size;
  input wire [ERH_BLEN_WIDTH-1:0] plan_arm_burst_len;
  output reg det_res_valid;
  output reg [ERH_SLOT_WIDTH-1:0] det_res_slot;
  output reg det_res_detected;
  output reg [ERH_TIME_WIDTH-1:0] det_res_uw_time;
  output reg [ERH_METRIC_WIDTH-1:0] det_res_metric;
  output reg [ERH_TIME_WIDTH-1:0] det_bound;
  output reg det_bound_valid;
  output reg [ERH_TIME_WIDTH-1:0] det_search_time;
  output reg det_burst_valid;
  output reg [ERH_SLOT_WIDTH-1:0] det_burst_slot;
  output reg [ERH_TIME_WIDTH-1:0] det_burst_uw_time;
  output reg [ERH_METRIC_WIDTH-1:0] det_burst_stat_early;
  output reg [ERH_METRIC_WIDTH-1:0] det_burst_stat_peak;
  output reg [ERH_METRIC_WIDTH-1:0] det_burst_stat_late;
  output reg [ERH_PHASE_WIDTH-1:0] det_burst_phase;
  output reg [ERH_MODCOD_WIDTH-1:0] det_burst_modcod;
  output reg [ERH_SIZE_WIDTH-1:0] det_burst_size;
  output reg [ERH_BLEN_WIDTH-1:0] det_burst_len;

  localparam STATE_WIDTH = 3;
  localparam [STATE_WIDTH-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_WIDTH-1:0] STATE_SEARCH = 3'd1;
  localparam [STATE_WIDTH-1:0] STATE_LATE = 3'd2;
  localparam [STATE_WIDTH-1:0] STATE_PHASE = 3'd3;

  localparam TW = ERH_TIME_WIDTH;
  localparam SW = ERH_METRIC_WIDTH;
  localparam QUIET_WIDTH = $clog2(2 * ERH_UW_SYMBOLS + 1);
  localparam [QUIET_WIDTH-1:0] QUIET_LIMIT = 2 * ERH_UW_SYMBOLS;
  localparam [TW-ERH_APLEN_WIDTH-1:0] LENGTH_PAD = {(TW - ERH_APLEN_WIDTH) {1'b0}};
  localparam [TW-ERH_BLEN_WIDTH-1:0] BLEN_PAD = {(TW - ERH_BLEN_WIDTH) {1'b0}};
  localparam [TW-1:0] TIME_ONE = {{(TW - 1) {1'b0}}, 1'b1};
  localparam [TW-1:0] COMPLETE_OFFSET = ERH_FILTER_TAIL - 1;

  reg [STATE_WIDTH-1:0] det_srch_state;
  reg [STATE_WIDTH-1:0] det_srch_state_next;

  // armed entry
  reg det_srch_first;
  reg [ERH_SLOT_WIDTH-1:0] det_srch_slot;
  reg [TW-1:0] det_srch_start;
  reg [ERH_APLEN_WIDTH-1:0] det_srch_length;
  reg [TW-1:0] det_srch_end;
  reg [ERH_MODCOD_WIDTH-1:0] det_srch_modcod;
  reg [ERH_SIZE_WIDTH-1:0] det_srch_size;
  reg [ERH_BLEN_WIDTH-1:0] det_srch_burst_len;

  // running maximum
  reg det_srch_peak_valid;
  reg [TW-1:0] det_srch_peak_time;
  reg [TW-1:0] det_srch_peak_bound;
  reg [SW-1:0] det_srch_peak_stat;
  reg [ERH_CORR_DIFF_WIDTH-1:0] det_srch_peak_d_i;
  reg [ERH_CORR_DIFF_WIDTH-1:0] det_srch_peak_d_q;
  reg [SW-1:0] det_srch_early;
  reg [SW-1:0] det_srch_late;
  reg [QUIET_WIDTH-1:0] det_srch_quiet;
  reg [SW-1:0] det_srch_stat_prev;

  // entry offered by the plan, as registered in the clock before a candidate
  reg det_srch_offer_valid;
  reg [TW-1:0] det_srch_offer_start;
  reg [ERH_APLEN_WIDTH-1:0] det_srch_offer_length;

  // candidate e kept for the offered entry after beating a peak on the aperture's last candidate
  reg det_srch_kept;
  reg det_srch_kept_last;
  reg det_srch_replay;
  reg det_srch_replay_miss;

  // capture end and the burst last declared
  reg det_srch_capture_end_valid;
  reg [TW-1:0] det_srch_capture_end;
  reg [TW-1:0] det_srch_capture_next;
  reg det_srch_last_valid;
  reg det_srch_last_truncated;
  reg [TW-1:0] det_srch_last_complete;

  wire det_srch_cand = det_floor_pass_valid;
  wire [TW-1:0] det_srch_t = det_corr_cand_time;
  wire det_srch_end_event = ing_valid & ing_last;

  function time_before;
    input [TW-1:0] a;
    input [TW-1:0] b;
    begin
      time_before = ($signed(a - b) < 0);
    end
  endfunction

  // candidate against the armed aperture
  wire [TW-1:0] det_srch_offset = det_srch_t - det_srch_start;
  wire det_srch_in_aperture = (det_srch_offset < {LENGTH_PAD, det_srch_length}) &
      (~det_bound_valid | ~time_before(
      det_srch_t, det_bound
  ));
  wire det_srch_aperture_last = (det_srch_offset == {LENGTH_PAD, det_srch_length} - TIME_ONE);
  wire det_srch_new_max = det_srch_in_aperture & det_floor_pass &
      (~det_srch_peak_valid | (det_corr_cand_stat > det_srch_peak_stat));
  wire det_srch_peak_after = det_srch_peak_valid | det_srch_new_max;
  wire [QUIET_WIDTH-1:0] det_srch_quiet_after = det_srch_new_max ? {QUIET_WIDTH{1'b0}} :
      det_srch_quiet + {{(QUIET_WIDTH - 1) {1'b0}}, det_srch_peak_valid & det_srch_in_aperture};
  wire det_srch_declare = det_srch_peak_after & ((det_srch_quiet_after == QUIET_LIMIT) | det_srch_aperture_last);
  wire det_srch_miss = det_srch_aperture_last & ~det_srch_peak_after;

  wire det_srch_cut = det_srch_end_event & ~time_before(ing_time, det_srch_start);
  // a replayed candidate that is the entry's last and lies below the bound leaves nothing to search
  wire det_srch_stale = det_srch_replay_miss | det_srch_first & ((det_srch_capture_end_valid & ~time_before(
      det_srch_capture_end, det_srch_start
  )) | ~time_before(
      det_search_time, det_srch_end
  ));

  // late wait, candidate e against the peak on e - 1 and the offered entry
  // The offer compare starts from registers, so it settles before the statistic compare.
  wire [TW-1:0] det_srch_offer_offset = det_search_time - det_srch_offer_start;
  // In the clock after a take the registered offer is still the entry just taken.
  wire det_srch_offer_covers = det_srch_offer_valid & ~det_srch_first &
      (det_srch_offer_offset < {LENGTH_PAD, det_srch_offer_length});
  wire det_srch_offer_last = (det_srch_offer_offset == {LENGTH_PAD, det_srch_offer_length} - TIME_ONE);
  wire det_srch_handover = det_floor_pass & (det_corr_cand_stat > det_srch_peak_stat) &
      det_srch_offer_covers;
  wire det_srch_keep = det_srch_cand & (det_srch_state == STATE_LATE) & ~det_srch_cut & ~det_srch_stale &
      det_srch_handover;

  // The kept candidate is judged in the clock that takes the offered entry, so that a candidate
  // arriving in the next clock meets the peak already in place. Its result is the one it would
  // give in that next clock. The offer covered e, so only the bound can leave it out.
  wire det_srch_take = (det_srch_state == STATE_IDLE) & plan_arm_valid & det_arm_ready;
  wire det_srch_replay_next = det_srch_take & det_srch_kept & ~det_srch_cand;
  wire det_srch_kept_covered = ~det_bound_valid | ~time_before(det_search_time, det_bound);
  wire det_srch_replay_wait = det_srch_replay_next & det_srch_kept_covered & det_srch_kept_last;

  reg det_srch_resolve;
  reg det_srch_resolve_detected;
  reg det_srch_cordic_start;
  wire det_srch_cordic_done;
  wire [ERH_PHASE_WIDTH-1:0] det_srch_phase;

  always @* begin
    det_srch_state_next = det_srch_state;
    det_srch_resolve = 1'b0;
    det_srch_resolve_detected = 1'b0;
    det_srch_cordic_start = 1'b0;
    case (det_srch_state)
      STATE_IDLE: begin
        if (det_srch_take) det_srch_state_next = det_srch_replay_wait ? STATE_LATE : STATE_SEARCH;
      end
      STATE_SEARCH: begin
        if (det_srch_cut | det_srch_stale) begin
          det_srch_resolve = 1'b1;
          det_srch_state_next = STATE_IDLE;
        end else if (det_srch_cand & det_srch_declare) begin
          if (det_srch_new_max) begin
            det_srch_state_next = STATE_LATE;
          end else begin
            det_srch_state_next   = STATE_PHASE;
            det_srch_cordic_start = 1'b1;
          end
        end else if (det_srch_cand & det_srch_miss) begin
          det_srch_resolve = 1'b1;
          det_srch_state_next = STATE_IDLE;
        end
      end
      STATE_LATE: begin
        if (det_srch_cut | det_srch_stale) begin
          det_srch_resolve = 1'b1;
          det_srch_state_next = STATE_IDLE;
        end else if (det_srch_cand) begin
          if (det_srch_handover) begin
            det_srch_resolve = 1'b1;
            det_srch_state_next = STATE_IDLE;
          end else begin
            det_srch_state_next   = STATE_PHASE;
            det_srch_cordic_start = 1'b1;
          end
        end
      end
      default: begin
        if (det_srch_cordic_done) begin
          det_srch_resolve = 1'b1;
          det_srch_resolve_detected = 1'b1;
          det_srch_state_next = STATE_IDLE;
        end
      end
    endcase
  end

  erh_detect_cordic u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .det_cordic_start(det_srch_cordic_start),
      .det_cordic_x(det_srch_peak_d_i),
      .det_cordic_y(det_srch_peak_d_q),
      .det_cordic_done(det_srch_cordic_done),
      .det_cordic_phase(det_srch_phase)
  );

  // The bound of a result is one of three registers: the end of the peak's burst, the end of
  // the aperture, or the sample after the capture end. Each compare below is made on all three
  // at once and the result selected, so that no compare waits for another.
  wire det_srch_clamp_peak = time_before(det_srch_capture_end, det_srch_peak_bound);
  wire det_srch_clamp_end = time_before(det_srch_capture_end, det_srch_end);
  wire det_srch_bound_clamp = det_srch_capture_end_valid &
      (det_srch_resolve_detected ? det_srch_clamp_peak : det_srch_clamp_end);
  wire [TW-1:0] det_srch_bound_candidate = det_srch_bound_clamp ? det_srch_capture_next :
      (det_srch_resolve_detected ? det_srch_peak_bound : det_srch_end);

  function pick_bound;
    input clamp;
    input detected;
    input on_peak;
    input on_end;
    input on_capture;
    begin
      pick_bound = clamp ? on_capture : (detected ? on_peak : on_end);
    end
  endfunction

  wire det_srch_bound_later = pick_bound(
      det_srch_bound_clamp,
      det_srch_resolve_detected,
      time_before(det_bound, det_srch_peak_bound),
      time_before(det_bound, det_srch_end),
      time_before(det_bound, det_srch_capture_next)
  );
  wire det_srch_bound_take = det_srch_resolve &
      ~(det_srch_resolve_detected & det_srch_last_truncated) &
      (~det_bound_valid | det_srch_bound_later);
  wire det_srch_in_air = det_srch_last_valid & time_before(ing_time, det_srch_last_complete);

  // bound as it stands after this clock's result, for a capture end in the same clock
  wire det_srch_before_candidate = pick_bound(
      det_srch_bound_clamp,
      det_srch_resolve_detected,
      time_before(ing_time, det_srch_peak_bound),
      time_before(ing_time, det_srch_end),
      time_before(ing_time, det_srch_capture_next)
  );
  wire det_srch_before_bound_next = det_srch_bound_take ? det_srch_before_candidate :
      time_before(ing_time, det_bound);
  wire det_srch_bound_next_valid = det_srch_bound_take | det_bound_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_srch_state <= STATE_IDLE;
      det_arm_ready <= 1'b0;
      det_srch_first <= 1'b0;
      det_srch_slot <= {ERH_SLOT_WIDTH{1'b0}};
      det_srch_start <= {TW{1'b0}};
      det_srch_length <= {ERH_APLEN_WIDTH{1'b0}};
      det_srch_end <= {TW{1'b0}};
      det_srch_modcod <= {ERH_MODCOD_WIDTH{1'b0}};
      det_srch_size <= {ERH_SIZE_WIDTH{1'b0}};
      det_srch_burst_len <= {ERH_BLEN_WIDTH{1'b0}};
      det_srch_peak_valid <= 1'b0;
      det_srch_peak_time <= {TW{1'b0}};
      det_srch_peak_bound <= {TW{1'b0}};
      det_srch_peak_stat <= {SW{1'b0}};
      det_srch_peak_d_i <= {ERH_CORR_DIFF_WIDTH{1'b0}};
      det_srch_peak_d_q <= {ERH_CORR_DIFF_WIDTH{1'b0}};
      det_srch_early <= {SW{1'b0}};
      det_srch_late <= {SW{1'b0}};
      det_srch_quiet <= {QUIET_WIDTH{1'b0}};
      det_srch_stat_prev <= {SW{1'b0}};
      det_srch_offer_valid <= 1'b0;
      det_srch_offer_start <= {TW{1'b0}};
      det_srch_offer_length <= {ERH_APLEN_WIDTH{1'b0}};
      det_srch_kept <= 1'b0;
      det_srch_kept_last <= 1'b0;
      det_srch_replay <= 1'b0;
      det_srch_replay_miss <= 1'b0;
      det_search_time <= {TW{1'b0}};
      det_srch_capture_end_valid <= 1'b0;
      det_srch_capture_end <= {TW{1'b0}};
      det_srch_capture_next <= TIME_ONE;
      det_srch_last_valid <= 1'b0;
      det_srch_last_truncated <= 1'b0;
      det_srch_last_complete <= {TW{1'b0}};
      det_bound <= {TW{1'b0}};
      det_bound_valid <= 1'b0;
      det_res_valid <= 1'b0;
      det_res_slot <= {ERH_SLOT_WIDTH{1'b0}};
      det_res_detected <= 1'b0;
      det_res_uw_time <= {TW{1'b0}};
      det_res_metric <= {SW{1'b0}};
      det_burst_valid <= 1'b0;
      det_burst_slot <= {ERH_SLOT_WIDTH{1'b0}};
      det_burst_uw_time <= {TW{1'b0}};
      det_burst_stat_early <= {SW{1'b0}};
      det_burst_stat_peak <= {SW{1'b0}};
      det_burst_stat_late <= {SW{1'b0}};
      det_burst_phase <= {ERH_PHASE_WIDTH{1'b0}};
      det_burst_modcod <= {ERH_MODCOD_WIDTH{1'b0}};
      det_burst_size <= {ERH_SIZE_WIDTH{1'b0}};
      det_burst_len <= {ERH_BLEN_WIDTH{1'b0}};
    end else begin
      det_srch_state  <= det_srch_state_next;
      det_arm_ready   <= (det_srch_state_next == STATE_IDLE);
      det_res_valid   <= 1'b0;
      det_burst_valid <= 1'b0;

      // arm
      if (det_srch_take) begin
        det_srch_first <= 1'b1;
        det_srch_slot <= plan_arm_slot;
        det_srch_start <= plan_arm_start;
        det_srch_length <= plan_arm_length;
        det_srch_end <= plan_arm_start + {LENGTH_PAD, plan_arm_length};
        det_srch_modcod <= plan_arm_modcod;
        det_srch_size <= plan_arm_size;
        det_srch_burst_len <= plan_arm_burst_len;
        det_srch_peak_valid <= det_srch_replay_next & det_srch_kept_covered;
        det_srch_quiet <= {QUIET_WIDTH{1'b0}};
      end else begin
        det_srch_first <= 1'b0;
      end

      // offer
      det_srch_offer_valid <= plan_arm_valid;
      det_srch_offer_start <= plan_arm_start;
      det_srch_offer_length <= plan_arm_length;

      // kept candidate, dropped by the next candidate
      if (det_srch_keep) begin
        det_srch_kept <= 1'b1;
        det_srch_kept_last <= det_srch_offer_last;
      end else if (det_srch_cand | det_srch_take) begin
        det_srch_kept <= 1'b0;
      end
      det_srch_replay <= det_srch_replay_next;
      det_srch_replay_miss <= det_srch_replay_next & det_srch_kept_last & ~det_srch_kept_covered;
      if (det_srch_replay_next) det_srch_peak_bound <= det_search_time + {BLEN_PAD, plan_arm_burst_len};
      if (det_srch_keep) begin
        det_srch_peak_time <= det_srch_t;
        det_srch_peak_stat <= det_corr_cand_stat;
        det_srch_peak_d_i  <= det_corr_cand_d_i;
        det_srch_peak_d_q  <= det_corr_cand_d_q;
        det_srch_early     <= det_srch_stat_prev;
      end

      // every candidate, the search time held at e while e is kept
      if (det_srch_replay) det_search_time <= det_search_time + TIME_ONE;
      if (det_srch_cand) begin
        det_srch_stat_prev <= det_corr_cand_stat;
        if (!det_srch_keep) det_search_time <= det_srch_t + TIME_ONE;
      end

      // running maximum
      if (det_srch_cand && det_srch_state == STATE_SEARCH && !det_srch_stale && !det_srch_cut) begin
        det_srch_quiet <= det_srch_quiet_after;
        if (det_srch_new_max) begin
          det_srch_peak_valid <= 1'b1;
          det_srch_peak_time <= det_srch_t;
          det_srch_peak_bound <= det_srch_t + {BLEN_PAD, det_srch_burst_len};
          det_srch_peak_stat <= det_corr_cand_stat;
          det_srch_peak_d_i <= det_corr_cand_d_i;
          det_srch_peak_d_q <= det_corr_cand_d_q;
          det_srch_early <= det_srch_stat_prev;
        end else if (det_srch_peak_valid && det_srch_quiet == {QUIET_WIDTH{1'b0}}) begin
          det_srch_late <= det_corr_cand_stat;
        end
        if (det_srch_declare && !det_srch_new_max) begin
          det_srch_last_valid <= 1'b1;
          det_srch_last_truncated <= 1'b0;
          det_srch_last_complete <= det_srch_peak_time + {BLEN_PAD, det_srch_burst_len} + COMPLETE_OFFSET;
        end
      end

      // a peak on the last candidate is declared only once candidate e fails to beat it
      if (det_srch_cand && det_srch_state == STATE_LATE && !det_srch_cut && !det_srch_stale) begin
        det_srch_late <= det_corr_cand_stat;
        if (!det_srch_handover) begin
          det_srch_last_valid <= 1'b1;
          det_srch_last_truncated <= 1'b0;
          det_srch_last_complete <= det_srch_peak_time + {BLEN_PAD, det_srch_burst_len} + COMPLETE_OFFSET;
        end
      end

      // resolution
      if (det_srch_resolve) begin
        det_res_valid <= 1'b1;
        det_res_slot <= det_srch_slot;
        det_res_detected <= det_srch_resolve_detected;
        det_res_uw_time <= det_srch_resolve_detected ? det_srch_peak_time : {TW{1'b0}};
        det_res_metric <= det_srch_resolve_detected ? det_srch_peak_stat : {SW{1'b0}};
        det_burst_valid <= det_srch_resolve_detected;
        det_burst_slot <= det_srch_slot;
        det_burst_uw_time <= det_srch_peak_time;
        det_burst_stat_early <= det_srch_early;
        det_burst_stat_peak <= det_srch_peak_stat;
        det_burst_stat_late <= det_srch_late;
        det_burst_phase <= det_srch_phase;
        det_burst_modcod <= det_srch_modcod;
        det_burst_size <= det_srch_size;
        det_burst_len <= det_srch_burst_len;
      end

      // lower bound
      if (det_bound_valid && time_before(det_bound, det_search_time)) det_bound_valid <= 1'b0;
      if (det_srch_bound_take) begin
        det_bound <= det_srch_bound_candidate;
        det_bound_valid <= 1'b1;
      end

      // capture end
      if (det_srch_capture_end_valid && time_before(det_srch_capture_end, det_search_time))
        det_srch_capture_end_valid <= 1'b0;
      if (det_srch_last_valid && time_before(det_srch_last_complete, det_search_time))
        det_srch_last_valid <= 1'b0;
      if (det_srch_end_event) begin
        det_srch_capture_end_valid <= 1'b1;
        det_srch_capture_end <= ing_time;
        det_srch_capture_next <= ing_time + TIME_ONE;
        // neither a burst nor an aperture cut by the capture end holds the bound beyond it
        if (det_srch_in_air) begin
          det_srch_last_truncated <= 1'b1;
        end
        if (det_srch_in_air || (det_srch_bound_next_valid && det_srch_before_bound_next)) begin
          det_bound <= ing_time + TIME_ONE;
          det_bound_valid <= 1'b1;
        end
      end
    end
  end

endmodule
