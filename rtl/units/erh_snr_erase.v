module erh_snr_erase (
    clk,
    rst_n,
    cfg_snr_ref,
    snr_uw_done,
    snr_uw_noise,
    snr_uw_signal,
    snr_valid_s2,
    snr_first_s2,
    snr_last_s2,
    snr_kind_s2,
    snr_ptr_s2,
    snr_m4_done,
    snr_m4_power,
    snr_m4_low,
    snr_m4_high,
    ers_dec_valid,
    ers_dec_erase,
    ers_dec_ptr,
    ers_dec_power,
    ers_dec_square,
    ers_dec_first,
    ers_dec_last
);

  parameter DELAY_PTR_WIDTH = 7;

  /* verilator lint_off UNUSEDPARAM */
  // the shared include files define constants for every unit
  `include "erh_defs.vh"
  `include "erh_regmap.vh"
  `include "erh_snr.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  /* verilator lint_off UNUSEDSIGNAL */
  // the floor-aided fields are read by the Es/N0 program
  input wire [ERH_SNR_REF_WIDTH-1:0] cfg_snr_ref;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire snr_uw_done;
  input wire [ERH_SNR_LIMIT_WIDTH-1:0] snr_uw_noise;
  input wire [ERH_SNR_SIGNAL_WIDTH-1:0] snr_uw_signal;

  input wire snr_valid_s2;
  input wire snr_first_s2;
  input wire snr_last_s2;
  input wire [ERH_SYM_KIND_WIDTH-1:0] snr_kind_s2;
  input wire [DELAY_PTR_WIDTH:0] snr_ptr_s2;
  input wire snr_m4_done;
  input wire [ERH_SNR_POWER_WIDTH-1:0] snr_m4_power;
  input wire [ERH_SNR_SQUARE_PART_WIDTH-1:0] snr_m4_low;
  input wire [ERH_SNR_SQUARE_PART_WIDTH-1:0] snr_m4_high;

  output reg ers_dec_valid;
  output reg ers_dec_erase;
  output reg [DELAY_PTR_WIDTH:0] ers_dec_ptr;
  output reg [ERH_SNR_POWER_WIDTH-1:0] ers_dec_power;
  output reg [ERH_SNR_SQUARE_WIDTH-1:0] ers_dec_square;
  output reg ers_dec_first;
  output reg ers_dec_last;

  // symbol ring and window counts
  localparam RING_DEPTH = 32;
  localparam RING_WIDTH = $clog2(RING_DEPTH);
  localparam POS_WIDTH = RING_WIDTH + 1;
  localparam SEG_POS_WIDTH = $clog2(ERH_PILOT_PERIOD);
  localparam COUNT_WIDTH = $clog2(ERH_SNR_ERASE_WINDOW + 1);
  localparam SUM_WIDTH = ERH_SNR_WINDOW_SUM_WIDTH;
  localparam SUM_SHIFT = 4;
  localparam SUM_PAD_WIDTH = SUM_WIDTH - ERH_SNR_POWER_WIDTH - SUM_SHIFT;
  localparam WINDOW_LAST_VALUE = ERH_SNR_ERASE_WINDOW - 1;
  localparam WINDOW_BACK_VALUE = ERH_SNR_ERASE_WINDOW - 2;
  localparam [COUNT_WIDTH-1:0] WINDOW_LAST = WINDOW_LAST_VALUE;
  localparam [COUNT_WIDTH-1:0] WINDOW_FULL = ERH_SNR_ERASE_WINDOW;
  localparam [POS_WIDTH-1:0] WINDOW_BACK = WINDOW_BACK_VALUE;
  localparam [RING_WIDTH-1:0] WINDOW_SPAN = ERH_SNR_ERASE_WINDOW;
  localparam [SEG_POS_WIDTH-1:0] SEG_POS_LAST = {SEG_POS_WIDTH{1'b1}};

  // threshold arithmetic: margins in units of 627 / 1024, two multiplier bits a clock
  localparam LIMIT_WIDTH = ERH_SNR_ERASE_LIMIT_WIDTH;
  localparam MARGIN_WIDTH = ERH_SNR_REF_MARGIN_WIDTH;
  localparam ROOT_WINDOW_VALUE = 627;
  localparam ROOT_WINDOW_WIDTH = $clog2(ROOT_WINDOW_VALUE + 1);
  localparam MARGIN_SHIFT = 10;
  localparam SIGNAL_FACTOR_WIDTH = MARGIN_WIDTH + ROOT_WINDOW_WIDTH;
  localparam FACTOR_WIDTH = SIGNAL_FACTOR_WIDTH + 1;
  localparam DIGIT_WIDTH = 2;
  localparam MIX_WIDTH = ERH_SNR_SIGNAL_WIDTH + 2;
  localparam RADICAND_WIDTH = ERH_SNR_LIMIT_WIDTH + MIX_WIDTH;
  localparam ROOT_WIDTH = RADICAND_WIDTH / 2;
  localparam REMAINDER_WIDTH = ROOT_WIDTH + 1;
  localparam TRIAL_WIDTH = REMAINDER_WIDTH + DIGIT_WIDTH;
  localparam NOISE_PART_WIDTH = ERH_SNR_LIMIT_WIDTH + DIGIT_WIDTH;
  localparam SCALE_PART_WIDTH = ROOT_WIDTH + DIGIT_WIDTH;
  localparam NOISE_PRODUCT_WIDTH = ERH_SNR_LIMIT_WIDTH + FACTOR_WIDTH;
  localparam SCALE_PRODUCT_WIDTH = ROOT_WIDTH + SIGNAL_FACTOR_WIDTH;
  localparam LEVEL_WIDTH = ERH_SNR_SIGNAL_WIDTH + $clog2(ERH_SNR_ERASE_WINDOW) + 1;
  localparam [ROOT_WINDOW_WIDTH-1:0] ROOT_WINDOW = ROOT_WINDOW_VALUE;
  localparam [FACTOR_WIDTH-1:0] NOISE_BASE = 24576;

  // The products take one digit more than the mix needs, which sets the latency of T.
  localparam PRODUCT_DIGITS = MIX_WIDTH / DIGIT_WIDTH + 1;
  localparam PRODUCT_DIGITS_WIDTH = PRODUCT_DIGITS * DIGIT_WIDTH;
  localparam SCALE_DIGITS = FACTOR_WIDTH / DIGIT_WIDTH;
  localparam STEP_WIDTH = 6;
  localparam PRODUCT_STEP_LAST_VALUE = PRODUCT_DIGITS - 1;
  localparam ROOT_STEP_LAST_VALUE = ROOT_WIDTH - 1;
  localparam SCALE_STEP_LAST_VALUE = SCALE_DIGITS - 1;
  localparam [STEP_WIDTH-1:0] PRODUCT_STEP_LAST = PRODUCT_STEP_LAST_VALUE[STEP_WIDTH-1:0];
  localparam [STEP_WIDTH-1:0] ROOT_STEP_LAST = ROOT_STEP_LAST_VALUE[STEP_WIDTH-1:0];
  localparam [STEP_WIDTH-1:0] SCALE_STEP_LAST = SCALE_STEP_LAST_VALUE[STEP_WIDTH-1:0];

  // Every input is registered first, so that the hard block asks only a register setup of its
  // parent. Decisions leave a clock later for it.
  reg cfg_erase_s0;
  reg [ERH_SNR_REF_MARGIN_WIDTH-1:0] cfg_noise_margin_s0;
  reg [ERH_SNR_REF_MARGIN_WIDTH-1:0] cfg_signal_margin_s0;
  reg ers_uw_done_s0;
  reg [ERH_SNR_LIMIT_WIDTH-1:0] ers_uw_noise_s0;
  reg [ERH_SNR_SIGNAL_WIDTH-1:0] ers_uw_signal_s0;
  reg ers_valid_s0;
  reg ers_first_s0;
  reg ers_last_s0;
  reg [ERH_SYM_KIND_WIDTH-1:0] ers_kind_s0;
  reg [DELAY_PTR_WIDTH:0] ers_ptr_s0;
  reg ers_m4_done_s0;
  reg [ERH_SNR_POWER_WIDTH-1:0] ers_m4_power_s0;
  reg [ERH_SNR_SQUARE_PART_WIDTH-1:0] ers_m4_low_s0;
  reg [ERH_SNR_SQUARE_PART_WIDTH-1:0] ers_m4_high_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_uw_done_s0 <= 1'b0;
      ers_valid_s0 <= 1'b0;
      ers_m4_done_s0 <= 1'b0;
    end else begin
      ers_uw_done_s0 <= snr_uw_done;
      ers_valid_s0 <= snr_valid_s2;
      ers_m4_done_s0 <= snr_m4_done;
    end
  end

  always @(posedge clk) begin
    cfg_erase_s0 <= cfg_snr_ref[ERH_SNR_REF_ERASE_BIT];
    cfg_noise_margin_s0 <= cfg_snr_ref[ERH_SNR_REF_NOISE_LSB+:ERH_SNR_REF_MARGIN_WIDTH];
    cfg_signal_margin_s0 <= cfg_snr_ref[ERH_SNR_REF_SIGNAL_LSB+:ERH_SNR_REF_MARGIN_WIDTH];
    ers_uw_noise_s0 <= snr_uw_noise;
    ers_uw_signal_s0 <= snr_uw_signal;
    ers_first_s0 <= snr_first_s2;
    ers_last_s0 <= snr_last_s2;
    ers_kind_s0 <= snr_kind_s2;
    ers_ptr_s0 <= snr_ptr_s2;
    ers_m4_power_s0 <= snr_m4_power;
    ers_m4_low_s0 <= snr_m4_low;
    ers_m4_high_s0 <= snr_m4_high;
  end

  wire ers_pay_s0 = ers_valid_s0 && (ers_kind_s0 == ERH_SYM_PAYLOAD);
  wire [ERH_SNR_SQUARE_WIDTH-1:0] ers_m4_square_s0 = {ers_m4_high_s0, {ERH_SNR_POWER_HALF_WIDTH{1'b0}}} +
      {{ERH_SNR_POWER_HALF_WIDTH{1'b0}}, ers_m4_low_s0};

  // burst threshold: two bits of a multiplier a clock, one root bit a clock, then the signal margin
  localparam THR_STATE_WIDTH = 3;
  localparam [THR_STATE_WIDTH-1:0] THR_IDLE = 3'd0;
  localparam [THR_STATE_WIDTH-1:0] THR_PRODUCT = 3'd1;
  localparam [THR_STATE_WIDTH-1:0] THR_ROOT = 3'd2;
  localparam [THR_STATE_WIDTH-1:0] THR_SCALE = 3'd3;
  localparam [THR_STATE_WIDTH-1:0] THR_SIDES = 3'd4;
  localparam [THR_STATE_WIDTH-1:0] THR_LIMIT = 3'd5;

  reg [THR_STATE_WIDTH-1:0] thr_state;
  reg [STEP_WIDTH-1:0] thr_step;
  reg [ERH_SNR_LIMIT_WIDTH-1:0] thr_noise;
  reg [ERH_SNR_SIGNAL_WIDTH-1:0] thr_signal;
  reg [PRODUCT_DIGITS_WIDTH-1:0] thr_mix_digits;
  reg [PRODUCT_DIGITS_WIDTH-1:0] thr_noise_digits;
  reg [RADICAND_WIDTH-1:0] thr_radicand;
  reg [NOISE_PRODUCT_WIDTH-1:0] thr_noise_product;
  reg [REMAINDER_WIDTH-1:0] thr_remainder;
  reg [ROOT_WIDTH-1:0] thr_root;
  reg [FACTOR_WIDTH-1:0] thr_scale_digits;
  reg [SCALE_PRODUCT_WIDTH-1:0] thr_scale_product;
  reg [MARGIN_WIDTH-1:0] thr_signal_margin;
  reg thr_enable_next;
  reg signed [LIMIT_WIDTH-1:0] thr_signal_limit;
  reg signed [LIMIT_WIDTH-1:0] thr_noise_limit;
  reg signed [LIMIT_WIDTH-1:0] ers_limit;
  reg ers_enable;

  wire [MIX_WIDTH-1:0] thr_mix = {{MIX_WIDTH - ERH_SNR_LIMIT_WIDTH{1'b0}}, ers_uw_noise_s0} +
      {1'b0, ers_uw_signal_s0, 1'b0};
  wire [FACTOR_WIDTH-1:0] thr_noise_factor = NOISE_BASE + {1'b0, cfg_noise_margin_s0} * ROOT_WINDOW;
  wire [FACTOR_WIDTH-1:0] thr_signal_factor = {1'b0, thr_signal_margin} * ROOT_WINDOW;

  // one root bit per clock
  wire [TRIAL_WIDTH-1:0] thr_trial_rem = {thr_remainder, thr_radicand[RADICAND_WIDTH-1-:DIGIT_WIDTH]};
  wire [TRIAL_WIDTH-1:0] thr_trial = {1'b0, thr_root, 2'b01};
  wire thr_fits = thr_trial_rem >= thr_trial;
  /* verilator lint_off UNUSEDSIGNAL */
  // the remainder never passes twice the root
  wire [TRIAL_WIDTH-1:0] thr_root_rest = thr_trial_rem - thr_trial;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [DIGIT_WIDTH-1:0] thr_mix_digit = thr_mix_digits[PRODUCT_DIGITS_WIDTH-1-:DIGIT_WIDTH];
  wire [DIGIT_WIDTH-1:0] thr_noise_digit = thr_noise_digits[PRODUCT_DIGITS_WIDTH-1-:DIGIT_WIDTH];
  wire [DIGIT_WIDTH-1:0] thr_scale_digit = thr_scale_digits[FACTOR_WIDTH-1-:DIGIT_WIDTH];
  wire [NOISE_PART_WIDTH-1:0] thr_mix_part = thr_noise * thr_mix_digit;
  wire [NOISE_PART_WIDTH-1:0] thr_noise_part = thr_noise * thr_noise_digit;
  wire [SCALE_PART_WIDTH-1:0] thr_scale_part = thr_root * thr_scale_digit;
  wire [RADICAND_WIDTH-1:0] thr_radicand_next =
      {thr_radicand[RADICAND_WIDTH-DIGIT_WIDTH-1:0], {DIGIT_WIDTH{1'b0}}} +
      {{RADICAND_WIDTH - NOISE_PART_WIDTH{1'b0}}, thr_mix_part};
  wire [NOISE_PRODUCT_WIDTH-1:0] thr_noise_next =
      {thr_noise_product[NOISE_PRODUCT_WIDTH-DIGIT_WIDTH-1:0], {DIGIT_WIDTH{1'b0}}} +
      {{NOISE_PRODUCT_WIDTH - NOISE_PART_WIDTH{1'b0}}, thr_noise_part};
  wire [SCALE_PRODUCT_WIDTH-1:0] thr_scale_next =
      {thr_scale_product[SCALE_PRODUCT_WIDTH-DIGIT_WIDTH-1:0], {DIGIT_WIDTH{1'b0}}} +
      {{SCALE_PRODUCT_WIDTH - SCALE_PART_WIDTH{1'b0}}, thr_scale_part};

  // 24 (e + n) less the signal margin, against the noise margin
  wire [LEVEL_WIDTH-1:0] thr_level = {{LEVEL_WIDTH - ERH_SNR_SIGNAL_WIDTH - 4{1'b0}}, thr_signal, 4'd0} +
      {{LEVEL_WIDTH - ERH_SNR_SIGNAL_WIDTH - 3{1'b0}}, thr_signal, 3'd0} +
      {{LEVEL_WIDTH - ERH_SNR_LIMIT_WIDTH - 4{1'b0}}, thr_noise, 4'd0} +
      {{LEVEL_WIDTH - ERH_SNR_LIMIT_WIDTH - 3{1'b0}}, thr_noise, 3'd0};
  wire [SCALE_PRODUCT_WIDTH-MARGIN_SHIFT-1:0] thr_signal_drop = thr_scale_product[SCALE_PRODUCT_WIDTH-1:MARGIN_SHIFT];
  wire [NOISE_PRODUCT_WIDTH-MARGIN_SHIFT-1:0] thr_noise_level = thr_noise_product[NOISE_PRODUCT_WIDTH-1:MARGIN_SHIFT];
  wire signed [LIMIT_WIDTH-1:0] thr_signal_side = $signed({{LIMIT_WIDTH - LEVEL_WIDTH{1'b0}}, thr_level}) -
      $signed({{LIMIT_WIDTH - SCALE_PRODUCT_WIDTH + MARGIN_SHIFT{1'b0}}, thr_signal_drop});
  wire signed [LIMIT_WIDTH-1:0] thr_noise_side =
      $signed({{LIMIT_WIDTH - NOISE_PRODUCT_WIDTH + MARGIN_SHIFT{1'b0}}, thr_noise_level});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_state <= THR_IDLE;
      thr_step <= {STEP_WIDTH{1'b0}};
      thr_noise <= {ERH_SNR_LIMIT_WIDTH{1'b0}};
      thr_signal <= {ERH_SNR_SIGNAL_WIDTH{1'b0}};
      thr_mix_digits <= {PRODUCT_DIGITS_WIDTH{1'b0}};
      thr_noise_digits <= {PRODUCT_DIGITS_WIDTH{1'b0}};
      thr_radicand <= {RADICAND_WIDTH{1'b0}};
      thr_noise_product <= {NOISE_PRODUCT_WIDTH{1'b0}};
      thr_remainder <= {REMAINDER_WIDTH{1'b0}};
      thr_root <= {ROOT_WIDTH{1'b0}};
      thr_scale_digits <= {FACTOR_WIDTH{1'b0}};
      thr_scale_product <= {SCALE_PRODUCT_WIDTH{1'b0}};
      thr_signal_margin <= {MARGIN_WIDTH{1'b0}};
      thr_enable_next <= 1'b0;
      thr_signal_limit <= {LIMIT_WIDTH{1'b0}};
      thr_noise_limit <= {LIMIT_WIDTH{1'b0}};
      ers_limit <= {LIMIT_WIDTH{1'b0}};
      ers_enable <= 1'b0;
    end else if (ers_uw_done_s0) begin
      thr_state <= THR_PRODUCT;
      thr_step <= PRODUCT_STEP_LAST;
      thr_noise <= ers_uw_noise_s0;
      thr_signal <= ers_uw_signal_s0;
      thr_mix_digits <= {{PRODUCT_DIGITS_WIDTH - MIX_WIDTH{1'b0}}, thr_mix};
      thr_noise_digits <= {{PRODUCT_DIGITS_WIDTH - FACTOR_WIDTH{1'b0}}, thr_noise_factor};
      thr_radicand <= {RADICAND_WIDTH{1'b0}};
      thr_noise_product <= {NOISE_PRODUCT_WIDTH{1'b0}};
      thr_signal_margin <= cfg_signal_margin_s0;
      thr_enable_next <= cfg_erase_s0;
    end else begin
      case (thr_state)
        THR_PRODUCT: begin
          thr_radicand <= thr_radicand_next;
          thr_noise_product <= thr_noise_next;
          thr_mix_digits <= {thr_mix_digits[PRODUCT_DIGITS_WIDTH-DIGIT_WIDTH-1:0], {DIGIT_WIDTH{1'b0}}};
          thr_noise_digits <= {thr_noise_digits[PRODUCT_DIGITS_WIDTH-DIGIT_WIDTH-1:0], {DIGIT_WIDTH{1'b0}}};
          thr_step <= thr_step - 1'b1;
          if (thr_step == {STEP_WIDTH{1'b0}}) begin
            thr_state <= THR_ROOT;
            thr_step <= ROOT_STEP_LAST;
            thr_remainder <= {REMAINDER_WIDTH{1'b0}};
            thr_root <= {ROOT_WIDTH{1'b0}};
          end
        end
        THR_ROOT: begin
          thr_remainder <= thr_fits ? thr_root_rest[REMAINDER_WIDTH-1:0] : thr_trial_rem[REMAINDER_WIDTH-1:0];
          thr_root <= {thr_root[ROOT_WIDTH-2:0], thr_fits};
          thr_radicand <= {thr_radicand[RADICAND_WIDTH-DIGIT_WIDTH-1:0], {DIGIT_WIDTH{1'b0}}};
          thr_step <= thr_step - 1'b1;
          if (thr_step == {STEP_WIDTH{1'b0}}) begin
            thr_state <= THR_SCALE;
            thr_step <= SCALE_STEP_LAST;
            thr_scale_digits <= thr_signal_factor;
            thr_scale_product <= {SCALE_PRODUCT_WIDTH{1'b0}};
          end
        end
        THR_SCALE: begin
          thr_scale_product <= thr_scale_next;
          thr_scale_digits <= {thr_scale_digits[FACTOR_WIDTH-DIGIT_WIDTH-1:0], {DIGIT_WIDTH{1'b0}}};
          thr_step <= thr_step - 1'b1;
          if (thr_step == {STEP_WIDTH{1'b0}}) thr_state <= THR_SIDES;
        end
        THR_SIDES: begin
          thr_signal_limit <= thr_signal_side;
          thr_noise_limit <= thr_noise_side;
          thr_state <= THR_LIMIT;
        end
        THR_LIMIT: begin
          ers_limit <= (thr_signal_limit < thr_noise_limit) ? thr_signal_limit : thr_noise_limit;
          ers_enable <= thr_enable_next;
          thr_state <= THR_IDLE;
        end
        default: thr_state <= THR_IDLE;
      endcase
    end
  end

  // segment position and flags of each payload symbol
  reg [SEG_POS_WIDTH-1:0] ers_seg_pos;
  reg ers_fresh;
  reg ers_first_m;
  reg ers_end_m;
  reg ers_last_m;
  reg [DELAY_PTR_WIDTH:0] ers_ptr_m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_seg_pos <= {SEG_POS_WIDTH{1'b0}};
      ers_fresh <= 1'b0;
    end else if (ers_valid_s0) begin
      ers_seg_pos <= (ers_first_s0 || !ers_pay_s0) ? {SEG_POS_WIDTH{1'b0}} : ers_seg_pos + 1'b1;
      if (ers_pay_s0) ers_fresh <= 1'b0;
      else if (ers_first_s0) ers_fresh <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ers_pay_s0) begin
      ers_first_m <= ers_fresh || ers_first_s0;
      ers_end_m <= (ers_seg_pos == SEG_POS_LAST) || ers_last_s0;
      ers_last_m <= ers_last_s0;
      ers_ptr_m <= ers_ptr_s0;
    end
  end

  // symbol ring, written in payload order
  reg [ERH_SNR_POWER_WIDTH-1:0] ring_power[0:RING_DEPTH-1];
  reg [ERH_SNR_SQUARE_WIDTH-1:0] ring_square[0:RING_DEPTH-1];
  reg [DELAY_PTR_WIDTH:0] ring_ptr[0:RING_DEPTH-1];
  reg [RING_DEPTH-1:0] ring_first;
  reg [RING_DEPTH-1:0] ring_last;
  reg [RING_DEPTH-1:0] ring_erase;

  reg [POS_WIDTH-1:0] ers_wr_pos;
  reg [POS_WIDTH-1:0] ers_allowed_pos;
  reg [POS_WIDTH-1:0] ers_dec_pos;
  reg [COUNT_WIDTH-1:0] ers_window_count;
  reg [COUNT_WIDTH-1:0] ers_seg_count;
  reg ers_seg_closed;

  // an abandoned tail of an aborted burst is overwritten by the next burst
  wire [POS_WIDTH-1:0] ers_in_pos = ers_first_m ? ers_allowed_pos : ers_wr_pos;
  wire [RING_WIDTH-1:0] ers_out_index = ers_in_pos[RING_WIDTH-1:0] - WINDOW_SPAN;
  wire ers_window_full = !ers_first_m && (ers_window_count == WINDOW_FULL);
  wire ers_seg_start = ers_first_m || ers_seg_closed;
  wire [COUNT_WIDTH-1:0] ers_window_next = ers_first_m ? {{COUNT_WIDTH - 1{1'b0}}, 1'b1} :
      ers_window_full ? ers_window_count : ers_window_count + 1'b1;
  wire [COUNT_WIDTH-1:0] ers_seg_next = ers_seg_start ? {{COUNT_WIDTH - 1{1'b0}}, 1'b1} :
      (ers_seg_count == WINDOW_FULL) ? ers_seg_count : ers_seg_count + 1'b1;

  // window sum, then the judgement, then the marks
  reg ers_valid_e1;
  reg ers_first_e1;
  reg ers_end_e1;
  reg ers_full_e1;
  reg [COUNT_WIDTH-1:0] ers_span_e1;
  reg [POS_WIDTH-1:0] ers_pos_e1;
  reg [ERH_SNR_POWER_WIDTH-1:0] ers_in_e1;
  reg [ERH_SNR_POWER_WIDTH-1:0] ers_out_e1;
  reg [SUM_WIDTH-1:0] ers_window_sum;
  reg ers_valid_e2;
  reg ers_end_e2;
  reg ers_full_e2;
  reg [COUNT_WIDTH-1:0] ers_span_e2;
  reg [POS_WIDTH-1:0] ers_pos_e2;
  reg ers_valid_e3;
  reg ers_fire_e3;
  reg ers_end_e3;
  reg [COUNT_WIDTH-1:0] ers_span_e3;
  reg [POS_WIDTH-1:0] ers_pos_e3;

  wire [SUM_WIDTH-1:0] ers_sum_next = (ers_first_e1 ? {SUM_WIDTH{1'b0}} : ers_window_sum) +
      {{SUM_PAD_WIDTH{1'b0}}, ers_in_e1, {SUM_SHIFT{1'b0}}} - {{SUM_PAD_WIDTH{1'b0}}, ers_out_e1, {SUM_SHIFT{1'b0}}};
  wire ers_below = $signed({{(LIMIT_WIDTH - SUM_WIDTH) {1'b0}}, ers_window_sum}) < ers_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_wr_pos <= {POS_WIDTH{1'b0}};
      ers_window_count <= {COUNT_WIDTH{1'b0}};
      ers_seg_count <= {COUNT_WIDTH{1'b0}};
      ers_seg_closed <= 1'b0;
      ers_valid_e1 <= 1'b0;
      ers_valid_e2 <= 1'b0;
      ers_valid_e3 <= 1'b0;
      ers_fire_e3 <= 1'b0;
    end else begin
      ers_valid_e1 <= ers_m4_done_s0;
      ers_valid_e2 <= ers_valid_e1;
      ers_valid_e3 <= ers_valid_e2;
      ers_fire_e3 <= ers_valid_e2 && ers_full_e2 && ers_enable && ers_below;
      if (ers_m4_done_s0) begin
        ers_wr_pos <= ers_in_pos + 1'b1;
        ers_window_count <= ers_window_next;
        ers_seg_count <= ers_seg_next;
        ers_seg_closed <= ers_end_m;
      end
    end
  end

  always @(posedge clk) begin
    if (ers_m4_done_s0) begin
      ring_power[ers_in_pos[RING_WIDTH-1:0]] <= ers_m4_power_s0;
      ring_square[ers_in_pos[RING_WIDTH-1:0]] <= ers_m4_square_s0;
      ring_ptr[ers_in_pos[RING_WIDTH-1:0]] <= ers_ptr_m;
      ring_first[ers_in_pos[RING_WIDTH-1:0]] <= ers_first_m;
      ring_last[ers_in_pos[RING_WIDTH-1:0]] <= ers_last_m;
      ers_first_e1 <= ers_first_m;
      ers_end_e1 <= ers_end_m;
      ers_full_e1 <= (ers_window_next == WINDOW_FULL);
      ers_span_e1 <= ers_seg_next - 1'b1;
      ers_pos_e1 <= ers_in_pos;
      ers_in_e1 <= ers_m4_power_s0;
      ers_out_e1 <= ers_window_full ? ring_power[ers_out_index] : {ERH_SNR_POWER_WIDTH{1'b0}};
    end
    if (ers_valid_e1) begin
      ers_window_sum <= ers_sum_next;
      ers_end_e2 <= ers_end_e1;
      ers_full_e2 <= ers_full_e1;
      ers_span_e2 <= ers_span_e1;
      ers_pos_e2 <= ers_pos_e1;
    end
    if (ers_valid_e2) begin
      ers_end_e3 <= ers_end_e2;
      ers_span_e3 <= ers_span_e2;
      ers_pos_e3 <= ers_pos_e2;
    end
  end

  // a faded window marks itself back to the start of its segment, and symbols leave once no later
  // window of their segment can reach them
  integer ring_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_erase <= {RING_DEPTH{1'b0}};
      ers_allowed_pos <= {POS_WIDTH{1'b0}};
    end else begin
      for (ring_index = 0; ring_index < RING_DEPTH; ring_index = ring_index + 1) begin
        if (ers_m4_done_s0 && ers_in_pos[RING_WIDTH-1:0] == ring_index[RING_WIDTH-1:0]) begin
          ring_erase[ring_index] <= 1'b0;
        end else if (ers_fire_e3 && (ers_pos_e3[RING_WIDTH-1:0] - ring_index[RING_WIDTH-1:0] <= ers_span_e3)) begin
          ring_erase[ring_index] <= 1'b1;
        end
      end
      if (ers_valid_e3) begin
        if (ers_end_e3) ers_allowed_pos <= ers_pos_e3 + 1'b1;
        else if (ers_span_e3 == WINDOW_LAST) ers_allowed_pos <= ers_pos_e3 - WINDOW_BACK;
      end
    end
  end

  // decisions in payload order, one a clock
  wire ers_emit = (ers_dec_pos != ers_allowed_pos);
  wire [RING_WIDTH-1:0] ers_dec_index = ers_dec_pos[RING_WIDTH-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_dec_pos <= {POS_WIDTH{1'b0}};
      ers_dec_valid <= 1'b0;
    end else begin
      ers_dec_valid <= ers_emit;
      if (ers_emit) ers_dec_pos <= ers_dec_pos + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ers_emit) begin
      ers_dec_erase <= ring_erase[ers_dec_index];
      ers_dec_ptr <= ring_ptr[ers_dec_index];
      ers_dec_power <= ring_power[ers_dec_index];
      ers_dec_square <= ring_square[ers_dec_index];
      ers_dec_first <= ring_first[ers_dec_index];
      ers_dec_last <= ring_last[ers_dec_index];
    end
  end

endmodule
