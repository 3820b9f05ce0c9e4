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
  output wire ph_loop_release;
  output wire ph_idle;
  output wire ph_wr_valid;
  output wire [ERH_SYNC_BUFFER_ADDR_WIDTH-1:0] ph_wr_addr;
  output wire [2*ERH_SYM_WIDTH-1:0] ph_wr_data;
  output wire ph_job_valid;
  output wire [ERH_SYNC_JOB_WIDTH-1:0] ph_job_data;
  output wire ph_delta_valid;
  output wire [ERH_SYNC_ACC_WIDTH-1:0] ph_delta;

  localparam YW = ERH_SYNC_INTERP_WIDTH;
  localparam SW = ERH_SYM_WIDTH;
  localparam GW = ERH_SYNC_GAIN_WIDTH;
  localparam PW = ERH_SYNC_ACC_WIDTH;
  localparam MW = ERH_SYNC_MAG_WIDTH;
  localparam ZW = ERH_SYNC_PILOT_INDEX_WIDTH;
  localparam TW = ERH_SYNC_TERM_WIDTH;
  localparam [ERH_SYNC_INDEX_WIDTH-1:0] FIRST_PILOT_BURST = ERH_UW_SYMBOLS + ERH_PILOT_PERIOD + ERH_PILOT_SYMBOLS;
  localparam UW_SEGMENT_LSB = 3;
  localparam UW_INDEX_WIDTH = 6;

  // input stage
  wire                 ph_in_uw;
  wire                 ph_track;
  wire signed [YW-1:0] ph_y_i;
  wire signed [YW-1:0] ph_y_q;

  assign ph_y_i   = ph_sym_i;
  assign ph_y_q   = ph_sym_q;
  assign ph_in_uw = (ph_sym_index < ERH_UW_SYMBOLS);
  assign ph_track = ph_sym_valid && !ph_in_uw;

  // control and job outputs
  wire        [ERH_SYNC_CONST_WIDTH-1:0] ph_const_r;
  wire                                   ph_in_pilot;
  wire        [                  ZW-1:0] ph_pilot_index;
  wire                                   ph_final_symbol;
  wire        [                  MW-1:0] ph_ring_threshold;
  wire                                   ph_pilot_issue;
  wire                                   ph_uw_init;
  wire                                   ph_uw_power;
  wire                                   ph_uw_level;
  wire                                   ph_uw_ref;
  wire                                   ph_pilot_fade;
  wire                                   ph_pilot_power;
  wire                                   ph_pilot_job;
  wire                                   ph_choice_done;
  wire                                   ph_holding;
  wire                                   ph_first_pilot;
  wire                                   ph_pilot_faded;
  wire                                   ph_choice_start_pulse;
  wire                                   ph_hold_block_valid;
  wire        [                  PW-1:0] ph_phase_jump;
  wire        [                  PW-1:0] ph_freq_jump;

  // symbol path
  wire                                   ph_err_valid_e3;
  wire signed [  ERH_SYNC_ERR_WIDTH-1:0] ph_err_e3;
  wire                                   ph_rot_valid_r1;
  wire                                   ph_z_pilot;
  wire                                   ph_z_final;
  wire        [                  ZW-1:0] ph_z_index;
  wire signed [                  SW-1:0] ph_z_i;
  wire signed [                  SW-1:0] ph_z_q;
  wire                                   ph_symbol_pipe_busy;
  wire        [ERH_SYNC_ANGLE_WIDTH-1:0] ph_loop_angle;

  erh_sync_phase_track u_track (
      .clk               (clk),
      .rst_n             (rst_n),
      .trk_valid         (ph_track),
      .trk_i             (ph_y_i),
      .trk_q             (ph_y_q),
      .trk_phase         (ph_loop_angle),
      .trk_pilot         (ph_in_pilot),
      .trk_final         (ph_final_symbol),
      .trk_index         (ph_pilot_index),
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

  // uw segments and pilot sums, their angles and the pilot fade test
  wire                                   ph_segment_end;
  wire signed [                  GW-1:0] ph_segment_i_next;
  wire signed [                  GW-1:0] ph_segment_q_next;
  wire signed [                  GW-1:0] ph_gain_pilot;
  wire signed [                  GW-1:0] ph_gain_pilot_q;
  wire                                   ph_uw_done;
  wire        [                  PW-1:0] ph_uw_delta;
  wire        [                  PW-1:0] ph_uw_mid;
  wire        [                  MW-1:0] ph_mag_uw;
  wire                                   ph_pilot_done;
  wire        [ERH_SYNC_ANGLE_WIDTH-1:0] ph_angle_pilot;
  wire                                   ph_pilot_below;

  erh_sync_phase_gain u_gain (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_fade_level   (cfg_fade_level),
      .gn_start         (ph_start),
      .gn_sym_valid     (ph_sym_valid && ph_in_uw),
      .gn_sym_index     (ph_sym_index[UW_INDEX_WIDTH-1:0]),
      .gn_sym_i         (ph_y_i),
      .gn_sym_q         (ph_y_q),
      .gn_z_valid       (ph_rot_valid_r1),
      .gn_z_pilot       (ph_z_pilot),
      .gn_z_index       (ph_z_index),
      .gn_z_i           (ph_z_i),
      .gn_z_q           (ph_z_q),
      .gn_pilot_issue   (ph_pilot_issue),
      .gn_uw_square     (ph_uw_init),
      .gn_uw_power      (ph_uw_power),
      .gn_uw_level      (ph_uw_level),
      .gn_uw_ref        (ph_uw_ref),
      .gn_pilot_square  (ph_pilot_fade),
      .gn_pilot_power   (ph_pilot_power),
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
  wire                                ph_term_valid;
  wire [ERH_SYNC_TERM_ADDR_WIDTH-1:0] ph_term_addr;
  wire                                ph_term_odd;
  wire [                      TW-1:0] ph_term_i;
  wire [                      TW-1:0] ph_term_q;
  wire                                fq_job_valid;
  wire                                fq_job_last;
  wire [                      PW-1:0] fq_job_pilot_start;
  wire [                      PW-1:0] fq_job_payload_start;
  wire [                      PW-1:0] fq_job_slope;
  wire                                fq_done;
  wire [                      PW-1:0] fq_loop_phase;
  wire [                      PW-1:0] fq_loop_freq;
  wire                                fq_busy_unused;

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
      .fq_uw_index         (ph_sym_index[UW_INDEX_WIDTH-1:UW_SEGMENT_LSB]),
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
      .lp_load       (ph_uw_init),
      .lp_load_phase (ph_uw_mid + {ph_uw_delta[PW-6:0], 5'd0} + {ph_uw_delta[PW-1], ph_uw_delta[PW-1:1]}),
      .lp_load_freq  (ph_uw_delta),
      .lp_pilot      (ph_pilot_job),
      .lp_choice     (ph_choice_done),
      .lp_faded      (ph_pilot_faded),
      .lp_first_pilot(ph_first_pilot),
      .lp_phase_jump (ph_phase_jump),
      .lp_freq_jump  (ph_freq_jump),
      .lp_angle      (ph_loop_angle)
  );

  // buffer writes, pilot residuals and release jobs
  erh_sync_phase_jobs u_jobs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ph_start             (ph_start),
      .ph_symbols           (ph_symbols),
      .ph_hold_blocks       (ph_hold_blocks),
      .ph_buffer_used       (ph_buffer_used),
      .ph_const             (ph_const),
      .ph_tag               (ph_tag),
      .ph_sym_valid         (ph_sym_valid),
      .ph_sym_index         (ph_sym_index),
      .ph_sym_i             (ph_sym_i),
      .ph_sym_q             (ph_sym_q),
      .ph_in_uw             (ph_in_uw),
      .ph_track             (ph_track),
      .ph_end_valid         (ph_end_valid),
      .ph_end_abort         (ph_end_abort),
      .ph_rot_valid_r1      (ph_rot_valid_r1),
      .ph_z_pilot           (ph_z_pilot),
      .ph_z_final           (ph_z_final),
      .ph_z_index           (ph_z_index),
      .ph_z_i               (ph_z_i),
      .ph_z_q               (ph_z_q),
      .ph_symbol_pipe_busy  (ph_symbol_pipe_busy),
      .ph_segment_end       (ph_segment_end),
      .ph_uw_done           (ph_uw_done),
      .ph_uw_delta          (ph_uw_delta),
      .ph_uw_mid            (ph_uw_mid),
      .ph_mag_uw            (ph_mag_uw),
      .ph_pilot_done        (ph_pilot_done),
      .ph_angle_pilot       (ph_angle_pilot),
      .ph_pilot_below       (ph_pilot_below),
      .fq_job_valid         (fq_job_valid),
      .fq_job_last          (fq_job_last),
      .fq_job_pilot_start   (fq_job_pilot_start),
      .fq_job_payload_start (fq_job_payload_start),
      .fq_job_slope         (fq_job_slope),
      .fq_done              (fq_done),
      .fq_loop_phase        (fq_loop_phase),
      .fq_loop_freq         (fq_loop_freq),
      .ph_const_r           (ph_const_r),
      .ph_in_pilot          (ph_in_pilot),
      .ph_pilot_index       (ph_pilot_index),
      .ph_final_symbol      (ph_final_symbol),
      .ph_ring_threshold    (ph_ring_threshold),
      .ph_pilot_issue       (ph_pilot_issue),
      .ph_uw_init           (ph_uw_init),
      .ph_uw_power          (ph_uw_power),
      .ph_uw_level          (ph_uw_level),
      .ph_uw_ref            (ph_uw_ref),
      .ph_pilot_fade        (ph_pilot_fade),
      .ph_pilot_power       (ph_pilot_power),
      .ph_pilot_job         (ph_pilot_job),
      .ph_choice_done       (ph_choice_done),
      .ph_holding           (ph_holding),
      .ph_first_pilot       (ph_first_pilot),
      .ph_pilot_faded       (ph_pilot_faded),
      .ph_choice_start_pulse(ph_choice_start_pulse),
      .ph_hold_block_valid  (ph_hold_block_valid),
      .ph_phase_jump        (ph_phase_jump),
      .ph_freq_jump         (ph_freq_jump),
      .ph_loop_release      (ph_loop_release),
      .ph_idle              (ph_idle),
      .ph_wr_valid          (ph_wr_valid),
      .ph_wr_addr           (ph_wr_addr),
      .ph_wr_data           (ph_wr_data),
      .ph_job_valid         (ph_job_valid),
      .ph_job_data          (ph_job_data),
      .ph_delta_valid       (ph_delta_valid),
      .ph_delta             (ph_delta)
  );

endmodule
