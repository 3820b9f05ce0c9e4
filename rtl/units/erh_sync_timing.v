module erh_sync_timing (
    clk,
    rst_n,
    cfg_sync_timing,
    tim_start,
    tim_uw_time,
    tim_burst_len,
    tim_offset,
    tim_nco_step,
    tim_energy_log,
    tim_write_end,
    tim_ing_end,
    tim_cap_valid,
    tim_cap_time,
    tim_grant,
    tim_read,
    tim_read_addr,
    tim_read_data,
    tim_loop_release,
    tim_credit_valid,
    tim_credit_count,
    tim_buffer_used,
    tim_sym_valid,
    tim_sym_i,
    tim_sym_q,
    tim_sym_index,
    tim_end_valid,
    tim_end_abort,
    tim_busy,
    tim_truncated,
    tim_fetch_time
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  // bits 7:5 and 15:13 of the timing gain register are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ERH_SYNC_TIMING_WIDTH-1:0] cfg_sync_timing;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tim_start;
  input wire [ERH_TIME_WIDTH-1:0] tim_uw_time;
  input wire [ERH_BLEN_WIDTH-1:0] tim_burst_len;
  input wire [ERH_SYNC_OFFSET_WIDTH-1:0] tim_offset;
  input wire [ERH_SYNC_ACC_WIDTH-1:0] tim_nco_step;
  input wire [ERH_SYNC_LOG_WIDTH-1:0] tim_energy_log;
  input wire [ERH_TIME_WIDTH-1:0] tim_write_end;
  input wire [ERH_TIME_WIDTH-1:0] tim_ing_end;
  input wire tim_cap_valid;
  input wire [ERH_TIME_WIDTH-1:0] tim_cap_time;
  input wire tim_grant;
  output reg tim_read;
  output wire [ERH_SYNC_SAMPLE_ADDR_WIDTH-1:0] tim_read_addr;
  input wire [2*ERH_MF_WIDTH-1:0] tim_read_data;
  input wire tim_loop_release;
  input wire tim_credit_valid;
  input wire [ERH_SYNC_BUFFER_ADDR_WIDTH-1:0] tim_credit_count;
  output wire [ERH_SYNC_BUFFER_USED_WIDTH-1:0] tim_buffer_used;
  output wire tim_sym_valid;
  output wire [ERH_SYNC_INTERP_WIDTH-1:0] tim_sym_i;
  output wire [ERH_SYNC_INTERP_WIDTH-1:0] tim_sym_q;
  output wire [ERH_SYNC_INDEX_WIDTH-1:0] tim_sym_index;
  output reg tim_end_valid;
  output reg tim_end_abort;
  output wire tim_busy;
  output reg tim_truncated;
  output wire [ERH_TIME_WIDTH-1:0] tim_fetch_time;

  localparam TW = ERH_TIME_WIDTH;
  localparam PW = ERH_SYNC_ACC_WIDTH;
  localparam AW = ERH_SYNC_ANGLE_WIDTH;
  localparam IW = ERH_SYNC_INDEX_WIDTH;
  localparam SPAN_WIDTH = ERH_BLEN_WIDTH + 1;
  localparam LEVEL_WIDTH = 5;
  localparam POINTER_WIDTH = LEVEL_WIDTH - 1;
  localparam WIN_COUNT_WIDTH = 3;
  localparam PERIOD_WIDTH = 9;
  localparam XW = 13;
  localparam [WIN_COUNT_WIDTH-1:0] WIN_FULL = 4;
  // the window reaches two samples past the base instant
  localparam [TW-1:0] WIN_AHEAD = 2;
  localparam YW = 14;
  localparam FRAC_WIDTH = 20;
  localparam MU_WIDTH = 12;
  localparam OFFSET_FRAC = 12;
  localparam WHOLE_WIDTH = ERH_SYNC_OFFSET_WIDTH - OFFSET_FRAC;
  localparam [TW-1:0] MF_HALF_SPAN = 12;
  localparam [SPAN_WIDTH-1:0] TAIL_SPAN = ERH_FILTER_TAIL - 1;
  localparam FIFO_DEPTH = 16;
  localparam FETCH_LATENCY = 12;
  localparam GARDNER_LATENCY = 4;
  localparam SYMBOL_BUFFER_DEPTH = 2048;
  localparam [IW-1:0] UW_LAST_INDEX = ERH_UW_SYMBOLS - 1;
  localparam [PERIOD_WIDTH-1:0] PERIOD_LAST = ERH_PILOT_PERIOD + ERH_PILOT_SYMBOLS - 1;
  localparam [AW-1:0] INV_K = 16'd19898;

  localparam STATE_WIDTH = 2;
  localparam [STATE_WIDTH-1:0] TIM_IDLE = 2'd0;
  localparam [STATE_WIDTH-1:0] TIM_RUN = 2'd1;
  localparam [STATE_WIDTH-1:0] TIM_TAIL = 2'd2;
  localparam [STATE_WIDTH-1:0] TIM_END = 2'd3;

  // input registers
  /* verilator lint_off UNUSEDSIGNAL */
  reg [     ERH_SYNC_TIMING_WIDTH-1:0] cfg_sync_timing_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                                  tim_start_s0;
  reg [            ERH_TIME_WIDTH-1:0] tim_uw_time_s0;
  reg [            ERH_BLEN_WIDTH-1:0] tim_burst_len_s0;
  reg [     ERH_SYNC_OFFSET_WIDTH-1:0] tim_offset_s0;
  reg [        ERH_SYNC_ACC_WIDTH-1:0] tim_nco_step_s0;
  reg [        ERH_SYNC_LOG_WIDTH-1:0] tim_energy_log_s0;
  reg [            ERH_TIME_WIDTH-1:0] tim_write_end_s0;
  reg [            ERH_TIME_WIDTH-1:0] tim_ing_end_s0;
  reg                                  tim_cap_valid_s0;
  reg [            ERH_TIME_WIDTH-1:0] tim_cap_time_s0;
  reg [            2*ERH_MF_WIDTH-1:0] tim_read_data_s0;
  reg                                  tim_loop_release_s0;
  reg                                  tim_credit_valid_s0;
  reg [ERH_SYNC_BUFFER_ADDR_WIDTH-1:0] tim_credit_count_s0;
  reg                                  tim_grant_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_start_s0 <= 1'b0;
      tim_cap_valid_s0 <= 1'b0;
      tim_loop_release_s0 <= 1'b0;
      tim_credit_valid_s0 <= 1'b0;
      tim_grant_s0 <= 1'b0;
    end else begin
      tim_start_s0 <= tim_start;
      tim_cap_valid_s0 <= tim_cap_valid;
      tim_loop_release_s0 <= tim_loop_release;
      tim_credit_valid_s0 <= tim_credit_valid;
      tim_grant_s0 <= tim_grant;
    end
  end

  always @(posedge clk) begin
    cfg_sync_timing_s0 <= cfg_sync_timing;
    tim_uw_time_s0 <= tim_uw_time;
    tim_burst_len_s0 <= tim_burst_len;
    tim_offset_s0 <= tim_offset;
    tim_nco_step_s0 <= tim_nco_step;
    tim_energy_log_s0 <= tim_energy_log;
    tim_write_end_s0 <= tim_write_end;
    tim_ing_end_s0 <= tim_ing_end;
    tim_cap_time_s0 <= tim_cap_time;
    tim_read_data_s0 <= tim_read_data;
    tim_credit_count_s0 <= tim_credit_count;
  end

  reg  [       STATE_WIDTH-1:0] tim_state;
  reg  [                TW-1:0] tim_t0;
  reg  [        SPAN_WIDTH-1:0] tim_end_span;
  reg  [        SPAN_WIDTH-1:0] tim_interp_total;
  reg  [        SPAN_WIDTH-1:0] tim_interp_count;
  reg  [                PW-1:0] tim_step;
  reg  [ERH_SYNC_LOG_WIDTH-1:0] tim_log;
  reg                           tim_abort_pending;

  // burst bounds and truncation
  wire [                TW-1:0] tim_end_span_wide;
  wire [                TW-1:0] tim_cap_span;
  wire [                TW-1:0] tim_ing_span;
  wire                          tim_cap_near;
  wire                          tim_cut;
  wire                          tim_complete;
  wire [                TW-1:0] tim_fetch_last;

  assign tim_end_span_wide = {{(TW - SPAN_WIDTH) {1'b0}}, tim_end_span};
  assign tim_cap_span = tim_cap_time_s0 - tim_t0;
  assign tim_ing_span = tim_ing_end_s0 - tim_t0;
  assign tim_cut = tim_cap_valid_s0 && (tim_cap_span < tim_end_span_wide);
  assign tim_complete = !tim_cut && (tim_cap_valid_s0 || (tim_ing_span >= tim_end_span_wide));

  // after a capture end only samples up to the end minus the filter half-span exist without further input
  assign tim_cap_near = tim_cap_valid_s0 && (tim_cap_span < tim_end_span_wide + MF_HALF_SPAN - 1'b1);
  assign tim_fetch_last = tim_cap_near ? tim_cap_time_s0 - MF_HALF_SPAN : tim_t0 + tim_end_span_wide - 1'b1;

  // fetch and derotation
  reg  [           TW-1:0] tim_fetch;
  reg  [           TW-1:0] tim_read_time;
  reg  [           PW-1:0] tim_nco;
  reg  [  LEVEL_WIDTH-1:0] tim_fetch_inflight;
  reg  [FETCH_LATENCY-1:0] tim_fetch_pipe;
  reg                      tim_read_s1;
  reg  [           AW-1:0] tim_nco_s1;
  reg                      tim_read_s2;
  reg  [           AW-1:0] tim_nco_s2;

  // only the sign of the room is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           TW-1:0] tim_fetch_room;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           TW-1:0] tim_fetch_ahead;
  wire                     tim_fetch_want;
  wire                     tim_fetch_issue;
  wire [  LEVEL_WIDTH-1:0] tim_fifo_count;

  assign tim_fetch_room = tim_fetch_last - tim_fetch;
  assign tim_fetch_ahead = tim_write_end_s0 - tim_fetch;
  assign tim_fetch_want = (tim_state == TIM_RUN) && !tim_fetch_room[TW-1] && (tim_fetch_ahead != {TW{1'b0}}) &&
                          !tim_fetch_ahead[TW-1] && ({1'b0, tim_fifo_count} + {1'b0, tim_fetch_inflight} < FIFO_DEPTH);
  // the grant says the port is free in the next clock, so the read is issued a clock ahead and leaves a register
  assign tim_fetch_issue = tim_fetch_want & tim_grant_s0;
  assign tim_read_addr = tim_read_time[ERH_SYNC_SAMPLE_ADDR_WIDTH-1:0];
  assign tim_fetch_time = tim_read_time;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_read <= 1'b0;
      tim_truncated <= 1'b0;
    end else begin
      tim_read <= tim_fetch_issue;
      tim_truncated <= tim_cut;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_read_s1 <= 1'b0;
      tim_nco_s1  <= {AW{1'b0}};
      tim_read_s2 <= 1'b0;
      tim_nco_s2  <= {AW{1'b0}};
    end else begin
      tim_read_s1 <= tim_read;
      tim_nco_s1  <= -tim_nco[PW-1:PW-AW];
      tim_read_s2 <= tim_read_s1;
      tim_nco_s2  <= tim_nco_s1;
    end
  end

  // the memory data comes through the input register, a clock after the memory read
  wire          tim_rot_valid;
  wire [  XW:0] tim_rot_x;
  wire [  XW:0] tim_rot_y;
  wire [AW-1:0] tim_rot_angle_unused;
  wire          tim_rot_tag_unused;

  erh_sync_cordic #(
      .VECTORING (0),
      .WIDTH     (ERH_MF_WIDTH),
      .ITERATIONS(14),
      .TAG_WIDTH (1)
  ) u_nco_rotate (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid_in (tim_read_s2),
      .cordic_tag_in   (1'b0),
      .cordic_x_in     (tim_read_data_s0[ERH_MF_WIDTH-1:0]),
      .cordic_y_in     (tim_read_data_s0[2*ERH_MF_WIDTH-1:ERH_MF_WIDTH]),
      .cordic_angle_in (tim_nco_s2),
      .cordic_valid_out(tim_rot_valid),
      .cordic_tag_out  (tim_rot_tag_unused),
      .cordic_x_out    (tim_rot_x),
      .cordic_y_out    (tim_rot_y),
      .cordic_angle_out(tim_rot_angle_unused)
  );

  // remove the rotator gain
  reg                   tim_gain_valid_s10;
  // low product bits and the clamped top of the step adjustment are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [XW+16:0] tim_gain_i_s10;
  reg signed  [XW+16:0] tim_gain_q_s10;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ XW+1:0] tim_derot_i_wide;
  wire signed [ XW+1:0] tim_derot_q_wide;
  wire signed [ XW-1:0] tim_derot_i;
  wire signed [ XW-1:0] tim_derot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_gain_valid_s10 <= 1'b0;
    end else begin
      tim_gain_valid_s10 <= tim_rot_valid;
    end
  end

  always @(posedge clk) begin
    tim_gain_i_s10 <= $signed(tim_rot_x) * $signed({1'b0, INV_K});
    tim_gain_q_s10 <= $signed(tim_rot_y) * $signed({1'b0, INV_K});
  end

  assign tim_derot_i_wide = tim_gain_i_s10[XW+16:15];
  assign tim_derot_q_wide = tim_gain_q_s10[XW+16:15];
  assign tim_derot_i = erh_sat_x(tim_derot_i_wide);
  assign tim_derot_q = erh_sat_x(tim_derot_q_wide);

  function [XW-1:0] erh_sat_x;
    input [XW+1:0] value;
    begin
      if (!value[XW+1] && (value[XW:XW-1] != 2'b00)) begin
        erh_sat_x = {1'b0, {(XW - 1) {1'b1}}};
      end else if (value[XW+1] && (value[XW:XW-1] != 2'b11)) begin
        erh_sat_x = {1'b1, {(XW - 1) {1'b0}}};
      end else begin
        erh_sat_x = value[XW-1:0];
      end
    end
  endfunction

  // sample fifo, cleared at each burst start
  reg  [         2*XW-1:0] tim_fifo_mem   [0:FIFO_DEPTH-1];
  reg  [POINTER_WIDTH-1:0] tim_fifo_rd;
  reg  [POINTER_WIDTH-1:0] tim_fifo_wr;
  reg  [  LEVEL_WIDTH-1:0] tim_fifo_level;
  wire                     tim_fifo_pop;
  wire [         2*XW-1:0] tim_fifo_head;

  assign tim_fifo_count = tim_fifo_level;
  assign tim_fifo_head  = tim_fifo_mem[tim_fifo_rd];

  always @(posedge clk) begin
    if (tim_gain_valid_s10) begin
      tim_fifo_mem[tim_fifo_wr] <= {tim_derot_q, tim_derot_i};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_fifo_rd <= {POINTER_WIDTH{1'b0}};
      tim_fifo_wr <= {POINTER_WIDTH{1'b0}};
      tim_fifo_level <= {LEVEL_WIDTH{1'b0}};
    end else if (tim_start_s0) begin
      tim_fifo_rd <= {POINTER_WIDTH{1'b0}};
      tim_fifo_wr <= {POINTER_WIDTH{1'b0}};
      tim_fifo_level <= {LEVEL_WIDTH{1'b0}};
    end else begin
      if (tim_gain_valid_s10) begin
        tim_fifo_wr <= tim_fifo_wr + 1'b1;
      end
      if (tim_fifo_pop) begin
        tim_fifo_rd <= tim_fifo_rd + 1'b1;
      end
      tim_fifo_level <= tim_fifo_level + tim_gain_valid_s10 - tim_fifo_pop;
    end
  end

  // four-sample window x[m-1] to x[m+2]
  reg        [             XW-1:0] tim_win_i       [0:3];
  reg        [             XW-1:0] tim_win_q       [0:3];
  reg        [WIN_COUNT_WIDTH-1:0] tim_win_count;
  wire                             tim_pad;
  wire                             tim_starved;
  wire                             tim_win_shift;
  wire       [           2*XW-1:0] tim_win_in;
  reg        [             TW-1:0] tim_win_last;
  reg        [             TW-1:0] tim_base;
  reg        [     FRAC_WIDTH-1:0] tim_frac;
  reg        [                1:0] tim_gap;

  wire        [                FRAC_WIDTH+1:0] tim_w_now;
  reg         [           GARDNER_LATENCY-1:0] tim_ted_pipe;
  reg         [ERH_SYNC_BUFFER_USED_WIDTH-1:0] tim_credit_used;

  reg                                          tim_hold;
  reg         [              PERIOD_WIDTH-1:0] tim_period;
  wire                                         tim_block_end;
  wire        [                        TW-1:0] tim_win_need;
  wire                                         tim_win_aligned;
  wire                                         tim_interp_strobe;
  wire        [                        IW-1:0] tim_interp_symbol;
  wire                                         tim_interp_allowed;
  wire                                         tim_interp_issue;
  wire        [                FRAC_WIDTH+1:0] tim_frac_next;

  assign tim_win_need = tim_base + WIN_AHEAD - tim_win_last;
  assign tim_win_aligned = (tim_win_count == WIN_FULL) && (tim_win_need == {TW{1'b0}});
  assign tim_fifo_pop = (tim_state != TIM_IDLE) && (tim_fifo_level != {LEVEL_WIDTH{1'b0}}) &&
                        ((tim_win_count != WIN_FULL) || (!tim_win_need[TW-1] && (tim_win_need != {TW{1'b0}})));
  assign tim_interp_strobe = !tim_interp_count[0];
  assign tim_interp_symbol = tim_interp_count[SPAN_WIDTH-1:1];
  assign tim_interp_allowed = !tim_interp_strobe || ((tim_credit_used < SYMBOL_BUFFER_DEPTH) && !tim_hold);
  assign tim_interp_issue = (tim_state == TIM_RUN) && (tim_interp_count != tim_interp_total) &&
                            tim_win_aligned && (tim_gap == 2'd0) && tim_interp_allowed;
  assign tim_frac_next = {2'b00, tim_frac} + {2'b01, {FRAC_WIDTH{1'b0}}} + tim_w_now;

  // with every existing sample fetched, a complete burst pads the window with zeros and a truncated one ends
  assign tim_starved = tim_fetch_room[TW-1] && (tim_fetch_inflight == {LEVEL_WIDTH{1'b0}}) && (tim_fifo_level == {LEVEL_WIDTH{1'b0}}) &&
                       ((tim_win_count != WIN_FULL) || (!tim_win_need[TW-1] && (tim_win_need != {TW{1'b0}})));
  assign tim_pad = (tim_state == TIM_RUN) && tim_starved && !tim_cut && (tim_interp_count != tim_interp_total);
  assign tim_win_shift = tim_fifo_pop | tim_pad;
  assign tim_win_in = tim_pad ? {(2 * XW) {1'b0}} : tim_fifo_head;

  integer win_index;
  always @(posedge clk) begin
    if (tim_win_shift) begin
      for (win_index = 0; win_index < 3; win_index = win_index + 1) begin
        tim_win_i[win_index] <= tim_win_i[win_index+1];
        tim_win_q[win_index] <= tim_win_q[win_index+1];
      end
      tim_win_i[3] <= tim_win_in[XW-1:0];
      tim_win_q[3] <= tim_win_in[2*XW-1:XW];
    end
  end

  // interpolator
  wire [4*XW-1:0] tim_win_i_flat;
  wire [4*XW-1:0] tim_win_q_flat;
  wire            tim_far_valid;
  wire            tim_far_strobe;
  wire            tim_far_sym_valid;
  wire            tim_far_busy;
  wire [  IW-1:0] tim_far_symbol;
  wire [  YW-1:0] tim_y_i_s8;
  wire [  YW-1:0] tim_y_q_s8;

  assign tim_win_i_flat = {tim_win_i[3], tim_win_i[2], tim_win_i[1], tim_win_i[0]};
  assign tim_win_q_flat = {tim_win_q[3], tim_win_q[2], tim_win_q[1], tim_win_q[0]};

  erh_sync_farrow u_farrow (
      .clk           (clk),
      .rst_n         (rst_n),
      .far_issue     (tim_interp_issue),
      .far_strobe_in (tim_interp_strobe),
      .far_symbol_in (tim_interp_symbol),
      .far_mu_in     (tim_frac[FRAC_WIDTH-1:FRAC_WIDTH-MU_WIDTH]),
      .far_win_i_in  (tim_win_i_flat),
      .far_win_q_in  (tim_win_q_flat),
      .far_valid_out (tim_far_valid),
      .far_strobe_out(tim_far_strobe),
      .far_sym_valid (tim_far_sym_valid),
      .far_symbol_out(tim_far_symbol),
      .far_y_i       (tim_y_i_s8),
      .far_y_q       (tim_y_q_s8),
      .far_busy      (tim_far_busy)
  );

  assign tim_sym_valid = tim_far_sym_valid;
  assign tim_sym_i = tim_y_i_s8;
  assign tim_sym_q = tim_y_q_s8;
  assign tim_sym_index = tim_far_symbol;

  // gardner loop
  erh_sync_timing_loop u_loop (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_sync_timing_s0(cfg_sync_timing_s0),
      .tim_start_s0      (tim_start_s0),
      .tim_log           (tim_log),
      .tim_far_valid     (tim_far_valid),
      .tim_far_strobe    (tim_far_strobe),
      .tim_sym_valid     (tim_sym_valid),
      .tim_y_i_s8        (tim_y_i_s8),
      .tim_y_q_s8        (tim_y_q_s8),
      .tim_interp_issue  (tim_interp_issue),
      .tim_interp_strobe (tim_interp_strobe),
      .tim_interp_symbol (tim_interp_symbol),
      .tim_w_now         (tim_w_now)
  );

  // pipeline occupancy, for the end of a burst

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_fetch_pipe <= {FETCH_LATENCY{1'b0}};
      tim_ted_pipe   <= {GARDNER_LATENCY{1'b0}};
    end else begin
      tim_fetch_pipe <= {tim_fetch_pipe[FETCH_LATENCY-2:0], tim_read};
      tim_ted_pipe   <= {tim_ted_pipe[GARDNER_LATENCY-2:0], tim_sym_valid};
    end
  end

  // the symbol after the uw and after each pilot block waits until the phase loop has taken that block in
  assign tim_block_end = tim_interp_issue && tim_interp_strobe &&
                         ((tim_interp_symbol == UW_LAST_INDEX) ||
                          ((tim_interp_symbol > UW_LAST_INDEX) && (tim_period == PERIOD_LAST)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_hold   <= 1'b0;
      tim_period <= {PERIOD_WIDTH{1'b0}};
    end else if (tim_start_s0) begin
      tim_hold   <= 1'b0;
      tim_period <= {PERIOD_WIDTH{1'b0}};
    end else begin
      if (tim_block_end) begin
        tim_hold <= 1'b1;
      end else if (tim_loop_release_s0) begin
        tim_hold <= 1'b0;
      end
      if (tim_interp_issue && tim_interp_strobe && (tim_interp_symbol > UW_LAST_INDEX)) begin
        tim_period <= (tim_period == PERIOD_LAST) ? {PERIOD_WIDTH{1'b0}} : tim_period + 1'b1;
      end
    end
  end

  // symbol buffer credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_credit_used <= {ERH_SYNC_BUFFER_USED_WIDTH{1'b0}};
    end else begin
      tim_credit_used <= tim_credit_used + {{(ERH_SYNC_BUFFER_USED_WIDTH - 1) {1'b0}}, tim_interp_issue & tim_interp_strobe} -
                         (tim_credit_valid_s0 ? {1'b0, tim_credit_count_s0} : 12'd0);
    end
  end

  assign tim_buffer_used = tim_credit_used;

  // control
  wire [            1:0] tim_offset_whole;
  wire [         PW-1:0] tim_nco_init;
  wire [WHOLE_WIDTH-1:0] tim_offset_round;
  wire [         TW-1:0] tim_offset_base;
  wire                   tim_drained;
  reg                    tim_busy_r;

  assign tim_offset_whole = tim_offset_s0[OFFSET_FRAC+1:OFFSET_FRAC];
  // the first fetch is at t0 + offset - 1, one to two samples either side of t0
  assign tim_nco_init = (tim_offset_whole == 2'd3) ? -(tim_nco_step_s0 <<< 1) :
                        (tim_offset_whole == 2'd0) ? -tim_nco_step_s0 :
                        (tim_offset_whole == 2'd1) ? {PW{1'b0}} : tim_nco_step_s0;
  assign tim_offset_base = tim_uw_time_s0 + {{(TW - WHOLE_WIDTH) {tim_offset_s0[ERH_SYNC_OFFSET_WIDTH-1]}}, tim_offset_s0[ERH_SYNC_OFFSET_WIDTH-1:OFFSET_FRAC]};
  assign tim_offset_round = tim_offset_s0[ERH_SYNC_OFFSET_WIDTH-1:OFFSET_FRAC] + tim_offset_s0[OFFSET_FRAC-1];
  assign tim_drained = !tim_far_busy && (tim_ted_pipe == {GARDNER_LATENCY{1'b0}}) && (tim_fetch_inflight == 5'd0) &&
                       (tim_fetch_pipe == {FETCH_LATENCY{1'b0}});

  // busy is registered and stands for every state but idle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_busy_r <= 1'b0;
    end else begin
      tim_busy_r <= (tim_state == TIM_IDLE) ? tim_start_s0 : !((tim_state == TIM_END) && tim_drained);
    end
  end

  assign tim_busy = tim_busy_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_state <= TIM_IDLE;
      tim_t0 <= {TW{1'b0}};
      tim_end_span <= {SPAN_WIDTH{1'b0}};
      tim_interp_total <= {SPAN_WIDTH{1'b0}};
      tim_interp_count <= {SPAN_WIDTH{1'b0}};
      tim_step <= {PW{1'b0}};
      tim_log <= {ERH_SYNC_LOG_WIDTH{1'b0}};
      tim_abort_pending <= 1'b0;
      tim_fetch <= {TW{1'b0}};
      tim_read_time <= {TW{1'b0}};
      tim_nco <= {PW{1'b0}};
      tim_fetch_inflight <= {LEVEL_WIDTH{1'b0}};
      tim_win_count <= {WIN_COUNT_WIDTH{1'b0}};
      tim_win_last <= {TW{1'b0}};
      tim_base <= {TW{1'b0}};
      tim_frac <= {FRAC_WIDTH{1'b0}};
      tim_gap <= 2'd0;
      tim_end_valid <= 1'b0;
      tim_end_abort <= 1'b0;
    end else begin
      tim_end_valid <= 1'b0;
      tim_fetch_inflight <= tim_fetch_inflight + tim_fetch_issue - tim_gain_valid_s10;
      if (tim_fetch_issue) begin
        tim_fetch <= tim_fetch + 1'b1;
        tim_read_time <= tim_fetch;
      end
      if (tim_read) begin
        tim_nco <= tim_nco + tim_step;
      end
      if (tim_win_shift) begin
        tim_win_last <= tim_win_last + 1'b1;
        if (tim_win_count != WIN_FULL) begin
          tim_win_count <= tim_win_count + 1'b1;
        end
      end
      if (tim_gap != 2'd0) begin
        tim_gap <= tim_gap - 2'd1;
      end
      if (tim_interp_issue) begin
        tim_interp_count <= tim_interp_count + 1'b1;
        tim_base <= tim_base + {{(TW - 2) {1'b0}}, tim_frac_next[FRAC_WIDTH+1:FRAC_WIDTH]};
        tim_frac <= tim_frac_next[FRAC_WIDTH-1:0];
        tim_gap <= 2'd1;
      end

      case (tim_state)
        TIM_IDLE: begin
          if (tim_start_s0) begin
            tim_t0 <= tim_uw_time_s0;
            // the tail is counted from the UW start rounded to the nearest sample
            tim_end_span <= {1'b0, tim_burst_len_s0} + TAIL_SPAN + {{(SPAN_WIDTH - WHOLE_WIDTH) {tim_offset_round[WHOLE_WIDTH-1]}}, tim_offset_round};
            tim_interp_total <= {1'b0, tim_burst_len_s0} - 17'd1;
            tim_interp_count <= {SPAN_WIDTH{1'b0}};
            tim_step <= tim_nco_step_s0;
            tim_log <= tim_energy_log_s0;
            tim_base <= tim_offset_base;
            tim_frac <= {tim_offset_s0[OFFSET_FRAC-1:0], {(FRAC_WIDTH - OFFSET_FRAC) {1'b0}}};
            tim_fetch <= tim_offset_base - 1'b1;
            tim_read_time <= tim_offset_base - 1'b1;
            tim_win_last <= tim_offset_base - WIN_AHEAD;
            tim_nco <= tim_nco_init;
            tim_win_count <= {WIN_COUNT_WIDTH{1'b0}};
            tim_abort_pending <= 1'b0;
            tim_state <= TIM_RUN;
          end
        end
        TIM_RUN: begin
          // a truncated burst runs on the samples before its capture end and stops at the first one it lacks
          if (tim_cut && tim_starved) begin
            tim_abort_pending <= 1'b1;
            tim_state <= TIM_END;
          end else if (tim_interp_count == tim_interp_total) begin
            tim_state <= TIM_TAIL;
          end
        end
        TIM_TAIL: begin
          if (tim_cut) begin
            tim_abort_pending <= 1'b1;
            tim_state <= TIM_END;
          end else if (tim_complete) begin
            tim_state <= TIM_END;
          end
        end
        default: begin
          if (tim_drained) begin
            tim_end_valid <= 1'b1;
            tim_end_abort <= tim_abort_pending;
            tim_state <= TIM_IDLE;
          end
        end
      endcase
    end
  end

endmodule
