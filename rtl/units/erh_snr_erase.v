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

  parameter DELAY_PTR_WIDTH = 6;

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

  localparam RING_DEPTH = 32;
  localparam RING_WIDTH = 5;
  localparam POS_WIDTH = RING_WIDTH + 1;
  localparam SUM_WIDTH = ERH_SNR_WINDOW_SUM_WIDTH;
  localparam LIMIT_WIDTH = ERH_SNR_ERASE_LIMIT_WIDTH;
  localparam MARGIN_WIDTH = ERH_SNR_REF_MARGIN_WIDTH;
  localparam [15:0] ROOT_WINDOW = 16'd627;
  localparam [15:0] NOISE_BASE = 16'd24576;
  localparam [4:0] WINDOW_LAST = 5'd23;
  localparam [POS_WIDTH-1:0] WINDOW_BACK = 6'd22;
  localparam [RING_WIDTH-1:0] WINDOW_SPAN = 5'd24;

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
  localparam [2:0] THR_IDLE = 3'd0;
  localparam [2:0] THR_PRODUCT = 3'd1;
  localparam [2:0] THR_ROOT = 3'd2;
  localparam [2:0] THR_SCALE = 3'd3;
  localparam [2:0] THR_SIDES = 3'd4;
  localparam [2:0] THR_LIMIT = 3'd5;

  reg [2:0] thr_state;
  reg [5:0] thr_step;
  reg [29:0] thr_noise;
  reg [31:0] thr_signal;
  reg [35:0] thr_mix_digits;
  reg [35:0] thr_noise_digits;
  reg [63:0] thr_radicand;
  reg [45:0] thr_noise_product;
  reg [32:0] thr_remainder;
  reg [31:0] thr_root;
  reg [15:0] thr_scale_digits;
  reg [46:0] thr_scale_product;
  reg [MARGIN_WIDTH-1:0] thr_signal_margin;
  reg thr_enable_next;
  reg signed [LIMIT_WIDTH-1:0] thr_signal_limit;
  reg signed [LIMIT_WIDTH-1:0] thr_noise_limit;
  reg signed [LIMIT_WIDTH-1:0] ers_limit;
  reg ers_enable;

  wire [33:0] thr_mix = {4'd0, ers_uw_noise_s0} + {1'b0, ers_uw_signal_s0, 1'b0};
  wire [15:0] thr_noise_factor = NOISE_BASE + {1'd0, cfg_noise_margin_s0} * ROOT_WINDOW[9:0];
  wire [15:0] thr_signal_factor = {1'd0, thr_signal_margin} * ROOT_WINDOW[9:0];

  // one root bit per clock
  wire [34:0] thr_trial_rem = {thr_remainder, thr_radicand[63:62]};
  wire [34:0] thr_trial = {1'b0, thr_root, 2'b01};
  wire thr_fits = thr_trial_rem >= thr_trial;
  /* verilator lint_off UNUSEDSIGNAL */
  // the remainder never passes twice the root
  wire [34:0] thr_root_rest = thr_trial_rem - thr_trial;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [31:0] thr_mix_part = {2'd0, thr_noise} * {30'd0, thr_mix_digits[35:34]};
  wire [31:0] thr_noise_part = {2'd0, thr_noise} * {30'd0, thr_noise_digits[35:34]};
  wire [33:0] thr_scale_part = {2'd0, thr_root} * {32'd0, thr_scale_digits[15:14]};
  wire [63:0] thr_radicand_next = {thr_radicand[61:0], 2'd0} + {32'd0, thr_mix_part};
  wire [45:0] thr_noise_next = {thr_noise_product[43:0], 2'd0} + {14'd0, thr_noise_part};
  wire [46:0] thr_scale_next = {thr_scale_product[44:0], 2'd0} + {13'd0, thr_scale_part};

  // 24 (e + n) less the signal margin, against the noise margin
  wire [37:0] thr_level = {2'd0, thr_signal, 4'd0} + {3'd0, thr_signal, 3'd0} + {4'd0, thr_noise, 4'd0} +
      {5'd0, thr_noise, 3'd0};
  wire signed [LIMIT_WIDTH-1:0] thr_signal_side = $signed({2'd0, thr_level}) -
      $signed({3'd0, thr_scale_product[46:10]});
  wire signed [LIMIT_WIDTH-1:0] thr_noise_side = $signed({4'd0, thr_noise_product[45:10]});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_state <= THR_IDLE;
      thr_step <= 6'd0;
      thr_noise <= 30'd0;
      thr_signal <= 32'd0;
      thr_mix_digits <= 36'd0;
      thr_noise_digits <= 36'd0;
      thr_radicand <= 64'd0;
      thr_noise_product <= 46'd0;
      thr_remainder <= 33'd0;
      thr_root <= 32'd0;
      thr_scale_digits <= 16'd0;
      thr_scale_product <= 47'd0;
      thr_signal_margin <= {MARGIN_WIDTH{1'b0}};
      thr_enable_next <= 1'b0;
      thr_signal_limit <= {LIMIT_WIDTH{1'b0}};
      thr_noise_limit <= {LIMIT_WIDTH{1'b0}};
      ers_limit <= {LIMIT_WIDTH{1'b0}};
      ers_enable <= 1'b0;
    end else if (ers_uw_done_s0) begin
      thr_state <= THR_PRODUCT;
      thr_step <= 6'd17;
      thr_noise <= ers_uw_noise_s0;
      thr_signal <= ers_uw_signal_s0;
      thr_mix_digits <= {2'd0, thr_mix};
      thr_noise_digits <= {20'd0, thr_noise_factor};
      thr_radicand <= 64'd0;
      thr_noise_product <= 46'd0;
      thr_signal_margin <= cfg_signal_margin_s0;
      thr_enable_next <= cfg_erase_s0;
    end else begin
      case (thr_state)
        THR_PRODUCT: begin
          thr_radicand <= thr_radicand_next;
          thr_noise_product <= thr_noise_next;
          thr_mix_digits <= {thr_mix_digits[33:0], 2'd0};
          thr_noise_digits <= {thr_noise_digits[33:0], 2'd0};
          thr_step <= thr_step - 6'd1;
          if (thr_step == 6'd0) begin
            thr_state <= THR_ROOT;
            thr_step <= 6'd31;
            thr_remainder <= 33'd0;
            thr_root <= 32'd0;
          end
        end
        THR_ROOT: begin
          thr_remainder <= thr_fits ? thr_root_rest[32:0] : thr_trial_rem[32:0];
          thr_root <= {thr_root[30:0], thr_fits};
          thr_radicand <= {thr_radicand[61:0], 2'b00};
          thr_step <= thr_step - 6'd1;
          if (thr_step == 6'd0) begin
            thr_state <= THR_SCALE;
            thr_step <= 6'd7;
            thr_scale_digits <= thr_signal_factor;
            thr_scale_product <= 47'd0;
          end
        end
        THR_SCALE: begin
          thr_scale_product <= thr_scale_next;
          thr_scale_digits <= {thr_scale_digits[13:0], 2'd0};
          thr_step <= thr_step - 6'd1;
          if (thr_step == 6'd0) thr_state <= THR_SIDES;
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
  reg [7:0] ers_seg_pos;
  reg ers_fresh;
  reg ers_first_m;
  reg ers_end_m;
  reg ers_last_m;
  reg [DELAY_PTR_WIDTH:0] ers_ptr_m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_seg_pos <= 8'd0;
      ers_fresh <= 1'b0;
    end else if (ers_valid_s0) begin
      ers_seg_pos <= (ers_first_s0 || !ers_pay_s0) ? 8'd0 : ers_seg_pos + 8'd1;
      if (ers_pay_s0) ers_fresh <= 1'b0;
      else if (ers_first_s0) ers_fresh <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ers_pay_s0) begin
      ers_first_m <= ers_fresh || ers_first_s0;
      ers_end_m <= (ers_seg_pos == 8'd255) || ers_last_s0;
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
  reg [4:0] ers_window_count;
  reg [4:0] ers_seg_count;
  reg ers_seg_closed;

  // an abandoned tail of an aborted burst is overwritten by the next burst
  wire [POS_WIDTH-1:0] ers_in_pos = ers_first_m ? ers_allowed_pos : ers_wr_pos;
  wire [RING_WIDTH-1:0] ers_out_index = ers_in_pos[RING_WIDTH-1:0] - WINDOW_SPAN;
  wire ers_window_full = !ers_first_m && (ers_window_count == WINDOW_LAST + 5'd1);
  wire ers_seg_start = ers_first_m || ers_seg_closed;
  wire [4:0] ers_window_next = ers_first_m ? 5'd1 : ers_window_full ? ers_window_count : ers_window_count + 5'd1;
  wire [4:0] ers_seg_next = ers_seg_start ? 5'd1 :
      (ers_seg_count == WINDOW_LAST + 5'd1) ? ers_seg_count : ers_seg_count + 5'd1;

  // window sum, then the judgement, then the marks
  reg ers_valid_e1;
  reg ers_first_e1;
  reg ers_end_e1;
  reg ers_full_e1;
  reg [4:0] ers_span_e1;
  reg [POS_WIDTH-1:0] ers_pos_e1;
  reg [ERH_SNR_POWER_WIDTH-1:0] ers_in_e1;
  reg [ERH_SNR_POWER_WIDTH-1:0] ers_out_e1;
  reg [SUM_WIDTH-1:0] ers_window_sum;
  reg ers_valid_e2;
  reg ers_end_e2;
  reg ers_full_e2;
  reg [4:0] ers_span_e2;
  reg [POS_WIDTH-1:0] ers_pos_e2;
  reg ers_valid_e3;
  reg ers_fire_e3;
  reg ers_end_e3;
  reg [4:0] ers_span_e3;
  reg [POS_WIDTH-1:0] ers_pos_e3;

  wire [SUM_WIDTH-1:0] ers_sum_next = (ers_first_e1 ? {SUM_WIDTH{1'b0}} : ers_window_sum) +
      {{(SUM_WIDTH - ERH_SNR_POWER_WIDTH - 4) {1'b0}}, ers_in_e1, 4'd0} -
      {{(SUM_WIDTH - ERH_SNR_POWER_WIDTH - 4) {1'b0}}, ers_out_e1, 4'd0};
  wire ers_below = $signed({{(LIMIT_WIDTH - SUM_WIDTH) {1'b0}}, ers_window_sum}) < ers_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_wr_pos <= {POS_WIDTH{1'b0}};
      ers_window_count <= 5'd0;
      ers_seg_count <= 5'd0;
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
      ers_full_e1 <= (ers_window_next == WINDOW_LAST + 5'd1);
      ers_span_e1 <= ers_seg_next - 5'd1;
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
