module erh_sync_phase_jobs (
    clk,
    rst_n,
    ph_start,
    ph_symbols,
    ph_hold_blocks,
    ph_buffer_used,
    ph_const,
    ph_tag,
    ph_sym_valid,
    ph_sym_index,
    ph_sym_i,
    ph_sym_q,
    ph_in_uw,
    ph_track,
    ph_end_valid,
    ph_end_abort,
    ph_rot_valid_r1,
    ph_z_pilot,
    ph_z_final,
    ph_z_index,
    ph_z_i,
    ph_z_q,
    ph_symbol_pipe_busy,
    ph_segment_end,
    ph_uw_done,
    ph_uw_delta,
    ph_uw_mid,
    ph_mag_uw,
    ph_pilot_done,
    ph_angle_pilot,
    ph_pilot_below,
    fq_job_valid,
    fq_job_last,
    fq_job_pilot_start,
    fq_job_payload_start,
    fq_job_slope,
    fq_done,
    fq_loop_phase,
    fq_loop_freq,
    ph_const_r,
    ph_in_pilot,
    ph_pilot_index,
    ph_final_symbol,
    ph_ring_threshold,
    ph_pilot_issue,
    ph_uw_init,
    ph_uw_power,
    ph_uw_level,
    ph_uw_ref,
    ph_pilot_fade,
    ph_pilot_power,
    ph_pilot_job,
    ph_choice_done,
    ph_holding,
    ph_first_pilot,
    ph_pilot_faded,
    ph_choice_start_pulse,
    ph_hold_block_valid,
    ph_phase_jump,
    ph_freq_jump,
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

  localparam YW = ERH_SYNC_INTERP_WIDTH;
  localparam SW = ERH_SYM_WIDTH;
  localparam GW = ERH_SYNC_GAIN_WIDTH;
  localparam AW = ERH_SYNC_BUFFER_ADDR_WIDTH;
  localparam PW = ERH_SYNC_ACC_WIDTH;
  localparam MW = ERH_SYNC_MAG_WIDTH;
  localparam IW = ERH_SYNC_INDEX_WIDTH;
  localparam HW = ERH_SYNC_HOLD_WIDTH;
  localparam ZW = ERH_SYNC_PILOT_INDEX_WIDTH;
  localparam PERIOD_WIDTH = 9;
  localparam INVERSE_WIDTH = 16;
  localparam PRODUCT_WIDTH = PW + 1 + INVERSE_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire ph_start;
  input wire [IW-1:0] ph_symbols;
  input wire [HW-1:0] ph_hold_blocks;
  input wire [ERH_SYNC_BUFFER_USED_WIDTH-1:0] ph_buffer_used;
  input wire [ERH_SYNC_CONST_WIDTH-1:0] ph_const;
  input wire [ERH_SYNC_TAG_WIDTH-1:0] ph_tag;
  input wire ph_sym_valid;
  input wire [IW-1:0] ph_sym_index;
  input wire [YW-1:0] ph_sym_i;
  input wire [YW-1:0] ph_sym_q;
  input wire ph_in_uw;
  input wire ph_track;
  input wire ph_end_valid;
  input wire ph_end_abort;
  input wire ph_rot_valid_r1;
  input wire ph_z_pilot;
  input wire ph_z_final;
  input wire [ZW-1:0] ph_z_index;
  input wire [SW-1:0] ph_z_i;
  input wire [SW-1:0] ph_z_q;
  input wire ph_symbol_pipe_busy;
  input wire ph_segment_end;
  input wire ph_uw_done;
  input wire [PW-1:0] ph_uw_delta;
  input wire [PW-1:0] ph_uw_mid;
  // the ring threshold keeps the upper bits of the uw level
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MW-1:0] ph_mag_uw;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ph_pilot_done;
  input wire [ERH_SYNC_ANGLE_WIDTH-1:0] ph_angle_pilot;
  input wire ph_pilot_below;
  input wire fq_job_valid;
  input wire fq_job_last;
  input wire [PW-1:0] fq_job_pilot_start;
  input wire [PW-1:0] fq_job_payload_start;
  input wire [PW-1:0] fq_job_slope;
  input wire fq_done;
  input wire [PW-1:0] fq_loop_phase;
  input wire [PW-1:0] fq_loop_freq;
  output reg [ERH_SYNC_CONST_WIDTH-1:0] ph_const_r;
  output wire ph_in_pilot;
  output wire [ZW-1:0] ph_pilot_index;
  output wire ph_final_symbol;
  output reg [MW-1:0] ph_ring_threshold;
  output wire ph_pilot_issue;
  output wire ph_uw_init;
  output wire ph_uw_power;
  output wire ph_uw_level;
  output wire ph_uw_ref;
  output wire ph_pilot_fade;
  output wire ph_pilot_power;
  output wire ph_pilot_job;
  output wire ph_choice_done;
  output reg ph_holding;
  output reg ph_first_pilot;
  output reg ph_pilot_faded;
  output reg ph_choice_start_pulse;
  output reg ph_hold_block_valid;
  output wire [PW-1:0] ph_phase_jump;
  output wire [PW-1:0] ph_freq_jump;
  output reg ph_loop_release;
  output wire ph_idle;
  output reg ph_wr_valid;
  output reg [AW-1:0] ph_wr_addr;
  output reg [2*SW-1:0] ph_wr_data;
  output reg ph_job_valid;
  output reg [ERH_SYNC_JOB_WIDTH-1:0] ph_job_data;
  output reg ph_delta_valid;
  output reg [PW-1:0] ph_delta;

  localparam [PERIOD_WIDTH-1:0] PERIOD_LAST = ERH_PILOT_PERIOD + ERH_PILOT_SYMBOLS - 1;
  localparam [AW-1:0] PERIOD_SYMBOLS = ERH_PILOT_PERIOD + ERH_PILOT_SYMBOLS;
  // a hold ends early when another pilot period might not fit into the 2,048 entries
  localparam [ERH_SYNC_BUFFER_USED_WIDTH-1:0] HOLD_ROOM_LIMIT = 12'd1784;
  // round(2^24 / 264), the pilot spacing in symbols, and round(2^24 / 292) from the uw centre to the first pilot
  localparam [INVERSE_WIDTH-1:0] INV_PERIOD = 16'd63550;
  localparam [INVERSE_WIDTH-1:0] INV_FIRST = 16'd57456;
  localparam [IW-1:0] FIRST_PILOT_BURST = ERH_UW_SYMBOLS + ERH_PILOT_PERIOD + ERH_PILOT_SYMBOLS;
  localparam [ERH_SYNC_KIND_WIDTH-1:0] JOB_ABORT = 2'd3;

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

  // job words: kind, address, count, start phase, slope, first, last, tag
  function [ERH_SYNC_JOB_WIDTH-1:0] ph_job;
    input [ERH_SYNC_KIND_WIDTH-1:0] kind;
    input [AW-1:0] addr;
    input [AW-1:0] count;
    input [PW-1:0] start;
    input [PW-1:0] slope;
    input first;
    input last;
    input [ERH_SYNC_TAG_WIDTH-1:0] tag;
    begin
      ph_job = {kind, addr, count, start, slope, first, last, tag};
    end
  endfunction

  reg         [       STATE_WIDTH-1:0] ph_state;
  reg                                  ph_busy;
  reg         [                IW-1:0] ph_last_index;
  reg         [ERH_SYNC_TAG_WIDTH-1:0] ph_tag_r;
  reg         [                AW-1:0] ph_wp;
  reg         [                AW-1:0] ph_segment_start;
  reg         [                AW-1:0] ph_uncovered;
  reg         [      PERIOD_WIDTH-1:0] ph_period;
  reg                                  ph_end_pending;
  reg                                  ph_end_abort_r;
  reg                                  ph_pilot_pending;
  reg                                  ph_final_pending;
  reg                                  ph_loop_ready;
  reg         [                HW-1:0] ph_hold_limit;
  reg         [                HW-1:0] ph_held;
  reg         [                PW-1:0] ph_rest_start;
  reg         [                PW-1:0] ph_rest_slope;
  reg         [                PW-1:0] ph_choice_start;
  reg         [                PW-1:0] ph_choice_slope;
  reg                                  ph_choice_last;
  reg         [                PW-1:0] ph_residual_new;
  // the slope keeps the upper bits of the product
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [     PRODUCT_WIDTH-1:0] ph_slope_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [                PW-1:0] ph_slope;
  reg         [                PW-1:0] ph_segment_phase;

  wire signed [                YW+1:0] ph_y_i_wide;
  wire signed [                YW+1:0] ph_y_q_wide;
  wire signed [                  PW:0] ph_residual_step;
  wire        [                PW-1:0] ph_ahead;
  wire        [     INVERSE_WIDTH-1:0] ph_inverse;
  wire                                 ph_uw_wait;
  wire                                 ph_hold_end;
  wire                                 ph_buffer_write;
  wire        [                AW-1:0] ph_uncovered_take;

  // symbol stage
  assign ph_y_i_wide = {{2{ph_sym_i[YW-1]}}, ph_sym_i};
  assign ph_y_q_wide = {{2{ph_sym_q[YW-1]}}, ph_sym_q};
  assign ph_in_pilot = (ph_period >= ERH_PILOT_PERIOD);
  assign ph_pilot_index = ph_period[ZW-1:0];
  assign ph_final_symbol = (ph_sym_index == ph_last_index);

  // pilot residual and slope
  assign ph_residual_step = {ph_residual_new[PW-1], ph_residual_new};
  // the loop restarts 4.5 symbols past the pilot centre
  assign ph_ahead = {ph_slope[PW-3:0], 2'd0} + {ph_slope[PW-1], ph_slope[PW-1:1]};
  assign ph_inverse = ph_first_pilot ? INV_FIRST : INV_PERIOD;

  // state decodes for the gain stage and the loop
  assign ph_uw_wait = ph_busy && !ph_loop_ready && !ph_start && (ph_uncovered == ERH_UW_SYMBOLS);
  assign ph_pilot_issue = (ph_state == PH_IDLE) && !ph_uw_wait && ph_pilot_pending && !ph_segment_end;
  assign ph_uw_init = (ph_state == PH_UW_INIT);
  assign ph_uw_power = (ph_state == PH_UW_POWER);
  assign ph_uw_level = (ph_state == PH_UW_LEVEL);
  assign ph_uw_ref = (ph_state == PH_UW_REF);
  assign ph_pilot_fade = (ph_state == PH_PILOT_FADE);
  assign ph_pilot_power = (ph_state == PH_PILOT_POWER);
  assign ph_pilot_job = (ph_state == PH_PILOT_JOB);
  assign ph_idle = !ph_busy;

  assign ph_buffer_write = (ph_sym_valid && ph_in_uw) || ph_rot_valid_r1;
  assign ph_uncovered_take = (ph_state == PH_UW_INIT) ? ERH_UW_SYMBOLS[AW-1:0] :
                             ((ph_state == PH_PAYLOAD_JOB) || (ph_state == PH_CHOICE_PAYLOAD)) ? PERIOD_SYMBOLS :
                             ((ph_state == PH_END) && !ph_final_pending) ? ph_uncovered : {AW{1'b0}};
  assign ph_choice_done = (ph_state == PH_CHOICE_WAIT) && fq_done;
  // the pilot correction and the loop start after a hold never come together
  assign ph_phase_jump = (ph_state == PH_PILOT_JOB) ? ph_residual_new + ph_ahead :
                         ph_choice_done ? fq_loop_phase : {PW{1'b0}};
  assign ph_freq_jump = (ph_state == PH_PILOT_JOB) ? ph_slope : ph_choice_done ? fq_loop_freq : {PW{1'b0}};

  // the hold also ends with the burst once a block is in
  assign ph_hold_end = ph_holding && (ph_held != {HW{1'b0}}) && ph_end_pending && !ph_symbol_pipe_busy && !ph_sym_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_state <= PH_IDLE;
      ph_busy <= 1'b0;
      ph_last_index <= {IW{1'b0}};
      ph_const_r <= {ERH_SYNC_CONST_WIDTH{1'b0}};
      ph_tag_r <= {ERH_SYNC_TAG_WIDTH{1'b0}};
      ph_wp <= {AW{1'b0}};
      ph_segment_start <= {AW{1'b0}};
      ph_uncovered <= {AW{1'b0}};
      ph_period <= {PERIOD_WIDTH{1'b0}};
      ph_end_pending <= 1'b0;
      ph_end_abort_r <= 1'b0;
      ph_pilot_pending <= 1'b0;
      ph_final_pending <= 1'b0;
      ph_first_pilot <= 1'b0;
      ph_holding <= 1'b0;
      ph_hold_limit <= {HW{1'b0}};
      ph_held <= {HW{1'b0}};
      ph_rest_start <= {PW{1'b0}};
      ph_rest_slope <= {PW{1'b0}};
      ph_choice_start <= {PW{1'b0}};
      ph_choice_slope <= {PW{1'b0}};
      ph_choice_last <= 1'b0;
      ph_choice_start_pulse <= 1'b0;
      ph_hold_block_valid <= 1'b0;
      ph_ring_threshold <= {MW{1'b0}};
      ph_loop_ready <= 1'b0;
      ph_loop_release <= 1'b0;
      ph_wr_valid <= 1'b0;
      ph_wr_addr <= {AW{1'b0}};
      ph_wr_data <= {(2 * SW) {1'b0}};
      ph_job_valid <= 1'b0;
      ph_job_data <= {ERH_SYNC_JOB_WIDTH{1'b0}};
      ph_delta_valid <= 1'b0;
      ph_delta <= {PW{1'b0}};
      ph_pilot_faded <= 1'b0;
      ph_residual_new <= {PW{1'b0}};
      ph_slope_product <= {PRODUCT_WIDTH{1'b0}};
      ph_slope <= {PW{1'b0}};
      ph_segment_phase <= {PW{1'b0}};
    end else begin
      ph_loop_release <= 1'b0;
      ph_wr_valid <= 1'b0;
      ph_job_valid <= 1'b0;
      ph_choice_start_pulse <= 1'b0;
      ph_hold_block_valid <= 1'b0;
      ph_delta_valid <= 1'b0;

      if (ph_start) begin
        ph_busy <= 1'b1;
        ph_last_index <= ph_symbols - 1'b1;
        ph_const_r <= ph_const;
        ph_tag_r <= ph_tag;
        ph_segment_start <= ph_wp;
        ph_uncovered <= {AW{1'b0}};
        ph_period <= {PERIOD_WIDTH{1'b0}};
        ph_hold_limit <= ph_hold_blocks;
        ph_held <= {HW{1'b0}};
        ph_rest_start <= {PW{1'b0}};
        ph_rest_slope <= {PW{1'b0}};
        ph_loop_ready <= 1'b0;
        ph_final_pending <= 1'b0;
      end

      if (ph_end_valid) begin
        ph_end_pending <= 1'b1;
        ph_end_abort_r <= ph_end_abort;
      end

      if (ph_track) begin
        ph_period <= (ph_period == PERIOD_LAST) ? {PERIOD_WIDTH{1'b0}} : ph_period + 1'b1;
      end
      if (ph_start) begin
        ph_holding <= (ph_symbols >= FIRST_PILOT_BURST) && (ph_hold_blocks != {HW{1'b0}});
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

      if (ph_rot_valid_r1 && ph_z_pilot && (ph_z_index == {ZW{1'b1}})) begin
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
              ph_uw_mid - {ph_uw_delta[PW-6:0], 5'd0} + {ph_uw_delta[PW-1], ph_uw_delta[PW-1:1]},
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
          ph_residual_new <= {ph_angle_pilot, {(PW - ERH_SYNC_ANGLE_WIDTH) {1'b0}}};
          ph_state <= PH_PILOT_POWER;
        end

        PH_PILOT_POWER: begin
          ph_state <= PH_PILOT_SLOPE;
        end

        PH_PILOT_SLOPE: begin
          // a faded pilot carries the previous residual across
          if (ph_pilot_below) begin
            ph_pilot_faded   <= 1'b1;
            ph_residual_new  <= {PW{1'b0}};
            ph_slope_product <= {PRODUCT_WIDTH{1'b0}};
          end else begin
            ph_pilot_faded   <= 1'b0;
            ph_slope_product <= ph_residual_step * $signed({1'b0, ph_inverse});
          end
          ph_state <= PH_PILOT_START;
        end

        PH_PILOT_START: begin
          ph_slope <= {
            {(2 * PW - PRODUCT_WIDTH) {ph_slope_product[PRODUCT_WIDTH-1]}}, ph_slope_product[PRODUCT_WIDTH-1:PW]
          };
          ph_state <= ph_holding ? PH_HOLD_BLOCK : PH_PILOT_JOB;
        end

        // a held block only adds its terms, the burst's last block waits for the end
        PH_HOLD_BLOCK: begin
          ph_hold_block_valid <= 1'b1;
          ph_held <= ph_held + 1'b1;
          if (ph_final_pending) begin
            ph_state <= PH_IDLE;
          end else if ((ph_held + 1'b1 == ph_hold_limit) || (ph_buffer_used > HOLD_ROOM_LIMIT)) begin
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
          ph_segment_phase <= ph_first_pilot ? {ph_slope[PW-6:0], 5'd0} + {ph_slope[PW-1], ph_slope[PW-1:1]} : ph_ahead;
          ph_loop_release <= 1'b1;
          if (ph_final_pending) begin
            ph_state <= PH_IDLE;
          end else begin
            ph_job_valid <= 1'b1;
            ph_job_data <= ph_job(
                ERH_SYM_PILOT,
                ph_segment_start + ERH_PILOT_PERIOD[AW-1:0],
                ERH_PILOT_SYMBOLS[AW-1:0],
                ph_residual_new,
                {PW{1'b0}},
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
            ph_job_data <= ph_job(
                JOB_ABORT, ph_segment_start, ph_uncovered, {PW{1'b0}}, {PW{1'b0}}, 1'b0, 1'b0, ph_tag_r
            );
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
                {PW{1'b0}},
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
