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
  input wire [ERH_SNR_REF_WIDTH-1:0] cfg_snr_ref;
  /* verilator lint_off UNUSEDSIGNAL */
  // the residual sum is non-negative once the payload power is added
  input wire signed [ERH_SNR_DD_WIDTH-1:0] tap_dd_total;
  /* verilator lint_on UNUSEDSIGNAL */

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

  localparam [15:0] RADIUS_ONE = 16'h4000;

  localparam signed [19:0] LOG_MIN = -20'sd27213;
  localparam signed [19:0] LOG_MAX = 20'sd81640;
  localparam signed [19:0] LOG_4DB = 20'sd5443;
  localparam signed [19:0] LOG_9DB = 20'sd12246;
  localparam signed [19:0] LOG_13DB = 20'sd17689;
  localparam signed [19:0] LOG_15DB = 20'sd20410;
  localparam [13:0] DB_PER_LOG = 14'd12330;
  localparam signed [19:0] DECISION_BASE = 20'sd10240;
  localparam signed [19:0] DECISION_SPAN = 20'sd15360;
  localparam [4:0] DECISION_LAST = 5'd30;
  localparam [ERH_SNR_PAY_COUNT_WIDTH-1:0] PAYLOAD_PERIOD = ERH_PILOT_PERIOD;
  localparam [4:0] WEIGHT_FULL = 5'd16;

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
  localparam [1:0] CALC_IDLE = 2'd0;
  localparam [1:0] CALC_REF = 2'd1;
  localparam [1:0] CALC_FINAL = 2'd2;

  reg [1:0] calc_mode;
  reg [5:0] calc_step;
  reg calc_ref_pending;
  reg calc_final_pending;

  reg [17:0] calc_log_x;
  reg [17:0] calc_log_count;
  reg [17:0] calc_log_dof;
  reg [17:0] calc_log_energy;
  reg [17:0] calc_log_total;
  reg [17:0] calc_log_total_dof;
  reg [17:0] calc_log_root;
  reg [17:0] calc_log_den;
  reg [17:0] calc_log_excess;
  reg [17:0] calc_log_noise;
  reg [17:0] calc_log_decided;
  reg [17:0] calc_log_kept;

  reg [47:0] calc_total_energy;
  reg [47:0] calc_decided_energy;
  reg [5:0] calc_shift;
  reg [16:0] calc_t;
  reg [35:0] calc_f;
  reg [33:0] calc_t_sq;
  reg [31:0] calc_sf_low;
  reg [31:0] calc_sf_high;
  reg [49:0] calc_sf;
  reg [35:0] calc_disc;
  reg calc_disc_bad;
  reg [24:0] calc_work_low;
  reg [24:0] calc_work_high;
  /* verilator lint_off UNUSEDSIGNAL */
  // wide working registers of which the program reads a slice
  reg [37:0] calc_rem;
  reg [17:0] calc_root;
  reg [32:0] calc_work;
  reg [41:0] calc_fa_noise_full;
  reg signed [33:0] calc_db_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [19:0] calc_den;
  reg signed [19:0] calc_est_da;
  reg signed [19:0] calc_est_dd;
  reg signed [19:0] calc_est_mom;
  reg signed [19:0] calc_est_fa;
  reg signed [19:0] calc_est_dp;
  reg signed [19:0] calc_est_dc;
  reg [4:0] calc_dec_index;
  reg [8:0] calc_dec_frac;
  reg [12:0] calc_dec_low;
  reg signed [13:0] calc_dec_step;
  reg signed [19:0] calc_dec_prod_low;
  reg signed [18:0] calc_dec_prod_high;
  /* verilator lint_off UNUSEDSIGNAL */
  // the interpolation keeps the product over 512
  reg signed [23:0] calc_dec_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  reg calc_kept_none;
  reg calc_short;
  reg signed [19:0] calc_dec_mean;
  reg signed [19:0] calc_mom_mean;
  reg signed [21:0] calc_est;

  // floor-aided terms
  reg [39:0] calc_fa_sn;
  reg signed [40:0] calc_fa_excess;
  reg [4:0] calc_fa_weight;
  reg signed [20:0] calc_fa_diff;
  /* verilator lint_off UNUSEDSIGNAL */
  // the blend keeps the product over 16
  reg signed [25:0] calc_fa_step;
  /* verilator lint_on UNUSEDSIGNAL */

  // amplitude and gains
  reg signed [ERH_SNR_EXP_INT_WIDTH-1:0] calc_amp_int;
  reg [16:0] calc_amp_rounded;
  /* verilator lint_off UNUSEDSIGNAL */
  // the rounding keeps bits 15:1 of each sum
  reg [27:0] calc_gain_outer;
  reg [27:0] calc_gain_inner;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [22:0] calc_energy_outer_low;
  reg [21:0] calc_energy_outer_high;
  reg [22:0] calc_energy_inner_low;
  reg [21:0] calc_energy_inner_high;

  wire [ERH_REF_AGE_FULL_WIDTH-1:0] cfg_age_full = cfg_snr_ref[ERH_REF_AGE_FULL_WIDTH-1:0];
  wire [ERH_REF_AGE_SHIFT_WIDTH-1:0] cfg_age_shift =
      cfg_snr_ref[ERH_REF_AGE_FULL_WIDTH+:ERH_REF_AGE_SHIFT_WIDTH];
  wire cfg_ref_enable = cfg_snr_ref[ERH_SNR_REF_ENABLE_BIT];
  wire [25:0] calc_fa_noise = calc_fa_noise_full[40:15];
  wire [12:0] calc_fa_over = {1'b0, fin_ref_age} - {1'b0, cfg_age_full};
  wire [11:0] calc_fa_fall = calc_fa_over[11:0] >> cfg_age_shift;
  wire calc_fa_usable = cfg_ref_enable && fin_ref_ready && (calc_fa_sn != 40'd0);

  wire [26:0] calc_corr_clamped = (fin_da_corr[26] || fin_da_corr == 27'sd0) ? 27'd1 : fin_da_corr;
  wire [26:0] ref_corr_clamped = (snr_da_corr[26] || snr_da_corr == 27'sd0) ? 27'd1 : snr_da_corr;

  reg [5:0] calc_sum2_msb;
  integer msb_index;
  always @(*) begin
    calc_sum2_msb = 6'd0;
    for (msb_index = 0; msb_index < 37; msb_index = msb_index + 1) begin
      if (fin_all_sum2[msb_index]) calc_sum2_msb = msb_index[5:0];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // shifted moments and sums of which the program keeps a slice
  wire [59:0] calc_f_full = fin_pay_sum4 >> {calc_shift, 1'b0};
  wire [36:0] calc_t_full = fin_all_sum2 >> calc_shift;
  wire [38:0] calc_rem_diff = {1'b0, calc_rem[35:0], calc_disc[35:34]} - {1'b0, 18'd0, calc_root, 2'b01};
  wire signed [20:0] calc_avg = calc_est_mom + calc_est_da;
  wire signed [19:0] calc_dec_term = calc_kept_none ? calc_est_da : calc_est_dc;
  wire signed [20:0] calc_dec_avg = calc_est_da + calc_dec_term;
  wire signed [19:0] calc_dec_offset = calc_est_dp - DECISION_BASE;
  wire signed [33:0] calc_db_round = calc_db_full + 34'sd32768;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [37:0] calc_rem_shifted = {calc_rem[35:0], calc_disc[35:34]};
  wire signed [21:0] calc_fa_blend = calc_est + $signed(calc_fa_step[25:4]);

  wire [4:0] calc_amp_shift = 5'd15 - math_exp_int[4:0];
  wire [16:0] calc_amp_round = (math_exp_mant + (17'd1 << (calc_amp_shift - 5'd1))) >> calc_amp_shift;
  /* verilator lint_off UNUSEDSIGNAL */
  // the rounding keeps bits 15:1 of each sum
  wire [16:0] calc_gain_outer_round = calc_gain_outer[27:11] + 17'd1;
  wire [16:0] calc_gain_inner_round = calc_gain_inner[27:11] + 17'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [12:0] calc_dec_next = erh_snr_decision(calc_dec_index + 5'd1);

  always @(*) begin
    calc_log_select = 64'd1;
    calc_exp_select = 20'sd0;
    if (calc_mode == CALC_REF) begin
      case (calc_step)
        6'd0: calc_log_select = {37'd0, ref_corr_clamped};
        6'd1: calc_log_select = {54'd0, snr_da_count};
        6'd2: calc_log_select = {54'd0, snr_da_dof};
        6'd3: calc_log_select = (snr_da_energy == 48'd0) ? 64'd1 : {16'd0, snr_da_energy};
        default: calc_log_select = 64'd1;
      endcase
      if (calc_step == 6'd8) begin
        calc_exp_select = $signed({2'b00, calc_log_x}) + 20'sd2048 - $signed({2'b00, calc_log_count});
      end else if (calc_step == 6'd9) begin
        calc_exp_select = 20'sd32768 + $signed({2'b00, calc_log_dof}) - $signed({2'b00, calc_log_energy});
      end
    end else if (calc_mode == CALC_FINAL) begin
      case (calc_step)
        6'd22: calc_log_select = {37'd0, calc_corr_clamped};
        6'd23: calc_log_select = {54'd0, fin_da_count};
        6'd24:
        calc_log_select = (calc_decided_energy == 48'd0 || calc_decided_energy[47]) ?
            64'd1 : {16'd0, calc_decided_energy};
        6'd25: calc_log_select = {50'd0, fin_pay_count};
        6'd26: calc_log_select = {54'd0, fin_da_dof};
        6'd27: calc_log_select = (fin_da_energy == 48'd0) ? 64'd1 : {16'd0, fin_da_energy};
        6'd28:
        calc_log_select = (calc_total_energy == 48'd0 || calc_total_energy[47]) ? 64'd1 : {16'd0, calc_total_energy};
        6'd29: calc_log_select = {50'd0, fin_pay_count} + {54'd0, fin_da_dof};
        6'd30: calc_log_select = (calc_root == 18'd0) ? 64'd1 : {46'd0, calc_root};
        6'd31: calc_log_select = (calc_den <= 20'sd0) ? 64'd1 : {44'd0, calc_den};
        6'd32: calc_log_select = (calc_fa_excess <= 41'sd0) ? 64'd1 : {23'd0, calc_fa_excess};
        6'd33: calc_log_select = (calc_fa_sn == 40'd0) ? 64'd1 : {24'd0, calc_fa_sn};
        default: calc_log_select = 64'd1;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_mode <= CALC_IDLE;
      calc_step <= 6'd0;
      calc_ref_pending <= 1'b0;
      calc_final_pending <= 1'b0;
      ref_amp <= 12'd0;
      ref_scale <= 12'd0;
      ref_gain_outer <= 15'd0;
      ref_gain_inner <= 15'd0;
      ref_energy_outer <= 30'd0;
      ref_energy_inner <= 30'd0;
      calc_esn0_valid <= 1'b0;
      calc_esn0 <= 16'sd0;
      calc_esn0_fade <= 1'b0;
      calc_esn0_ref <= 1'b0;
      calc_esn0_tag <= 1'b0;
    end else begin
      calc_esn0_valid <= 1'b0;
      if (calc_ref_start) calc_ref_pending <= 1'b1;
      if (calc_final_start) calc_final_pending <= 1'b1;

      case (calc_mode)
        CALC_IDLE: begin
          calc_step <= 6'd0;
          if (calc_final_pending) begin
            calc_final_pending <= 1'b0;
            calc_mode <= CALC_FINAL;
          end else if (calc_ref_pending) begin
            calc_ref_pending <= 1'b0;
            calc_mode <= CALC_REF;
          end
        end

        CALC_REF: begin
          calc_step <= calc_step + 6'd1;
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
              if (calc_amp_int > 8'sd11) ref_amp <= 12'd4095;
              else if (calc_amp_int < -8'sd1) ref_amp <= 12'd0;
              else if (calc_amp_rounded > 17'd4095) ref_amp <= 12'd4095;
              else ref_amp <= calc_amp_rounded[11:0];
              if (math_exp_int >= 8'sd0) ref_scale <= {5'd0, 7'd127};
              else if (math_exp_int < -8'sd31) ref_scale <= {5'd31, 7'd0};
              else ref_scale <= {5'd0 - math_exp_int[4:0], math_exp_mant[14:8]};
            end
            6'd13: begin
              calc_gain_outer <= {16'd0, ref_amp} * {12'd0, (snr_in_const == ERH_CONST_16APSK) ? snr_in_r2 : RADIUS_ONE};
              calc_gain_inner <= {16'd0, ref_amp} * {12'd0, snr_in_r1};
            end
            6'd14: begin
              ref_gain_outer <= calc_gain_outer_round[15:1];
              ref_gain_inner <= calc_gain_inner_round[15:1];
            end
            6'd15: begin
              calc_energy_outer_low <= ref_gain_outer * ref_gain_outer[7:0];
              calc_energy_outer_high <= ref_gain_outer * ref_gain_outer[14:8];
              calc_energy_inner_low <= ref_gain_inner * ref_gain_inner[7:0];
              calc_energy_inner_high <= ref_gain_inner * ref_gain_inner[14:8];
            end
            6'd16: begin
              ref_energy_outer <= {calc_energy_outer_high, 8'd0} + {7'd0, calc_energy_outer_low};
              ref_energy_inner <= {calc_energy_inner_high, 8'd0} + {7'd0, calc_energy_inner_low};
              calc_mode <= CALC_IDLE;
            end
            default: ;
          endcase
        end

        CALC_FINAL: begin
          calc_step <= calc_step + 6'd1;
          case (calc_step)
            // normalize the payload moments
            6'd0: begin
              calc_shift <= (calc_sum2_msb > 6'd16) ? calc_sum2_msb - 6'd16 : 6'd0;
              calc_decided_energy <= {4'd0, fin_pay_sum2, 7'd0} + {tap_dd_total[46:0], 1'b0};
              calc_kept_none <= (fin_pay_count == 14'd0);
              calc_short <= (fin_all_count < PAYLOAD_PERIOD);
            end
            6'd1: begin
              calc_total_energy <= fin_da_energy + calc_decided_energy;
              calc_t <= calc_t_full[16:0];
              calc_f <= calc_f_full[35:0];
              calc_fa_noise_full <= {16'd0, fin_ref} * {26'd0, erh_snr_gain(fin_mu_index)};
            end
            6'd2: begin
              calc_t_sq <= calc_t * calc_t;
              calc_sf_low <= calc_f[17:0] * fin_all_count;
              calc_sf_high <= calc_f[35:18] * fin_all_count;
              calc_fa_sn <= {14'd0, calc_fa_noise} * {26'd0, fin_all_count};
            end
            6'd3: begin
              calc_sf <= {calc_sf_high, 18'd0} + {18'd0, calc_sf_low};
              calc_fa_excess <= $signed({1'b0, fin_all_sum2, 3'd0}) - $signed({1'b0, calc_fa_sn});
              if (!calc_fa_usable) calc_fa_weight <= 5'd0;
              else if (calc_fa_over[12]) calc_fa_weight <= WEIGHT_FULL;
              else if (calc_fa_fall >= 12'd16) calc_fa_weight <= 5'd0;
              else calc_fa_weight <= WEIGHT_FULL - {1'b0, calc_fa_fall[3:0]};
            end
            6'd4: begin
              calc_disc_bad <= ({1'b0, calc_t_sq, 1'b0} <= calc_sf[35:0]) || (calc_sf[49:36] != 14'd0);
              calc_disc <= {1'b0, calc_t_sq, 1'b0} - calc_sf[35:0];
              calc_rem <= 38'd0;
              calc_root <= 18'd0;
            end
            // integer square root, one bit per clock
            6'd5, 6'd6, 6'd7, 6'd8, 6'd9, 6'd10, 6'd11, 6'd12, 6'd13,
            6'd14, 6'd15, 6'd16, 6'd17, 6'd18, 6'd19, 6'd20, 6'd21, 6'd22: begin
              calc_disc <= {calc_disc[33:0], 2'b00};
              if (!calc_rem_diff[38]) begin
                calc_rem  <= calc_rem_diff[37:0];
                calc_root <= {calc_root[16:0], 1'b1};
              end else begin
                calc_rem  <= calc_rem_shifted;
                calc_root <= {calc_root[16:0], 1'b0};
              end
            end
            6'd23: begin
              if (calc_disc_bad) calc_root <= 18'd0;
              calc_work_low <= calc_t * fin_kurt_root[7:0];
              calc_work_high <= calc_t * fin_kurt_root[15:8];
            end
            6'd24: calc_work <= {calc_work_high, 8'd0} + {8'd0, calc_work_low};
            6'd25: calc_den <= $signed({1'b0, calc_work[32:14]}) - $signed({2'b00, calc_root});
            6'd26: calc_log_x <= math_log_out;
            6'd27: calc_log_count <= math_log_out;
            6'd28: calc_log_decided <= math_log_out;
            6'd29: calc_log_kept <= math_log_out;
            // decision estimate of the payload, corrected by the table
            6'd30: begin
              calc_log_dof <= math_log_out;
              calc_est_dp <= $signed(
                  {1'b0, calc_log_x, 1'b0}
              ) + 20'sd24576 - $signed(
                  {1'b0, calc_log_count, 1'b0}
              ) - $signed(
                  {2'b00, calc_log_decided}
              ) + $signed(
                  {2'b00, calc_log_kept}
              );
            end
            6'd31: begin
              calc_log_energy <= math_log_out;
              if (calc_dec_offset < 20'sd0) begin
                calc_dec_index <= 5'd0;
                calc_dec_frac  <= 9'd0;
              end else if (calc_dec_offset >= DECISION_SPAN) begin
                calc_dec_index <= DECISION_LAST;
                calc_dec_frac  <= 9'd0;
              end else begin
                calc_dec_index <= calc_dec_offset[13:9];
                calc_dec_frac  <= calc_dec_offset[8:0];
              end
            end
            6'd32: begin
              calc_log_total <= math_log_out;
              calc_dec_low <= erh_snr_decision(calc_dec_index);
              calc_dec_step <= $signed({1'b0, calc_dec_next}) - $signed({1'b0, erh_snr_decision(calc_dec_index)});
            end
            6'd33: begin
              calc_log_total_dof <= math_log_out;
              calc_dec_prod_low <= calc_dec_step * $signed({1'b0, calc_dec_frac[4:0]});
              calc_dec_prod_high <= calc_dec_step * $signed({1'b0, calc_dec_frac[8:5]});
            end
            6'd34: begin
              calc_log_root <= math_log_out;
              calc_dec_prod <= $signed({calc_dec_prod_high, 5'd0}) + {{4{calc_dec_prod_low[19]}}, calc_dec_prod_low};
            end
            6'd35: begin
              calc_log_den <= math_log_out;
              calc_est_dc <= calc_est_dp - $signed(
                  {7'd0, calc_dec_low}
              ) - $signed(
                  {{5{calc_dec_prod[23]}}, calc_dec_prod[23:9]}
              );
            end
            6'd36: calc_log_excess <= math_log_out;
            6'd37: calc_log_noise <= math_log_out;
            // four estimates in log2 units of 1/4096
            6'd38: begin
              calc_est_da <= $signed(
                  {1'b0, calc_log_x, 1'b0}
              ) + 20'sd24576 - $signed(
                  {1'b0, calc_log_count, 1'b0}
              ) - $signed(
                  {2'b00, calc_log_energy}
              ) + $signed(
                  {2'b00, calc_log_dof}
              );
              calc_est_dd <= $signed(
                  {1'b0, calc_log_x, 1'b0}
              ) + 20'sd24576 - $signed(
                  {1'b0, calc_log_count, 1'b0}
              ) - $signed(
                  {2'b00, calc_log_total}
              ) + $signed(
                  {2'b00, calc_log_total_dof}
              );
              if (calc_root == 18'd0) calc_est_mom <= LOG_MIN;
              else if (calc_den <= 20'sd0) calc_est_mom <= LOG_MAX;
              else calc_est_mom <= $signed({2'b00, calc_log_root}) - $signed({2'b00, calc_log_den});
              if (calc_fa_excess <= 41'sd0) calc_est_fa <= LOG_MIN;
              else calc_est_fa <= $signed({2'b00, calc_log_excess}) - $signed({2'b00, calc_log_noise});
            end
            // means of two estimates, floored
            6'd39: begin
              calc_dec_mean <= calc_dec_avg[20:1];
              calc_mom_mean <= calc_avg[20:1];
            end
            // estimator choice by the data-aided estimate
            6'd40: begin
              case (fin_const)
                ERH_CONST_QPSK: begin
                  if (calc_est_da >= LOG_9DB) calc_est <= {{2{calc_est_dd[19]}}, calc_est_dd};
                  else if (calc_est_da >= LOG_4DB) calc_est <= {{2{calc_est_mom[19]}}, calc_est_mom};
                  else calc_est <= {{2{calc_mom_mean[19]}}, calc_mom_mean};
                end
                ERH_CONST_8PSK: begin
                  if (calc_est_da >= LOG_13DB) calc_est <= {{2{calc_est_dd[19]}}, calc_est_dd};
                  else if (calc_est_da >= LOG_4DB) calc_est <= {{2{calc_est_mom[19]}}, calc_est_mom};
                  else calc_est <= {{2{calc_mom_mean[19]}}, calc_mom_mean};
                end
                default: begin
                  if (calc_est_da >= LOG_15DB) calc_est <= {{2{calc_est_dd[19]}}, calc_est_dd};
                  else if (calc_est_da >= LOG_9DB)
                    calc_est <= {{2{calc_dec_mean[19]}}, calc_dec_mean};
                  else if (calc_short) calc_est <= {{2{calc_est_da[19]}}, calc_est_da};
                  else calc_est <= {{2{calc_mom_mean[19]}}, calc_mom_mean};
                end
              endcase
            end
            // blend with the floor-aided estimate
            6'd41: calc_fa_diff <= $signed({calc_est_fa[19], calc_est_fa}) - calc_est[20:0];
            6'd42: calc_fa_step <= $signed({1'b0, calc_fa_weight}) * calc_fa_diff;
            6'd43: begin
              if (calc_fa_weight != 5'd0) calc_est <= calc_fa_blend;
            end
            6'd44: begin
              if (calc_est < $signed({{2{LOG_MIN[19]}}, LOG_MIN})) calc_est <= {{2{LOG_MIN[19]}}, LOG_MIN};
              else if (calc_est > $signed({2'b00, LOG_MAX})) calc_est <= {2'b00, LOG_MAX};
            end
            6'd45: calc_db_full <= $signed(calc_est[19:0]) * $signed({1'b0, DB_PER_LOG});
            6'd46: begin
              calc_esn0 <= calc_db_round[31:16];
              calc_esn0_valid <= 1'b1;
              calc_esn0_fade <= fin_fade;
              calc_esn0_ref <= (calc_fa_weight != 5'd0);
              calc_esn0_tag <= fin_tag;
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
