module erh_snr_flag (
    clk,
    rst_n,
    cfg_fade_flag,
    snr_block_valid_b,
    snr_block_uw_b,
    snr_block_ci_b,
    snr_block_ci_sq_b,
    snr_block_coh_b,
    snr_block_valid_r,
    snr_block_uw_r,
    snr_block_faded_r,
    uw_pipe,
    uw_sum_pipe,
    uw_fade_level,
    uw_noise,
    snr_m4_mid,
    snr_m4_done,
    snr_m4_power,
    snr_m4_last,
    flg_fade
);

  /* verilator lint_off UNUSEDPARAM */
  // the shared include files define constants for every unit
  `include "erh_defs.vh"
  `include "erh_regmap.vh"
  `include "erh_snr.vh"
  `include "erh_snr_block.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire [ERH_FADE_FLAG_WIDTH-1:0] cfg_fade_flag;
  input wire snr_block_valid_b;
  input wire snr_block_uw_b;
  input wire signed [ERH_SNR_BLOCK_SUM_WIDTH-1:0] snr_block_ci_b;
  input wire [ERH_SNR_BLOCK_SQUARE_WIDTH-1:0] snr_block_ci_sq_b;
  input wire [ERH_SNR_BLOCK_COH_WIDTH-1:0] snr_block_coh_b;
  input wire snr_block_valid_r;
  input wire snr_block_uw_r;
  input wire snr_block_faded_r;
  input wire uw_pipe;
  input wire uw_sum_pipe;
  input wire [ERH_SNR_LEVEL_WIDTH-1:0] uw_fade_level;
  input wire [ERH_SNR_LIMIT_WIDTH-1:0] uw_noise;
  input wire snr_m4_mid;
  input wire snr_m4_done;
  input wire [ERH_SNR_POWER_WIDTH-1:0] snr_m4_power;
  input wire snr_m4_last;

  output reg flg_fade;

  localparam [ERH_SNR_LIMIT_WIDTH-1:0] LIMIT_MAX = {ERH_SNR_LIMIT_WIDTH{1'b1}};

  reg [ERH_FADE_FLAG_WIDTH-1:0] flg_setting;

  // the extra stage only shortens the path from the register file, the fields are taken at the uw below
  always @(posedge clk) flg_setting <= cfg_fade_flag;

  // pilot level and window level of the burst from the uw, products registered before every add
  localparam PART_WIDTH = ERH_FADE_LEVEL_WIDTH / 2;
  localparam PRODUCT_WIDTH = ERH_SNR_BLOCK_COH_WIDTH + PART_WIDTH;
  localparam LEVEL_TOP = ERH_SNR_LEVEL_SHIFT + ERH_SNR_LIMIT_WIDTH;
  localparam SIDE_SHIFT = 3;
  localparam DIRECT_PAD = ERH_SNR_LEVEL_WIDTH - ERH_SNR_LIMIT_WIDTH;

  /* verilator lint_off UNUSEDSIGNAL */
  // the window level keeps the upper bits
  reg [ERH_SNR_THRESHOLD_WIDTH-1:0] flg_level_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ERH_SNR_THRESHOLD_WIDTH-1:0] flg_pilot_threshold;
  reg [PRODUCT_WIDTH-1:0] flg_pilot_part_low;
  reg [PRODUCT_WIDTH-1:0] flg_pilot_part_high;
  reg [PRODUCT_WIDTH-1:0] flg_level_part_low;
  reg [PRODUCT_WIDTH-1:0] flg_level_part_high;
  reg [ERH_SNR_LIMIT_WIDTH-1:0] flg_level;
  reg [ERH_SNR_LIMIT_WIDTH-1:0] flg_side_level;
  reg flg_direct;
  wire [ERH_SNR_LIMIT_WIDTH-1:0] flg_level_next = (|flg_level_full[ERH_SNR_THRESHOLD_WIDTH-1:LEVEL_TOP]) ?
      LIMIT_MAX : flg_level_full[ERH_SNR_LEVEL_SHIFT+:ERH_SNR_LIMIT_WIDTH];
  reg [ERH_FADE_WINDOW_WIDTH-1:0] flg_window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flg_pilot_threshold <= {ERH_SNR_THRESHOLD_WIDTH{1'b0}};
      flg_pilot_part_low <= {PRODUCT_WIDTH{1'b0}};
      flg_pilot_part_high <= {PRODUCT_WIDTH{1'b0}};
      flg_level_part_low <= {PRODUCT_WIDTH{1'b0}};
      flg_level_part_high <= {PRODUCT_WIDTH{1'b0}};
      flg_level_full <= {ERH_SNR_THRESHOLD_WIDTH{1'b0}};
      flg_level <= {ERH_SNR_LIMIT_WIDTH{1'b0}};
      flg_side_level <= {ERH_SNR_LIMIT_WIDTH{1'b0}};
      flg_direct <= 1'b0;
      flg_window <= {ERH_FADE_WINDOW_WIDTH{1'b0}};
    end else begin
      // every field is taken in the same clock, so a write in mid-burst waits for the next burst
      if (snr_block_valid_b && snr_block_uw_b) begin
        flg_window <= flg_setting[ERH_FADE_WINDOW_LSB+:ERH_FADE_WINDOW_WIDTH];
        flg_pilot_part_low <= snr_block_coh_b * flg_setting[ERH_FADE_PILOT_LSB+:PART_WIDTH];
        flg_pilot_part_high <= snr_block_coh_b * flg_setting[ERH_FADE_PILOT_LSB+PART_WIDTH+:PART_WIDTH];
        flg_level_part_low <= snr_block_coh_b * flg_setting[ERH_FADE_WINDOW_LEVEL_LSB+:PART_WIDTH];
        flg_level_part_high <= snr_block_coh_b * flg_setting[ERH_FADE_WINDOW_LEVEL_LSB+PART_WIDTH+:PART_WIDTH];
      end
      if (uw_pipe) begin
        flg_pilot_threshold <= {flg_pilot_part_high, {PART_WIDTH{1'b0}}} + {{PART_WIDTH{1'b0}}, flg_pilot_part_low};
        flg_level_full <= {flg_level_part_high, {PART_WIDTH{1'b0}}} + {{PART_WIDTH{1'b0}}, flg_level_part_low};
      end
      if (uw_sum_pipe) begin
        flg_level <= flg_level_next;
        flg_side_level <= flg_level_next - {{SIDE_SHIFT{1'b0}}, flg_level_next[ERH_SNR_LIMIT_WIDTH-1:SIDE_SHIFT]};
        // above the noise the pilot acceptance test is reliable enough to raise the flag alone
        flg_direct <= uw_fade_level >= {{DIRECT_PAD{1'b0}}, uw_noise};
      end
    end
  end

  // pilot test of the flag, beside the acceptance test
  reg snr_block_low_r;

  always @(posedge clk) begin
    if (snr_block_valid_b) begin
      snr_block_low_r <= !snr_block_uw_b &&
          (snr_block_ci_b <= $signed({ERH_SNR_BLOCK_SUM_WIDTH{1'b0}}) ||
          {snr_block_ci_sq_b, {ERH_SNR_FADE_TEST_SHIFT{1'b0}}} < {{ERH_SNR_FADE_TEST_PAD{1'b0}}, flg_pilot_threshold});
    end
  end

  // a low pilot block confirmed by the power of the payload on both sides of it, or a faded one in a burst
  // whose uw noise lies below the fade level
  localparam OFFSET_WIDTH = $clog2(ERH_PILOT_PERIOD);
  localparam SEGMENT_WIDTH = OFFSET_WIDTH + 1;
  localparam [SEGMENT_WIDTH-1:0] SEGMENT_LENGTH = ERH_PILOT_PERIOD[SEGMENT_WIDTH-1:0];
  localparam WINDOW_PAD = SEGMENT_WIDTH - ERH_FADE_WINDOW_WIDTH;
  localparam FLAG_EXCESS_WIDTH = 33;
  localparam FLAG_SUM_WIDTH = 41;

  // excess power in sixteenths of an lsb squared
  localparam SIXTEENTH_BITS = 4;
  localparam POWER_PAD = FLAG_EXCESS_WIDTH - 1 - ERH_SNR_POWER_WIDTH - SIXTEENTH_BITS;
  localparam NOISE_PAD = FLAG_EXCESS_WIDTH - 1 - ERH_SNR_LIMIT_WIDTH;
  localparam LEVEL_PAD = FLAG_EXCESS_WIDTH - ERH_SNR_LIMIT_WIDTH;

  wire [SEGMENT_WIDTH-1:0] flg_tail_first = SEGMENT_LENGTH - {{WINDOW_PAD{1'b0}}, flg_window};
  wire [SEGMENT_WIDTH-1:0] flg_side_length = {{(WINDOW_PAD - 1) {1'b0}}, flg_window, 1'b0};
  wire [SEGMENT_WIDTH-1:0] flg_before_first = SEGMENT_LENGTH - flg_side_length;
  wire flg_burst_start = snr_block_valid_r && snr_block_uw_r;
  wire flg_pilot_done = snr_block_valid_r && !snr_block_uw_r;

  reg [OFFSET_WIDTH-1:0] flg_offset;
  reg flg_later;
  reg flg_pilot_low;
  reg flg_pilot_new;
  reg flg_valid_a;
  reg flg_last_a;
  reg flg_head_a;
  reg flg_head_end_a;
  reg flg_tail_a;
  reg flg_tail_start_a;
  reg signed [FLAG_EXCESS_WIDTH-2:0] flg_power_excess;
  reg signed [FLAG_EXCESS_WIDTH-1:0] flg_excess_a;
  reg signed [FLAG_SUM_WIDTH-1:0] flg_sum;
  reg flg_before_a;
  reg flg_before_start_a;
  reg flg_segment_end_a;
  reg flg_after_a;
  reg flg_after_start_a;
  reg flg_after_end_a;
  reg signed [FLAG_EXCESS_WIDTH-1:0] flg_side_excess_a;
  reg signed [FLAG_SUM_WIDTH-1:0] flg_before_sum;
  reg signed [FLAG_SUM_WIDTH-1:0] flg_after_sum;
  reg flg_before_open;
  reg flg_after_open;
  reg flg_side_candidate;
  reg flg_before_check;
  reg flg_after_check;
  reg flg_open;
  reg flg_candidate;
  reg flg_check;

  // window position of each payload symbol, counted from the burst's first payload symbol
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flg_offset <= {OFFSET_WIDTH{1'b0}};
      flg_later <= 1'b0;
      flg_valid_a <= 1'b0;
    end else begin
      flg_valid_a <= snr_m4_done;
      if (flg_burst_start) begin
        flg_offset <= {OFFSET_WIDTH{1'b0}};
        flg_later <= 1'b0;
      end else if (snr_m4_done) begin
        flg_offset <= flg_offset + 1'b1;
        if (&flg_offset) flg_later <= 1'b1;
      end
    end
  end

  // power less the noise, then less the window level
  always @(posedge clk) begin
    if (snr_m4_mid) begin
      flg_power_excess <= $signed({{POWER_PAD{1'b0}}, snr_m4_power, {SIXTEENTH_BITS{1'b0}}}) -
          $signed({{NOISE_PAD{1'b0}}, uw_noise});
    end
    if (snr_m4_done) begin
      flg_last_a <= snr_m4_last;
      flg_head_a <= flg_later && ({1'b0, flg_offset} < {{WINDOW_PAD{1'b0}}, flg_window});
      flg_head_end_a <= flg_later && ({1'b0, flg_offset} + 1'b1 == {{WINDOW_PAD{1'b0}}, flg_window});
      flg_tail_a <= {1'b0, flg_offset} >= flg_tail_first;
      flg_tail_start_a <= {1'b0, flg_offset} == flg_tail_first;
      flg_excess_a <= $signed({flg_power_excess[FLAG_EXCESS_WIDTH-2], flg_power_excess}) -
          $signed({{LEVEL_PAD{1'b0}}, flg_level});
      flg_before_a <= {1'b0, flg_offset} >= flg_before_first;
      flg_before_start_a <= {1'b0, flg_offset} == flg_before_first;
      flg_segment_end_a <= &flg_offset;
      flg_after_a <= flg_later && ({1'b0, flg_offset} < flg_side_length);
      flg_after_start_a <= flg_later && (flg_offset == {OFFSET_WIDTH{1'b0}});
      flg_after_end_a <= flg_later && ({1'b0, flg_offset} + 1'b1 == flg_side_length);
      flg_side_excess_a <= $signed({flg_power_excess[FLAG_EXCESS_WIDTH-2], flg_power_excess}) -
          $signed({{LEVEL_PAD{1'b0}}, flg_side_level});
    end
  end

  // windows of twice the length wholly before and wholly after a low pilot block, at seven eighths of the
  // level, which find a fade that starts or ends at the block
  wire signed [FLAG_SUM_WIDTH-1:0] flg_side_wide = {
    {(FLAG_SUM_WIDTH - FLAG_EXCESS_WIDTH) {flg_side_excess_a[FLAG_EXCESS_WIDTH-1]}}, flg_side_excess_a
  };
  wire flg_before_open_now = flg_before_start_a && flg_pilot_new && (flg_window != {ERH_FADE_WINDOW_WIDTH{1'b0}});
  wire flg_before_decide = flg_before_open && flg_segment_end_a;
  wire flg_after_decide = flg_after_open && flg_after_end_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flg_before_sum <= {FLAG_SUM_WIDTH{1'b0}};
      flg_after_sum <= {FLAG_SUM_WIDTH{1'b0}};
      flg_before_open <= 1'b0;
      flg_after_open <= 1'b0;
      flg_side_candidate <= 1'b0;
      flg_before_check <= 1'b0;
      flg_after_check <= 1'b0;
    end else if (flg_burst_start) begin
      flg_before_sum <= {FLAG_SUM_WIDTH{1'b0}};
      flg_after_sum <= {FLAG_SUM_WIDTH{1'b0}};
      flg_before_open <= 1'b0;
      flg_after_open <= 1'b0;
      flg_side_candidate <= 1'b0;
      flg_before_check <= 1'b0;
      flg_after_check <= 1'b0;
    end else begin
      flg_before_check <= flg_valid_a && flg_before_decide && flg_side_candidate;
      flg_after_check <= flg_valid_a && flg_after_decide && flg_side_candidate;
      if (flg_valid_a) begin
        if (flg_before_start_a) begin
          flg_before_sum <= flg_side_wide;
        end else if (flg_before_a) begin
          flg_before_sum <= flg_before_sum + flg_side_wide;
        end
        if (flg_after_start_a) begin
          flg_after_sum <= flg_side_wide;
        end else if (flg_after_a) begin
          flg_after_sum <= flg_after_sum + flg_side_wide;
        end
        if (flg_before_open_now) begin
          flg_before_open <= 1'b1;
          flg_side_candidate <= flg_pilot_low;
        end else if (flg_before_decide) begin
          flg_before_open <= 1'b0;
        end
        if (flg_before_decide) begin
          flg_after_open <= 1'b1;
        end else if (flg_after_decide) begin
          flg_after_open <= 1'b0;
        end
      end
    end
  end

  wire signed [FLAG_SUM_WIDTH-1:0] flg_excess_wide = {
    {(FLAG_SUM_WIDTH - FLAG_EXCESS_WIDTH) {flg_excess_a[FLAG_EXCESS_WIDTH-1]}}, flg_excess_a
  };
  wire signed [FLAG_SUM_WIDTH-1:0] flg_sum_next = (flg_head_a || flg_tail_a) ?
      (flg_tail_start_a ? flg_excess_wide : flg_sum + flg_excess_wide) : flg_sum;
  // a segment's last symbols precede a pilot block on air only if that block has come, so the tail after
  // the last block opens no window
  wire flg_tail_open = flg_tail_start_a && flg_pilot_new;
  wire flg_candidate_now = flg_tail_open ? flg_pilot_low : flg_candidate;
  wire flg_decide = (flg_open || flg_tail_open) && (flg_head_end_a || flg_last_a);

  // the flag holds until the next burst's uw, which is long after the snapshot at the burst's last symbol
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flg_pilot_low <= 1'b0;
      flg_pilot_new <= 1'b0;
      flg_sum <= {FLAG_SUM_WIDTH{1'b0}};
      flg_open <= 1'b0;
      flg_candidate <= 1'b0;
      flg_check <= 1'b0;
      flg_fade <= 1'b0;
    end else if (flg_burst_start) begin
      flg_pilot_low <= 1'b0;
      flg_pilot_new <= 1'b0;
      flg_sum <= {FLAG_SUM_WIDTH{1'b0}};
      flg_open <= 1'b0;
      flg_candidate <= 1'b0;
      flg_check <= 1'b0;
      flg_fade <= 1'b0;
    end else begin
      if (flg_pilot_done) begin
        flg_pilot_low <= snr_block_low_r;
        flg_pilot_new <= 1'b1;
        if (flg_window == {ERH_FADE_WINDOW_WIDTH{1'b0}} && snr_block_low_r) flg_fade <= 1'b1;
        if (flg_direct && snr_block_faded_r) flg_fade <= 1'b1;
      end
      // the sign of the window sum is read a clock after the sum, which the next symbol leaves alone
      flg_check <= flg_valid_a && flg_decide && flg_candidate_now;
      if (flg_check && flg_sum[FLAG_SUM_WIDTH-1]) flg_fade <= 1'b1;
      if (flg_before_check && flg_before_sum[FLAG_SUM_WIDTH-1]) flg_fade <= 1'b1;
      if (flg_after_check && flg_after_sum[FLAG_SUM_WIDTH-1]) flg_fade <= 1'b1;
      if (flg_valid_a) begin
        flg_sum <= flg_sum_next;
        flg_candidate <= flg_candidate_now;
        flg_open <= (flg_open || flg_tail_open) && !flg_decide;
        if (flg_tail_start_a) flg_pilot_new <= 1'b0;
      end
    end
  end

endmodule
