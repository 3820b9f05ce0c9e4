module erh_sync_prepass (
    clk,
    rst_n,
    pre_start,
    pre_cancel,
    pre_uw_time,
    pre_write_end,
    pre_grant,
    pre_read,
    pre_read_addr,
    pre_read_data,
    pre_done,
    pre_offset,
    pre_energy_log
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_air.vh"
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire pre_start;
  input wire pre_cancel;
  input wire [ERH_TIME_WIDTH-1:0] pre_uw_time;
  input wire [ERH_TIME_WIDTH-1:0] pre_write_end;
  input wire pre_grant;
  output wire pre_read;
  output wire [ERH_SYNC_SAMPLE_ADDR_WIDTH-1:0] pre_read_addr;
  input wire [2*ERH_MF_WIDTH-1:0] pre_read_data;
  output reg pre_done;
  output reg [ERH_SYNC_OFFSET_WIDTH-1:0] pre_offset;
  output reg [ERH_SYNC_LOG_WIDTH-1:0] pre_energy_log;

  // samples t0 - 1 to t0 + 128 cover the UW at whole-sample offsets -1 to +2
  localparam PRE_SAMPLES = 130;
  localparam PHASES = 4;
  localparam ENERGY_WIDTH = 36;
  localparam SEGMENT_WIDTH = 15;

  localparam STATE_WIDTH = 4;
  localparam [STATE_WIDTH-1:0] PRE_IDLE = 4'd0;
  localparam [STATE_WIDTH-1:0] PRE_READ = 4'd1;
  localparam [STATE_WIDTH-1:0] PRE_DRAIN = 4'd2;
  localparam [STATE_WIDTH-1:0] PRE_PICK = 4'd3;
  localparam [STATE_WIDTH-1:0] PRE_FIT = 4'd4;
  localparam [STATE_WIDTH-1:0] PRE_NORM = 4'd5;
  localparam [STATE_WIDTH-1:0] PRE_SHIFT = 4'd6;
  localparam [STATE_WIDTH-1:0] PRE_RECIP = 4'd7;
  localparam [STATE_WIDTH-1:0] PRE_MULT = 4'd8;
  localparam [STATE_WIDTH-1:0] PRE_FINISH = 4'd9;
  localparam [STATE_WIDTH-1:0] PRE_DECODE = 4'd10;
  localparam [STATE_WIDTH-1:0] PRE_COARSE = 4'd11;
  localparam [STATE_WIDTH-1:0] PRE_PAIR = 4'd12;

  // entry i is round(2^31 / ((32 + i + 0.5) * 2^10)), the reciprocal of a normalized divisor
  function [16:0] pre_recip;
    input [4:0] index;
    begin
      case (index)
        5'd0: pre_recip = 17'd64528;
        5'd1: pre_recip = 17'd62602;
        5'd2: pre_recip = 17'd60787;
        5'd3: pre_recip = 17'd59075;
        5'd4: pre_recip = 17'd57456;
        5'd5: pre_recip = 17'd55924;
        5'd6: pre_recip = 17'd54471;
        5'd7: pre_recip = 17'd53092;
        5'd8: pre_recip = 17'd51782;
        5'd9: pre_recip = 17'd50534;
        5'd10: pre_recip = 17'd49345;
        5'd11: pre_recip = 17'd48210;
        5'd12: pre_recip = 17'd47127;
        5'd13: pre_recip = 17'd46091;
        5'd14: pre_recip = 17'd45100;
        5'd15: pre_recip = 17'd44151;
        5'd16: pre_recip = 17'd43240;
        5'd17: pre_recip = 17'd42367;
        5'd18: pre_recip = 17'd41528;
        5'd19: pre_recip = 17'd40721;
        5'd20: pre_recip = 17'd39946;
        5'd21: pre_recip = 17'd39199;
        5'd22: pre_recip = 17'd38480;
        5'd23: pre_recip = 17'd37787;
        5'd24: pre_recip = 17'd37118;
        5'd25: pre_recip = 17'd36472;
        5'd26: pre_recip = 17'd35849;
        5'd27: pre_recip = 17'd35246;
        5'd28: pre_recip = 17'd34664;
        5'd29: pre_recip = 17'd34100;
        5'd30: pre_recip = 17'd33554;
        default: pre_recip = 17'd33026;
      endcase
    end
  endfunction

  function [5:0] pre_leading_one;
    input [ENERGY_WIDTH+1:0] value;
    integer bit_index;
    begin
      pre_leading_one = 6'd0;
      for (bit_index = 0; bit_index < ENERGY_WIDTH + 2; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          pre_leading_one = bit_index[5:0];
        end
      end
    end
  endfunction

  reg  [STATE_WIDTH-1:0] pre_state;
  reg  [           31:0] pre_t0;
  reg  [            7:0] pre_issue_count;
  reg  [            7:0] pre_issue_index;
  reg                    pre_data_valid_s1;
  reg  [            7:0] pre_data_index_s1;
  reg  [            3:0] pre_drain_count;

  // read issue
  wire [           31:0] pre_issue_time;
  wire [           31:0] pre_issue_ahead;
  wire                   pre_issue_ready;

  assign pre_issue_time = pre_t0 - 32'd1 + {24'd0, pre_issue_index};
  assign pre_issue_ahead = pre_write_end - pre_issue_time;
  assign pre_issue_ready = (pre_state == PRE_READ) && (pre_issue_count < PRE_SAMPLES) &&
                           (pre_issue_ahead != 32'd0) && !pre_issue_ahead[31];
  assign pre_read = pre_issue_ready & pre_grant;
  assign pre_read_addr = pre_issue_time[11:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_data_valid_s1 <= 1'b0;
      pre_data_index_s1 <= 8'd0;
    end else begin
      pre_data_valid_s1 <= pre_read;
      pre_data_index_s1 <= pre_issue_index;
    end
  end

  // segment accumulation, two phases per sample
  wire signed [ERH_SAMPLE_WIDTH-1:0] pre_x_i;
  wire signed [ERH_SAMPLE_WIDTH-1:0] pre_x_q;
  reg signed  [   SEGMENT_WIDTH-1:0] pre_segment_i      [0:PHASES-1];
  reg signed  [   SEGMENT_WIDTH-1:0] pre_segment_q      [0:PHASES-1];
  reg                                pre_flush_valid_s2;
  reg signed  [   SEGMENT_WIDTH-1:0] pre_flush_i_s2;
  reg signed  [   SEGMENT_WIDTH-1:0] pre_flush_q_s2;
  reg         [                 1:0] pre_flush_phase_s2;

  wire signed [   SEGMENT_WIDTH-1:0] pre_x_i_wide;
  wire signed [   SEGMENT_WIDTH-1:0] pre_x_q_wide;

  assign pre_x_i_wide = {{(SEGMENT_WIDTH - ERH_SAMPLE_WIDTH) {pre_x_i[ERH_SAMPLE_WIDTH-1]}}, pre_x_i};
  assign pre_x_q_wide = {{(SEGMENT_WIDTH - ERH_SAMPLE_WIDTH) {pre_x_q[ERH_SAMPLE_WIDTH-1]}}, pre_x_q};
  assign pre_x_i = pre_read_data[ERH_SAMPLE_WIDTH-1:0];
  assign pre_x_q = pre_read_data[2*ERH_SAMPLE_WIDTH-1:ERH_SAMPLE_WIDTH];

  genvar phase;
  generate
    for (phase = 0; phase < PHASES; phase = phase + 1) begin : g_phase
      wire        [              8:0] offset;
      wire                            in_phase;
      wire        [              5:0] symbol;
      wire                            bit_i;
      wire                            bit_q;
      wire signed [SEGMENT_WIDTH-1:0] term_i;
      wire signed [SEGMENT_WIDTH-1:0] term_q;
      wire signed [SEGMENT_WIDTH-1:0] sum_i;
      wire signed [SEGMENT_WIDTH-1:0] sum_q;
      wire                            flush;

      assign offset = {1'b0, pre_data_index_s1} - phase;
      assign in_phase = pre_data_valid_s1 && !offset[8] && !offset[0] && !offset[7];
      assign symbol = offset[6:1];

      // x times conj(c) with c = (1 - 2 bit_i) + j (1 - 2 bit_q)
      assign bit_i = ERH_UW_BITS[{symbol[5:0], 1'b0}];
      assign bit_q = ERH_UW_BITS[{symbol[5:0], 1'b1}];
      assign term_i = (bit_i ? -pre_x_i_wide : pre_x_i_wide) + (bit_q ? -pre_x_q_wide : pre_x_q_wide);
      assign term_q = (bit_i ? -pre_x_q_wide : pre_x_q_wide) - (bit_q ? -pre_x_i_wide : pre_x_i_wide);
      assign sum_i = pre_segment_i[phase] + term_i;
      assign sum_q = pre_segment_q[phase] + term_q;
      assign flush = in_phase && (symbol[1:0] == 2'd3);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pre_segment_i[phase] <= {SEGMENT_WIDTH{1'b0}};
          pre_segment_q[phase] <= {SEGMENT_WIDTH{1'b0}};
        end else if (pre_start) begin
          pre_segment_i[phase] <= {SEGMENT_WIDTH{1'b0}};
          pre_segment_q[phase] <= {SEGMENT_WIDTH{1'b0}};
        end else if (flush) begin
          pre_segment_i[phase] <= {SEGMENT_WIDTH{1'b0}};
          pre_segment_q[phase] <= {SEGMENT_WIDTH{1'b0}};
        end else if (in_phase) begin
          pre_segment_i[phase] <= sum_i;
          pre_segment_q[phase] <= sum_q;
        end
      end
    end
  endgenerate

  // at most one phase closes a segment per sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_flush_valid_s2 <= 1'b0;
      pre_flush_phase_s2 <= 2'd0;
      pre_flush_i_s2 <= {SEGMENT_WIDTH{1'b0}};
      pre_flush_q_s2 <= {SEGMENT_WIDTH{1'b0}};
    end else begin
      pre_flush_valid_s2 <= g_phase[0].flush | g_phase[1].flush | g_phase[2].flush | g_phase[3].flush;
      if (g_phase[0].flush) begin
        pre_flush_phase_s2 <= 2'd0;
        pre_flush_i_s2 <= g_phase[0].sum_i;
        pre_flush_q_s2 <= g_phase[0].sum_q;
      end else if (g_phase[1].flush) begin
        pre_flush_phase_s2 <= 2'd1;
        pre_flush_i_s2 <= g_phase[1].sum_i;
        pre_flush_q_s2 <= g_phase[1].sum_q;
      end else if (g_phase[2].flush) begin
        pre_flush_phase_s2 <= 2'd2;
        pre_flush_i_s2 <= g_phase[2].sum_i;
        pre_flush_q_s2 <= g_phase[2].sum_q;
      end else begin
        pre_flush_phase_s2 <= 2'd3;
        pre_flush_i_s2 <= g_phase[3].sum_i;
        pre_flush_q_s2 <= g_phase[3].sum_q;
      end
    end
  end

  // segment energy
  reg                       pre_square_valid_s3;
  reg [                1:0] pre_square_phase_s3;
  reg [2*SEGMENT_WIDTH-1:0] pre_square_i_s3;
  reg [2*SEGMENT_WIDTH-1:0] pre_square_q_s3;
  reg [   ENERGY_WIDTH-1:0] pre_energy          [0:PHASES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_square_valid_s3 <= 1'b0;
      pre_square_phase_s3 <= 2'd0;
      pre_square_i_s3 <= {2 * SEGMENT_WIDTH{1'b0}};
      pre_square_q_s3 <= {2 * SEGMENT_WIDTH{1'b0}};
    end else begin
      pre_square_valid_s3 <= pre_flush_valid_s2;
      pre_square_phase_s3 <= pre_flush_phase_s2;
      pre_square_i_s3 <= pre_flush_i_s2 * pre_flush_i_s2;
      pre_square_q_s3 <= pre_flush_q_s2 * pre_flush_q_s2;
    end
  end

  integer energy_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (energy_index = 0; energy_index < PHASES; energy_index = energy_index + 1) begin
        pre_energy[energy_index] <= {ENERGY_WIDTH{1'b0}};
      end
    end else if (pre_start) begin
      for (energy_index = 0; energy_index < PHASES; energy_index = energy_index + 1) begin
        pre_energy[energy_index] <= {ENERGY_WIDTH{1'b0}};
      end
    end else if (pre_square_valid_s3) begin
      pre_energy[pre_square_phase_s3] <= pre_energy[pre_square_phase_s3] +
                                         {{(ENERGY_WIDTH - 2 * SEGMENT_WIDTH) {1'b0}}, pre_square_i_s3} +
                                         {{(ENERGY_WIDTH - 2 * SEGMENT_WIDTH) {1'b0}}, pre_square_q_s3};
    end
  end

  // peak and a triangle through the centre and its neighbours
  reg         [              1:0] pre_pair_low;
  reg         [              1:0] pre_pair_high;
  reg         [ ENERGY_WIDTH-1:0] pre_pair_low_energy;
  reg         [ ENERGY_WIDTH-1:0] pre_pair_high_energy;
  reg         [              1:0] pre_best;
  reg         [              1:0] pre_centre;
  reg signed  [ ENERGY_WIDTH+1:0] pre_num;
  reg signed  [ ENERGY_WIDTH+1:0] pre_den;
  reg         [              5:0] pre_den_log;
  reg signed  [             17:0] pre_num_norm;
  // only the table index and the top product bits are needed
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [             15:0] pre_den_norm;
  reg signed  [             34:0] pre_product;
  wire signed [ ENERGY_WIDTH+1:0] pre_den_shifted;
  reg                             pre_shift_right;
  reg         [              5:0] pre_shift_amount;
  reg signed  [ ENERGY_WIDTH+1:0] pre_den_coarse;
  reg signed  [ENERGY_WIDTH+16:0] pre_num_coarse;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [             16:0] pre_recip_value;

  wire        [ ENERGY_WIDTH-1:0] pre_energy_low;
  wire        [ ENERGY_WIDTH-1:0] pre_energy_mid;
  wire        [ ENERGY_WIDTH-1:0] pre_energy_high;
  wire        [ ENERGY_WIDTH-1:0] pre_energy_floor;
  wire        [              1:0] pre_best_low;
  wire        [              1:0] pre_best_high;
  wire signed [             14:0] pre_delta;
  wire signed [             14:0] pre_delta_clipped;
  wire        [              5:0] pre_shift_down;
  wire        [              5:0] pre_shift_up;
  wire signed [ENERGY_WIDTH+16:0] pre_num_wide;
  wire signed [ENERGY_WIDTH+16:0] pre_num_shifted;
  wire signed [             17:0] pre_num_saturated;
  wire        [              5:0] pre_best_log;

  assign pre_best_low = (pre_energy[1] > pre_energy[0]) ? 2'd1 : 2'd0;
  assign pre_best_high = (pre_energy[3] > pre_energy[2]) ? 2'd3 : 2'd2;
  assign pre_energy_low = pre_energy[pre_centre-2'd1];
  assign pre_energy_mid = pre_energy[pre_centre];
  assign pre_energy_high = pre_energy[pre_centre+2'd1];
  assign pre_energy_floor = (pre_energy_low < pre_energy_high) ? pre_energy_low : pre_energy_high;
  assign pre_delta = pre_product[34:20];
  assign pre_delta_clipped = (pre_delta > 15'sd4096) ? 15'sd4096 : (pre_delta < -15'sd4096) ? -15'sd4096 : pre_delta;
  assign pre_shift_down = pre_den_log - 6'd15;
  assign pre_shift_up = 6'd15 - pre_den_log;
  // the normalizing shift is split into multiples of eight and a remainder, a clock apart
  assign pre_den_shifted = pre_shift_right ? (pre_den_coarse >>> pre_shift_amount[2:0]) :
                                             (pre_den_coarse <<< pre_shift_amount[2:0]);
  // widened by the largest up shift, so a numerator far above a small divisor saturates instead of wrapping
  assign pre_num_wide = {{15{pre_num[ENERGY_WIDTH+1]}}, pre_num};
  assign pre_num_shifted = pre_shift_right ? (pre_num_coarse >>> pre_shift_amount[2:0]) :
                                             (pre_num_coarse <<< pre_shift_amount[2:0]);

  // the numerator can exceed the divisor when the centre is not the peak, the offset is clipped later anyway
  assign pre_num_saturated = (pre_num_shifted > 53'sd131071) ? 18'sd131071 :
                             (pre_num_shifted < -53'sd131072) ? -18'sd131072 : pre_num_shifted[17:0];
  assign pre_best_log = pre_leading_one({2'b00, pre_energy[pre_best]});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_state <= PRE_IDLE;
      pre_t0 <= 32'd0;
      pre_issue_count <= 8'd0;
      pre_issue_index <= 8'd0;
      pre_drain_count <= 4'd0;
      pre_best <= 2'd0;
      pre_centre <= 2'd1;
      pre_pair_low <= 2'd0;
      pre_pair_high <= 2'd0;
      pre_pair_low_energy <= {ENERGY_WIDTH{1'b0}};
      pre_pair_high_energy <= {ENERGY_WIDTH{1'b0}};
      pre_num <= {(ENERGY_WIDTH + 2) {1'b0}};
      pre_den <= {(ENERGY_WIDTH + 2) {1'b0}};
      pre_den_log <= 6'd0;
      pre_shift_right <= 1'b0;
      pre_shift_amount <= 6'd0;
      pre_num_norm <= 18'sd0;
      pre_den_norm <= 16'd0;
      pre_recip_value <= 17'd0;
      pre_product <= 35'sd0;
      pre_done <= 1'b0;
      pre_offset <= 16'd0;
      pre_energy_log <= 6'd0;
    end else begin
      pre_done <= 1'b0;
      if (pre_cancel) begin
        pre_state <= PRE_IDLE;
      end else begin
        case (pre_state)
          PRE_IDLE: begin
            if (pre_start) begin
              pre_t0 <= pre_uw_time;
              pre_issue_count <= 8'd0;
              pre_issue_index <= 8'd0;
              pre_state <= PRE_READ;
            end
          end
          PRE_READ: begin
            if (pre_read) begin
              pre_issue_count <= pre_issue_count + 8'd1;
              pre_issue_index <= pre_issue_index + 8'd1;
            end
            if (pre_issue_count == PRE_SAMPLES) begin
              pre_drain_count <= 4'd0;
              pre_state <= PRE_DRAIN;
            end
          end
          PRE_DRAIN: begin
            pre_drain_count <= pre_drain_count + 4'd1;
            if (pre_drain_count == 4'd5) begin
              pre_state <= PRE_PAIR;
            end
          end
          // the better of each pair first, then the better pair
          PRE_PAIR: begin
            pre_pair_low <= pre_best_low;
            pre_pair_high <= pre_best_high;
            pre_pair_low_energy <= pre_energy[pre_best_low];
            pre_pair_high_energy <= pre_energy[pre_best_high];
            pre_state <= PRE_PICK;
          end
          PRE_PICK: begin
            pre_best <= (pre_pair_high_energy > pre_pair_low_energy) ? pre_pair_high : pre_pair_low;
            if (pre_pair_high_energy > pre_pair_low_energy) begin
              pre_centre <= 2'd2;
            end else begin
              pre_centre <= 2'd1;
            end
            pre_state <= PRE_FIT;
          end
          PRE_FIT: begin
            // the peak is closer to a triangle than a parabola once data and noise add a floor
            pre_num <= $signed({2'b00, pre_energy_high}) - $signed({2'b00, pre_energy_low});
            pre_den <= $signed({2'b00, pre_energy_mid}) - $signed({2'b00, pre_energy_floor});
            pre_energy_log <= pre_best_log;
            pre_state <= PRE_NORM;
          end
          PRE_NORM: begin
            pre_den_log <= pre_leading_one(pre_den);
            pre_state   <= PRE_DECODE;
          end
          PRE_DECODE: begin
            pre_shift_right  <= (pre_den_log > 6'd15);
            pre_shift_amount <= (pre_den_log > 6'd15) ? pre_shift_down : pre_shift_up;
            pre_state        <= PRE_COARSE;
          end
          PRE_COARSE: begin
            pre_den_coarse <= pre_shift_right ? (pre_den >>> {pre_shift_amount[5:3], 3'd0}) :
                                                (pre_den <<< {pre_shift_amount[5:3], 3'd0});
            pre_num_coarse <= pre_shift_right ? (pre_num_wide >>> {pre_shift_amount[5:3], 3'd0}) :
                                                (pre_num_wide <<< {pre_shift_amount[5:3], 3'd0});
            pre_state <= PRE_SHIFT;
          end
          PRE_SHIFT: begin
            pre_den_norm <= pre_den_shifted[15:0];
            pre_num_norm <= pre_num_saturated;
            pre_state <= PRE_RECIP;
          end
          PRE_RECIP: begin
            pre_recip_value <= pre_recip(pre_den_norm[14:10]);
            pre_state <= PRE_MULT;
          end
          PRE_MULT: begin
            pre_product <= pre_num_norm * $signed({1'b0, pre_recip_value});
            pre_state   <= PRE_FINISH;
          end
          default: begin
            // a flat or dipped centre gives no usable fit
            if (pre_den <= 0) begin
              pre_offset <= {2'd0, pre_centre - 2'd1, 12'd0};
            end else begin
              pre_offset <= {2'd0, pre_centre - 2'd1, 12'd0} + {pre_delta_clipped[14], pre_delta_clipped};
            end
            pre_done  <= 1'b1;
            pre_state <= PRE_IDLE;
          end
        endcase
      end
    end
  end

endmodule
