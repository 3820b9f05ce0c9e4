module erh_sync_timing_loop (
    clk,
    rst_n,
    cfg_sync_timing_s0,
    tim_start_s0,
    tim_log,
    tim_far_valid,
    tim_far_strobe,
    tim_sym_valid,
    tim_y_i_s8,
    tim_y_q_s8,
    tim_interp_issue,
    tim_interp_strobe,
    tim_interp_symbol,
    tim_w_now
);

  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IW = ERH_SYNC_INDEX_WIDTH;
  localparam SHIFT_WIDTH = 5;
  localparam KP_LSB = 0;
  localparam KI_LSB = 8;
  localparam TED_WIDTH = 24;
  localparam TED_WIDE_WIDTH = 48;
  localparam LOOP_WIDTH = 36;
  localparam STEP_WIDTH = 20;
  // a uw energy of 2^19 leaves the gardner error unscaled
  localparam [ERH_SYNC_LOG_WIDTH-1:0] NORM_LOG = 19;
  localparam YW = 14;
  localparam FRAC_WIDTH = 20;
  localparam signed [LOOP_WIDTH-1:0] STEP_LIMIT = 262144;

  input wire clk;
  input wire rst_n;
  // bits 7:5 and 15:13 of the timing gain register are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ERH_SYNC_TIMING_WIDTH-1:0] cfg_sync_timing_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tim_start_s0;
  input wire [ERH_SYNC_LOG_WIDTH-1:0] tim_log;
  input wire tim_far_valid;
  input wire tim_far_strobe;
  input wire tim_sym_valid;
  input wire [YW-1:0] tim_y_i_s8;
  input wire [YW-1:0] tim_y_q_s8;
  input wire tim_interp_issue;
  input wire tim_interp_strobe;
  input wire [IW-1:0] tim_interp_symbol;
  output wire [FRAC_WIDTH+1:0] tim_w_now;

  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [     LOOP_WIDTH-1:0] tim_step_adjust;
  /* verilator lint_on UNUSEDSIGNAL */

  // corrections wait until the symbol three later, so the loop lag is counted in symbols
  localparam W_QUEUE_DEPTH = 3;
  localparam [IW-1:0] W_LAG = 3;
  reg signed  [                STEP_WIDTH-1:0] tim_w_queue        [0:W_QUEUE_DEPTH-1];
  reg         [                           1:0] tim_w_count;
  wire                                         tim_w_push;
  wire                                         tim_w_pop;
  wire                                         tim_w_due;
  wire signed [                STEP_WIDTH-1:0] tim_w_new;
  wire signed [                LOOP_WIDTH-1:0] tim_w_head;
  wire        [                           1:0] tim_w_slot;

  // gardner detector, error = Re{mid * conj(previous - current)}
  reg                                  tim_have_prev;
  reg signed  [                YW-1:0] tim_prev_i;
  reg signed  [                YW-1:0] tim_prev_q;
  reg signed  [                YW-1:0] tim_mid_i;
  reg signed  [                YW-1:0] tim_mid_q;
  reg                                  tim_ted_valid_g1;
  reg signed  [                2*YW:0] tim_ted_i_g1;
  reg signed  [                2*YW:0] tim_ted_q_g1;
  reg                                  tim_ted_valid_g2;
  reg signed  [              2*YW+1:0] tim_ted_g2;
  reg                                  tim_ted_valid_g3;
  reg signed  [         TED_WIDTH-1:0] tim_ted_g3;
  reg signed  [        LOOP_WIDTH-1:0] tim_integral;

  wire signed [                  YW:0] tim_diff_i;
  wire signed [                  YW:0] tim_diff_q;
  reg                                  tim_norm_right;
  reg         [ERH_SYNC_LOG_WIDTH-1:0] tim_norm_down_r;
  reg         [ERH_SYNC_LOG_WIDTH-1:0] tim_norm_up_r;
  wire        [ERH_SYNC_LOG_WIDTH-1:0] tim_norm_down;
  wire        [ERH_SYNC_LOG_WIDTH-1:0] tim_norm_up;
  wire signed [    TED_WIDE_WIDTH-1:0] tim_ted_wide;
  wire signed [    TED_WIDE_WIDTH-1:0] tim_ted_scaled;
  wire signed [         TED_WIDTH-1:0] tim_ted_sat;
  wire                                 tim_ki_round;
  wire                                 tim_kp_round;
  wire signed [        LOOP_WIDTH-1:0] tim_ted_fine;
  wire signed [        LOOP_WIDTH-1:0] tim_integral_next;
  wire signed [        LOOP_WIDTH-1:0] tim_adjust_next;

  reg         [       SHIFT_WIDTH-1:0] tim_kp_shift;
  reg         [       SHIFT_WIDTH-1:0] tim_ki_shift;

  // the loop gains are taken at the burst start, as the register map promises
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_kp_shift <= {SHIFT_WIDTH{1'b0}};
      tim_ki_shift <= {SHIFT_WIDTH{1'b0}};
    end else if (tim_start_s0) begin
      tim_kp_shift <= cfg_sync_timing_s0[KP_LSB+:SHIFT_WIDTH];
      tim_ki_shift <= cfg_sync_timing_s0[KI_LSB+:SHIFT_WIDTH];
    end
  end
  assign tim_diff_i = {tim_prev_i[YW-1], tim_prev_i} - {tim_y_i_s8[YW-1], tim_y_i_s8};
  assign tim_diff_q = {tim_prev_q[YW-1], tim_prev_q} - {tim_y_q_s8[YW-1], tim_y_q_s8};

  // normalize by the UW energy so that the loop gain does not follow the signal level
  assign tim_norm_down = tim_log - NORM_LOG;
  assign tim_norm_up = NORM_LOG - tim_log;
  assign tim_ted_wide = {{(TED_WIDE_WIDTH - 2 * YW - 2) {tim_ted_g2[2*YW+1]}}, tim_ted_g2};
  assign tim_ted_scaled = tim_norm_right ? (tim_ted_wide >>> tim_norm_down_r) : (tim_ted_wide <<< tim_norm_up_r);

  // the shift is fixed for a burst, so it is decoded a clock after the energy log is taken
  always @(posedge clk) begin
    tim_norm_right  <= (tim_log > NORM_LOG);
    tim_norm_down_r <= tim_norm_down;
    tim_norm_up_r   <= tim_norm_up;
  end
  assign tim_ted_sat = (tim_ted_scaled > 48'sd8388607) ? 24'sd8388607 :
                       (tim_ted_scaled < -48'sd8388608) ? -24'sd8388608 : tim_ted_scaled[TED_WIDTH-1:0];
  assign tim_ted_fine = {{2{tim_ted_g3[TED_WIDTH-1]}}, tim_ted_g3, {(LOOP_WIDTH - TED_WIDTH - 2) {1'b0}}};
  // both gains round to nearest, because a floor would feed half an LSB of bias into the integrator every symbol
  assign tim_ki_round = (tim_ki_shift != 5'd0) && tim_ted_fine[{1'b0, tim_ki_shift-5'd1}];
  assign tim_kp_round = (tim_kp_shift != 5'd0) && tim_ted_fine[{1'b0, tim_kp_shift-5'd1}];
  assign tim_integral_next = tim_integral + (tim_ted_fine >>> tim_ki_shift) + $signed(
      {{(LOOP_WIDTH - 1) {1'b0}}, tim_ki_round}
  );
  assign tim_adjust_next = (tim_ted_fine >>> tim_kp_shift) + $signed(
      {{(LOOP_WIDTH - 1) {1'b0}}, tim_kp_round}
  ) + tim_integral;

  assign tim_w_new = (tim_adjust_next > STEP_LIMIT) ? STEP_LIMIT[STEP_WIDTH-1:0] :
                     (tim_adjust_next < -STEP_LIMIT) ? -STEP_LIMIT[STEP_WIDTH-1:0] : tim_adjust_next[STEP_WIDTH-1:0];
  assign tim_w_push = tim_ted_valid_g3;
  // the select comes from the interpolant count alone, to keep the issue decision out of the step adder
  assign tim_w_due = tim_interp_strobe && (tim_interp_symbol > W_LAG);
  assign tim_w_pop = tim_interp_issue && tim_w_due;
  assign tim_w_head = {{(LOOP_WIDTH - STEP_WIDTH) {tim_w_queue[0][STEP_WIDTH-1]}}, tim_w_queue[0]};
  assign tim_w_now = tim_w_due ? tim_w_head[FRAC_WIDTH+1:0] : tim_step_adjust[FRAC_WIDTH+1:0];
  assign tim_w_slot = tim_w_count - {1'b0, tim_w_pop};

  integer w_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_w_count <= 2'd0;
      for (w_index = 0; w_index < W_QUEUE_DEPTH; w_index = w_index + 1) begin
        tim_w_queue[w_index] <= {STEP_WIDTH{1'b0}};
      end
    end else if (tim_start_s0) begin
      tim_w_count <= 2'd0;
    end else begin
      if (tim_w_pop) begin
        tim_w_queue[0] <= tim_w_queue[1];
        tim_w_queue[1] <= tim_w_queue[2];
      end
      if (tim_w_push) begin
        case (tim_w_slot)
          2'd0: tim_w_queue[0] <= tim_w_new;
          2'd1: tim_w_queue[1] <= tim_w_new;
          default: tim_w_queue[2] <= tim_w_new;
        endcase
      end
      tim_w_count <= tim_w_count + {1'b0, tim_w_push} - {1'b0, tim_w_pop};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_have_prev <= 1'b0;
      tim_ted_valid_g1 <= 1'b0;
      tim_ted_valid_g2 <= 1'b0;
      tim_ted_valid_g3 <= 1'b0;
      tim_integral <= {LOOP_WIDTH{1'b0}};
      tim_step_adjust <= {LOOP_WIDTH{1'b0}};
    end else begin
      tim_ted_valid_g1 <= tim_sym_valid && tim_have_prev;
      tim_ted_valid_g2 <= tim_ted_valid_g1;
      tim_ted_valid_g3 <= tim_ted_valid_g2;
      if (tim_start_s0) begin
        tim_have_prev <= 1'b0;
        tim_integral <= {LOOP_WIDTH{1'b0}};
        tim_step_adjust <= {LOOP_WIDTH{1'b0}};
      end else begin
        if (tim_sym_valid) begin
          tim_have_prev <= 1'b1;
        end
        if (tim_ted_valid_g3) begin
          tim_integral <= (tim_integral_next > STEP_LIMIT) ? STEP_LIMIT :
                          (tim_integral_next < -STEP_LIMIT) ? -STEP_LIMIT : tim_integral_next;
        end
        if (tim_w_pop) begin
          tim_step_adjust <= tim_w_head;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (tim_far_valid) begin
      if (tim_far_strobe) begin
        tim_prev_i <= tim_y_i_s8;
        tim_prev_q <= tim_y_q_s8;
      end else begin
        tim_mid_i <= tim_y_i_s8;
        tim_mid_q <= tim_y_q_s8;
      end
    end
    tim_ted_i_g1 <= tim_mid_i * tim_diff_i;
    tim_ted_q_g1 <= tim_mid_q * tim_diff_q;
    tim_ted_g2   <= {tim_ted_i_g1[2*YW], tim_ted_i_g1} + {tim_ted_q_g1[2*YW], tim_ted_q_g1};
    tim_ted_g3   <= tim_ted_sat;
  end

endmodule
