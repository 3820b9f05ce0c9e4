module erh_plan_ring #(
    parameter MAX_K = 6144
) (
    clk,
    rst_n,
    cfg_enable,
    host_wr_en,
    host_wr_slot,
    host_wr_word,
    host_wr_data,
    host_wr_strb,
    host_wr_owned,
    host_prod_wr_en,
    host_prod_wr_value,
    host_prod_wr_ok,
    host_rd_en,
    host_rd_slot,
    host_rd_word,
    host_rd_ready,
    host_rd_data,
    ring_prod,
    ring_cons,
    ring_pending,
    ring_armed,
    ring_empty_event,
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
    det_floor_time,
    det_floor_time_valid,
    plan_occupied,
    plan_agc_hold,
    sync_drop_valid,
    sync_drop_slot,
    llr_res_valid,
    llr_res_slot,
    llr_res_truncated,
    plan_rec_valid,
    out_rec_ready,
    plan_rec,
    out_done_valid
);

  // the shared include files define more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_air.vh"
  `include "erh_modcod.vh"
  `include "erh_blocksize.vh"
  `include "erh_burstlen.vh"
  `include "erh_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire cfg_enable;

  input wire host_wr_en;
  input wire [ERH_SLOT_WIDTH-1:0] host_wr_slot;
  input wire [ERH_ENTRY_WORD_WIDTH-1:0] host_wr_word;
  input wire [ERH_AXIL_DATA_WIDTH-1:0] host_wr_data;
  input wire [ERH_AXIL_STRB_WIDTH-1:0] host_wr_strb;
  output wire host_wr_owned;
  input wire host_prod_wr_en;
  input wire [ERH_RING_PTR_WIDTH-1:0] host_prod_wr_value;
  output wire host_prod_wr_ok;
  input wire host_rd_en;
  input wire [ERH_SLOT_WIDTH-1:0] host_rd_slot;
  input wire [ERH_ENTRY_WORD_WIDTH-1:0] host_rd_word;
  output wire host_rd_ready;
  output wire [ERH_AXIL_DATA_WIDTH-1:0] host_rd_data;

  output wire [ERH_RING_PTR_WIDTH-1:0] ring_prod;
  output wire [ERH_RING_PTR_WIDTH-1:0] ring_cons;
  output wire [ERH_RING_PTR_WIDTH-1:0] ring_pending;
  output wire ring_armed;
  output wire ring_empty_event;

  output wire plan_arm_valid;
  input wire det_arm_ready;
  output wire [ERH_SLOT_WIDTH-1:0] plan_arm_slot;
  output wire [ERH_TIME_WIDTH-1:0] plan_arm_start;
  output wire [ERH_APLEN_WIDTH-1:0] plan_arm_length;
  output wire [ERH_MODCOD_WIDTH-1:0] plan_arm_modcod;
  output wire [ERH_SIZE_WIDTH-1:0] plan_arm_size;
  output wire [ERH_BLEN_WIDTH-1:0] plan_arm_burst_len;
  input wire det_res_valid;
  input wire [ERH_SLOT_WIDTH-1:0] det_res_slot;
  input wire det_res_detected;
  input wire [ERH_TIME_WIDTH-1:0] det_res_uw_time;
  input wire [ERH_METRIC_WIDTH-1:0] det_res_metric;
  input wire [ERH_TIME_WIDTH-1:0] det_bound;
  input wire det_bound_valid;
  input wire [ERH_TIME_WIDTH-1:0] det_search_time;
  input wire [ERH_TIME_WIDTH-1:0] det_floor_time;
  input wire det_floor_time_valid;
  output reg plan_occupied;
  output reg plan_agc_hold;

  input wire sync_drop_valid;
  input wire [ERH_SLOT_WIDTH-1:0] sync_drop_slot;
  input wire llr_res_valid;
  input wire [ERH_SLOT_WIDTH-1:0] llr_res_slot;
  input wire llr_res_truncated;

  output reg plan_rec_valid;
  input wire out_rec_ready;
  output reg [ERH_REC_WIDTH-1:0] plan_rec;
  input wire out_done_valid;

  localparam TW = ERH_TIME_WIDTH;
  localparam PW = ERH_RING_PTR_WIDTH;
  localparam LOOKUP_VALID_BIT = ERH_SIZE_WIDTH;
  localparam LOOKUP_WIDTH = ERH_SIZE_WIDTH + 1;
  localparam MARGIN_WIDTH = ERH_APLEN_WIDTH + 1;
  localparam SPAN_WIDTH = MARGIN_WIDTH + 1;
  localparam QUEUE_DEPTH = 3;
  localparam CLAIM_BITS = QUEUE_DEPTH + 4;
  localparam CLAIM_WIDTH = 3;
  localparam QUEUE_SLOT_BITS = QUEUE_DEPTH * ERH_SLOT_WIDTH;
  localparam QUEUE_PTR_BITS = QUEUE_DEPTH * PW;
  localparam QUEUE_START_BITS = QUEUE_DEPTH * ERH_TIME_WIDTH;
  localparam QUEUE_END_BITS = QUEUE_DEPTH * ERH_TIME_WIDTH;
  localparam QUEUE_LENGTH_BITS = QUEUE_DEPTH * ERH_APLEN_WIDTH;
  localparam QUEUE_MODCOD_BITS = QUEUE_DEPTH * ERH_MODCOD_WIDTH;
  localparam QUEUE_SIZE_BITS = QUEUE_DEPTH * ERH_SIZE_WIDTH;
  localparam QUEUE_BLEN_BITS = QUEUE_DEPTH * ERH_BLEN_WIDTH;

  localparam [PW-1:0] RING_FULL_COUNT = ERH_RING_DEPTH;
  localparam [ERH_APLEN_WIDTH-1:0] APERTURE_LIMIT = ERH_APERTURE_MAX;
  localparam integer MAX_K_VALUE = MAX_K;
  localparam [ERH_KBITS_WIDTH-1:0] MAX_K_BITS = MAX_K_VALUE[ERH_KBITS_WIDTH-1:0];
  localparam [MARGIN_WIDTH-1:0] OCCUPANCY_MARGIN = ERH_FILTER_TAIL + ERH_RRC_TAPS;
  localparam [CLAIM_WIDTH-1:0] QUEUE_FULL = QUEUE_DEPTH;
  localparam [TW-1:0] AGC_HOLD_LEAD = ERH_AGC_HOLD_LEAD;
  localparam [TW-1:0] TIME_HALF = {1'b1, {(TW - 1) {1'b0}}};
  localparam [TW-1:0] TIME_QUARTER = {2'b01, {(TW - 2) {1'b0}}};

  function [ERH_BLEN_WIDTH-1:0] largest_burst_len;
    input integer modcod_count;
    integer modcod;
    integer size;
    reg [ERH_BLEN_WIDTH-1:0] length;
    begin
      largest_burst_len = {ERH_BLEN_WIDTH{1'b0}};
      for (modcod = 0; modcod < modcod_count; modcod = modcod + 1) begin
        for (size = 0; size < ERH_SIZE_COUNT; size = size + 1) begin
          length = erh_burst_len(modcod[ERH_MODCOD_WIDTH-1:0], size[ERH_SIZE_WIDTH-1:0]);
          if (length > largest_burst_len) begin
            largest_burst_len = length;
          end
        end
      end
    end
  endfunction

  localparam [ERH_BLEN_WIDTH-1:0] BURST_LEN_LARGEST = largest_burst_len(ERH_MODCOD_COUNT);

  function time_before;
    input [TW-1:0] a;
    input [TW-1:0] b;
    begin
      time_before = (a - b) >= TIME_HALF;
    end
  endfunction

  // a at least 2^30 later than b and not wrapped
  function time_stale;
    input [TW-1:0] a;
    input [TW-1:0] b;
    reg [TW-1:0] difference;
    begin
      difference = a - b;
      time_stale = (difference >= TIME_QUARTER) & (difference < TIME_HALF);
    end
  endfunction

  // a later than b, modulo 2^32
  function time_later;
    input [TW-1:0] a;
    input [TW-1:0] b;
    reg [TW-1:0] difference;
    begin
      difference = a - b;
      time_later = (difference != {TW{1'b0}}) & ~difference[TW-1];
    end
  endfunction

  function [CLAIM_WIDTH-1:0] count_claims;
    input [CLAIM_BITS-1:0] claims;
    integer index;
    begin
      count_claims = {CLAIM_WIDTH{1'b0}};
      for (index = 0; index < CLAIM_BITS; index = index + 1) begin
        count_claims = count_claims + {{(CLAIM_WIDTH - 1) {1'b0}}, claims[index]};
      end
    end
  endfunction

  integer i;

  // outcome records
  reg [ERH_RING_DEPTH-1:0] rec_resolved;
  reg [ERH_OUTCOME_WIDTH-1:0] rec_outcome[0:ERH_RING_DEPTH-1];
  reg [ERH_REASON_WIDTH-1:0] rec_reason[0:ERH_RING_DEPTH-1];
  reg [TW-1:0] rec_uw_time[0:ERH_RING_DEPTH-1];
  reg [ERH_METRIC_WIDTH-1:0] rec_metric[0:ERH_RING_DEPTH-1];

  // ring indices
  reg [PW-1:0] prod;
  reg [PW-1:0] cons;
  reg [PW-1:0] issue_ptr;
  reg [PW-1:0] release_ptr;
  reg [PW-1:0] scan_ptr;

  wire [PW-1:0] pending = prod - cons;
  wire [ERH_SLOT_WIDTH-1:0] host_wr_offset = host_wr_slot - cons[ERH_SLOT_WIDTH-1:0];
  wire [PW-1:0] prod_new_distance = host_prod_wr_value - cons;

  assign ring_prod = prod;
  assign ring_cons = cons;
  assign ring_pending = pending;
  assign host_wr_owned = (pending == RING_FULL_COUNT) | ({1'b0, host_wr_offset} < pending);
  assign host_prod_wr_ok = (prod_new_distance >= pending) & (prod_new_distance <= RING_FULL_COUNT);
  assign ring_empty_event = out_done_valid & (cons + 1'b1 == prod);

  // entry store
  wire [    ERH_TIME_WIDTH-1:0] entry_start;
  wire [   ERH_APLEN_WIDTH-1:0] entry_aplen;
  wire [   ERH_KBITS_WIDTH-1:0] entry_kbits;
  wire [  ERH_MODCOD_WIDTH-1:0] entry_modcod;
  wire [ERH_TERMINAL_WIDTH-1:0] entry_terminal;
  wire                          release_rd_req;
  wire                          release_rd_grant;
  wire                          val_rd_req;
  wire                          val_rd_grant;
  wire                          scan_rd_req;
  wire                          scan_urgent;
  wire                          scan_rd_grant;
  wire [    ERH_SLOT_WIDTH-1:0] release_slot = release_ptr[ERH_SLOT_WIDTH-1:0];

  erh_plan_entries u_entries (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_wr_en      (host_wr_en & ~host_wr_owned),
      .host_wr_slot    (host_wr_slot),
      .host_wr_word    (host_wr_word),
      .host_wr_data    (host_wr_data),
      .host_wr_strb    (host_wr_strb),
      .host_rd_en      (host_rd_en),
      .host_rd_slot    (host_rd_slot),
      .host_rd_word    (host_rd_word),
      .host_rd_ready   (host_rd_ready),
      .host_rd_data    (host_rd_data),
      .release_rd_req  (release_rd_req),
      .release_rd_slot (release_slot),
      .release_rd_grant(release_rd_grant),
      .val_rd_req      (val_rd_req),
      .val_rd_slot     (issue_ptr[ERH_SLOT_WIDTH-1:0]),
      .val_rd_grant    (val_rd_grant),
      .scan_rd_req     (scan_rd_req),
      .scan_rd_slot    (scan_ptr[ERH_SLOT_WIDTH-1:0]),
      .scan_rd_grant   (scan_rd_grant),
      .entry_start     (entry_start),
      .entry_aplen     (entry_aplen),
      .entry_kbits     (entry_kbits),
      .entry_modcod    (entry_modcod),
      .entry_terminal  (entry_terminal)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod <= {PW{1'b0}};
      cons <= {PW{1'b0}};
    end else begin
      if (host_prod_wr_en & host_prod_wr_ok) begin
        prod <= host_prod_wr_value;
      end
      if (out_done_valid) begin
        cons <= cons + 1'b1;
      end
    end
  end

  // validation pipeline, one store read per clock
  // After a rewind the entries up to redo_ptr are read again. They passed before, so they skip
  // the checks, and those resolved or released meanwhile are passed over.
  reg val_s0;
  reg val_s1;
  reg val_s2;
  reg val_s3;
  reg val_redo_s0;
  reg val_redo_s1;
  reg val_redo_s2;
  reg val_redo_s3;
  reg [PW-1:0] val_ptr_s0;
  reg [PW-1:0] val_ptr_s1;
  reg [PW-1:0] val_ptr_s2;
  reg [PW-1:0] val_ptr_s3;
  reg [TW-1:0] val_start_s1;
  reg [TW-1:0] val_start_s2;
  reg [TW-1:0] val_start_s3;
  reg [ERH_APLEN_WIDTH-1:0] val_aplen_s1;
  reg [ERH_APLEN_WIDTH-1:0] val_aplen_s2;
  reg [ERH_APLEN_WIDTH-1:0] val_aplen_s3;
  reg [TW-1:0] val_end_s3;
  reg [ERH_KBITS_WIDTH-1:0] val_kbits_s1;
  reg [ERH_MODCOD_WIDTH-1:0] val_modcod_s1;
  reg [ERH_MODCOD_WIDTH-1:0] val_modcod_s2;
  reg [ERH_MODCOD_WIDTH-1:0] val_modcod_s3;
  reg val_modcod_bad_s2;
  reg val_size_unlisted_s2;
  reg val_size_above_s2;
  reg val_aplen_zero_s2;
  reg val_aplen_long_s2;
  reg val_order_bad_s2;
  reg [ERH_SIZE_WIDTH-1:0] val_size_s2;
  reg [ERH_SIZE_WIDTH-1:0] val_size_s3;
  reg [ERH_REASON_WIDTH-1:0] val_reason_s3;
  reg [ERH_BLEN_WIDTH-1:0] val_burst_len_s3;

  reg val_redo_open_s2;
  reg val_redo_open_s3;
  reg [PW-1:0] checked_ptr;
  reg [PW-1:0] redo_ptr;
  reg redo_active;

  wire [ERH_SLOT_WIDTH-1:0] val_slot_s3 = val_ptr_s3[ERH_SLOT_WIDTH-1:0];

  reg order_valid;
  reg [TW-1:0] order_start;
  reg order_stale;
  reg order_compared;
  reg order_outside;

  // queue of checked entries, place 0 offered to the detector
  reg [QUEUE_DEPTH-1:0] queue_valid;
  reg [QUEUE_PTR_BITS-1:0] queue_ptr;
  reg [QUEUE_START_BITS-1:0] queue_start;
  reg [QUEUE_END_BITS-1:0] queue_end;
  reg [QUEUE_LENGTH_BITS-1:0] queue_length;
  reg [QUEUE_MODCOD_BITS-1:0] queue_modcod;
  reg [QUEUE_SIZE_BITS-1:0] queue_size;
  reg [QUEUE_BLEN_BITS-1:0] queue_burst_len;
  reg [QUEUE_DEPTH-1:0] queue_over;
  reg arm_passed;
  reg arm_held;

  // shadowed entries, each behind the queued or armed entry whose aperture ends no earlier
  reg [ERH_RING_DEPTH-1:0] shadow;
  reg shadow_now_valid;
  reg [ERH_SLOT_WIDTH-1:0] shadow_now_slot;
  reg [QUEUE_DEPTH-1:0] shadow_place;
  reg shadow_armed;

  // armed flag, and the entry last taken or rejected as late at the head
  reg det_armed;
  reg [PW-1:0] arm_ptr;
  reg [TW-1:0] arm_end;
  reg arm_over;

  wire [QUEUE_SLOT_BITS-1:0] queue_slot;

  genvar slot_place;
  generate
    for (slot_place = 0; slot_place < QUEUE_DEPTH; slot_place = slot_place + 1) begin : g_slot
      assign queue_slot[slot_place*ERH_SLOT_WIDTH+:ERH_SLOT_WIDTH] = queue_ptr[slot_place*PW+:ERH_SLOT_WIDTH];
    end
  endgenerate

  wire rewind;
  wire [PW-1:0] rewind_ptr = arm_ptr + 1'b1;

  wire [LOOKUP_WIDTH-1:0] size_lookup = erh_size_lookup_valid_index(val_kbits_s1);
  wire val_take = val_rd_grant;
  wire val_failed_s2 = val_modcod_bad_s2 | val_size_unlisted_s2 | val_size_above_s2 | val_aplen_zero_s2 |
      val_aplen_long_s2 | val_order_bad_s2;
  wire [ERH_SLOT_WIDTH-1:0] val_slot_s1 = val_ptr_s1[ERH_SLOT_WIDTH-1:0];
  wire val_redo_open_s1 = ~rec_resolved[val_slot_s1] & ((val_ptr_s1 - release_ptr) < (prod - release_ptr));
  wire val_pass_s2 = val_s2 & (val_redo_s2 ? val_redo_open_s2 : ~val_failed_s2);
  wire val_first_pass_s2 = val_s2 & ~val_redo_s2 & ~val_failed_s2;
  wire val_pass_s3 = val_s3 & (val_redo_s3 ? val_redo_open_s3 : (val_reason_s3 == ERH_REASON_NONE));
  wire val_first_pass_s3 = val_s3 & ~val_redo_s3 & (val_reason_s3 == ERH_REASON_NONE);
  wire val_reject_s3 = val_s3 & ~val_redo_s3 & (val_reason_s3 != ERH_REASON_NONE);
  wire [PW-1:0] checked_next = val_s3 ? val_ptr_s3 + 1'b1 : checked_ptr;

  // An entry in s0 or s1 claims a place as if it passes. From s2 on its outcome is known, so a
  // rejected entry frees its claim and the next read can start.
  wire [CLAIM_WIDTH-1:0] queue_claimed = count_claims(
      {queue_valid, val_s0, val_s1, val_pass_s2, val_pass_s3}
  );

  assign val_rd_req = cfg_enable & (issue_ptr != prod) & (queue_claimed < QUEUE_FULL) & ~scan_urgent & ~rewind;

  // order reference of the entry in s1, forwarded from the first passes ahead of it
  wire order_after_s2 = time_later(val_start_s1, val_start_s2);
  wire order_after_s3 = time_later(val_start_s1, val_start_s3);
  wire order_after_start = time_later(val_start_s1, order_start);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ptr <= {PW{1'b0}};
      checked_ptr <= {PW{1'b0}};
      redo_ptr <= {PW{1'b0}};
      redo_active <= 1'b0;
      val_s0 <= 1'b0;
      val_s1 <= 1'b0;
      val_s2 <= 1'b0;
      val_s3 <= 1'b0;
      val_redo_s0 <= 1'b0;
      val_redo_s1 <= 1'b0;
      val_redo_s2 <= 1'b0;
      val_redo_s3 <= 1'b0;
      val_redo_open_s2 <= 1'b0;
      val_redo_open_s3 <= 1'b0;
      val_ptr_s0 <= {PW{1'b0}};
      val_ptr_s1 <= {PW{1'b0}};
      val_ptr_s2 <= {PW{1'b0}};
      val_ptr_s3 <= {PW{1'b0}};
      val_start_s1 <= {TW{1'b0}};
      val_start_s2 <= {TW{1'b0}};
      val_start_s3 <= {TW{1'b0}};
      val_aplen_s1 <= {ERH_APLEN_WIDTH{1'b0}};
      val_aplen_s2 <= {ERH_APLEN_WIDTH{1'b0}};
      val_aplen_s3 <= {ERH_APLEN_WIDTH{1'b0}};
      val_end_s3 <= {TW{1'b0}};
      val_kbits_s1 <= {ERH_KBITS_WIDTH{1'b0}};
      val_modcod_s1 <= {ERH_MODCOD_WIDTH{1'b0}};
      val_modcod_s2 <= {ERH_MODCOD_WIDTH{1'b0}};
      val_modcod_s3 <= {ERH_MODCOD_WIDTH{1'b0}};
      val_modcod_bad_s2 <= 1'b0;
      val_size_unlisted_s2 <= 1'b0;
      val_size_above_s2 <= 1'b0;
      val_aplen_zero_s2 <= 1'b0;
      val_aplen_long_s2 <= 1'b0;
      val_order_bad_s2 <= 1'b0;
      val_size_s2 <= {ERH_SIZE_WIDTH{1'b0}};
      val_size_s3 <= {ERH_SIZE_WIDTH{1'b0}};
      val_reason_s3 <= ERH_REASON_NONE;
      val_burst_len_s3 <= {ERH_BLEN_WIDTH{1'b0}};
    end else begin
      checked_ptr <= checked_next;

      // a rewind drops the entries in the checks and reads from the one after the entry that left
      if (rewind) begin
        val_s0 <= 1'b0;
        val_s1 <= 1'b0;
        val_s2 <= 1'b0;
        val_s3 <= 1'b0;
        issue_ptr <= rewind_ptr;
        if (!(redo_active | val_redo_s0 | val_redo_s1 | val_redo_s2 | val_redo_s3)) begin
          redo_ptr <= checked_next;
          redo_active <= rewind_ptr != checked_next;
        end else begin
          redo_active <= rewind_ptr != redo_ptr;
        end
      end else begin
        val_s0 <= val_take;
        val_s1 <= val_s0;
        val_s2 <= val_s1;
        val_s3 <= val_s2;
        if (val_take) begin
          issue_ptr <= issue_ptr + 1'b1;
          if (issue_ptr + 1'b1 == redo_ptr) redo_active <= 1'b0;
        end
      end

      if (val_take) begin
        val_ptr_s0  <= issue_ptr;
        val_redo_s0 <= redo_active;
      end

      // entry words
      if (val_s0) begin
        val_ptr_s1    <= val_ptr_s0;
        val_redo_s1   <= val_redo_s0;
        val_start_s1  <= entry_start;
        val_aplen_s1  <= entry_aplen;
        val_kbits_s1  <= entry_kbits;
        val_modcod_s1 <= entry_modcod;
      end

      // static checks
      if (val_s1) begin
        val_ptr_s2 <= val_ptr_s1;
        val_redo_s2 <= val_redo_s1;
        val_redo_open_s2 <= val_redo_open_s1;
        val_start_s2 <= val_start_s1;
        val_aplen_s2 <= val_aplen_s1;
        val_modcod_s2 <= val_modcod_s1;
        val_modcod_bad_s2 <= ~erh_modcod_valid(val_modcod_s1);
        val_size_unlisted_s2 <= ~size_lookup[LOOKUP_VALID_BIT];
        val_size_above_s2 <= val_kbits_s1 > MAX_K_BITS;
        val_aplen_zero_s2 <= val_aplen_s1 == {ERH_APLEN_WIDTH{1'b0}};
        val_aplen_long_s2 <= val_aplen_s1 > APERTURE_LIMIT;
        val_size_s2 <= size_lookup[ERH_SIZE_WIDTH-1:0];
        if (val_first_pass_s2) val_order_bad_s2 <= ~order_after_s2;
        else if (val_first_pass_s3) val_order_bad_s2 <= ~order_after_s3;
        else val_order_bad_s2 <= order_valid & ~order_after_start;
      end

      // first failing check names the reason
      if (val_s2) begin
        val_ptr_s3    <= val_ptr_s2;
        val_redo_s3   <= val_redo_s2;
        val_redo_open_s3 <= val_redo_open_s2;
        val_start_s3  <= val_start_s2;
        val_aplen_s3  <= val_aplen_s2;
        val_end_s3    <= val_start_s2 + {{(TW - ERH_APLEN_WIDTH) {1'b0}}, val_aplen_s2};
        val_modcod_s3 <= val_modcod_s2;
        val_size_s3   <= val_size_s2;
        if (val_modcod_bad_s2) val_reason_s3 <= ERH_REASON_MODCOD;
        else if (val_size_unlisted_s2) val_reason_s3 <= ERH_REASON_SIZE_UNLISTED;
        else if (val_size_above_s2) val_reason_s3 <= ERH_REASON_SIZE_ABOVE_MAX;
        else if (val_aplen_zero_s2) val_reason_s3 <= ERH_REASON_APLEN_ZERO;
        else if (val_aplen_long_s2) val_reason_s3 <= ERH_REASON_APLEN_LONG;
        else if (val_order_bad_s2) val_reason_s3 <= ERH_REASON_ORDER;
        else val_reason_s3 <= ERH_REASON_NONE;
        val_burst_len_s3 <= (val_modcod_bad_s2 | val_size_unlisted_s2) ? {ERH_BLEN_WIDTH{1'b0}} : erh_burst_len(
            val_modcod_s2, val_size_s2
        );
      end
    end
  end

  // order reference
  // The reference is dropped only when the search time steps into the window 2^30 to 2^31 - 1 past
  // it. A start that already lies in that window when its entry passes stays the reference until
  // the search time comes round again. order_stale lags order_start by one clock, so the first
  // comparison after a new start is skipped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_valid <= 1'b0;
      order_start <= {TW{1'b0}};
      order_stale <= 1'b0;
      order_compared <= 1'b0;
      order_outside <= 1'b0;
    end else begin
      order_stale <= time_stale(det_search_time, order_start);
      if (val_first_pass_s3) begin
        order_valid <= 1'b1;
        order_start <= val_start_s3;
        order_compared <= 1'b0;
        order_outside <= 1'b0;
      end else begin
        order_compared <= 1'b1;
        if (order_compared & ~order_stale) begin
          order_outside <= 1'b1;
        end
        if (order_compared & order_stale & order_outside) begin
          order_valid <= 1'b0;
        end
      end
    end
  end

  // late check, every time compared against the search time to stay inside one half turn
  // A waiting entry's flags are loaded from the compares made on the entry that moves into its
  // place, so the head can be offered, rejected or resolved in the clock after it moves up.
  reg bound_open_s1;
  reg [TW-1:0] bound_seen;
  reg bound_stale;
  wire bound_fresh = det_bound != bound_seen;
  wire val_passed_s3 = time_later(det_search_time, val_start_s3);
  wire val_over_s3 = ~time_before(det_search_time, val_end_s3);
  wire [QUEUE_DEPTH-1:0] place_passed;
  wire [QUEUE_DEPTH-1:0] place_over;
  wire [QUEUE_DEPTH-1:0] place_shadows;

  genvar flag_place;
  generate
    for (flag_place = 0; flag_place < QUEUE_DEPTH; flag_place = flag_place + 1) begin : g_flag
      assign place_passed[flag_place] = time_later(det_search_time, queue_start[flag_place*TW+:TW]);
      assign place_over[flag_place] = ~time_before(det_search_time, queue_end[flag_place*TW+:TW]);
      assign place_shadows[flag_place] = ~time_later(val_end_s3, queue_end[flag_place*TW+:TW]);
    end
  endgenerate

  wire armed_shadows = ~time_later(val_end_s3, arm_end);

  // head of the queue
  // An entry offered when ENABLE falls is offered again whenever it is not late, until the
  // detector takes it, because the detector may already have left a candidate to it. Shadowed
  // entries ahead of the head keep it back until they are resolved or dropped.
  wire [ERH_SLOT_WIDTH-1:0] arm_slot = queue_slot[ERH_SLOT_WIDTH-1:0];
  wire arm_late = arm_passed & ~bound_open_s1;

  // a passed aperture is resolved whatever the bound while an entry is armed, else only when not late
  wire resolve_allowed = cfg_enable & (det_armed | bound_open_s1);
  // only a prefix retires, so a shadowed group never loses the entry it follows
  wire [QUEUE_DEPTH-1:0] over_lead;

  assign over_lead[0] = queue_over[0];

  genvar lead_place;
  generate
    for (lead_place = 1; lead_place < QUEUE_DEPTH; lead_place = lead_place + 1) begin : g_lead
      assign over_lead[lead_place] = over_lead[lead_place-1] & queue_over[lead_place];
    end
  endgenerate

  wire [QUEUE_DEPTH-1:0] queue_retire = queue_valid & over_lead & {QUEUE_DEPTH{resolve_allowed}};
  wire shadow_armed_resolve = shadow_armed & arm_over & resolve_allowed;

  // entries shadowed by the entry that left before its aperture passed are read again
  assign rewind = shadow_armed & cfg_enable & ~det_armed & ~shadow_armed_resolve;

  wire arm_offer = queue_valid[0] & ~arm_late & ~queue_retire[0] & (cfg_enable | arm_held) & ~shadow_armed;
  wire arm_take = arm_offer & det_arm_ready;
  wire arm_reject_late = queue_valid[0] & arm_late & cfg_enable & ~det_armed & ~shadow_armed;

  // the staying entries pack down in ring order, a passing entry into the first free place after them
  wire [QUEUE_DEPTH-1:0] queue_leave = queue_retire | {{(QUEUE_DEPTH - 1) {1'b0}}, arm_take | arm_reject_late};
  wire [QUEUE_DEPTH-1:0] queue_stay = queue_valid & ~queue_leave & {QUEUE_DEPTH{~rewind}};
  wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] queue_move;
  wire [QUEUE_DEPTH-1:0] valid_kept;
  wire [CLAIM_WIDTH-1:0] stay_below[0:QUEUE_DEPTH];

  assign stay_below[0] = {CLAIM_WIDTH{1'b0}};

  genvar move_place;
  genvar move_source;
  generate
    for (move_source = 0; move_source < QUEUE_DEPTH; move_source = move_source + 1) begin : g_stay
      assign stay_below[move_source+1] = stay_below[move_source] +
          {{(CLAIM_WIDTH - 1) {1'b0}}, queue_stay[move_source]};
    end
    for (move_place = 0; move_place < QUEUE_DEPTH; move_place = move_place + 1) begin : g_move
      for (move_source = 0; move_source < QUEUE_DEPTH; move_source = move_source + 1) begin : g_source
        assign queue_move[move_place*QUEUE_DEPTH+move_source] = queue_stay[move_source] &
            (stay_below[move_source] == move_place);
      end
      assign valid_kept[move_place] = |queue_move[move_place*QUEUE_DEPTH+:QUEUE_DEPTH];
    end
  endgenerate

  // The last entry that stays, else the entry taken now or still armed, is the one a passing
  // entry falls behind. Queued ends rise along the queue, so that entry's end is the latest.
  reg tail_place_valid;
  reg [QUEUE_DEPTH-1:0] tail_place;
  reg tail_place_shadows;
  integer tail_source;
  integer tail_target;

  always @* begin
    tail_place_valid = 1'b0;
    tail_place = {QUEUE_DEPTH{1'b0}};
    tail_place_shadows = 1'b0;
    for (tail_source = 0; tail_source < QUEUE_DEPTH; tail_source = tail_source + 1) begin
      if (queue_stay[tail_source]) begin
        tail_place_valid = 1'b1;
        for (tail_target = 0; tail_target < QUEUE_DEPTH; tail_target = tail_target + 1) begin
          tail_place[tail_target] = queue_move[tail_target*QUEUE_DEPTH+tail_source];
        end
        tail_place_shadows = place_shadows[tail_source];
      end
    end
  end

  wire tail_armed = ~tail_place_valid & (arm_take | det_armed & ~det_res_valid);
  wire tail_armed_shadows = arm_take ? place_shadows[0] : armed_shadows;
  wire val_shadow_s3 = val_pass_s3 & ~rewind &
      (tail_place_valid ? tail_place_shadows : tail_armed & tail_armed_shadows);

  // shadowed by the armed entry in the clock its shadowed entries are resolved, so resolved in the
  // next clock, which keeps the aperture compare off the path of the record writes
  wire val_shadow_now_s3 = val_shadow_s3 & ~tail_place_valid & shadow_armed_resolve;
  wire val_shadow_keep_s3 = val_shadow_s3 & ~val_shadow_now_s3;

  wire [QUEUE_DEPTH-1:0] queue_load = {QUEUE_DEPTH{val_pass_s3 & ~val_shadow_s3 & ~rewind}} & ~valid_kept &
      {valid_kept[QUEUE_DEPTH-2:0], 1'b1};

  reg [QUEUE_PTR_BITS-1:0] ptr_kept;
  integer kept_place;
  integer kept_source;
  reg [QUEUE_START_BITS-1:0] start_kept;
  reg [QUEUE_END_BITS-1:0] end_kept;
  reg [QUEUE_LENGTH_BITS-1:0] length_kept;
  reg [QUEUE_MODCOD_BITS-1:0] modcod_kept;
  reg [QUEUE_SIZE_BITS-1:0] size_kept;
  reg [QUEUE_BLEN_BITS-1:0] burst_len_kept;
  reg head_passed_kept;
  reg [QUEUE_DEPTH-1:0] over_kept;
  reg [QUEUE_DEPTH-1:0] shadow_kept;

  always @* begin
    ptr_kept = {QUEUE_PTR_BITS{1'b0}};
    start_kept = {QUEUE_START_BITS{1'b0}};
    end_kept = {QUEUE_END_BITS{1'b0}};
    length_kept = {QUEUE_LENGTH_BITS{1'b0}};
    modcod_kept = {QUEUE_MODCOD_BITS{1'b0}};
    size_kept = {QUEUE_SIZE_BITS{1'b0}};
    burst_len_kept = {QUEUE_BLEN_BITS{1'b0}};
    head_passed_kept = 1'b0;
    over_kept = {QUEUE_DEPTH{1'b0}};
    shadow_kept = {QUEUE_DEPTH{1'b0}};
    for (kept_place = 0; kept_place < QUEUE_DEPTH; kept_place = kept_place + 1) begin
      for (kept_source = 0; kept_source < QUEUE_DEPTH; kept_source = kept_source + 1) begin
        if (queue_move[kept_place*QUEUE_DEPTH+kept_source]) begin
          ptr_kept[kept_place*PW+:PW] = queue_ptr[kept_source*PW+:PW];
          start_kept[kept_place*TW+:TW] = queue_start[kept_source*TW+:TW];
          end_kept[kept_place*TW+:TW] = queue_end[kept_source*TW+:TW];
          length_kept[kept_place*ERH_APLEN_WIDTH+:ERH_APLEN_WIDTH] =
              queue_length[kept_source*ERH_APLEN_WIDTH+:ERH_APLEN_WIDTH];
          modcod_kept[kept_place*ERH_MODCOD_WIDTH+:ERH_MODCOD_WIDTH] =
              queue_modcod[kept_source*ERH_MODCOD_WIDTH+:ERH_MODCOD_WIDTH];
          size_kept[kept_place*ERH_SIZE_WIDTH+:ERH_SIZE_WIDTH] = queue_size[kept_source*ERH_SIZE_WIDTH+:ERH_SIZE_WIDTH];
          burst_len_kept[kept_place*ERH_BLEN_WIDTH+:ERH_BLEN_WIDTH] =
              queue_burst_len[kept_source*ERH_BLEN_WIDTH+:ERH_BLEN_WIDTH];
          if (kept_place == 0) head_passed_kept = place_passed[kept_source];
          over_kept[kept_place] = place_over[kept_source];
          shadow_kept[kept_place] = shadow_place[kept_source];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_open_s1 <= 1'b0;
      bound_seen <= {TW{1'b0}};
      bound_stale <= 1'b0;
    end else begin
      // a bound published in this clock is fresh whatever the stale flag of the old one says
      bound_open_s1 <= det_bound_valid & ~(bound_stale & ~bound_fresh) & ~time_later(
          det_search_time, det_bound
      );
      if (bound_fresh) begin
        bound_seen  <= det_bound;
        bound_stale <= 1'b0;
      end else if (time_stale(det_search_time, det_bound)) begin
        bound_stale <= 1'b1;
      end
    end
  end

  wire [TW-1:0] arm_end_next = (arm_take | arm_reject_late) ? queue_end[TW-1:0] : arm_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= {QUEUE_DEPTH{1'b0}};
      queue_ptr <= {QUEUE_PTR_BITS{1'b0}};
      queue_start <= {QUEUE_START_BITS{1'b0}};
      queue_end <= {QUEUE_END_BITS{1'b0}};
      queue_length <= {QUEUE_LENGTH_BITS{1'b0}};
      queue_modcod <= {QUEUE_MODCOD_BITS{1'b0}};
      queue_size <= {QUEUE_SIZE_BITS{1'b0}};
      queue_burst_len <= {QUEUE_BLEN_BITS{1'b0}};
      queue_over <= {QUEUE_DEPTH{1'b0}};
      shadow_place <= {QUEUE_DEPTH{1'b0}};
      shadow_armed <= 1'b0;
      arm_passed <= 1'b0;
      arm_held <= 1'b0;
      det_armed <= 1'b0;
      arm_ptr <= {PW{1'b0}};
      arm_end <= {TW{1'b0}};
      arm_over <= 1'b0;
    end else begin
      queue_valid <= valid_kept | queue_load;
      for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
        if (queue_load[i]) begin
          queue_ptr[i*PW+:PW] <= val_ptr_s3;
          queue_start[i*TW+:TW] <= val_start_s3;
          queue_end[i*TW+:TW] <= val_end_s3;
          queue_length[i*ERH_APLEN_WIDTH+:ERH_APLEN_WIDTH] <= val_aplen_s3;
          queue_modcod[i*ERH_MODCOD_WIDTH+:ERH_MODCOD_WIDTH] <= val_modcod_s3;
          queue_size[i*ERH_SIZE_WIDTH+:ERH_SIZE_WIDTH] <= val_size_s3;
          queue_burst_len[i*ERH_BLEN_WIDTH+:ERH_BLEN_WIDTH] <= val_burst_len_s3;
          queue_over[i] <= val_over_s3;
        end else begin
          queue_ptr[i*PW+:PW] <= ptr_kept[i*PW+:PW];
          queue_start[i*TW+:TW] <= start_kept[i*TW+:TW];
          queue_end[i*TW+:TW] <= end_kept[i*TW+:TW];
          queue_length[i*ERH_APLEN_WIDTH+:ERH_APLEN_WIDTH] <= length_kept[i*ERH_APLEN_WIDTH+:ERH_APLEN_WIDTH];
          queue_modcod[i*ERH_MODCOD_WIDTH+:ERH_MODCOD_WIDTH] <= modcod_kept[i*ERH_MODCOD_WIDTH+:ERH_MODCOD_WIDTH];
          queue_size[i*ERH_SIZE_WIDTH+:ERH_SIZE_WIDTH] <= size_kept[i*ERH_SIZE_WIDTH+:ERH_SIZE_WIDTH];
          queue_burst_len[i*ERH_BLEN_WIDTH+:ERH_BLEN_WIDTH] <= burst_len_kept[i*ERH_BLEN_WIDTH+:ERH_BLEN_WIDTH];
          queue_over[i] <= over_kept[i];
        end
      end
      arm_passed <= queue_load[0] ? val_passed_s3 : head_passed_kept;
      arm_held <= queue_valid[0] & ~queue_leave[0] & ~rewind & (arm_held | arm_offer);

      // a place's shadowed entries move with it, and to the armed entry when it is taken or rejected
      shadow_place <= shadow_kept | ({QUEUE_DEPTH{val_shadow_keep_s3}} & tail_place);
      if (rewind | shadow_armed_resolve) shadow_armed <= 1'b0;
      else if (arm_take | arm_reject_late) shadow_armed <= shadow_place[0] | (val_shadow_keep_s3 & tail_armed);
      else if (val_shadow_keep_s3 & tail_armed) shadow_armed <= 1'b1;

      if (arm_take | arm_reject_late) arm_ptr <= queue_ptr[PW-1:0];
      arm_end  <= arm_end_next;
      arm_over <= ~time_before(det_search_time, arm_end_next);

      // the late rule waits for the result of the armed entry and its new bound
      if (arm_take) begin
        det_armed <= 1'b1;
      end else if (det_res_valid) begin
        det_armed <= 1'b0;
      end
    end
  end

  assign plan_arm_valid = arm_offer;
  assign plan_arm_slot = arm_slot;
  assign plan_arm_start = queue_start[TW-1:0];
  assign plan_arm_length = queue_length[ERH_APLEN_WIDTH-1:0];
  assign plan_arm_modcod = queue_modcod[ERH_MODCOD_WIDTH-1:0];
  assign plan_arm_size = queue_size[ERH_SIZE_WIDTH-1:0];
  assign plan_arm_burst_len = queue_burst_len[ERH_BLEN_WIDTH-1:0];
  assign ring_armed = det_armed;

  // shadowed entries resolved in this clock, all those ahead of the first entry that stays queued
  // The ring compares are made from registers. A take or a late rejection never falls in a clock
  // of shadow resolution, so the staying places are found without them, which keeps
  // det_arm_ready off the record writes.
  wire shadow_resolve = ~rewind & (shadow_armed_resolve | (|queue_retire));
  wire [QUEUE_DEPTH-1:0] group_stay = queue_valid & ~queue_retire;
  wire [QUEUE_DEPTH-1:0] stay_seen;
  wire [QUEUE_DEPTH-1:0] stay_first = group_stay & ~{stay_seen[QUEUE_DEPTH-2:0], 1'b0};
  reg [ERH_RING_DEPTH*QUEUE_DEPTH-1:0] slot_ahead;
  reg [ERH_RING_DEPTH-1:0] shadow_hit;
  integer shadow_slot;
  integer ahead_place;

  assign stay_seen[0] = group_stay[0];

  genvar seen_place;
  generate
    for (seen_place = 1; seen_place < QUEUE_DEPTH; seen_place = seen_place + 1) begin : g_seen
      assign stay_seen[seen_place] = stay_seen[seen_place-1] | group_stay[seen_place];
    end
  endgenerate

  always @* begin
    for (shadow_slot = 0; shadow_slot < ERH_RING_DEPTH; shadow_slot = shadow_slot + 1) begin
      for (ahead_place = 0; ahead_place < QUEUE_DEPTH; ahead_place = ahead_place + 1) begin
        slot_ahead[shadow_slot*QUEUE_DEPTH+ahead_place] =
            {1'b0, shadow_slot[ERH_SLOT_WIDTH-1:0] - cons[ERH_SLOT_WIDTH-1:0]} <
            (queue_ptr[ahead_place*PW+:PW] - cons);
      end
      shadow_hit[shadow_slot] = shadow[shadow_slot] & shadow_resolve &
          (~stay_seen[QUEUE_DEPTH-1] | (|(stay_first & slot_ahead[shadow_slot*QUEUE_DEPTH+:QUEUE_DEPTH])));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= {ERH_RING_DEPTH{1'b0}};
      shadow_now_valid <= 1'b0;
      shadow_now_slot <= {ERH_SLOT_WIDTH{1'b0}};
    end else begin
      shadow_now_valid <= val_shadow_now_s3;
      shadow_now_slot <= val_slot_s3;
      for (i = 0; i < ERH_RING_DEPTH; i = i + 1) begin
        if (rewind) shadow[i] <= 1'b0;
        else if (val_shadow_keep_s3 & (val_slot_s3 == i[ERH_SLOT_WIDTH-1:0])) shadow[i] <= 1'b1;
        else if (shadow_hit[i]) shadow[i] <= 1'b0;
      end
    end
  end

  // release request
  reg  release_wait;
  wire release_take = release_rd_grant;

  assign release_rd_req = ~plan_rec_valid & ~release_wait & rec_resolved[release_slot] & ~scan_urgent;

  // record writers, each for a different slot in one clock
  // slots of the waiting and shadowed entries resolved in this clock
  reg [ERH_RING_DEPTH-1:0] retire_hit;
  integer retire_slot;
  integer retire_place;

  always @* begin
    retire_hit = shadow_hit;
    retire_hit[shadow_now_slot] = retire_hit[shadow_now_slot] | shadow_now_valid;
    for (retire_slot = 0; retire_slot < ERH_RING_DEPTH; retire_slot = retire_slot + 1) begin
      for (retire_place = 0; retire_place < QUEUE_DEPTH; retire_place = retire_place + 1) begin
        if (queue_retire[retire_place] &&
            queue_slot[retire_place*ERH_SLOT_WIDTH+:ERH_SLOT_WIDTH] == retire_slot[ERH_SLOT_WIDTH-1:0]) begin
          retire_hit[retire_slot] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_resolved <= {ERH_RING_DEPTH{1'b0}};
    end else begin
      for (i = 0; i < ERH_RING_DEPTH; i = i + 1) begin
        if ((val_reject_s3 & (val_slot_s3 == i[ERH_SLOT_WIDTH-1:0])) |
            (arm_reject_late & (arm_slot == i[ERH_SLOT_WIDTH-1:0])) | retire_hit[i] |
            (det_res_valid & ~det_res_detected & (det_res_slot == i[ERH_SLOT_WIDTH-1:0])) |
            (sync_drop_valid & (sync_drop_slot == i[ERH_SLOT_WIDTH-1:0])) | (llr_res_valid & (llr_res_slot == i[ERH_SLOT_WIDTH-1:0]))) begin
          rec_resolved[i] <= 1'b1;
        end else if (release_take & (release_slot == i[ERH_SLOT_WIDTH-1:0])) begin
          rec_resolved[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < ERH_RING_DEPTH; i = i + 1) begin
      if (val_reject_s3 & (val_slot_s3 == i[ERH_SLOT_WIDTH-1:0])) begin
        rec_outcome[i] <= ERH_OUTCOME_REJECTED;
        rec_reason[i]  <= val_reason_s3;
        rec_uw_time[i] <= {TW{1'b0}};
        rec_metric[i]  <= {ERH_METRIC_WIDTH{1'b0}};
      end
      if (arm_reject_late & (arm_slot == i[ERH_SLOT_WIDTH-1:0])) begin
        rec_outcome[i] <= ERH_OUTCOME_REJECTED;
        rec_reason[i]  <= ERH_REASON_LATE;
        rec_uw_time[i] <= {TW{1'b0}};
        rec_metric[i]  <= {ERH_METRIC_WIDTH{1'b0}};
      end
      if (retire_hit[i]) begin
        rec_outcome[i] <= ERH_OUTCOME_NOT_DETECTED;
        rec_reason[i]  <= ERH_REASON_NONE;
        rec_uw_time[i] <= {TW{1'b0}};
        rec_metric[i]  <= {ERH_METRIC_WIDTH{1'b0}};
      end
      if (det_res_valid & (det_res_slot == i[ERH_SLOT_WIDTH-1:0])) begin
        rec_outcome[i] <= ERH_OUTCOME_NOT_DETECTED;
        rec_reason[i]  <= ERH_REASON_NONE;
        rec_uw_time[i] <= det_res_detected ? det_res_uw_time : {TW{1'b0}};
        rec_metric[i]  <= det_res_detected ? det_res_metric : {ERH_METRIC_WIDTH{1'b0}};
      end
      if (sync_drop_valid & (sync_drop_slot == i[ERH_SLOT_WIDTH-1:0])) begin
        rec_outcome[i] <= ERH_OUTCOME_DROPPED;
      end
      if (llr_res_valid & (llr_res_slot == i[ERH_SLOT_WIDTH-1:0])) begin
        rec_outcome[i] <= llr_res_truncated ? ERH_OUTCOME_TRUNCATED : ERH_OUTCOME_BANKED;
      end
    end
  end

  // release in ring order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_ptr <= {PW{1'b0}};
      release_wait <= 1'b0;
      plan_rec_valid <= 1'b0;
      plan_rec <= {ERH_REC_WIDTH{1'b0}};
    end else begin
      release_wait <= release_take;

      // entry fields arrive from the store one clock after the outcome fields
      if (release_wait) begin
        plan_rec_valid <= 1'b1;
        plan_rec[ERH_REC_START_LSB+:ERH_TIME_WIDTH] <= entry_start;
        plan_rec[ERH_REC_APLEN_LSB+:ERH_APLEN_WIDTH] <= entry_aplen;
        plan_rec[ERH_REC_TERMINAL_LSB+:ERH_TERMINAL_WIDTH] <= entry_terminal;
        plan_rec[ERH_REC_KBITS_LSB+:ERH_KBITS_WIDTH] <= entry_kbits;
        plan_rec[ERH_REC_MODCOD_LSB+:ERH_MODCOD_WIDTH] <= entry_modcod;
      end else if (out_rec_ready) begin
        plan_rec_valid <= 1'b0;
      end

      if (release_take) begin
        release_ptr <= release_ptr + 1'b1;
        plan_rec[ERH_REC_SLOT_LSB+:ERH_SLOT_WIDTH] <= release_slot;
        plan_rec[ERH_REC_OUTCOME_LSB+:ERH_OUTCOME_WIDTH] <= rec_outcome[release_slot];
        plan_rec[ERH_REC_REASON_LSB+:ERH_REASON_WIDTH] <=
            (rec_outcome[release_slot] == ERH_OUTCOME_REJECTED) ? rec_reason[release_slot] :
            ERH_REASON_NONE;
        plan_rec[ERH_REC_UW_TIME_LSB+:ERH_TIME_WIDTH] <= rec_uw_time[release_slot];
        plan_rec[ERH_REC_METRIC_LSB+:ERH_METRIC_WIDTH] <= rec_metric[release_slot];
      end
    end
  end

  // occupancy scan
  localparam SCAN_STATE_WIDTH = 3;
  localparam [SCAN_STATE_WIDTH-1:0] SCAN_IDLE = 3'd0;
  localparam [SCAN_STATE_WIDTH-1:0] SCAN_READ = 3'd1;
  localparam [SCAN_STATE_WIDTH-1:0] SCAN_SIZE = 3'd2;
  localparam [SCAN_STATE_WIDTH-1:0] SCAN_LENGTH = 3'd3;
  localparam [SCAN_STATE_WIDTH-1:0] SCAN_SPAN = 3'd4;
  localparam [SCAN_STATE_WIDTH-1:0] SCAN_END = 3'd5;
  localparam [SCAN_STATE_WIDTH-1:0] SCAN_WAIT = 3'd6;

  localparam SCAN_WAIT_WIDTH = 2;
  localparam [SCAN_WAIT_WIDTH-1:0] SCAN_WAIT_LIMIT = 2'd2;

  reg [SCAN_STATE_WIDTH-1:0] scan_state;
  reg [SCAN_WAIT_WIDTH-1:0] scan_wait;
  reg [TW-1:0] scan_start;
  reg [ERH_APLEN_WIDTH-1:0] scan_aplen;
  reg [ERH_KBITS_WIDTH-1:0] scan_kbits;
  reg [ERH_MODCOD_WIDTH-1:0] scan_modcod;
  reg scan_known;
  reg [ERH_SIZE_WIDTH-1:0] scan_size;
  reg [MARGIN_WIDTH-1:0] scan_aplen_margin;
  reg [ERH_BLEN_WIDTH-1:0] scan_burst_len;
  reg [SPAN_WIDTH-1:0] scan_span;
  reg hold_valid;
  reg [TW-1:0] hold_start;
  reg [TW-1:0] hold_end;
  reg [TW-1:0] hold_lead;
  reg max_valid;
  reg [TW-1:0] max_end;
  reg query_s1;
  reg [TW-1:0] query_time;

  wire [PW-1:0] scan_offset = scan_ptr - cons;
  wire scan_behind = scan_offset > pending;
  wire [LOOKUP_WIDTH-1:0] scan_lookup = erh_size_lookup_valid_index(scan_kbits);
  wire query_before_max = time_before(query_time, max_end);
  wire query_before_start = time_before(query_time, hold_start);
  wire query_started = hold_valid & ~time_before(query_time, hold_start);
  wire query_in_hold = query_started & time_before(query_time, hold_end);
  wire query_in_max = max_valid & query_before_max;
  wire max_keep = query_in_max & time_before(hold_end, max_end);
  wire query_after_lead = ~time_before(query_time, hold_lead);
  wire query_in_lead = hold_valid & ~scan_behind & query_after_lead & query_before_start;

  // The hold is also set while the next entry is read, because its START is not known yet. After
  // a pass those queries lie in the passed entry's occupancy, and after a report or a commit they
  // may lie in the lead of the entry being read.
  wire scan_reading = scan_behind ? (cons != prod) : (~hold_valid & (scan_ptr != prod));

  assign scan_rd_req = (scan_state == SCAN_READ) & ~scan_behind;

  // A scan read kept waiting for two clocks goes ahead of the checks and the report release, to
  // bound the time the AGC hold is set while a START is read.
  assign scan_urgent = scan_rd_req & (scan_wait == SCAN_WAIT_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_ptr <= {PW{1'b0}};
      scan_state <= SCAN_IDLE;
      scan_wait <= {SCAN_WAIT_WIDTH{1'b0}};
      scan_start <= {TW{1'b0}};
      scan_aplen <= {ERH_APLEN_WIDTH{1'b0}};
      scan_kbits <= {ERH_KBITS_WIDTH{1'b0}};
      scan_modcod <= {ERH_MODCOD_WIDTH{1'b0}};
      scan_known <= 1'b0;
      scan_size <= {ERH_SIZE_WIDTH{1'b0}};
      scan_aplen_margin <= {MARGIN_WIDTH{1'b0}};
      scan_burst_len <= {ERH_BLEN_WIDTH{1'b0}};
      scan_span <= {SPAN_WIDTH{1'b0}};
      hold_valid <= 1'b0;
      hold_start <= {TW{1'b0}};
      hold_end <= {TW{1'b0}};
      hold_lead <= {TW{1'b0}};
      max_valid <= 1'b0;
      max_end <= {TW{1'b0}};
      query_s1 <= 1'b0;
      query_time <= {TW{1'b0}};
      plan_occupied <= 1'b0;
      plan_agc_hold <= 1'b0;
    end else begin
      query_s1 <= det_floor_time_valid;
      if (scan_rd_req & ~scan_rd_grant) begin
        if (~scan_urgent) scan_wait <= scan_wait + 1'b1;
      end else begin
        scan_wait <= {SCAN_WAIT_WIDTH{1'b0}};
      end
      if (det_floor_time_valid) begin
        query_time <= det_floor_time;
      end

      // answer two clocks after the pulse
      if (query_s1) begin
        plan_occupied <= query_in_hold | query_in_max;
        plan_agc_hold <= query_in_lead | scan_reading;
        if (query_started) begin
          max_valid <= 1'b1;
          max_end   <= max_keep ? max_end : hold_end;
        end else if (max_valid & ~query_before_max) begin
          max_valid <= 1'b0;
        end
      end

      // an entry reported before its start leaves the scan
      if (scan_behind) begin
        scan_ptr   <= cons;
        scan_state <= SCAN_IDLE;
        hold_valid <= 1'b0;
      end else if (query_s1 & query_started) begin
        scan_ptr   <= scan_ptr + 1'b1;
        hold_valid <= 1'b0;
      end else begin
        case (scan_state)
          SCAN_IDLE: begin
            if (~hold_valid & (scan_ptr != prod)) begin
              scan_state <= SCAN_READ;
            end
          end
          SCAN_READ: begin
            if (scan_rd_grant) begin
              scan_state <= SCAN_WAIT;
            end
          end
          SCAN_WAIT: begin
            scan_start  <= entry_start;
            scan_aplen  <= entry_aplen;
            scan_kbits  <= entry_kbits;
            scan_modcod <= entry_modcod;
            scan_state  <= SCAN_SIZE;
          end
          SCAN_SIZE: begin
            scan_known <= scan_lookup[LOOKUP_VALID_BIT] & erh_modcod_valid(scan_modcod);
            scan_size <= scan_lookup[ERH_SIZE_WIDTH-1:0];
            scan_aplen_margin <= {1'b0, scan_aplen} + OCCUPANCY_MARGIN;
            scan_state <= SCAN_LENGTH;
          end
          SCAN_LENGTH: begin
            scan_burst_len <= scan_known ? erh_burst_len(
                scan_modcod, scan_size
            ) : BURST_LEN_LARGEST;
            scan_state <= SCAN_SPAN;
          end
          SCAN_SPAN: begin
            scan_span  <= {1'b0, scan_aplen_margin} + {{(SPAN_WIDTH - ERH_BLEN_WIDTH) {1'b0}}, scan_burst_len};
            scan_state <= SCAN_END;
          end
          default: begin
            hold_valid <= 1'b1;
            hold_start <= scan_start;
            hold_end   <= scan_start + {{(TW - SPAN_WIDTH) {1'b0}}, scan_span};
            hold_lead  <= scan_start - AGC_HOLD_LEAD;
            scan_state <= SCAN_IDLE;
          end
        endcase
      end
    end
  end

endmodule
