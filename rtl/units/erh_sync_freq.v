module erh_sync_freq (
    clk,
    rst_n,
    fq_clear,
    fq_qpsk,
    fq_uw_valid,
    fq_uw_index,
    fq_uw_i,
    fq_uw_q,
    fq_pilot_valid,
    fq_pilot_i,
    fq_pilot_q,
    fq_pilot_angle,
    fq_pilot_faded,
    fq_term_valid,
    fq_term_addr,
    fq_term_odd,
    fq_term_i,
    fq_term_q,
    fq_start,
    fq_mid,
    fq_step,
    fq_job_valid,
    fq_job_last,
    fq_job_pilot_start,
    fq_job_payload_start,
    fq_job_slope,
    fq_done,
    fq_loop_phase,
    fq_loop_freq,
    fq_busy
);

  // the shared include file defines more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire fq_clear;
  input wire fq_qpsk;

  input wire fq_uw_valid;
  input wire [ERH_SYNC_SEGMENT_WIDTH-1:0] fq_uw_index;
  input wire [ERH_SYNC_GAIN_WIDTH-1:0] fq_uw_i;
  input wire [ERH_SYNC_GAIN_WIDTH-1:0] fq_uw_q;

  input wire fq_pilot_valid;
  input wire [ERH_SYNC_GAIN_WIDTH-1:0] fq_pilot_i;
  input wire [ERH_SYNC_GAIN_WIDTH-1:0] fq_pilot_q;
  input wire [ERH_SYNC_ANGLE_WIDTH-1:0] fq_pilot_angle;
  input wire fq_pilot_faded;

  input wire fq_term_valid;
  input wire [ERH_SYNC_TERM_ADDR_WIDTH-1:0] fq_term_addr;
  input wire fq_term_odd;
  input wire [ERH_SYNC_TERM_WIDTH-1:0] fq_term_i;
  input wire [ERH_SYNC_TERM_WIDTH-1:0] fq_term_q;

  input wire fq_start;
  input wire [ERH_SYNC_ACC_WIDTH-1:0] fq_mid;
  input wire [ERH_SYNC_ACC_WIDTH-1:0] fq_step;

  output wire fq_job_valid;
  output wire fq_job_last;
  output wire [ERH_SYNC_ACC_WIDTH-1:0] fq_job_pilot_start;
  output wire [ERH_SYNC_ACC_WIDTH-1:0] fq_job_payload_start;
  output wire [ERH_SYNC_ACC_WIDTH-1:0] fq_job_slope;
  output reg fq_done;
  output reg [ERH_SYNC_ACC_WIDTH-1:0] fq_loop_phase;
  output reg [ERH_SYNC_ACC_WIDTH-1:0] fq_loop_freq;
  output wire fq_busy;

  localparam GW = ERH_SYNC_GAIN_WIDTH;
  localparam TW = ERH_SYNC_TERM_WIDTH;
  localparam AW = ERH_SYNC_ANGLE_WIDTH;
  localparam PW = ERH_SYNC_ACC_WIDTH;
  localparam NW = 24;
  localparam [PW-1:0] GRID_STEP = 24'd1986;
  localparam [PW-1:0] FINE_STEP = 24'd993;
  localparam [PW-1:0] ALIAS_STEP = 24'd63552;
  localparam CW = 7;
  localparam [CW-1:0] COARSE_COUNT = 7'd69;
  localparam [CW-1:0] ALIAS_COUNT = 7'd2;
  localparam [CW-1:0] FINE_COUNT = 7'd18;
  localparam [3:0] FINE_LAST = 4'd8;

  localparam STATE_WIDTH = 4;
  localparam [STATE_WIDTH-1:0] FQ_IDLE = 4'd0;
  localparam [STATE_WIDTH-1:0] FQ_SCORE = 4'd1;
  localparam [STATE_WIDTH-1:0] FQ_DRAIN = 4'd2;
  localparam [STATE_WIDTH-1:0] FQ_NEXT = 4'd3;
  localparam [STATE_WIDTH-1:0] FQ_CHOSEN = 4'd4;
  localparam [STATE_WIDTH-1:0] FQ_ANCHORS = 4'd5;

  localparam STAGE_WIDTH = 2;
  localparam [STAGE_WIDTH-1:0] STAGE_COARSE = 2'd0;
  localparam [STAGE_WIDTH-1:0] STAGE_ALIAS = 2'd1;
  localparam [STAGE_WIDTH-1:0] STAGE_FINE = 2'd2;

  // Every input is taken into a register first, so that the block asks for no
  // more than a register setup at its pins when it is laid out as a hard block.
  reg                                fq_clear_s0;
  reg                                fq_qpsk_s0;
  reg                                fq_uw_valid_s0;
  reg [  ERH_SYNC_SEGMENT_WIDTH-1:0] fq_uw_index_s0;
  reg [     ERH_SYNC_GAIN_WIDTH-1:0] fq_uw_i_s0;
  reg [     ERH_SYNC_GAIN_WIDTH-1:0] fq_uw_q_s0;
  reg                                fq_pilot_valid_s0;
  reg [     ERH_SYNC_GAIN_WIDTH-1:0] fq_pilot_i_s0;
  reg [     ERH_SYNC_GAIN_WIDTH-1:0] fq_pilot_q_s0;
  reg [    ERH_SYNC_ANGLE_WIDTH-1:0] fq_pilot_angle_s0;
  reg                                fq_pilot_faded_s0;
  reg                                fq_term_valid_s0;
  reg [ERH_SYNC_TERM_ADDR_WIDTH-1:0] fq_term_addr_s0;
  reg                                fq_term_odd_s0;
  reg [     ERH_SYNC_TERM_WIDTH-1:0] fq_term_i_s0;
  reg [     ERH_SYNC_TERM_WIDTH-1:0] fq_term_q_s0;
  reg                                fq_start_s0;
  reg [      ERH_SYNC_ACC_WIDTH-1:0] fq_mid_s0;
  reg [      ERH_SYNC_ACC_WIDTH-1:0] fq_step_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_clear_s0 <= 1'b0;
      fq_uw_valid_s0 <= 1'b0;
      fq_pilot_valid_s0 <= 1'b0;
      fq_term_valid_s0 <= 1'b0;
      fq_start_s0 <= 1'b0;
    end else begin
      fq_clear_s0 <= fq_clear;
      fq_uw_valid_s0 <= fq_uw_valid;
      fq_pilot_valid_s0 <= fq_pilot_valid;
      fq_term_valid_s0 <= fq_term_valid;
      fq_start_s0 <= fq_start;
    end
  end

  always @(posedge clk) begin
    fq_qpsk_s0 <= fq_qpsk;
    fq_uw_index_s0 <= fq_uw_index;
    fq_uw_i_s0 <= fq_uw_i;
    fq_uw_q_s0 <= fq_uw_q;
    fq_pilot_i_s0 <= fq_pilot_i;
    fq_pilot_q_s0 <= fq_pilot_q;
    fq_pilot_angle_s0 <= fq_pilot_angle;
    fq_pilot_faded_s0 <= fq_pilot_faded;
    fq_term_addr_s0 <= fq_term_addr;
    fq_term_odd_s0 <= fq_term_odd;
    fq_term_i_s0 <= fq_term_i;
    fq_term_q_s0 <= fq_term_q;
    fq_mid_s0 <= fq_mid;
    fq_step_s0 <= fq_step;
  end

  // candidate and term counters
  reg        [STATE_WIDTH-1:0] fq_state;
  reg        [STAGE_WIDTH-1:0] fq_stage;
  reg        [            6:0] fq_term;
  reg        [            6:0] fq_term_last;
  reg        [            6:0] fq_pilot_end;
  reg        [            6:0] fq_fourth_end;
  reg        [         CW-1:0] fq_issued;
  reg        [         CW-1:0] fq_stage_count;
  reg signed [         CW-1:0] fq_k;
  reg        [            3:0] fq_fine_index;
  reg        [         PW-1:0] fq_grid;
  reg        [         PW-1:0] fq_mid_r;
  reg        [         PW-1:0] fq_step_r;
  reg        [         NW-1:0] fq_norm_fourth;
  wire                         fq_issue;
  wire                         fq_issue_uw;
  wire                         fq_issue_pilot;
  wire       [            5:0] fq_fourth_index;
  wire                         fq_ram_read;

  assign fq_issue = (fq_state == FQ_SCORE);
  assign fq_issue_uw = (fq_term < 7'd8);
  assign fq_issue_pilot = !fq_issue_uw && (fq_term < fq_pilot_end);
  assign fq_fourth_index = fq_term[5:0] - fq_pilot_end[5:0];
  assign fq_ram_read = fq_issue && !fq_issue_uw && !fq_issue_pilot;

  // hold terms, their magnitude sums and the fourth-power memories
  wire            fq_qpsk_held;
  wire [     2:0] fq_blocks;
  wire [  GW-1:0] fq_uw_i_held;
  wire [  GW-1:0] fq_uw_q_held;
  wire [  GW-1:0] fq_pilot_i_held;
  wire [  GW-1:0] fq_pilot_q_held;
  wire [4*AW-1:0] fq_pilot_angles;
  wire [     3:0] fq_pilot_faded_held;
  wire [  NW-1:0] fq_norm_pilot;
  wire [  NW-1:0] fq_norm_fourth_sum;
  wire [2*TW-1:0] fq_even_rdata;
  wire [2*TW-1:0] fq_odd_rdata;

  erh_sync_freq_hold u_hold (
      .clk                (clk),
      .rst_n              (rst_n),
      .hd_clear           (fq_clear_s0),
      .hd_qpsk            (fq_qpsk_s0),
      .hd_uw_valid        (fq_uw_valid_s0),
      .hd_uw_index        (fq_uw_index_s0),
      .hd_uw_i            (fq_uw_i_s0),
      .hd_uw_q            (fq_uw_q_s0),
      .hd_pilot_valid     (fq_pilot_valid_s0),
      .hd_pilot_i         (fq_pilot_i_s0),
      .hd_pilot_q         (fq_pilot_q_s0),
      .hd_pilot_angle     (fq_pilot_angle_s0),
      .hd_pilot_faded     (fq_pilot_faded_s0),
      .hd_term_valid      (fq_term_valid_s0),
      .hd_term_addr       (fq_term_addr_s0),
      .hd_term_odd        (fq_term_odd_s0),
      .hd_term_i          (fq_term_i_s0),
      .hd_term_q          (fq_term_q_s0),
      .hd_uw_slot         (fq_term[2:0]),
      .hd_pilot_slot      (fq_term[1:0]),
      .hd_fourth_read     (fq_ram_read),
      .hd_fourth_index    (fq_fourth_index),
      .hd_qpsk_held       (fq_qpsk_held),
      .hd_blocks          (fq_blocks),
      .hd_uw_i_out        (fq_uw_i_held),
      .hd_uw_q_out        (fq_uw_q_held),
      .hd_pilot_i_out     (fq_pilot_i_held),
      .hd_pilot_q_out     (fq_pilot_q_held),
      .hd_pilot_angles    (fq_pilot_angles),
      .hd_pilot_faded_held(fq_pilot_faded_held),
      .hd_norm_pilot      (fq_norm_pilot),
      .hd_norm_fourth     (fq_norm_fourth_sum),
      .hd_even_rdata      (fq_even_rdata),
      .hd_odd_rdata       (fq_odd_rdata)
  );

  // candidate scores and the best of each stage
  wire [CW-1:0] fq_scored;
  wire [AW-1:0] fq_best_angle;
  wire [PW-1:0] fq_best_delta;

  erh_sync_freq_score u_score (
      .clk            (clk),
      .rst_n          (rst_n),
      .sc_issue       (fq_issue),
      .sc_issue_uw    (fq_issue_uw),
      .sc_issue_pilot (fq_issue_pilot),
      .sc_term        (fq_term),
      .sc_term_last   (fq_term_last),
      .sc_pilot_end   (fq_pilot_end),
      .sc_fourth_index(fq_fourth_index),
      .sc_grid        (fq_grid),
      .sc_mid         (fq_mid_r),
      .sc_step        (fq_step_r),
      .sc_fine        (fq_stage == STAGE_FINE),
      .sc_restart     (fq_state == FQ_NEXT),
      .sc_uw_i        (fq_uw_i_held),
      .sc_uw_q        (fq_uw_q_held),
      .sc_pilot_i     (fq_pilot_i_held),
      .sc_pilot_q     (fq_pilot_q_held),
      .sc_pilot_faded (fq_pilot_faded_held),
      .sc_even_rdata  (fq_even_rdata),
      .sc_odd_rdata   (fq_odd_rdata),
      .sc_norm_pilot  (fq_norm_pilot),
      .sc_norm_fourth (fq_norm_fourth),
      .sc_scored      (fq_scored),
      .sc_best_angle  (fq_best_angle),
      .sc_best_delta  (fq_best_delta)
  );

  // the chosen line and its anchors
  reg  [PW-1:0] fq_coarse_delta;
  reg  [  15:0] fq_coarse_angle;
  reg  [PW-1:0] fq_alias;
  reg           fq_anchor_start;
  wire          an_done;
  wire [PW-1:0] an_loop_phase;
  wire [PW-1:0] an_loop_freq;
  wire          fq_stage_done;
  wire          fq_fine_wanted;

  erh_sync_freq_anchor u_anchor (
      .clk(clk),
      .rst_n(rst_n),
      .an_start(fq_anchor_start),
      .an_delta(fq_coarse_delta),
      .an_theta(fq_coarse_angle),
      .an_blocks(fq_blocks),
      .an_pilot_angles(fq_pilot_angles),
      .an_pilot_faded(fq_pilot_faded_held),
      .an_job_valid(fq_job_valid),
      .an_job_last(fq_job_last),
      .an_job_pilot_start(fq_job_pilot_start),
      .an_job_payload_start(fq_job_payload_start),
      .an_job_slope(fq_job_slope),
      .an_done(an_done),
      .an_loop_phase(an_loop_phase),
      .an_loop_freq(an_loop_freq)
  );

  assign fq_stage_done  = (fq_scored == fq_stage_count);
  assign fq_fine_wanted = fq_qpsk_held && (fq_blocks != 3'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_state <= FQ_IDLE;
      fq_stage <= STAGE_COARSE;
      fq_term <= 7'd0;
      fq_term_last <= 7'd0;
      fq_pilot_end <= 7'd0;
      fq_fourth_end <= 7'd0;
      fq_issued <= {CW{1'b0}};
      fq_stage_count <= {CW{1'b0}};
      fq_k <= {CW{1'b0}};
      fq_fine_index <= 4'd0;
      fq_grid <= {PW{1'b0}};
      fq_mid_r <= {PW{1'b0}};
      fq_step_r <= {PW{1'b0}};
      fq_norm_fourth <= {NW{1'b0}};
      fq_coarse_delta <= {PW{1'b0}};
      fq_coarse_angle <= 16'd0;
      fq_alias <= {PW{1'b0}};
      fq_anchor_start <= 1'b0;
      fq_done <= 1'b0;
      fq_loop_phase <= {PW{1'b0}};
      fq_loop_freq <= {PW{1'b0}};
    end else begin
      fq_anchor_start <= 1'b0;
      fq_done <= an_done;
      fq_loop_phase <= an_loop_phase;
      fq_loop_freq <= an_loop_freq;
      case (fq_state)
        FQ_IDLE: begin
          if (fq_start_s0) begin
            fq_mid_r <= fq_mid_s0;
            fq_step_r <= fq_step_s0;
            fq_pilot_end <= 7'd8 + {4'd0, fq_blocks};
            fq_fourth_end <= 7'd7 + {4'd0, fq_blocks} + {fq_blocks, 4'd0};
            fq_term_last <= 7'd7 + {4'd0, fq_blocks};
            fq_term <= 7'd0;
            fq_issued <= {CW{1'b0}};
            fq_stage <= STAGE_COARSE;
            fq_stage_count <= COARSE_COUNT;
            fq_k <= {CW{1'b0}};
            fq_grid <= {PW{1'b0}};
            fq_state <= FQ_SCORE;
          end
        end

        // coarse candidates k = 0, -1, 1, -2, 2 and so on, the alias pair, then the fine ones in order
        FQ_SCORE: begin
          if (fq_term == fq_term_last) begin
            fq_term   <= 7'd0;
            fq_issued <= fq_issued + 1'b1;
            if (fq_issued == fq_stage_count - 1'b1) begin
              fq_state <= FQ_DRAIN;
            end
            case (fq_stage)
              STAGE_COARSE: begin
                if (fq_k[CW-1]) begin
                  fq_k <= -fq_k;
                  fq_grid <= -fq_grid;
                end else begin
                  fq_k <= -fq_k - 1'b1;
                  fq_grid <= -fq_grid - GRID_STEP;
                end
              end
              STAGE_ALIAS: begin
                fq_grid <= fq_grid + {ALIAS_STEP[PW-2:0], 1'b0};
              end
              default: begin
                fq_fine_index <= fq_fine_index + 4'd1;
                if (fq_fine_index == FINE_LAST) begin
                  fq_fine_index <= 4'd0;
                  fq_grid <= fq_grid + fq_alias - {FINE_STEP[PW-4:0], 3'd0};
                end else begin
                  fq_grid <= fq_grid + FINE_STEP;
                end
              end
            endcase
          end else begin
            fq_term <= fq_term + 7'd1;
          end
        end

        FQ_DRAIN: begin
          if (fq_stage_done) begin
            fq_state <= FQ_NEXT;
          end
        end

        FQ_NEXT: begin
          fq_term   <= 7'd0;
          fq_issued <= {CW{1'b0}};
          case (fq_stage)
            STAGE_COARSE: begin
              fq_coarse_delta <= fq_best_delta;
              fq_coarse_angle <= fq_best_angle;
              fq_norm_fourth  <= fq_norm_fourth_sum;
              if (fq_fine_wanted) begin
                fq_stage <= STAGE_ALIAS;
                fq_stage_count <= ALIAS_COUNT;
                fq_grid <= fq_best_delta - ALIAS_STEP;
                fq_state <= FQ_SCORE;
              end else begin
                fq_state <= FQ_CHOSEN;
              end
            end
            STAGE_ALIAS: begin
              // the nearer alias is the one whose pilots line up better
              fq_alias <= fq_best_delta - fq_coarse_delta;
              fq_stage <= STAGE_FINE;
              fq_stage_count <= FINE_COUNT;
              fq_fine_index <= 4'd0;
              fq_term_last <= fq_fourth_end;
              fq_grid <= fq_coarse_delta - {FINE_STEP[PW-3:0], 2'd0};
              fq_state <= FQ_SCORE;
            end
            default: begin
              fq_coarse_delta <= fq_best_delta;
              fq_coarse_angle <= fq_best_angle;
              fq_state <= FQ_CHOSEN;
            end
          endcase
        end

        FQ_CHOSEN: begin
          fq_anchor_start <= 1'b1;
          fq_state <= FQ_ANCHORS;
        end

        default: begin
          if (an_done) begin
            fq_state <= FQ_IDLE;
          end
        end
      endcase
    end
  end

  // busy is registered and stands for every state but idle
  reg fq_busy_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_busy_r <= 1'b0;
    end else begin
      fq_busy_r <= (fq_state == FQ_IDLE) ? fq_start_s0 : !((fq_state == FQ_ANCHORS) && an_done);
    end
  end

  assign fq_busy = fq_busy_r;

endmodule
