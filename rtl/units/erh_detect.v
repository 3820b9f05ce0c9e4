module erh_detect (
    clk,
    rst_n,
    ing_valid,
    ing_i,
    ing_q,
    ing_time,
    ing_last,
    det_agc_step,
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
    ing_gain,
    det_floor,
    det_ref,
    det_ref_age,
    det_ref_ready,
    det_mf_valid,
    det_mf_i,
    det_mf_q,
    det_mf_time,
    det_mf_last,
    det_burst_valid,
    det_burst_slot,
    det_burst_uw_time,
    det_burst_stat_early,
    det_burst_stat_peak,
    det_burst_stat_late,
    det_burst_phase,
    det_burst_modcod,
    det_burst_size,
    det_burst_len,
    cfg_floor_init,
    cfg_det_k,
    cfg_floor_shift,
    cfg_floor_gate,
    cfg_det_energy
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire ing_valid;
  input wire [ERH_SAMPLE_WIDTH-1:0] ing_i;
  input wire [ERH_SAMPLE_WIDTH-1:0] ing_q;
  input wire [ERH_TIME_WIDTH-1:0] ing_time;
  input wire ing_last;
  output wire det_agc_step;

  input wire plan_arm_valid;
  output wire det_arm_ready;
  input wire [ERH_SLOT_WIDTH-1:0] plan_arm_slot;
  input wire [ERH_TIME_WIDTH-1:0] plan_arm_start;
  input wire [ERH_APLEN_WIDTH-1:0] plan_arm_length;
  input wire [ERH_MODCOD_WIDTH-1:0] plan_arm_modcod;
  input wire [ERH_SIZE_WIDTH-1:0] plan_arm_size;
  input wire [ERH_BLEN_WIDTH-1:0] plan_arm_burst_len;
  output wire det_res_valid;
  output wire [ERH_SLOT_WIDTH-1:0] det_res_slot;
  output wire det_res_detected;
  output wire [ERH_TIME_WIDTH-1:0] det_res_uw_time;
  output wire [ERH_METRIC_WIDTH-1:0] det_res_metric;
  output wire [ERH_TIME_WIDTH-1:0] det_bound;
  output wire det_bound_valid;
  output wire [ERH_TIME_WIDTH-1:0] det_search_time;
  output wire [ERH_TIME_WIDTH-1:0] det_floor_time;
  output wire det_floor_time_valid;
  input wire plan_occupied;
  input wire plan_agc_hold;
  input wire [ERH_GAIN_WIDTH-1:0] ing_gain;
  output wire [ERH_FLOOR_WIDTH-1:0] det_floor;
  output wire [ERH_REF_WIDTH-1:0] det_ref;
  output wire [ERH_REF_AGE_WIDTH-1:0] det_ref_age;
  output wire det_ref_ready;

  output wire det_mf_valid;
  output wire [ERH_MF_WIDTH-1:0] det_mf_i;
  output wire [ERH_MF_WIDTH-1:0] det_mf_q;
  output wire [ERH_TIME_WIDTH-1:0] det_mf_time;
  output wire det_mf_last;
  output wire det_burst_valid;
  output wire [ERH_SLOT_WIDTH-1:0] det_burst_slot;
  output wire [ERH_TIME_WIDTH-1:0] det_burst_uw_time;
  output wire [ERH_METRIC_WIDTH-1:0] det_burst_stat_early;
  output wire [ERH_METRIC_WIDTH-1:0] det_burst_stat_peak;
  output wire [ERH_METRIC_WIDTH-1:0] det_burst_stat_late;
  output wire [ERH_PHASE_WIDTH-1:0] det_burst_phase;
  output wire [ERH_MODCOD_WIDTH-1:0] det_burst_modcod;
  output wire [ERH_SIZE_WIDTH-1:0] det_burst_size;
  output wire [ERH_BLEN_WIDTH-1:0] det_burst_len;

  input wire [ERH_FLOOR_WIDTH-1:0] cfg_floor_init;
  input wire [ERH_DET_K_WIDTH-1:0] cfg_det_k;
  input wire [ERH_FLOOR_SHIFT_WIDTH-1:0] cfg_floor_shift;
  input wire [ERH_FLOOR_GATE_WIDTH-1:0] cfg_floor_gate;
  input wire [ERH_DET_ENERGY_WIDTH-1:0] cfg_det_energy;

  wire det_corr_pre_valid;
  wire [ERH_TIME_WIDTH-1:0] det_corr_pre_time;
  wire [ERH_CORR_ENERGY_WIDTH-1:0] det_corr_pre_energy;
  wire [ERH_CORR_HALF_WIDTH-1:0] det_corr_pre_half;
  wire det_corr_cand_valid;
  wire [ERH_TIME_WIDTH-1:0] det_corr_cand_time;
  wire [ERH_METRIC_WIDTH-1:0] det_corr_cand_stat;
  wire det_corr_cand_energy_ok;
  wire [ERH_CORR_DIFF_WIDTH-1:0] det_corr_cand_d_i;
  wire [ERH_CORR_DIFF_WIDTH-1:0] det_corr_cand_d_q;
  wire [ERH_CORR_WINDOW_WIDTH-1:0] det_corr_cand_window;
  wire [ERH_CORR_POWER_WIDTH-1:0] det_corr_cand_power;
  wire det_floor_pass_valid;
  wire det_floor_pass;

  erh_detect_mf u_mf (
      .clk(clk),
      .rst_n(rst_n),
      .ing_valid(ing_valid),
      .ing_i(ing_i),
      .ing_q(ing_q),
      .ing_time(ing_time),
      .ing_last(ing_last),
      .det_mf_valid(det_mf_valid),
      .det_mf_i(det_mf_i),
      .det_mf_q(det_mf_q),
      .det_mf_time(det_mf_time),
      .det_mf_last(det_mf_last)
  );

  erh_detect_corr u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .det_mf_valid(det_mf_valid),
      .det_mf_i(det_mf_i),
      .det_mf_q(det_mf_q),
      .det_mf_time(det_mf_time),
      .cfg_det_energy(cfg_det_energy),
      .det_corr_pre_valid(det_corr_pre_valid),
      .det_corr_pre_time(det_corr_pre_time),
      .det_corr_pre_energy(det_corr_pre_energy),
      .det_corr_pre_half(det_corr_pre_half),
      .det_corr_cand_valid(det_corr_cand_valid),
      .det_corr_cand_time(det_corr_cand_time),
      .det_corr_cand_stat(det_corr_cand_stat),
      .det_corr_cand_energy_ok(det_corr_cand_energy_ok),
      .det_corr_cand_d_i(det_corr_cand_d_i),
      .det_corr_cand_d_q(det_corr_cand_d_q),
      .det_corr_cand_window(det_corr_cand_window),
      .det_corr_cand_power(det_corr_cand_power)
  );

  erh_detect_floor u_floor (
      .clk(clk),
      .rst_n(rst_n),
      .det_corr_pre_valid(det_corr_pre_valid),
      .det_corr_pre_time(det_corr_pre_time),
      .det_corr_pre_energy(det_corr_pre_energy),
      .det_corr_pre_half(det_corr_pre_half),
      .det_corr_cand_valid(det_corr_cand_valid),
      .det_corr_cand_stat(det_corr_cand_stat),
      .det_corr_cand_energy_ok(det_corr_cand_energy_ok),
      .det_corr_cand_window(det_corr_cand_window),
      .det_corr_cand_power(det_corr_cand_power),
      .plan_occupied(plan_occupied),
      .plan_agc_hold(plan_agc_hold),
      .ing_gain(ing_gain),
      .cfg_floor_init(cfg_floor_init),
      .cfg_det_k(cfg_det_k),
      .cfg_floor_shift(cfg_floor_shift),
      .cfg_floor_gate(cfg_floor_gate),
      .det_floor_time(det_floor_time),
      .det_floor_time_valid(det_floor_time_valid),
      .det_floor(det_floor),
      .det_ref(det_ref),
      .det_ref_age(det_ref_age),
      .det_ref_ready(det_ref_ready),
      .det_agc_step(det_agc_step),
      .det_floor_pass_valid(det_floor_pass_valid),
      .det_floor_pass(det_floor_pass)
  );

  erh_detect_search u_search (
      .clk(clk),
      .rst_n(rst_n),
      .det_floor_pass_valid(det_floor_pass_valid),
      .det_floor_pass(det_floor_pass),
      .det_corr_cand_time(det_corr_cand_time),
      .det_corr_cand_stat(det_corr_cand_stat),
      .det_corr_cand_d_i(det_corr_cand_d_i),
      .det_corr_cand_d_q(det_corr_cand_d_q),
      .ing_valid(ing_valid),
      .ing_time(ing_time),
      .ing_last(ing_last),
      .plan_arm_valid(plan_arm_valid),
      .det_arm_ready(det_arm_ready),
      .plan_arm_slot(plan_arm_slot),
      .plan_arm_start(plan_arm_start),
      .plan_arm_length(plan_arm_length),
      .plan_arm_modcod(plan_arm_modcod),
      .plan_arm_size(plan_arm_size),
      .plan_arm_burst_len(plan_arm_burst_len),
      .det_res_valid(det_res_valid),
      .det_res_slot(det_res_slot),
      .det_res_detected(det_res_detected),
      .det_res_uw_time(det_res_uw_time),
      .det_res_metric(det_res_metric),
      .det_bound(det_bound),
      .det_bound_valid(det_bound_valid),
      .det_search_time(det_search_time),
      .det_burst_valid(det_burst_valid),
      .det_burst_slot(det_burst_slot),
      .det_burst_uw_time(det_burst_uw_time),
      .det_burst_stat_early(det_burst_stat_early),
      .det_burst_stat_peak(det_burst_stat_peak),
      .det_burst_stat_late(det_burst_stat_late),
      .det_burst_phase(det_burst_phase),
      .det_burst_modcod(det_burst_modcod),
      .det_burst_size(det_burst_size),
      .det_burst_len(det_burst_len)
  );

endmodule
