module erh_sync_phase (
    clk,
    rst_n,
    cfg_sync_phase,
    cfg_fade_level,
    ph_start,
    ph_symbols,
    ph_hold_blocks,
    ph_buffer_used,
    ph_const,
    ph_tag,
    ph_sym_valid,
    ph_sym_i,
    ph_sym_q,
    ph_sym_index,
    ph_end_valid,
    ph_end_abort,
    ph_loop_release,
    ph_idle,
    ph_wr_valid,
    ph_wr_addr,
    ph_wr_data,
    ph_job_valid,
    ph_job_data,
    ph_delta_valid,
    ph_delta
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_air.vh"
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [ERH_SYNC_PHASE_WIDTH-1:0] cfg_sync_phase;
  input wire [ERH_FADE_LEVEL_WIDTH-1:0] cfg_fade_level;
  input wire ph_start;
  input wire [ERH_SYNC_INDEX_WIDTH-1:0] ph_symbols;
  input wire [ERH_SYNC_HOLD_WIDTH-1:0] ph_hold_blocks;
  input wire [ERH_SYNC_BUFFER_USED_WIDTH-1:0] ph_buffer_used;
  input wire [ERH_SYNC_CONST_WIDTH-1:0] ph_const;
  input wire [ERH_SYNC_TAG_WIDTH-1:0] ph_tag;
  input wire ph_sym_valid;
  input wire [ERH_SYNC_INTERP_WIDTH-1:0] ph_sym_i;
  input wire [ERH_SYNC_INTERP_WIDTH-1:0] ph_sym_q;
  input wire [ERH_SYNC_INDEX_WIDTH-1:0] ph_sym_index;
  input wire ph_end_valid;
  input wire ph_end_abort;
  output reg ph_loop_release;
  output wire ph_idle;
  output reg ph_wr_valid;
  output reg [ERH_SYNC_BUFFER_ADDR_WIDTH-1:0] ph_wr_addr;
  output reg [2*ERH_SYM_WIDTH-1:0] ph_wr_data;
  output reg ph_job_valid;
  output reg [ERH_SYNC_JOB_WIDTH-1:0] ph_job_data;
  output reg ph_delta_valid;
  output reg [ERH_SYNC_ACC_WIDTH-1:0] ph_delta;

  localparam YW = ERH_SYNC_INTERP_WIDTH;
  localparam SW = ERH_SYM_WIDTH;
  localparam GW = ERH_SYNC_GAIN_WIDTH;
  localparam AW = ERH_SYNC_BUFFER_ADDR_WIDTH;
  localparam [8:0] PERIOD_LAST = 9'd263;
  localparam [AW-1:0] PERIOD_SYMBOLS = 11'd264;
  // a hold ends early when another pilot period might not fit into the 2,048 entries
  localparam [11:0] HOLD_ROOM_LIMIT = 12'd1784;
  // round(2^24 / 264), the pilot spacing in symbols, and round(2^24 / 292) from the uw centre to the first pilot
  localparam [15:0] INV_PERIOD = 16'd63550;
  localparam [15:0] INV_FIRST = 16'd57456;
  localparam [15:0] FIRST_PILOT_BURST = ERH_UW_SYMBOLS + ERH_PILOT_PERIOD + ERH_PILOT_SYMBOLS;
  localparam [1:0] JOB_ABORT = 2'd3;

  localparam STATE_WIDTH = 5;
  localparam [STATE_WIDTH-1:0] PH_IDLE = 5'd0;
  localparam [STATE_WIDTH-1:0] PH_UW_INIT = 5'd3;
  localparam [STATE_WIDTH-1:0] PH_UW_REF = 5'd4;
  localparam [STATE_WIDTH-1:0] PH_PILOT_WAIT = 5'd5;
  localparam [STATE_WIDTH-1:0] PH_PILOT_FADE = 5'd6;
  localparam [STATE_WIDTH-1:0] PH_PILOT_SLOPE = 5'd7;
  localparam [STATE_WIDTH-1:0] PH_PILOT_START = 5'd8;
  localparam [STATE_WIDTH-1:0] PH_PILOT_JOB = 5'd9;
  localparam [STATE_WIDTH-1:0] PH_PAYLOAD_JOB = 5'd10;
  localparam [STATE_WIDTH-1:0] PH_END = 5'd11;
  localparam [STATE_WIDTH-1:0] PH_HOLD_BLOCK = 5'd12;
  localparam [STATE_WIDTH-1:0] PH_CHOICE = 5'd13;
  localparam [STATE_WIDTH-1:0] PH_CHOICE_WAIT = 5'd14;
  localparam [STATE_WIDTH-1:0] PH_CHOICE_PAYLOAD = 5'd15;
  localparam [STATE_WIDTH-1:0] PH_UW_POWER = 5'd16;
  localparam [STATE_WIDTH-1:0] PH_UW_LEVEL = 5'd17;
  localparam [STATE_WIDTH-1:0] PH_PILOT_POWER = 5'd18;

  function [SW-1:0] ph_sat_sym;
    input [YW+1:0] value;
    begin
      if (!value[YW+1] && (value[YW:SW-1] != {(YW - SW + 2) {1'b0}})) begin
        ph_sat_sym = {1'b0, {(SW - 1) {1'b1}}};
      end else if (value[YW+1] && (value[YW:SW-1] != {(YW - SW + 2) {1'b1}})) begin
        ph_sat_sym = {1'b1, {(SW - 1) {1'b0}}};
      end else begin
        ph_sat_sym = value[SW-1:0];
      end
    end
  endfunction

  reg         [STATE_WIDTH-1:0] ph_state;
  reg                           ph_busy;
  reg         [           15:0] ph_last_index;
  reg         [            1:0] ph_const_r;
  reg         [            1:0] ph_tag_r;
  reg         [         AW-1:0] ph_wp;
  reg         [         AW-1:0] ph_segment_start;
  reg         [         AW-1:0] ph_uncovered;
  reg         [            8:0] ph_period;
  reg                           ph_end_pending;
  reg                           ph_end_abort_r;
  reg                           ph_pilot_pending;
  reg                           ph_final_pending;
  reg                           ph_loop_ready;
  reg                           ph_first_pilot;
  reg                           ph_holding;
  reg         [            2:0] ph_hold_limit;
  reg         [            2:0] ph_held;
  reg         [           23:0] ph_rest_start;
  reg         [           23:0] ph_rest_slope;
  reg         [           23:0] ph_choice_start;
  reg         [           23:0] ph_choice_slope;
  reg                           ph_choice_last;

  reg         [           19:0] ph_ring_threshold;

  // input stage
  wire                          ph_in_uw;
  wire                          ph_in_pilot;
  wire signed [         YW-1:0] ph_y_i;
  wire signed [         YW-1:0] ph_y_q;
  wire signed [         YW+1:0] ph_y_i_wide;
  wire signed [         YW+1:0] ph_y_q_wide;
  wire                          ph_track;

  assign ph_y_i = ph_sym_i;
  assign ph_y_q = ph_sym_q;
  assign ph_y_i_wide = {{2{ph_y_i[YW-1]}}, ph_y_i};
  assign ph_y_q_wide = {{2{ph_y_q[YW-1]}}, ph_y_q};
  assign ph_in_uw = (ph_sym_index < ERH_UW_SYMBOLS);
  assign ph_in_pilot = (ph_period >= ERH_PILOT_PERIOD);
  assign ph_track = ph_sym_valid && !ph_in_uw;

  wire                 ph_final_symbol;
  wire                 ph_err_valid_e3;
  wire signed [  15:0] ph_err_e3;
  wire                 ph_rot_valid_r1;
  wire                 ph_z_pilot;
  wire                 ph_z_final;
  wire        [   2:0] ph_z_index;
  wire signed [SW-1:0] ph_z_i;
  wire signed [SW-1:0] ph_z_q;
  wire                 ph_symbol_pipe_busy;
  wire        [  15:0] ph_loop_angle;

  assign ph_final_symbol = (ph_sym_index == ph_last_index);

  erh_sync_phase_track u_track (
      .clk               (clk),
      .rst_n             (rst_n),
      .trk_valid         (ph_track),
      .trk_i             (ph_y_i),
      .trk_q             (ph_y_q),
      .trk_phase         (ph_loop_angle),
      .trk_pilot         (ph_in_pilot),
      .trk_final         (ph_final_symbol),
      .trk_index         (ph_period[2:0]),
      .trk_const         (ph_const_r),
      .trk_ring_threshold(ph_ring_threshold),
      .trk_err_valid     (ph_err_valid_e3),
      .trk_err           (ph_err_e3),
      .trk_z_valid       (ph_rot_valid_r1),
      .trk_z_pilot       (ph_z_pilot),
      .trk_z_final       (ph_z_final),
      .trk_z_index       (ph_z_index),
      .trk_z_i           (ph_z_i),
      .trk_z_q           (ph_z_q),
      .trk_busy          (ph_symbol_pipe_busy)
  );

  reg         [23:0] ph_residual_new;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [40:0] ph_slope_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [23:0] ph_slope;
  reg         [23:0] ph_segment_phase;
  reg                ph_pilot_faded;
  wire signed [24:0] ph_residual_step;
  wire        [23:0] ph_ahead;
  wire        [15:0] ph_inverse;
  wire               ph_uw_wait;
  wire               ph_pilot_issue;

  assign ph_residual_step = {ph_residual_new[23], ph_residual_new};
  // the loop restarts 4.5 symbols past the pilot centre
  assign ph_ahead = {ph_slope[21:0], 2'd0} + {ph_slope[23], ph_slope[23:1]};
  assign ph_inverse = ph_first_pilot ? INV_FIRST : INV_PERIOD;

  // uw segments and pilot sums, their angles and the pilot fade test
  wire                 ph_segment_end;
  wire signed [GW-1:0] ph_segment_i_next;
  wire signed [GW-1:0] ph_segment_q_next;
  wire signed [GW-1:0] ph_gain_pilot;
  wire signed [GW-1:0] ph_gain_pilot_q;
  wire                 ph_uw_done;
  wire        [  23:0] ph_uw_delta;
  wire        [  23:0] ph_uw_mid;
  // the ring threshold keeps the upper bits of the uw level
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [GW+1:0] ph_mag_uw;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 ph_pilot_done;
  wire        [  15:0] ph_angle_pilot;
  wire                 ph_pilot_below;

  assign ph_uw_wait = ph_busy && !ph_loop_ready && !ph_start && (ph_uncovered == ERH_UW_SYMBOLS);
  assign ph_pilot_issue = (ph_state == PH_IDLE) && !ph_uw_wait && ph_pilot_pending && !ph_segment_end;

  erh_sync_phase_gain u_gain (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_fade_level   (cfg_fade_level),
      .gn_start         (ph_start),
      .gn_sym_valid     (ph_sym_valid && ph_in_uw),
      .gn_sym_index     (ph_sym_index[5:0]),
      .gn_sym_i         (ph_y_i),
      .gn_sym_q         (ph_y_q),
      .gn_z_valid       (ph_rot_valid_r1),
      .gn_z_pilot       (ph_z_pilot),
      .gn_z_index       (ph_z_index),
      .gn_z_i           (ph_z_i),
      .gn_z_q           (ph_z_q),
      .gn_pilot_issue   (ph_pilot_issue),
      .gn_uw_square     (ph_state == PH_UW_INIT),
      .gn_uw_power      (ph_state == PH_UW_POWER),
      .gn_uw_level      (ph_state == PH_UW_LEVEL),
      .gn_uw_ref        (ph_state == PH_UW_REF),
      .gn_pilot_square  (ph_state == PH_PILOT_FADE),
      .gn_pilot_power   (ph_state == PH_PILOT_POWER),
      .gn_segment_end   (ph_segment_end),
      .gn_segment_i_next(ph_segment_i_next),
      .gn_segment_q_next(ph_segment_q_next),
      .gn_pilot_i       (ph_gain_pilot),
      .gn_pilot_q       (ph_gain_pilot_q),
      .gn_uw_done       (ph_uw_done),
      .gn_uw_delta      (ph_uw_delta),
      .gn_uw_mid        (ph_uw_mid),
      .gn_uw_level_out  (ph_mag_uw),
      .gn_pilot_done    (ph_pilot_done),
      .gn_pilot_angle   (ph_angle_pilot),
      .gn_pilot_below   (ph_pilot_below)
  );

  // frequency choice over the hold
  wire        ph_term_valid;
  wire [ 5:0] ph_term_addr;
  wire        ph_term_odd;
  wire [15:0] ph_term_i;
  wire [15:0] ph_term_q;
  reg         ph_choice_start_pulse;
  reg         ph_hold_block_valid;
  wire        fq_job_valid;
  wire        fq_job_last;
  wire [23:0] fq_job_pilot_start;
  wire [23:0] fq_job_payload_start;
  wire [23:0] fq_job_slope;
  wire        fq_done;
  wire [23:0] fq_loop_phase;
  wire [23:0] fq_loop_freq;
  wire        fq_busy_unused;

  erh_sync_freq_terms u_terms (
      .clk          (clk),
      .rst_n        (rst_n),
      .qt_clear     (ph_start),
      .qt_enable    (ph_holding && (ph_const_r == ERH_CONST_QPSK)),
      .qt_valid     (ph_rot_valid_r1),
      .qt_pilot     (ph_z_pilot),
      .qt_index     (ph_z_index),
      .qt_i         (ph_z_i),
      .qt_q         (ph_z_q),
      .qt_term_valid(ph_term_valid),
      .qt_term_addr (ph_term_addr),
      .qt_term_odd  (ph_term_odd),
      .qt_term_i    (ph_term_i),
      .qt_term_q    (ph_term_q)
  );

  erh_sync_freq u_freq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fq_clear            (ph_start),
      .fq_qpsk             (ph_const == ERH_CONST_QPSK),
      .fq_uw_valid         (ph_segment_end),
      .fq_uw_index         (ph_sym_index[5:3]),
      .fq_uw_i             (ph_segment_i_next),
      .fq_uw_q             (ph_segment_q_next),
      .fq_pilot_valid      (ph_hold_block_valid),
      .fq_pilot_i          (ph_gain_pilot),
      .fq_pilot_q          (ph_gain_pilot_q),
      .fq_pilot_angle      (ph_angle_pilot),
      .fq_pilot_faded      (ph_pilot_faded),
      .fq_term_valid       (ph_term_valid),
      .fq_term_addr        (ph_term_addr),
      .fq_term_odd         (ph_term_odd),
      .fq_term_i           (ph_term_i),
      .fq_term_q           (ph_term_q),
      .fq_start            (ph_choice_start_pulse),
      .fq_mid              (ph_uw_mid),
      .fq_step             (ph_uw_delta),
      .fq_job_valid        (fq_job_valid),
      .fq_job_last         (fq_job_last),
      .fq_job_pilot_start  (fq_job_pilot_start),
      .fq_job_payload_start(fq_job_payload_start),
      .fq_job_slope        (fq_job_slope),
      .fq_done             (fq_done),
      .fq_loop_phase       (fq_loop_phase),
      .fq_loop_freq        (fq_loop_freq),
      .fq_busy             (fq_busy_unused)
  );

  // job words: kind, address, count, start phase, slope, first, last, tag
  function [75:0] ph_job;
    input [1:0] kind;
    input [AW-1:0] addr;
    input [AW-1:0] count;
    input [23:0] start;
    input [23:0] slope;
    input first;
    input last;
    input [1:0] tag;
    begin
      ph_job = {kind, addr, count, start, slope, first, last, tag};
    end
  endfunction

  assign ph_idle = !ph_busy;

  wire          ph_buffer_write;
  wire [AW-1:0] ph_uncovered_take;
  wire          ph_choice_done;
  wire [  23:0] ph_phase_jump;
  wire [  23:0] ph_freq_jump;
  wire          ph_hold_end;

  assign ph_buffer_write = (ph_sym_valid && ph_in_uw) || ph_rot_valid_r1;
  assign ph_uncovered_take = (ph_state == PH_UW_INIT) ? ERH_UW_SYMBOLS[AW-1:0] :
                             ((ph_state == PH_PAYLOAD_JOB) || (ph_state == PH_CHOICE_PAYLOAD)) ? PERIOD_SYMBOLS :
                             ((ph_state == PH_END) && !ph_final_pending) ? ph_uncovered : {AW{1'b0}};
  assign ph_choice_done = (ph_state == PH_CHOICE_WAIT) && fq_done;
  // the pilot correction and the loop start after a hold never come together
  assign ph_phase_jump = (ph_state == PH_PILOT_JOB) ? ph_residual_new + ph_ahead :
                         ph_choice_done ? fq_loop_phase : 24'd0;
  assign ph_freq_jump = (ph_state == PH_PILOT_JOB) ? ph_slope : ph_choice_done ? fq_loop_freq : 24'd0;
  // the loop starts on the first payload symbol, 32.5 symbols after the uw centre
  erh_sync_phase_loop u_loop (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_sync_phase(cfg_sync_phase),
      .lp_start      (ph_start),
      .lp_pilot_burst(ph_symbols >= FIRST_PILOT_BURST),
      .lp_track      (ph_track),
      .lp_err_valid  (ph_err_valid_e3),
      .lp_err        (ph_err_e3),
      .lp_load       (ph_state == PH_UW_INIT),
      .lp_load_phase (ph_uw_mid + {ph_uw_delta[18:0], 5'd0} + {ph_uw_delta[23], ph_uw_delta[23:1]}),
      .lp_load_freq  (ph_uw_delta),
      .lp_pilot      (ph_state == PH_PILOT_JOB),
      .lp_choice     (ph_choice_done),
      .lp_faded      (ph_pilot_faded),
      .lp_first_pilot(ph_first_pilot),
      .lp_phase_jump (ph_phase_jump),
      .lp_freq_jump  (ph_freq_jump),
      .lp_angle      (ph_loop_angle)
  );

  // the hold also ends with the burst once a block is in
  assign ph_hold_end = ph_holding && (ph_held != 3'd0) && ph_end_pending && !ph_symbol_pipe_busy && !ph_sym_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_state <= PH_IDLE;
      ph_busy <= 1'b0;
      ph_last_index <= 16'd0;
      ph_const_r <= 2'd0;
      ph_tag_r <= 2'd0;
      ph_wp <= {AW{1'b0}};
      ph_segment_start <= {AW{1'b0}};
      ph_uncovered <= {AW{1'b0}};
      ph_period <= 9'd0;
      ph_end_pending <= 1'b0;
      ph_end_abort_r <= 1'b0;
      ph_pilot_pending <= 1'b0;
      ph_final_pending <= 1'b0;
      ph_first_pilot <= 1'b0;
      ph_holding <= 1'b0;
      ph_hold_limit <= 3'd0;
      ph_held <= 3'd0;
      ph_rest_start <= 24'd0;
      ph_rest_slope <= 24'd0;
      ph_choice_start <= 24'd0;
      ph_choice_slope <= 24'd0;
      ph_choice_last <= 1'b0;
      ph_choice_start_pulse <= 1'b0;
      ph_hold_block_valid <= 1'b0;
      ph_ring_threshold <= 20'd0;
      ph_loop_ready <= 1'b0;
      ph_loop_release <= 1'b0;
      ph_wr_valid <= 1'b0;
      ph_wr_addr <= {AW{1'b0}};
      ph_wr_data <= 24'd0;
      ph_job_valid <= 1'b0;
      ph_job_data <= 76'd0;
      ph_delta_valid <= 1'b0;
      ph_delta <= 24'd0;
      ph_pilot_faded <= 1'b0;
      ph_residual_new <= 24'd0;
      ph_slope_product <= 41'sd0;
      ph_slope <= 24'd0;
      ph_segment_phase <= 24'd0;
    end else begin
      ph_loop_release <= 1'b0;
      ph_wr_valid <= 1'b0;
      ph_job_valid <= 1'b0;
      ph_choice_start_pulse <= 1'b0;
      ph_hold_block_valid <= 1'b0;
      ph_delta_valid <= 1'b0;

      if (ph_start) begin
        ph_busy <= 1'b1;
        ph_last_index <= ph_symbols - 16'd1;
        ph_const_r <= ph_const;
        ph_tag_r <= ph_tag;
        ph_segment_start <= ph_wp;
        ph_uncovered <= {AW{1'b0}};
        ph_period <= 9'd0;
        ph_hold_limit <= ph_hold_blocks;
        ph_held <= 3'd0;
        ph_rest_start <= 24'd0;
        ph_rest_slope <= 24'd0;
        ph_loop_ready <= 1'b0;
        ph_final_pending <= 1'b0;
      end

      if (ph_end_valid) begin
        ph_end_pending <= 1'b1;
        ph_end_abort_r <= ph_end_abort;
      end

      if (ph_track) begin
        ph_period <= (ph_period == PERIOD_LAST) ? 9'd0 : ph_period + 9'd1;
      end
      if (ph_start) begin
        ph_holding <= (ph_symbols >= FIRST_PILOT_BURST) && (ph_hold_blocks != 3'd0);
        ph_first_pilot <= 1'b1;
      end else if ((ph_state == PH_PILOT_JOB) || ph_choice_done) begin
        ph_holding <= 1'b0;
        ph_first_pilot <= 1'b0;
      end

      // buffer and pilot writes
      if (ph_sym_valid && ph_in_uw) begin
        ph_wr_valid <= 1'b1;
        ph_wr_addr <= ph_wp;
        ph_wr_data <= {ph_sat_sym(ph_y_q_wide), ph_sat_sym(ph_y_i_wide)};
        ph_wp <= ph_wp + 1'b1;
      end else if (ph_rot_valid_r1) begin
        ph_wr_valid <= 1'b1;
        ph_wr_addr <= ph_wp;
        ph_wr_data <= {ph_z_q, ph_z_i};
        ph_wp <= ph_wp + 1'b1;
      end

      // symbols written and not yet handed to a job
      if (!ph_start) begin
        ph_uncovered <= ph_uncovered + {{(AW - 1) {1'b0}}, ph_buffer_write} - ph_uncovered_take;
      end

      if (ph_rot_valid_r1 && ph_z_pilot && (ph_z_index == 3'd7)) begin
        ph_pilot_pending <= 1'b1;
        ph_final_pending <= ph_z_final;
      end

      case (ph_state)
        PH_IDLE: begin
          // a complete uw is always estimated and released, also when the burst has already ended
          if (ph_uw_wait) begin
            if (ph_uw_done) begin
              ph_state <= PH_UW_INIT;
            end
          end else if (ph_pilot_issue) begin
            ph_pilot_pending <= 1'b0;
            ph_state <= PH_PILOT_WAIT;
          end else if (ph_hold_end) begin
            ph_state <= PH_CHOICE;
          end else if (ph_end_pending && !ph_symbol_pipe_busy && !ph_sym_valid) begin
            ph_state <= PH_END;
          end
        end

        PH_UW_INIT: begin
          ph_ring_threshold <= {4'd0, ph_mag_uw[GW+1:4]} + {7'd0, ph_mag_uw[GW+1:7]};
          ph_delta_valid <= 1'b1;
          ph_delta <= ph_uw_delta;
          ph_job_valid <= 1'b1;
          ph_job_data <= ph_job(
              ERH_SYM_UW,
              ph_segment_start,
              ERH_UW_SYMBOLS[AW-1:0],
              ph_uw_mid - {ph_uw_delta[18:0], 5'd0} + {ph_uw_delta[23], ph_uw_delta[23:1]},
              ph_uw_delta,
              1'b1,
              1'b0,
              ph_tag_r
          );
          ph_segment_start <= ph_segment_start + ERH_UW_SYMBOLS[AW-1:0];
          ph_state <= PH_UW_POWER;
        end

        // the fade reference takes three steps in the gain stage
        PH_UW_POWER: begin
          ph_state <= PH_UW_LEVEL;
        end

        PH_UW_LEVEL: begin
          ph_state <= PH_UW_REF;
        end

        PH_UW_REF: begin
          ph_loop_ready <= 1'b1;
          ph_loop_release <= 1'b1;
          ph_state <= PH_IDLE;
        end

        PH_PILOT_WAIT: begin
          if (ph_pilot_done) begin
            ph_state <= PH_PILOT_FADE;
          end
        end

        PH_PILOT_FADE: begin
          ph_residual_new <= {ph_angle_pilot, 8'd0};
          ph_state <= PH_PILOT_POWER;
        end

        PH_PILOT_POWER: begin
          ph_state <= PH_PILOT_SLOPE;
        end

        PH_PILOT_SLOPE: begin
          // a faded pilot carries the previous residual across
          if (ph_pilot_below) begin
            ph_pilot_faded   <= 1'b1;
            ph_residual_new  <= 24'd0;
            ph_slope_product <= 41'sd0;
          end else begin
            ph_pilot_faded   <= 1'b0;
            ph_slope_product <= ph_residual_step * $signed({1'b0, ph_inverse});
          end
          ph_state <= PH_PILOT_START;
        end

        PH_PILOT_START: begin
          ph_slope <= {{7{ph_slope_product[40]}}, ph_slope_product[40:24]};
          ph_state <= ph_holding ? PH_HOLD_BLOCK : PH_PILOT_JOB;
        end

        // a held block only adds its terms, the burst's last block waits for the end
        PH_HOLD_BLOCK: begin
          ph_hold_block_valid <= 1'b1;
          ph_held <= ph_held + 3'd1;
          if (ph_final_pending) begin
            ph_state <= PH_IDLE;
          end else if ((ph_held + 3'd1 == ph_hold_limit) || (ph_buffer_used > HOLD_ROOM_LIMIT)) begin
            ph_state <= PH_CHOICE;
          end else begin
            ph_loop_release <= 1'b1;
            ph_state <= PH_IDLE;
          end
        end

        // the choice starts a clock after the last block's terms are in
        PH_CHOICE: begin
          ph_choice_start_pulse <= 1'b1;
          ph_state <= PH_CHOICE_WAIT;
        end

        PH_CHOICE_WAIT: begin
          if (fq_job_valid) begin
            ph_job_valid <= 1'b1;
            ph_job_data <= ph_job(
                ERH_SYM_PILOT,
                ph_segment_start + ERH_PILOT_PERIOD[AW-1:0],
                ERH_PILOT_SYMBOLS[AW-1:0],
                fq_job_pilot_start,
                fq_job_slope,
                1'b0,
                1'b0,
                ph_tag_r
            );
            ph_choice_start <= fq_job_payload_start;
            ph_choice_slope <= fq_job_slope;
            ph_choice_last <= fq_job_last && ph_final_pending;
            ph_state <= PH_CHOICE_PAYLOAD;
          end else if (fq_done) begin
            ph_final_pending <= 1'b0;
            if (ph_end_pending) begin
              ph_rest_start <= fq_loop_phase;
              ph_rest_slope <= fq_loop_freq;
              ph_state <= PH_END;
            end else begin
              ph_loop_release <= 1'b1;
              ph_state <= PH_IDLE;
            end
          end
        end

        PH_CHOICE_PAYLOAD: begin
          ph_job_valid <= 1'b1;
          ph_job_data <= ph_job(
              ERH_SYM_PAYLOAD,
              ph_segment_start,
              ERH_PILOT_PERIOD[AW-1:0],
              ph_choice_start,
              ph_choice_slope,
              1'b0,
              ph_choice_last,
              ph_tag_r
          );
          ph_segment_start <= ph_segment_start + PERIOD_SYMBOLS;
          ph_state <= PH_CHOICE_WAIT;
        end

        PH_PILOT_JOB: begin
          // held payload starts 4.5 symbols after the previous pilot centre, or 32.5 after the uw centre
          ph_segment_phase <= ph_first_pilot ? {ph_slope[18:0], 5'd0} + {ph_slope[23], ph_slope[23:1]} : ph_ahead;
          ph_loop_release  <= 1'b1;
          if (ph_final_pending) begin
            ph_state <= PH_IDLE;
          end else begin
            ph_job_valid <= 1'b1;
            ph_job_data <= ph_job(
                ERH_SYM_PILOT,
                ph_segment_start + ERH_PILOT_PERIOD[AW-1:0],
                ERH_PILOT_SYMBOLS[AW-1:0],
                ph_residual_new,
                24'd0,
                1'b0,
                1'b0,
                ph_tag_r
            );
            ph_state <= PH_PAYLOAD_JOB;
          end
        end

        PH_PAYLOAD_JOB: begin
          ph_job_valid <= 1'b1;
          ph_job_data <= ph_job(
              ERH_SYM_PAYLOAD,
              ph_segment_start,
              ERH_PILOT_PERIOD[AW-1:0],
              ph_segment_phase,
              ph_slope,
              1'b0,
              ph_final_pending,
              ph_tag_r
          );
          ph_segment_start <= ph_segment_start + PERIOD_SYMBOLS;
          ph_final_pending <= 1'b0;
          ph_state <= ph_final_pending ? PH_END : PH_IDLE;
        end

        default: begin
          ph_end_pending <= 1'b0;
          if (ph_end_abort_r) begin
            ph_job_valid <= 1'b1;
            ph_job_data <= ph_job(JOB_ABORT, ph_segment_start, ph_uncovered, 24'd0, 24'd0, 1'b0, 1'b0, ph_tag_r);
            ph_wp <= ph_segment_start;
            ph_busy <= 1'b0;
            ph_loop_ready <= 1'b0;
            ph_holding <= 1'b0;
            ph_final_pending <= 1'b0;
            ph_state <= PH_IDLE;
          end else if (ph_final_pending) begin
            ph_job_valid <= 1'b1;
            ph_job_data <= ph_job(
                ERH_SYM_PILOT,
                ph_segment_start + ERH_PILOT_PERIOD[AW-1:0],
                ERH_PILOT_SYMBOLS[AW-1:0],
                ph_residual_new,
                24'd0,
                1'b0,
                1'b0,
                ph_tag_r
            );
            ph_state <= PH_PAYLOAD_JOB;
          end else begin
            if (ph_uncovered != {AW{1'b0}}) begin
              ph_job_valid <= 1'b1;
              ph_job_data <= ph_job(
                  ERH_SYM_PAYLOAD, ph_segment_start, ph_uncovered, ph_rest_start, ph_rest_slope, 1'b0, 1'b1, ph_tag_r
              );
            end
            ph_segment_start <= ph_segment_start + ph_uncovered;
            ph_busy <= 1'b0;
            ph_loop_ready <= 1'b0;
            ph_holding <= 1'b0;
            ph_state <= PH_IDLE;
          end
        end
      endcase
    end
  end

endmodule
