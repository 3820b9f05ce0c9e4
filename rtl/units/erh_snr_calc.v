module erh_snr_calc (
    clk,
    rst_n,
    calc_ref_start,
    calc_final_start,
    snr_da_corr,
    snr_da_energy,
    snr_da_count,
    snr_da_dof,
    snr_in_const,
    snr_in_r1,
    snr_in_r2,
    fin_da_corr,
    fin_da_energy,
    fin_da_count,
    fin_da_dof,
    fin_pay_sum2,
    fin_pay_sum4,
    fin_pay_count,
    fin_all_sum2,
    fin_all_count,
    fin_const,
    fin_kurt_root,
    fin_fade,
    fin_tag,
    fin_ref,
    fin_ref_age,
    fin_ref_ready,
    fin_mu_index,
    cfg_snr_ref,
    tap_dd_total,
    ref_amp,
    ref_scale,
    ref_gain_outer,
    ref_gain_inner,
    ref_energy_outer,
    ref_energy_inner,
    calc_esn0_valid,
    calc_esn0,
    calc_esn0_fade,
    calc_esn0_ref,
    calc_esn0_tag
);

  /* verilator lint_off UNUSEDPARAM */
  // the shared include files define constants for every unit
  `include "erh_defs.vh"
  `include "erh_regmap.vh"
  `include "erh_snr.vh"
  `include "erh_snr_gain.vh"
  `include "erh_snr_decision.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire calc_ref_start;
  input wire calc_final_start;

  input wire signed [ERH_SNR_CORR_WIDTH-1:0] snr_da_corr;
  input wire [ERH_SNR_ENERGY_WIDTH-1:0] snr_da_energy;
  input wire [ERH_SNR_COUNT_WIDTH-1:0] snr_da_count;
  input wire [ERH_SNR_COUNT_WIDTH-1:0] snr_da_dof;
  input wire [ERH_CONST_WIDTH-1:0] snr_in_const;
  input wire [ERH_RADIUS_WIDTH-1:0] snr_in_r1;
  input wire [ERH_RADIUS_WIDTH-1:0] snr_in_r2;

  input wire signed [ERH_SNR_CORR_WIDTH-1:0] fin_da_corr;
  input wire [ERH_SNR_ENERGY_WIDTH-1:0] fin_da_energy;
  input wire [ERH_SNR_COUNT_WIDTH-1:0] fin_da_count;
  input wire [ERH_SNR_COUNT_WIDTH-1:0] fin_da_dof;
  input wire [ERH_SNR_SUM2_WIDTH-1:0] fin_pay_sum2;
  input wire [ERH_SNR_SUM4_WIDTH-1:0] fin_pay_sum4;
  input wire [ERH_SNR_PAY_COUNT_WIDTH-1:0] fin_pay_count;
  input wire [ERH_SNR_SUM2_WIDTH-1:0] fin_all_sum2;
  input wire [ERH_SNR_PAY_COUNT_WIDTH-1:0] fin_all_count;
  input wire [ERH_CONST_WIDTH-1:0] fin_const;
  input wire [ERH_RADIUS_WIDTH-1:0] fin_kurt_root;
  input wire fin_fade;
  input wire fin_tag;
  input wire [ERH_REF_WIDTH-1:0] fin_ref;
  input wire [ERH_REF_AGE_WIDTH-1:0] fin_ref_age;
  input wire fin_ref_ready;
  input wire [ERH_SNR_MU_INDEX_WIDTH-1:0] fin_mu_index;
  /* verilator lint_off UNUSEDSIGNAL */
  // the erasure fields are read by the erasure stage
  input wire [ERH_SNR_REF_WIDTH-1:0] cfg_snr_ref;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire signed [ERH_SNR_DD_WIDTH-1:0] tap_dd_total;

  output reg [ERH_AMP_REF_WIDTH-1:0] ref_amp;
  output reg [ERH_LLR_SCALE_WIDTH-1:0] ref_scale;
  output reg [ERH_SNR_GAIN_WIDTH-1:0] ref_gain_outer;
  output reg [ERH_SNR_GAIN_WIDTH-1:0] ref_gain_inner;
  output reg [ERH_SNR_GAIN_ENERGY_WIDTH-1:0] ref_energy_outer;
  output reg [ERH_SNR_GAIN_ENERGY_WIDTH-1:0] ref_energy_inner;

  output reg calc_esn0_valid;
  output reg signed [ERH_ESN0_WIDTH-1:0] calc_esn0;
  output reg calc_esn0_fade;
  output reg calc_esn0_ref;
  output reg calc_esn0_tag;

  // radii with 14 fraction bits
  localparam RADIUS_FRAC_WIDTH = ERH_RADIUS_WIDTH - 2;
  localparam RADIUS_HALF_WIDTH = ERH_RADIUS_WIDTH / 2;
  localparam [ERH_RADIUS_WIDTH-1:0] RADIUS_ONE = 1 << RADIUS_FRAC_WIDTH;

  // estimates in log2 units of 1/4096, wide enough for twice a log and a sign
  localparam LOG_FRAC_WIDTH = 12;
  localparam EST_WIDTH = ERH_SNR_LOG_WIDTH + 2;
  localparam AVG_WIDTH = EST_WIDTH + 1;
  localparam BLEND_WIDTH = EST_WIDTH + 2;
  localparam LOG_MIN_VALUE = -27213;
  localparam LOG_MAX_VALUE = 81640;
  localparam signed [EST_WIDTH-1:0] LOG_MIN = LOG_MIN_VALUE;
  localparam signed [EST_WIDTH-1:0] LOG_MAX = LOG_MAX_VALUE;
  localparam signed [EST_WIDTH-1:0] LOG_4DB = 5443;
  localparam signed [EST_WIDTH-1:0] LOG_9DB = 12246;
  localparam signed [EST_WIDTH-1:0] LOG_13DB = 17689;
  localparam signed [EST_WIDTH-1:0] LOG_15DB = 20410;
  localparam signed [BLEND_WIDTH-1:0] BLEND_MIN = LOG_MIN_VALUE;
  localparam signed [BLEND_WIDTH-1:0] BLEND_MAX = LOG_MAX_VALUE;
  localparam signed [EST_WIDTH-1:0] LOG_HALF = 1 << (LOG_FRAC_WIDTH - 1);
  localparam signed [EST_WIDTH-1:0] LOG_SCALE_BASE = 8 << LOG_FRAC_WIDTH;
  localparam signed [EST_WIDTH-1:0] LOG_ESN0_BASE = 6 << LOG_FRAC_WIDTH;

  // decibels with 8 fraction bits from 12330 / 65536 of a log unit
  localparam DB_FACTOR_WIDTH = 14;
  localparam DB_SHIFT = 16;
  localparam DB_WIDTH = EST_WIDTH + DB_FACTOR_WIDTH;
  localparam [DB_FACTOR_WIDTH-1:0] DB_PER_LOG = 12330;
  localparam signed [DB_WIDTH-1:0] DB_ROUND = 1 << (DB_SHIFT - 1);

  // decision table: 31 entries 512 log units apart
  localparam DEC_INDEX_WIDTH = 5;
  localparam DEC_FRAC_WIDTH = 9;
  localparam DEC_FRAC_LOW_WIDTH = 5;
  localparam DEC_FRAC_HIGH_WIDTH = DEC_FRAC_WIDTH - DEC_FRAC_LOW_WIDTH;
  localparam DEC_TABLE_WIDTH = 13;
  localparam DEC_STEP_WIDTH = DEC_TABLE_WIDTH + 1;
  localparam DEC_LOW_PRODUCT_WIDTH = DEC_STEP_WIDTH + DEC_FRAC_LOW_WIDTH + 1;
  localparam DEC_HIGH_PRODUCT_WIDTH = DEC_STEP_WIDTH + DEC_FRAC_HIGH_WIDTH + 1;
  localparam DEC_PRODUCT_WIDTH = DEC_HIGH_PRODUCT_WIDTH + DEC_FRAC_LOW_WIDTH;
  localparam DEC_TERM_WIDTH = DEC_PRODUCT_WIDTH - DEC_FRAC_WIDTH;
  localparam signed [EST_WIDTH-1:0] DECISION_BASE = 10240;
  localparam signed [EST_WIDTH-1:0] DECISION_SPAN = 15360;
  localparam [DEC_INDEX_WIDTH-1:0] DECISION_LAST = 30;

  // floor-aided weight from 0 to 16
  localparam WEIGHT_WIDTH = 5;
  localparam WEIGHT_SHIFT = WEIGHT_WIDTH - 1;
  localparam [WEIGHT_WIDTH-1:0] WEIGHT_FULL = 1 << WEIGHT_SHIFT;
  localparam [ERH_REF_AGE_WIDTH-1:0] WEIGHT_SPAN = 1 << WEIGHT_SHIFT;
  localparam [ERH_SNR_PAY_COUNT_WIDTH-1:0] PAYLOAD_PERIOD = ERH_PILOT_PERIOD;

  // Every input is registered first, so that the hard block asks only a register setup of its
  // parent. Both programs start a clock later for it.
  reg calc_ref_start_s0;
  reg calc_final_start_s0;
  reg signed [ERH_SNR_CORR_WIDTH-1:0] snr_da_corr_s0;
  reg [ERH_SNR_ENERGY_WIDTH-1:0] snr_da_energy_s0;
  reg [ERH_SNR_COUNT_WIDTH-1:0] snr_da_count_s0;
  reg [ERH_SNR_COUNT_WIDTH-1:0] snr_da_dof_s0;
  reg [ERH_CONST_WIDTH-1:0] snr_in_const_s0;
  reg [ERH_RADIUS_WIDTH-1:0] snr_in_r1_s0;
  reg [ERH_RADIUS_WIDTH-1:0] snr_in_r2_s0;
  reg signed [ERH_SNR_CORR_WIDTH-1:0] fin_da_corr_s0;
  reg [ERH_SNR_ENERGY_WIDTH-1:0] fin_da_energy_s0;
  reg [ERH_SNR_COUNT_WIDTH-1:0] fin_da_count_s0;
  reg [ERH_SNR_COUNT_WIDTH-1:0] fin_da_dof_s0;
  reg [ERH_SNR_SUM2_WIDTH-1:0] fin_pay_sum2_s0;
  reg [ERH_SNR_SUM4_WIDTH-1:0] fin_pay_sum4_s0;
  reg [ERH_SNR_PAY_COUNT_WIDTH-1:0] fin_pay_count_s0;
  reg [ERH_SNR_SUM2_WIDTH-1:0] fin_all_sum2_s0;
  reg [ERH_SNR_PAY_COUNT_WIDTH-1:0] fin_all_count_s0;
  reg [ERH_CONST_WIDTH-1:0] fin_const_s0;
  reg [ERH_RADIUS_WIDTH-1:0] fin_kurt_root_s0;
  reg fin_fade_s0;
  reg fin_tag_s0;
  reg [ERH_REF_WIDTH-1:0] fin_ref_s0;
  reg [ERH_REF_AGE_WIDTH-1:0] fin_ref_age_s0;
  reg fin_ref_ready_s0;
  reg [ERH_SNR_MU_INDEX_WIDTH-1:0] fin_mu_index_s0;
  reg [ERH_REF_AGE_FULL_WIDTH-1:0] cfg_age_full_s0;
  reg [ERH_REF_AGE_SHIFT_WIDTH-1:0] cfg_age_shift_s0;
  reg cfg_ref_enable_s0;
  /* verilator lint_off UNUSEDSIGNAL */
  // the residual sum is non-negative once the payload power is added
  reg signed [ERH_SNR_DD_WIDTH-1:0] tap_dd_total_s0;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_ref_start_s0 <= 1'b0;
      calc_final_start_s0 <= 1'b0;
    end else begin
      calc_ref_start_s0 <= calc_ref_start;
      calc_final_start_s0 <= calc_final_start;
    end
  end

  always @(posedge clk) begin
    snr_da_corr_s0 <= snr_da_corr;
    snr_da_energy_s0 <= snr_da_energy;
    snr_da_count_s0 <= snr_da_count;
    snr_da_dof_s0 <= snr_da_dof;
    snr_in_const_s0 <= snr_in_const;
    snr_in_r1_s0 <= snr_in_r1;
    snr_in_r2_s0 <= snr_in_r2;
    fin_da_corr_s0 <= fin_da_corr;
    fin_da_energy_s0 <= fin_da_energy;
    fin_da_count_s0 <= fin_da_count;
    fin_da_dof_s0 <= fin_da_dof;
    fin_pay_sum2_s0 <= fin_pay_sum2;
    fin_pay_sum4_s0 <= fin_pay_sum4;
    fin_pay_count_s0 <= fin_pay_count;
    fin_all_sum2_s0 <= fin_all_sum2;
    fin_all_count_s0 <= fin_all_count;
    fin_const_s0 <= fin_const;
    fin_kurt_root_s0 <= fin_kurt_root;
    fin_fade_s0 <= fin_fade;
    fin_tag_s0 <= fin_tag;
    fin_ref_s0 <= fin_ref;
    fin_ref_age_s0 <= fin_ref_age;
    fin_ref_ready_s0 <= fin_ref_ready;
    fin_mu_index_s0 <= fin_mu_index;
    cfg_age_full_s0 <= cfg_snr_ref[ERH_REF_AGE_FULL_WIDTH-1:0];
    cfg_age_shift_s0 <= cfg_snr_ref[ERH_REF_AGE_FULL_WIDTH+:ERH_REF_AGE_SHIFT_WIDTH];
    cfg_ref_enable_s0 <= cfg_snr_ref[ERH_SNR_REF_ENABLE_BIT];
    tap_dd_total_s0 <= tap_dd_total;
  end

  // shared log and exp units, inputs registered here
  reg [ERH_SNR_LOG_IN_WIDTH-1:0] math_log_in;
  reg [ERH_SNR_LOG_IN_WIDTH-1:0] calc_log_select;
  wire [ERH_SNR_LOG_WIDTH-1:0] math_log_out;
  reg signed [ERH_SNR_EXP_IN_WIDTH-1:0] math_exp_in;
  reg signed [ERH_SNR_EXP_IN_WIDTH-1:0] calc_exp_select;
  wire signed [ERH_SNR_EXP_INT_WIDTH-1:0] math_exp_int;
  wire [ERH_SNR_MANT_WIDTH-1:0] math_exp_mant;

  erh_snr_math u_math (
      .clk(clk),
      .math_log_in(math_log_in),
      .math_log_out(math_log_out),
      .math_exp_in(math_exp_in),
      .math_exp_int(math_exp_int),
      .math_exp_mant(math_exp_mant)
  );

  always @(posedge clk) begin
    math_log_in <= calc_log_select;
    math_exp_in <= calc_exp_select;
  end

  // reference and final programs
  localparam MODE_WIDTH = 2;
  localparam STEP_WIDTH = 6;
  localparam [MODE_WIDTH-1:0] CALC_IDLE = 2'd0;
  localparam [MODE_WIDTH-1:0] CALC_REF = 2'd1;
  localparam [MODE_WIDTH-1:0] CALC_FINAL = 2'd2;

  // payload moments normalized to a 17-bit sum, and the products behind G and d
  localparam SHIFT_WIDTH = $clog2(ERH_SNR_SUM2_WIDTH);
  localparam NORM_WIDTH = 17;
  localparam NORM_SQ_WIDTH = 2 * NORM_WIDTH;
  localparam DISC_WIDTH = NORM_SQ_WIDTH + 2;
  localparam DISC_HALF_WIDTH = DISC_WIDTH / 2;
  localparam SF_PART_WIDTH = DISC_HALF_WIDTH + ERH_SNR_PAY_COUNT_WIDTH;
  localparam SF_WIDTH = DISC_WIDTH + ERH_SNR_PAY_COUNT_WIDTH;
  localparam ROOT_WIDTH = DISC_WIDTH / 2;
  localparam REM_WIDTH = DISC_WIDTH + 2;
  localparam WORK_PART_WIDTH = NORM_WIDTH + RADIUS_HALF_WIDTH;
  localparam WORK_WIDTH = NORM_WIDTH + ERH_RADIUS_WIDTH;
  localparam DEN_WIDTH = WORK_WIDTH - RADIUS_FRAC_WIDTH + 1;
  localparam [SHIFT_WIDTH-1:0] NORM_TOP = NORM_WIDTH - 1;

  // energies: 128 Tk plus twice the residual
  localparam ENERGY_TOP = ERH_SNR_ENERGY_WIDTH - 1;
  localparam DECIDED_SHIFT = 7;
  localparam DECIDED_PAD_WIDTH = ERH_SNR_ENERGY_WIDTH - ERH_SNR_SUM2_WIDTH - DECIDED_SHIFT;

  // floor-aided terms: N over 2^15, S N, 8 T - S N
  localparam NOISE_GAIN_WIDTH = 16;
  localparam NOISE_GAIN_FRAC_WIDTH = 15;
  localparam FA_NOISE_FULL_WIDTH = ERH_REF_WIDTH + NOISE_GAIN_WIDTH;
  localparam FA_SN_WIDTH = ERH_REF_WIDTH + ERH_SNR_PAY_COUNT_WIDTH;
  localparam FA_EXCESS_WIDTH = FA_SN_WIDTH + 1;
  localparam FA_EXCESS_SHIFT = 3;
  localparam FA_DIFF_WIDTH = EST_WIDTH + 1;
  localparam FA_STEP_WIDTH = FA_DIFF_WIDTH + WEIGHT_WIDTH;
  localparam FA_OVER_WIDTH = ERH_REF_AGE_WIDTH + 1;

  // amplitude reference, llr scale and ring gains
  localparam AMP_SHIFT_WIDTH = $clog2(ERH_SNR_MANT_WIDTH);
  localparam [AMP_SHIFT_WIDTH-1:0] AMP_SHIFT_BASE = ERH_SNR_MANT_WIDTH - 2;
  localparam [ERH_AMP_REF_WIDTH-1:0] AMP_MAX = {ERH_AMP_REF_WIDTH{1'b1}};
  localparam signed [ERH_SNR_EXP_INT_WIDTH-1:0] AMP_INT_MAX = ERH_AMP_REF_WIDTH - 1;
  localparam signed [ERH_SNR_EXP_INT_WIDTH-1:0] AMP_INT_MIN = -1;
  localparam SCALE_MANT_WIDTH = 7;
  localparam SCALE_EXP_WIDTH = ERH_LLR_SCALE_WIDTH - SCALE_MANT_WIDTH;
  localparam SCALE_MANT_LSB = ERH_SNR_MANT_WIDTH - 2 - SCALE_MANT_WIDTH;
  localparam signed [ERH_SNR_EXP_INT_WIDTH-1:0] SCALE_INT_MIN = -((1 << SCALE_EXP_WIDTH) - 1);
  localparam GAIN_PRODUCT_WIDTH = ERH_AMP_REF_WIDTH + ERH_RADIUS_WIDTH;
  localparam GAIN_SHIFT = 11;
  localparam GAIN_ROUND_WIDTH = GAIN_PRODUCT_WIDTH - GAIN_SHIFT;
  localparam GAIN_LOW_WIDTH = 8;
  localparam GAIN_HIGH_WIDTH = ERH_SNR_GAIN_WIDTH - GAIN_LOW_WIDTH;
  localparam ENERGY_LOW_WIDTH = ERH_SNR_GAIN_WIDTH + GAIN_LOW_WIDTH;
  localparam ENERGY_HIGH_WIDTH = ERH_SNR_GAIN_WIDTH + GAIN_HIGH_WIDTH;

  // zero padding of the log operands
  localparam LOG_PAD_CORR = ERH_SNR_LOG_IN_WIDTH - ERH_SNR_CORR_WIDTH;
  localparam LOG_PAD_COUNT = ERH_SNR_LOG_IN_WIDTH - ERH_SNR_COUNT_WIDTH;
  localparam LOG_PAD_PAY_COUNT = ERH_SNR_LOG_IN_WIDTH - ERH_SNR_PAY_COUNT_WIDTH;
  localparam LOG_PAD_ENERGY = ERH_SNR_LOG_IN_WIDTH - ERH_SNR_ENERGY_WIDTH;
  localparam LOG_PAD_ROOT = ERH_SNR_LOG_IN_WIDTH - ROOT_WIDTH;
  localparam LOG_PAD_DEN = ERH_SNR_LOG_IN_WIDTH - DEN_WIDTH;
  localparam LOG_PAD_EXCESS = ERH_SNR_LOG_IN_WIDTH - FA_EXCESS_WIDTH;
  localparam LOG_PAD_SN = ERH_SNR_LOG_IN_WIDTH - FA_SN_WIDTH;
  localparam [ERH_SNR_LOG_IN_WIDTH-1:0] LOG_ONE = 1;
  localparam [ERH_SNR_CORR_WIDTH-1:0] CORR_ONE = 1;

  reg [MODE_WIDTH-1:0] calc_mode;
  reg [STEP_WIDTH-1:0] calc_step;
  reg calc_ref_pending;
  reg calc_final_pending;

  reg [ERH_SNR_LOG_WIDTH-1:0] calc_log_x;
  reg [ERH_SNR_LOG_WIDTH-1:0] calc_log_count;
  reg [ERH_SNR_LOG_WIDTH-1:0] calc_log_dof;
  reg [ERH_SNR_LOG_WIDTH-1:0] calc_log_energy;
  reg [ERH_SNR_LOG_WIDTH-1:0] calc_log_total;
  reg [ERH_SNR_LOG_WIDTH-1:0] calc_log_total_dof;
  reg [ERH_SNR_LOG_WIDTH-1:0] calc_log_root;
  reg [ERH_SNR_LOG_WIDTH-1:0] calc_log_den;
  reg [ERH_SNR_LOG_WIDTH-1:0] calc_log_excess;
  reg [ERH_SNR_LOG_WIDTH-1:0] calc_log_noise;
  reg [ERH_SNR_LOG_WIDTH-1:0] calc_log_decided;
  reg [ERH_SNR_LOG_WIDTH-1:0] calc_log_kept;

  reg [ERH_SNR_ENERGY_WIDTH-1:0] calc_total_energy;
  reg [ERH_SNR_ENERGY_WIDTH-1:0] calc_decided_energy;
  reg [SHIFT_WIDTH-1:0] calc_shift;
  reg [NORM_WIDTH-1:0] calc_t;
  reg [DISC_WIDTH-1:0] calc_f;
  reg [NORM_SQ_WIDTH-1:0] calc_t_sq;
  reg [SF_PART_WIDTH-1:0] calc_sf_low;
  reg [SF_PART_WIDTH-1:0] calc_sf_high;
  reg [SF_WIDTH-1:0] calc_sf;
  reg [DISC_WIDTH-1:0] calc_disc;
  reg calc_disc_bad;
  reg [WORK_PART_WIDTH-1:0] calc_work_low;
  reg [WORK_PART_WIDTH-1:0] calc_work_high;
  /* verilator lint_off UNUSEDSIGNAL */
  // wide working registers of which the program reads a slice
  reg [REM_WIDTH-1:0] calc_rem;
  reg [ROOT_WIDTH-1:0] calc_root;
  reg [WORK_WIDTH-1:0] calc_work;
  reg [FA_NOISE_FULL_WIDTH-1:0] calc_fa_noise_full;
  reg signed [DB_WIDTH-1:0] calc_db_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [DEN_WIDTH-1:0] calc_den;
  reg signed [EST_WIDTH-1:0] calc_est_da;
  reg signed [EST_WIDTH-1:0] calc_est_dd;
  reg signed [EST_WIDTH-1:0] calc_est_mom;
  reg signed [EST_WIDTH-1:0] calc_est_fa;
  reg signed [EST_WIDTH-1:0] calc_est_dp;
  reg signed [EST_WIDTH-1:0] calc_est_dc;
  reg [DEC_INDEX_WIDTH-1:0] calc_dec_index;
  reg [DEC_FRAC_WIDTH-1:0] calc_dec_frac;
  reg [DEC_TABLE_WIDTH-1:0] calc_dec_low;
  reg signed [DEC_STEP_WIDTH-1:0] calc_dec_step;
  reg signed [DEC_LOW_PRODUCT_WIDTH-1:0] calc_dec_prod_low;
  reg signed [DEC_HIGH_PRODUCT_WIDTH-1:0] calc_dec_prod_high;
  /* verilator lint_off UNUSEDSIGNAL */
  // the interpolation keeps the product over 512
  reg signed [DEC_PRODUCT_WIDTH-1:0] calc_dec_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  reg calc_kept_none;
  reg calc_short;
  reg signed [EST_WIDTH-1:0] calc_dec_mean;
  reg signed [EST_WIDTH-1:0] calc_mom_mean;
  reg signed [BLEND_WIDTH-1:0] calc_est;

  // floor-aided terms
  reg [FA_SN_WIDTH-1:0] calc_fa_sn;
  reg signed [FA_EXCESS_WIDTH-1:0] calc_fa_excess;
  reg [WEIGHT_WIDTH-1:0] calc_fa_weight;
  reg signed [FA_DIFF_WIDTH-1:0] calc_fa_diff;
  /* verilator lint_off UNUSEDSIGNAL */
  // the blend keeps the product over 16
  reg signed [FA_STEP_WIDTH-1:0] calc_fa_step;
  /* verilator lint_on UNUSEDSIGNAL */

  // amplitude and gains
  reg signed [ERH_SNR_EXP_INT_WIDTH-1:0] calc_amp_int;
  reg [ERH_SNR_MANT_WIDTH-1:0] calc_amp_rounded;
  /* verilator lint_off UNUSEDSIGNAL */
  // the rounding keeps the gain bits of each sum
  reg [GAIN_PRODUCT_WIDTH-1:0] calc_gain_outer;
  reg [GAIN_PRODUCT_WIDTH-1:0] calc_gain_inner;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ENERGY_LOW_WIDTH-1:0] calc_energy_outer_low;
  reg [ENERGY_HIGH_WIDTH-1:0] calc_energy_outer_high;
  reg [ENERGY_LOW_WIDTH-1:0] calc_energy_inner_low;
  reg [ENERGY_HIGH_WIDTH-1:0] calc_energy_inner_high;

  wire [ERH_REF_WIDTH-1:0] calc_fa_noise = calc_fa_noise_full[NOISE_GAIN_FRAC_WIDTH+:ERH_REF_WIDTH];
  wire [FA_OVER_WIDTH-1:0] calc_fa_over = {1'b0, fin_ref_age_s0} - {1'b0, cfg_age_full_s0};
  wire [ERH_REF_AGE_WIDTH-1:0] calc_fa_fall = calc_fa_over[ERH_REF_AGE_WIDTH-1:0] >> cfg_age_shift_s0;
  wire calc_fa_usable = cfg_ref_enable_s0 && fin_ref_ready_s0 && (calc_fa_sn != {FA_SN_WIDTH{1'b0}});

  wire calc_corr_low = fin_da_corr_s0[ERH_SNR_CORR_WIDTH-1] || fin_da_corr_s0 == {ERH_SNR_CORR_WIDTH{1'b0}};
  wire ref_corr_low = snr_da_corr_s0[ERH_SNR_CORR_WIDTH-1] || snr_da_corr_s0 == {ERH_SNR_CORR_WIDTH{1'b0}};
  wire [ERH_SNR_CORR_WIDTH-1:0] calc_corr_clamped = calc_corr_low ? CORR_ONE : fin_da_corr_s0;
  wire [ERH_SNR_CORR_WIDTH-1:0] ref_corr_clamped = ref_corr_low ? CORR_ONE : snr_da_corr_s0;

  reg [SHIFT_WIDTH-1:0] calc_sum2_msb;
  integer msb_index;
  always @(*) begin
    calc_sum2_msb = {SHIFT_WIDTH{1'b0}};
    for (msb_index = 0; msb_index < ERH_SNR_SUM2_WIDTH; msb_index = msb_index + 1) begin
      if (fin_all_sum2_s0[msb_index]) calc_sum2_msb = msb_index[SHIFT_WIDTH-1:0];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // shifted moments and sums of which the program keeps a slice
  wire [ERH_SNR_SUM4_WIDTH-1:0] calc_f_full = fin_pay_sum4_s0 >> {calc_shift, 1'b0};
  wire [ERH_SNR_SUM2_WIDTH-1:0] calc_t_full = fin_all_sum2_s0 >> calc_shift;
  wire [REM_WIDTH:0] calc_rem_diff = {1'b0, calc_rem[DISC_WIDTH-1:0], calc_disc[DISC_WIDTH-1-:2]} -
      {{REM_WIDTH - ROOT_WIDTH - 1{1'b0}}, calc_root, 2'b01};
  wire signed [AVG_WIDTH-1:0] calc_avg = calc_est_mom + calc_est_da;
  wire signed [EST_WIDTH-1:0] calc_dec_term = calc_kept_none ? calc_est_da : calc_est_dc;
  wire signed [AVG_WIDTH-1:0] calc_dec_avg = calc_est_da + calc_dec_term;
  wire signed [EST_WIDTH-1:0] calc_dec_offset = calc_est_dp - DECISION_BASE;
  wire signed [DB_WIDTH-1:0] calc_db_round = calc_db_full + DB_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [REM_WIDTH-1:0] calc_rem_shifted = {calc_rem[DISC_WIDTH-1:0], calc_disc[DISC_WIDTH-1-:2]};
  wire signed [BLEND_WIDTH-1:0] calc_fa_blend = calc_est + $signed(calc_fa_step[FA_STEP_WIDTH-1:WEIGHT_SHIFT]);

  wire [AMP_SHIFT_WIDTH-1:0] calc_amp_shift = AMP_SHIFT_BASE - math_exp_int[AMP_SHIFT_WIDTH-1:0];
  wire [ERH_SNR_MANT_WIDTH-1:0] calc_amp_round =
      (math_exp_mant + ({{ERH_SNR_MANT_WIDTH - 1{1'b0}}, 1'b1} << (calc_amp_shift - 1'b1))) >> calc_amp_shift;
  /* verilator lint_off UNUSEDSIGNAL */
  // the rounding keeps the gain bits of each sum
  wire [GAIN_ROUND_WIDTH-1:0] calc_gain_outer_round = calc_gain_outer[GAIN_PRODUCT_WIDTH-1:GAIN_SHIFT] + 1'b1;
  wire [GAIN_ROUND_WIDTH-1:0] calc_gain_inner_round = calc_gain_inner[GAIN_PRODUCT_WIDTH-1:GAIN_SHIFT] + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DEC_TABLE_WIDTH-1:0] calc_dec_next = erh_snr_decision(calc_dec_index + 1'b1);

  // The program reads its own copies of the amplitude and the gains, formed again from the registers
  // behind them, so that the output registers drive nothing but the pins.
  wire [ERH_AMP_REF_WIDTH-1:0] calc_amp_sat =
      (calc_amp_int > AMP_INT_MAX) ? AMP_MAX :
      (calc_amp_int < AMP_INT_MIN) ? {ERH_AMP_REF_WIDTH{1'b0}} :
      (calc_amp_rounded > {{ERH_SNR_MANT_WIDTH - ERH_AMP_REF_WIDTH{1'b0}}, AMP_MAX}) ? AMP_MAX :
      calc_amp_rounded[ERH_AMP_REF_WIDTH-1:0];
  wire [ERH_SNR_GAIN_WIDTH-1:0] calc_gain_outer_next = calc_gain_outer_round[1+:ERH_SNR_GAIN_WIDTH];
  wire [ERH_SNR_GAIN_WIDTH-1:0] calc_gain_inner_next = calc_gain_inner_round[1+:ERH_SNR_GAIN_WIDTH];
  wire [ERH_RADIUS_WIDTH-1:0] calc_radius_outer = (snr_in_const_s0 == ERH_CONST_16APSK) ? snr_in_r2_s0 : RADIUS_ONE;

  // log and exp operands of each step
  wire [EST_WIDTH-1:0] calc_amp_log = $signed({2'b00, calc_log_x}) + LOG_HALF - $signed({2'b00, calc_log_count});
  wire [EST_WIDTH-1:0] calc_scale_log = LOG_SCALE_BASE + $signed({2'b00, calc_log_dof}) -
      $signed({2'b00, calc_log_energy});
  wire [ERH_SNR_LOG_IN_WIDTH-1:0] calc_log_corr_ref = {{LOG_PAD_CORR{1'b0}}, ref_corr_clamped};
  wire [ERH_SNR_LOG_IN_WIDTH-1:0] calc_log_corr_fin = {{LOG_PAD_CORR{1'b0}}, calc_corr_clamped};
  wire [ERH_SNR_LOG_IN_WIDTH-1:0] calc_log_pay_count = {{LOG_PAD_PAY_COUNT{1'b0}}, fin_pay_count_s0};
  wire [ERH_SNR_LOG_IN_WIDTH-1:0] calc_log_fin_dof = {{LOG_PAD_COUNT{1'b0}}, fin_da_dof_s0};
  wire calc_decided_none = calc_decided_energy == {ERH_SNR_ENERGY_WIDTH{1'b0}} || calc_decided_energy[ENERGY_TOP];
  wire calc_total_none = calc_total_energy == {ERH_SNR_ENERGY_WIDTH{1'b0}} || calc_total_energy[ENERGY_TOP];

  // estimates widened for the choice
  wire signed [BLEND_WIDTH-1:0] calc_wide_dd = {{BLEND_WIDTH - EST_WIDTH{calc_est_dd[EST_WIDTH-1]}}, calc_est_dd};
  wire signed [BLEND_WIDTH-1:0] calc_wide_mom = {{BLEND_WIDTH - EST_WIDTH{calc_est_mom[EST_WIDTH-1]}}, calc_est_mom};
  wire signed [BLEND_WIDTH-1:0] calc_wide_mom_mean = {{BLEND_WIDTH - EST_WIDTH{calc_mom_mean[EST_WIDTH-1]}}, calc_mom_mean};
  wire signed [BLEND_WIDTH-1:0] calc_wide_dec_mean = {{BLEND_WIDTH - EST_WIDTH{calc_dec_mean[EST_WIDTH-1]}}, calc_dec_mean};
  wire signed [BLEND_WIDTH-1:0] calc_wide_da = {{BLEND_WIDTH - EST_WIDTH{calc_est_da[EST_WIDTH-1]}}, calc_est_da};

  always @(*) begin
    calc_log_select = LOG_ONE;
    calc_exp_select = {ERH_SNR_EXP_IN_WIDTH{1'b0}};
    if (calc_mode == CALC_REF) begin
      case (calc_step)
        6'd0: calc_log_select = calc_log_corr_ref;
        6'd1: calc_log_select = {{LOG_PAD_COUNT{1'b0}}, snr_da_count_s0};
        6'd2: calc_log_select = {{LOG_PAD_COUNT{1'b0}}, snr_da_dof_s0};
        6'd3:
        calc_log_select = (snr_da_energy_s0 == {ERH_SNR_ENERGY_WIDTH{1'b0}}) ?
            LOG_ONE : {{LOG_PAD_ENERGY{1'b0}}, snr_da_energy_s0};
        default: calc_log_select = LOG_ONE;
      endcase
      if (calc_step == 6'd8) calc_exp_select = calc_amp_log;
      else if (calc_step == 6'd9) calc_exp_select = calc_scale_log;
    end else if (calc_mode == CALC_FINAL) begin
      case (calc_step)
        6'd22: calc_log_select = calc_log_corr_fin;
        6'd23: calc_log_select = {{LOG_PAD_COUNT{1'b0}}, fin_da_count_s0};
        6'd24: calc_log_select = calc_decided_none ? LOG_ONE : {{LOG_PAD_ENERGY{1'b0}}, calc_decided_energy};
        6'd25: calc_log_select = calc_log_pay_count;
        6'd26: calc_log_select = calc_log_fin_dof;
        6'd27:
        calc_log_select = (fin_da_energy_s0 == {ERH_SNR_ENERGY_WIDTH{1'b0}}) ?
            LOG_ONE : {{LOG_PAD_ENERGY{1'b0}}, fin_da_energy_s0};
        6'd28: calc_log_select = calc_total_none ? LOG_ONE : {{LOG_PAD_ENERGY{1'b0}}, calc_total_energy};
        6'd29: calc_log_select = calc_log_pay_count + calc_log_fin_dof;
        6'd30: calc_log_select = (calc_root == {ROOT_WIDTH{1'b0}}) ? LOG_ONE : {{LOG_PAD_ROOT{1'b0}}, calc_root};
        6'd31: calc_log_select = (calc_den <= 0) ? LOG_ONE : {{LOG_PAD_DEN{1'b0}}, calc_den};
        6'd32: calc_log_select = (calc_fa_excess <= 0) ? LOG_ONE : {{LOG_PAD_EXCESS{1'b0}}, calc_fa_excess};
        6'd33: calc_log_select = (calc_fa_sn == {FA_SN_WIDTH{1'b0}}) ? LOG_ONE : {{LOG_PAD_SN{1'b0}}, calc_fa_sn};
        default: calc_log_select = LOG_ONE;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_mode <= CALC_IDLE;
      calc_step <= {STEP_WIDTH{1'b0}};
      calc_ref_pending <= 1'b0;
      calc_final_pending <= 1'b0;
      ref_amp <= {ERH_AMP_REF_WIDTH{1'b0}};
      ref_scale <= {ERH_LLR_SCALE_WIDTH{1'b0}};
      ref_gain_outer <= {ERH_SNR_GAIN_WIDTH{1'b0}};
      ref_gain_inner <= {ERH_SNR_GAIN_WIDTH{1'b0}};
      ref_energy_outer <= {ERH_SNR_GAIN_ENERGY_WIDTH{1'b0}};
      ref_energy_inner <= {ERH_SNR_GAIN_ENERGY_WIDTH{1'b0}};
      calc_esn0_valid <= 1'b0;
      calc_esn0 <= {ERH_ESN0_WIDTH{1'b0}};
      calc_esn0_fade <= 1'b0;
      calc_esn0_ref <= 1'b0;
      calc_esn0_tag <= 1'b0;
    end else begin
      calc_esn0_valid <= 1'b0;
      if (calc_ref_start_s0) calc_ref_pending <= 1'b1;
      if (calc_final_start_s0) calc_final_pending <= 1'b1;

      case (calc_mode)
        CALC_IDLE: begin
          calc_step <= {STEP_WIDTH{1'b0}};
          if (calc_final_pending) begin
            calc_final_pending <= 1'b0;
            calc_mode <= CALC_FINAL;
          end else if (calc_ref_pending) begin
            calc_ref_pending <= 1'b0;
            calc_mode <= CALC_REF;
          end
        end

        CALC_REF: begin
          calc_step <= calc_step + 1'b1;
          case (calc_step)
            6'd4: calc_log_x <= math_log_out;
            6'd5: calc_log_count <= math_log_out;
            6'd6: calc_log_dof <= math_log_out;
            6'd7: calc_log_energy <= math_log_out;
            6'd11: begin
              calc_amp_int <= math_exp_int;
              calc_amp_rounded <= calc_amp_round;
            end
            // amplitude reference, twice the amplitude, saturated
            // llr scale as five exponent bits over seven mantissa bits
            6'd12: begin
              ref_amp <= calc_amp_sat;
              if (math_exp_int >= 0) ref_scale <= {{SCALE_EXP_WIDTH{1'b0}}, {SCALE_MANT_WIDTH{1'b1}}};
              else if (math_exp_int < SCALE_INT_MIN) ref_scale <= {{SCALE_EXP_WIDTH{1'b1}}, {SCALE_MANT_WIDTH{1'b0}}};
              else
                ref_scale <= {
                  -math_exp_int[SCALE_EXP_WIDTH-1:0], math_exp_mant[SCALE_MANT_LSB+:SCALE_MANT_WIDTH]
                };
            end
            6'd13: begin
              calc_gain_outer <= calc_amp_sat * calc_radius_outer;
              calc_gain_inner <= calc_amp_sat * snr_in_r1_s0;
            end
            6'd14: begin
              ref_gain_outer <= calc_gain_outer_next;
              ref_gain_inner <= calc_gain_inner_next;
            end
            6'd15: begin
              calc_energy_outer_low <= calc_gain_outer_next * calc_gain_outer_next[GAIN_LOW_WIDTH-1:0];
              calc_energy_outer_high <= calc_gain_outer_next * calc_gain_outer_next[GAIN_LOW_WIDTH+:GAIN_HIGH_WIDTH];
              calc_energy_inner_low <= calc_gain_inner_next * calc_gain_inner_next[GAIN_LOW_WIDTH-1:0];
              calc_energy_inner_high <= calc_gain_inner_next * calc_gain_inner_next[GAIN_LOW_WIDTH+:GAIN_HIGH_WIDTH];
            end
            6'd16: begin
              ref_energy_outer <= {calc_energy_outer_high, {GAIN_LOW_WIDTH{1'b0}}} +
                  {{GAIN_HIGH_WIDTH{1'b0}}, calc_energy_outer_low};
              ref_energy_inner <= {calc_energy_inner_high, {GAIN_LOW_WIDTH{1'b0}}} +
                  {{GAIN_HIGH_WIDTH{1'b0}}, calc_energy_inner_low};
              calc_mode <= CALC_IDLE;
            end
            default: ;
          endcase
        end

        CALC_FINAL: begin
          calc_step <= calc_step + 1'b1;
          case (calc_step)
            // normalize the payload moments
            6'd0: begin
              calc_shift <= (calc_sum2_msb > NORM_TOP) ? calc_sum2_msb - NORM_TOP : {SHIFT_WIDTH{1'b0}};
              calc_decided_energy <= {{DECIDED_PAD_WIDTH{1'b0}}, fin_pay_sum2_s0, {DECIDED_SHIFT{1'b0}}} +
                  {tap_dd_total_s0[ERH_SNR_DD_WIDTH-2:0], 1'b0};
              calc_kept_none <= (fin_pay_count_s0 == {ERH_SNR_PAY_COUNT_WIDTH{1'b0}});
              calc_short <= (fin_all_count_s0 < PAYLOAD_PERIOD);
            end
            6'd1: begin
              calc_total_energy <= fin_da_energy_s0 + calc_decided_energy;
              calc_t <= calc_t_full[NORM_WIDTH-1:0];
              calc_f <= calc_f_full[DISC_WIDTH-1:0];
              calc_fa_noise_full <= fin_ref_s0 * erh_snr_gain(fin_mu_index_s0);
            end
            6'd2: begin
              calc_t_sq <= calc_t * calc_t;
              calc_sf_low <= calc_f[DISC_HALF_WIDTH-1:0] * fin_all_count_s0;
              calc_sf_high <= calc_f[DISC_HALF_WIDTH+:DISC_HALF_WIDTH] * fin_all_count_s0;
              calc_fa_sn <= calc_fa_noise * fin_all_count_s0;
            end
            6'd3: begin
              calc_sf <= {calc_sf_high, {DISC_HALF_WIDTH{1'b0}}} + {{DISC_HALF_WIDTH{1'b0}}, calc_sf_low};
              calc_fa_excess <= $signed({1'b0, fin_all_sum2_s0, {FA_EXCESS_SHIFT{1'b0}}}) - $signed({1'b0, calc_fa_sn});
              if (!calc_fa_usable) calc_fa_weight <= {WEIGHT_WIDTH{1'b0}};
              else if (calc_fa_over[ERH_REF_AGE_WIDTH]) calc_fa_weight <= WEIGHT_FULL;
              else if (calc_fa_fall >= WEIGHT_SPAN) calc_fa_weight <= {WEIGHT_WIDTH{1'b0}};
              else calc_fa_weight <= WEIGHT_FULL - {1'b0, calc_fa_fall[WEIGHT_SHIFT-1:0]};
            end
            6'd4: begin
              calc_disc_bad <= ({1'b0, calc_t_sq, 1'b0} <= calc_sf[DISC_WIDTH-1:0]) ||
                  (calc_sf[SF_WIDTH-1:DISC_WIDTH] != {ERH_SNR_PAY_COUNT_WIDTH{1'b0}});
              calc_disc <= {1'b0, calc_t_sq, 1'b0} - calc_sf[DISC_WIDTH-1:0];
              calc_rem <= {REM_WIDTH{1'b0}};
              calc_root <= {ROOT_WIDTH{1'b0}};
            end
            // integer square root, one bit per clock
            6'd5, 6'd6, 6'd7, 6'd8, 6'd9, 6'd10, 6'd11, 6'd12, 6'd13,
            6'd14, 6'd15, 6'd16, 6'd17, 6'd18, 6'd19, 6'd20, 6'd21, 6'd22: begin
              calc_disc <= {calc_disc[DISC_WIDTH-3:0], 2'b00};
              if (!calc_rem_diff[REM_WIDTH]) begin
                calc_rem  <= calc_rem_diff[REM_WIDTH-1:0];
                calc_root <= {calc_root[ROOT_WIDTH-2:0], 1'b1};
              end else begin
                calc_rem  <= calc_rem_shifted;
                calc_root <= {calc_root[ROOT_WIDTH-2:0], 1'b0};
              end
            end
            6'd23: begin
              if (calc_disc_bad) calc_root <= {ROOT_WIDTH{1'b0}};
              calc_work_low <= calc_t * fin_kurt_root_s0[RADIUS_HALF_WIDTH-1:0];
              calc_work_high <= calc_t * fin_kurt_root_s0[RADIUS_HALF_WIDTH+:RADIUS_HALF_WIDTH];
            end
            6'd24:
            calc_work <= {calc_work_high, {RADIUS_HALF_WIDTH{1'b0}}} + {{RADIUS_HALF_WIDTH{1'b0}}, calc_work_low};
            6'd25:
            calc_den <= $signed({1'b0, calc_work[WORK_WIDTH-1:RADIUS_FRAC_WIDTH]}) -
                $signed({{DEN_WIDTH - ROOT_WIDTH{1'b0}}, calc_root});
            6'd26: calc_log_x <= math_log_out;
            6'd27: calc_log_count <= math_log_out;
            6'd28: calc_log_decided <= math_log_out;
            6'd29: calc_log_kept <= math_log_out;
            // decision estimate of the payload, corrected by the table
            6'd30: begin
              calc_log_dof <= math_log_out;
              calc_est_dp <= $signed(
                  {1'b0, calc_log_x, 1'b0}
              ) + LOG_ESN0_BASE - $signed(
                  {1'b0, calc_log_count, 1'b0}
              ) - $signed(
                  {2'b00, calc_log_decided}
              ) + $signed(
                  {2'b00, calc_log_kept}
              );
            end
            6'd31: begin
              calc_log_energy <= math_log_out;
              if (calc_dec_offset < 0) begin
                calc_dec_index <= {DEC_INDEX_WIDTH{1'b0}};
                calc_dec_frac  <= {DEC_FRAC_WIDTH{1'b0}};
              end else if (calc_dec_offset >= DECISION_SPAN) begin
                calc_dec_index <= DECISION_LAST;
                calc_dec_frac  <= {DEC_FRAC_WIDTH{1'b0}};
              end else begin
                calc_dec_index <= calc_dec_offset[DEC_FRAC_WIDTH+:DEC_INDEX_WIDTH];
                calc_dec_frac  <= calc_dec_offset[DEC_FRAC_WIDTH-1:0];
              end
            end
            6'd32: begin
              calc_log_total <= math_log_out;
              calc_dec_low <= erh_snr_decision(calc_dec_index);
              calc_dec_step <= $signed({1'b0, calc_dec_next}) - $signed({1'b0, erh_snr_decision(calc_dec_index)});
            end
            6'd33: begin
              calc_log_total_dof <= math_log_out;
              calc_dec_prod_low <= calc_dec_step * $signed({1'b0, calc_dec_frac[DEC_FRAC_LOW_WIDTH-1:0]});
              calc_dec_prod_high <=
                  calc_dec_step * $signed({1'b0, calc_dec_frac[DEC_FRAC_LOW_WIDTH+:DEC_FRAC_HIGH_WIDTH]});
            end
            6'd34: begin
              calc_log_root <= math_log_out;
              calc_dec_prod <= $signed({calc_dec_prod_high, {DEC_FRAC_LOW_WIDTH{1'b0}}}) +
                  {{DEC_PRODUCT_WIDTH - DEC_LOW_PRODUCT_WIDTH{calc_dec_prod_low[DEC_LOW_PRODUCT_WIDTH-1]}},
                   calc_dec_prod_low};
            end
            6'd35: begin
              calc_log_den <= math_log_out;
              calc_est_dc <= calc_est_dp - $signed(
                  {{EST_WIDTH - DEC_TABLE_WIDTH{1'b0}}, calc_dec_low}
              ) - $signed(
                  {{EST_WIDTH - DEC_TERM_WIDTH{calc_dec_prod[DEC_PRODUCT_WIDTH-1]}},
                   calc_dec_prod[DEC_PRODUCT_WIDTH-1:DEC_FRAC_WIDTH]}
              );
            end
            6'd36: calc_log_excess <= math_log_out;
            6'd37: calc_log_noise <= math_log_out;
            // four estimates in log2 units of 1/4096
            6'd38: begin
              calc_est_da <= $signed(
                  {1'b0, calc_log_x, 1'b0}
              ) + LOG_ESN0_BASE - $signed(
                  {1'b0, calc_log_count, 1'b0}
              ) - $signed(
                  {2'b00, calc_log_energy}
              ) + $signed(
                  {2'b00, calc_log_dof}
              );
              calc_est_dd <= $signed(
                  {1'b0, calc_log_x, 1'b0}
              ) + LOG_ESN0_BASE - $signed(
                  {1'b0, calc_log_count, 1'b0}
              ) - $signed(
                  {2'b00, calc_log_total}
              ) + $signed(
                  {2'b00, calc_log_total_dof}
              );
              if (calc_root == {ROOT_WIDTH{1'b0}}) calc_est_mom <= LOG_MIN;
              else if (calc_den <= 0) calc_est_mom <= LOG_MAX;
              else calc_est_mom <= $signed({2'b00, calc_log_root}) - $signed({2'b00, calc_log_den});
              if (calc_fa_excess <= 0) calc_est_fa <= LOG_MIN;
              else calc_est_fa <= $signed({2'b00, calc_log_excess}) - $signed({2'b00, calc_log_noise});
            end
            // means of two estimates, floored
            6'd39: begin
              calc_dec_mean <= calc_dec_avg[AVG_WIDTH-1:1];
              calc_mom_mean <= calc_avg[AVG_WIDTH-1:1];
            end
            // estimator choice by the data-aided estimate
            6'd40: begin
              case (fin_const_s0)
                ERH_CONST_QPSK: begin
                  if (calc_est_da >= LOG_9DB) calc_est <= calc_wide_dd;
                  else if (calc_est_da >= LOG_4DB) calc_est <= calc_wide_mom;
                  else calc_est <= calc_wide_mom_mean;
                end
                ERH_CONST_8PSK: begin
                  if (calc_est_da >= LOG_13DB) calc_est <= calc_wide_dd;
                  else if (calc_est_da >= LOG_4DB) calc_est <= calc_wide_mom;
                  else calc_est <= calc_wide_mom_mean;
                end
                default: begin
                  if (calc_est_da >= LOG_15DB) calc_est <= calc_wide_dd;
                  else if (calc_est_da >= LOG_9DB)
                    calc_est <= calc_wide_dec_mean;
                  else if (calc_short) calc_est <= calc_wide_da;
                  else calc_est <= calc_wide_mom_mean;
                end
              endcase
            end
            // blend with the floor-aided estimate
            6'd41: calc_fa_diff <= $signed({calc_est_fa[EST_WIDTH-1], calc_est_fa}) - calc_est[FA_DIFF_WIDTH-1:0];
            6'd42: calc_fa_step <= $signed({1'b0, calc_fa_weight}) * calc_fa_diff;
            6'd43: begin
              if (calc_fa_weight != {WEIGHT_WIDTH{1'b0}}) calc_est <= calc_fa_blend;
            end
            6'd44: begin
              if (calc_est < BLEND_MIN) calc_est <= BLEND_MIN;
              else if (calc_est > BLEND_MAX) calc_est <= BLEND_MAX;
            end
            6'd45: calc_db_full <= $signed(calc_est[EST_WIDTH-1:0]) * $signed({1'b0, DB_PER_LOG});
            6'd46: begin
              calc_esn0 <= calc_db_round[DB_SHIFT+:ERH_ESN0_WIDTH];
              calc_esn0_valid <= 1'b1;
              calc_esn0_fade <= fin_fade_s0;
              calc_esn0_ref <= (calc_fa_weight == WEIGHT_FULL);
              calc_esn0_tag <= fin_tag_s0;
              calc_mode <= CALC_IDLE;
            end
            default: ;
          endcase
        end

        // Only the three named modes are ever assigned, so code 3 cannot occur and the arm is
        // left out of coverage.
        /* verilator coverage_off */
        default: calc_mode <= CALC_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

endmodule
