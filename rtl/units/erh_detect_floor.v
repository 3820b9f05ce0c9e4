module erh_detect_floor (
    clk,
    rst_n,
    det_corr_pre_valid,
    det_corr_pre_time,
    det_corr_pre_energy,
    det_corr_pre_half,
    det_corr_cand_valid,
    det_corr_cand_stat,
    det_corr_cand_energy_ok,
    det_corr_cand_window,
    det_corr_cand_power,
    plan_occupied,
    ing_gain,
    plan_agc_hold,
    cfg_floor_init,
    cfg_det_k,
    cfg_floor_shift,
    cfg_floor_gate,
    det_floor_time,
    det_floor_time_valid,
    det_floor,
    det_ref,
    det_ref_age,
    det_ref_ready,
    det_agc_step,
    det_floor_pass_valid,
    det_floor_pass
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_burstlen.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire det_corr_pre_valid;
  input wire [ERH_TIME_WIDTH-1:0] det_corr_pre_time;
  input wire [ERH_CORR_ENERGY_WIDTH-1:0] det_corr_pre_energy;
  input wire [ERH_CORR_HALF_WIDTH-1:0] det_corr_pre_half;
  input wire det_corr_cand_valid;
  input wire [ERH_METRIC_WIDTH-1:0] det_corr_cand_stat;
  input wire det_corr_cand_energy_ok;
  input wire [ERH_CORR_WINDOW_WIDTH-1:0] det_corr_cand_window;
  input wire [ERH_CORR_POWER_WIDTH-1:0] det_corr_cand_power;
  input wire plan_occupied;
  input wire [ERH_GAIN_WIDTH-1:0] ing_gain;
  input wire plan_agc_hold;
  input wire [ERH_FLOOR_WIDTH-1:0] cfg_floor_init;
  input wire [ERH_DET_K_WIDTH-1:0] cfg_det_k;
  input wire [ERH_FLOOR_SHIFT_WIDTH-1:0] cfg_floor_shift;
  input wire [ERH_FLOOR_GATE_WIDTH-1:0] cfg_floor_gate;
  output reg [ERH_TIME_WIDTH-1:0] det_floor_time;
  output reg det_floor_time_valid;
  output wire [ERH_FLOOR_WIDTH-1:0] det_floor;
  output reg [ERH_REF_WIDTH-1:0] det_ref;
  output reg [ERH_REF_AGE_WIDTH-1:0] det_ref_age;
  output wire det_ref_ready;
  output reg det_agc_step;
  output reg det_floor_pass_valid;
  output reg det_floor_pass;

  localparam FLOOR_WIDTH = ERH_FLOOR_WIDTH;
  localparam FRAC = 16;
  localparam ACC_WIDTH = FLOOR_WIDTH + FRAC;
  localparam SQ_SHIFT = 6;
  localparam FQ_WIDTH = FLOOR_WIDTH - SQ_SHIFT;
  localparam SQ_WIDTH = 2 * FQ_WIDTH;
  localparam HALF = SQ_WIDTH / 2;
  localparam KP_WIDTH = HALF + 16;
  localparam T_WIDTH = KP_WIDTH + 1;
  localparam GATE_WIDTH = FLOOR_WIDTH + 8;
  localparam FREEZE_WIDTH = 16;
  localparam POWER_WIDTH = 23;
  localparam SEGMENT_LOG2 = 5;
  localparam SEGMENT_WIDTH = POWER_WIDTH + SEGMENT_LOG2;
  localparam BLOCK_LOG2 = 10;
  localparam BLOCK_WIDTH = POWER_WIDTH + BLOCK_LOG2;
  localparam WINDOW_LOG2 = 6;
  localparam RELOAD_WIDTH = POWER_WIDTH + 7;
  localparam ENERGY_WIDTH = ERH_CORR_ENERGY_WIDTH;
  localparam HALF_WIDTH = ERH_CORR_HALF_WIDTH;
  localparam SPREAD_WIDTH = ENERGY_WIDTH + 5;
  localparam ES_WIDTH = 16;
  localparam ES_SHIFT = 13;

  // a Verilog-2005 function needs an input
  // The function only sets FREEZE_LENGTH during elaboration and never runs in simulation, so it is
  // left out of coverage.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator coverage_off */
  function [15:0] longest_burst;
    input dummy;
    integer modcod;
    integer size;
    reg [15:0] length;
    begin
      longest_burst = 16'd0;
      for (modcod = 0; modcod < ERH_MODCOD_COUNT; modcod = modcod + 1) begin
        for (size = 0; size < ERH_SIZE_COUNT; size = size + 1) begin
          length = erh_burst_len(modcod[3:0], size[4:0]);
          if (length > longest_burst) longest_burst = length;
        end
      end
    end
  endfunction
  /* verilator coverage_on */
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [FREEZE_WIDTH-1:0] FREEZE_LENGTH = longest_burst(1'b0);

  reg [ACC_WIDTH-1:0] det_floor_acc;
  reg [FLOOR_WIDTH-1:0] det_floor_history[0:1];
  reg det_floor_loaded;
  reg det_floor_tag;
  reg [7:1] det_floor_tag_pipe;
  reg [5:1] det_floor_stage;

  wire det_floor_tag_now = ~det_floor_tag;

  assign det_floor = det_floor_acc[ACC_WIDTH-1:FRAC];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_floor_stage <= 5'd0;
      det_floor_tag <= 1'b0;
      det_floor_tag_pipe <= 7'd0;
    end else begin
      det_floor_stage <= {det_floor_stage[4:1], det_corr_pre_valid};
      det_floor_tag_pipe <= {det_floor_tag_pipe[6:1], det_floor_tag_now};
      if (det_corr_pre_valid) det_floor_tag <= ~det_floor_tag;
    end
  end

  // threshold from the floor two steps back
  // the older floor is used so that the threshold does not depend on how far apart the samples come
  // The square and K times the square are each formed from registered parts and joined a stage
  // later, K from its four nibbles, and the threshold is still in place a clock before the
  // candidate that it is compared with.
  localparam ROOT_HALF = FQ_WIDTH / 2;
  localparam ROOT_PART_WIDTH = FQ_WIDTH + ROOT_HALF;
  localparam PART_WIDTH = HALF + 4;

  reg [ROOT_PART_WIDTH-1:0] det_floor_sq_low_s1;
  reg [ROOT_PART_WIDTH-1:0] det_floor_sq_high_s1;
  reg [SQ_WIDTH-1:0] det_floor_sq_s2;
  reg [PART_WIDTH-1:0] det_floor_hi_part_s3[0:3];
  reg [PART_WIDTH-1:0] det_floor_lo_part_s3[0:3];
  reg [KP_WIDTH-1:0] det_floor_kp_hi_s4;
  // the low product only feeds bits below the threshold lsb
  /* verilator lint_off UNUSEDSIGNAL */
  reg [KP_WIDTH-1:0] det_floor_kp_lo_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [T_WIDTH-1:0] det_floor_threshold_s5;
  wire [FQ_WIDTH-1:0] det_floor_fq = det_floor_history[det_floor_tag_now][FLOOR_WIDTH-1:SQ_SHIFT];
  wire [T_WIDTH-1:0] det_floor_threshold = {1'b0, det_floor_kp_hi_s4} +
      {{(T_WIDTH - KP_WIDTH + HALF) {1'b0}}, det_floor_kp_lo_s4[KP_WIDTH-1:HALF]};
  integer nibble;

  function [KP_WIDTH-1:0] join_nibbles;
    input [PART_WIDTH-1:0] part0;
    input [PART_WIDTH-1:0] part1;
    input [PART_WIDTH-1:0] part2;
    input [PART_WIDTH-1:0] part3;
    begin
      join_nibbles = {12'd0, part0} + {8'd0, part1, 4'd0} + {4'd0, part2, 8'd0} + {part3, 12'd0};
    end
  endfunction

  always @(posedge clk) begin
    if (det_corr_pre_valid) begin
      det_floor_sq_low_s1  <= det_floor_fq * {{(FQ_WIDTH - ROOT_HALF) {1'b0}}, det_floor_fq[ROOT_HALF-1:0]};
      det_floor_sq_high_s1 <= det_floor_fq * {{ROOT_HALF{1'b0}}, det_floor_fq[FQ_WIDTH-1:ROOT_HALF]};
    end
    if (det_floor_stage[1]) begin
      det_floor_sq_s2 <= {det_floor_sq_high_s1, {ROOT_HALF{1'b0}}} + {{ROOT_HALF{1'b0}}, det_floor_sq_low_s1};
    end
    if (det_floor_stage[2]) begin
      for (nibble = 0; nibble < 4; nibble = nibble + 1) begin
        det_floor_hi_part_s3[nibble] <= cfg_det_k[4*nibble+:4] * det_floor_sq_s2[SQ_WIDTH-1:HALF];
        det_floor_lo_part_s3[nibble] <= cfg_det_k[4*nibble+:4] * det_floor_sq_s2[HALF-1:0];
      end
    end
    if (det_floor_stage[3]) begin
      det_floor_kp_hi_s4 <= join_nibbles(det_floor_hi_part_s3[0], det_floor_hi_part_s3[1],
                                         det_floor_hi_part_s3[2], det_floor_hi_part_s3[3]);
      det_floor_kp_lo_s4 <= join_nibbles(det_floor_lo_part_s3[0], det_floor_lo_part_s3[1],
                                         det_floor_lo_part_s3[2], det_floor_lo_part_s3[3]);
    end
    if (det_floor_stage[4]) det_floor_threshold_s5 <= det_floor_threshold;
  end

  // signal test, against the same floor as the threshold
  reg signed [SPREAD_WIDTH-1:0] det_floor_late_s1;
  reg signed [SPREAD_WIDTH-1:0] det_floor_early_s1;
  reg signed [SPREAD_WIDTH-1:0] det_floor_noise_s1;
  reg signed [ENERGY_WIDTH+1:0] det_floor_excess_s1;
  reg [ENERGY_WIDTH-1:0] det_floor_strong_margin_s1;
  reg det_floor_strong_s2;
  reg det_floor_spread_s2;
  reg [ES_WIDTH-1:0] det_floor_es_s2;
  reg det_floor_strong_s3;
  reg det_floor_spread_s3;
  reg [3*ES_WIDTH/2-1:0] det_floor_es2_low_s3;
  reg [3*ES_WIDTH/2-1:0] det_floor_es2_high_s3;
  reg [2*ES_WIDTH-1:0] det_floor_es2_s4;

  wire [FLOOR_WIDTH-1:0] det_floor_level = det_floor_history[det_floor_tag_now];
  wire [SPREAD_WIDTH-1:0] det_floor_energy_wide = {
    {(SPREAD_WIDTH - ENERGY_WIDTH) {1'b0}}, det_corr_pre_energy
  };
  wire [SPREAD_WIDTH-1:0] det_floor_half_wide = {
    {(SPREAD_WIDTH - HALF_WIDTH) {1'b0}}, det_corr_pre_half
  };
  wire [SPREAD_WIDTH-1:0] det_floor_level_wide = {
    {(SPREAD_WIDTH - FLOOR_WIDTH) {1'b0}}, det_floor_level
  };
  wire [ENERGY_WIDTH+1:0] det_floor_excess_top = det_floor_excess_s1[ENERGY_WIDTH+1:0] >> ES_SHIFT;

  always @(posedge clk) begin
    if (det_corr_pre_valid) begin
      det_floor_late_s1 <= $signed(det_floor_half_wide << 3) - $signed(det_floor_energy_wide);
      det_floor_early_s1 <= $signed(
          det_floor_energy_wide << 3
      ) - $signed(
          det_floor_energy_wide
      ) - $signed(
          det_floor_half_wide << 3
      );
      det_floor_noise_s1 <= $signed((det_floor_level_wide << 7) + (det_floor_level_wide << 6));
      det_floor_excess_s1 <= $signed(
          {2'b00, det_corr_pre_energy}
      ) - $signed(
          {2'b00, det_floor_level, 6'd0}
      );
      det_floor_strong_margin_s1 <= {1'b0, det_floor_level, 5'd0} + {2'b00, det_floor_level, 4'd0};
    end
    if (det_floor_stage[1]) begin
      // E >= 112 F taken as E - 64 F >= 48 F, so no stage holds more than one add
      det_floor_strong_s2 <= det_floor_excess_s1 >= $signed({2'b00, det_floor_strong_margin_s1});
      det_floor_spread_s2 <= (det_floor_late_s1 >= det_floor_noise_s1) & (det_floor_early_s1 >= det_floor_noise_s1);
      if (det_floor_excess_s1 < 0) det_floor_es_s2 <= {ES_WIDTH{1'b0}};
      else if (|det_floor_excess_top[ENERGY_WIDTH+1:ES_WIDTH]) det_floor_es_s2 <= {ES_WIDTH{1'b1}};
      else det_floor_es_s2 <= det_floor_excess_top[ES_WIDTH-1:0];
    end
    if (det_floor_stage[2]) begin
      det_floor_strong_s3 <= det_floor_strong_s2;
      det_floor_spread_s3 <= det_floor_spread_s2;
      det_floor_es2_low_s3 <= det_floor_es_s2 * {{(ES_WIDTH / 2) {1'b0}}, det_floor_es_s2[ES_WIDTH/2-1:0]};
      det_floor_es2_high_s3 <= det_floor_es_s2 * {{(ES_WIDTH / 2) {1'b0}}, det_floor_es_s2[ES_WIDTH-1:ES_WIDTH/2]};
    end
    if (det_floor_stage[3]) begin
      det_floor_es2_s4 <= {det_floor_es2_high_s3, {(ES_WIDTH / 2) {1'b0}}} + {{(ES_WIDTH / 2) {1'b0}}, det_floor_es2_low_s3};
    end
  end

  wire det_floor_signal_ok = ~det_floor_strong_s3 |
      (det_floor_spread_s3 & ({det_corr_cand_stat, 2'b00} >= {2'b00, det_floor_es2_s4}));

  // occupancy query
  reg det_floor_occupied_s5;
  reg det_floor_agc_hold_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_floor_time <= 32'd0;
      det_floor_time_valid <= 1'b0;
      det_floor_occupied_s5 <= 1'b0;
      det_floor_agc_hold_s5 <= 1'b0;
    end else begin
      det_floor_time_valid <= det_floor_stage[2];
      if (det_floor_stage[2]) det_floor_time <= det_corr_pre_time;
      if (det_floor_stage[5]) begin
        det_floor_occupied_s5 <= plan_occupied;
        det_floor_agc_hold_s5 <= plan_agc_hold;
      end
    end
  end

  // gate level follows the floor two clocks later, well before the next candidate
  reg [GATE_WIDTH-5:0] det_floor_gate_low;
  reg [GATE_WIDTH-5:0] det_floor_gate_high;
  reg [GATE_WIDTH-1:0] det_floor_gate_level;

  always @(posedge clk) begin
    det_floor_gate_low   <= cfg_floor_gate[3:0] * det_floor;
    det_floor_gate_high  <= cfg_floor_gate[7:4] * det_floor;
    det_floor_gate_level <= {4'd0, det_floor_gate_low} + {det_floor_gate_high, 4'd0};
  end

  // crossing, freeze and gate
  reg [FREEZE_WIDTH-1:0] det_floor_freeze;
  reg det_floor_gate_ok_s6;
  reg signed [ACC_WIDTH:0] det_floor_step_s6;
  reg [POWER_WIDTH-1:0] det_floor_power_s6;
  reg det_floor_escape_pending;
  reg [ACC_WIDTH-1:0] det_floor_reloaded;

  wire det_floor_cross = ({{(T_WIDTH - 32) {1'b0}}, det_corr_cand_stat} > det_floor_threshold_s5) & det_corr_cand_energy_ok;
  wire det_floor_frozen = (det_floor_freeze != {FREEZE_WIDTH{1'b0}});
  wire det_floor_update = ~det_floor_escape_pending & ~det_floor_occupied_s5 & det_floor_gate_ok_s6 & ~det_floor_frozen;
  wire signed [ACC_WIDTH:0] det_floor_diff = $signed(
      {1'b0, det_corr_cand_power, {FRAC{1'b0}}}
  ) - $signed(
      {1'b0, det_floor_acc}
  );
  // the sum never goes negative, its sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_WIDTH:0] det_floor_updated = $signed({1'b0, det_floor_acc}) + det_floor_step_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_floor_freeze <= {FREEZE_WIDTH{1'b0}};
      det_floor_gate_ok_s6 <= 1'b0;
      det_floor_step_s6 <= {(ACC_WIDTH + 1) {1'b0}};
      det_floor_power_s6 <= {POWER_WIDTH{1'b0}};
      det_floor_pass_valid <= 1'b0;
      det_floor_pass <= 1'b0;
      det_floor_acc <= {ACC_WIDTH{1'b0}};
      det_floor_history[0] <= {FLOOR_WIDTH{1'b0}};
      det_floor_history[1] <= {FLOOR_WIDTH{1'b0}};
      det_floor_loaded <= 1'b0;
      det_agc_step <= 1'b0;
    end else begin
      det_floor_pass_valid <= det_corr_cand_valid;
      det_agc_step <= 1'b0;

      if (det_corr_cand_valid) begin
        det_floor_pass <= det_floor_cross & det_floor_signal_ok;
        if (det_floor_cross) det_floor_freeze <= FREEZE_LENGTH;
        else if (det_floor_frozen) det_floor_freeze <= det_floor_freeze - 1'b1;
        det_floor_gate_ok_s6 <= {4'd0, det_corr_cand_window} < det_floor_gate_level;
        det_floor_power_s6 <= det_corr_cand_power[POWER_WIDTH-1:0];
        // the step is shifted here, so the update holds only the add
        det_floor_step_s6 <= det_floor_diff >>> cfg_floor_shift;
      end

      if (!det_floor_loaded) begin
        det_floor_acc <= {cfg_floor_init, {FRAC{1'b0}}};
        det_floor_history[0] <= cfg_floor_init;
        det_floor_history[1] <= cfg_floor_init;
      end

      if (det_floor_pass_valid) begin
        det_floor_loaded <= 1'b1;
        if (det_floor_escape_pending) begin
          det_floor_acc <= det_floor_reloaded;
          det_floor_history[det_floor_tag_pipe[7]] <= det_floor_reloaded[ACC_WIDTH-1:FRAC];
          det_floor_freeze <= {FREEZE_WIDTH{1'b0}};
        end else if (det_floor_update) begin
          det_floor_acc <= det_floor_updated[ACC_WIDTH-1:0];
          det_floor_history[det_floor_tag_pipe[7]] <= det_floor_updated[ACC_WIDTH-1:FRAC];
          det_agc_step <= ~det_floor_agc_hold_s5;
        end else begin
          det_floor_history[det_floor_tag_pipe[7]] <= det_floor;
        end
      end
    end
  end

  // escape segments
  // a segment only joins a block once the next segment has also closed without occupancy,
  // so the filter output ahead of a planned burst never reaches a block mean
  reg [SEGMENT_LOG2-1:0] det_floor_segment_count;
  reg [SEGMENT_WIDTH-1:0] det_floor_segment_sum;
  reg [SEGMENT_WIDTH-1:0] det_floor_held_sum;
  reg det_floor_held;
  reg [BLOCK_LOG2-SEGMENT_LOG2-1:0] det_floor_block_segments;
  reg [BLOCK_WIDTH-1:0] det_floor_block_sum;
  reg [POWER_WIDTH-1:0] det_floor_block_mean_s7;
  reg det_floor_block_done_s7;

  wire det_floor_segment_last = &det_floor_segment_count;
  wire [SEGMENT_WIDTH-1:0] det_floor_segment_next =
      det_floor_segment_sum + {{(SEGMENT_WIDTH - POWER_WIDTH) {1'b0}}, det_floor_power_s6};
  wire [BLOCK_WIDTH-1:0] det_floor_block_next =
      det_floor_block_sum + {{(BLOCK_WIDTH - SEGMENT_WIDTH) {1'b0}}, det_floor_held_sum};
  wire det_floor_commit = ~det_floor_occupied_s5 & det_floor_segment_last & det_floor_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_floor_segment_count <= {SEGMENT_LOG2{1'b0}};
      det_floor_segment_sum <= {SEGMENT_WIDTH{1'b0}};
      det_floor_held_sum <= {SEGMENT_WIDTH{1'b0}};
      det_floor_held <= 1'b0;
      det_floor_block_segments <= {(BLOCK_LOG2 - SEGMENT_LOG2) {1'b0}};
      det_floor_block_sum <= {BLOCK_WIDTH{1'b0}};
      det_floor_block_mean_s7 <= {POWER_WIDTH{1'b0}};
      det_floor_block_done_s7 <= 1'b0;
    end else begin
      det_floor_block_done_s7 <= det_floor_pass_valid & det_floor_commit & (&det_floor_block_segments);

      if (det_floor_pass_valid) begin
        if (det_floor_occupied_s5) begin
          det_floor_segment_count <= {SEGMENT_LOG2{1'b0}};
          det_floor_segment_sum <= {SEGMENT_WIDTH{1'b0}};
          det_floor_held <= 1'b0;
        end else if (det_floor_segment_last) begin
          det_floor_segment_count <= {SEGMENT_LOG2{1'b0}};
          det_floor_segment_sum <= {SEGMENT_WIDTH{1'b0}};
          det_floor_held_sum <= det_floor_segment_next;
          det_floor_held <= 1'b1;
        end else begin
          det_floor_segment_count <= det_floor_segment_count + 1'b1;
          det_floor_segment_sum   <= det_floor_segment_next;
        end

        if (det_floor_commit) begin
          det_floor_block_segments <= det_floor_block_segments + 1'b1;
          if (&det_floor_block_segments) begin
            det_floor_block_sum <= {BLOCK_WIDTH{1'b0}};
            det_floor_block_mean_s7 <= det_floor_block_next[BLOCK_WIDTH-1:BLOCK_LOG2];
          end else begin
            det_floor_block_sum <= det_floor_block_next;
          end
        end
      end
    end
  end

  // window extremes and escape decision
  // the decision lands before the next floor step, which is at least four clocks away
  reg [WINDOW_LOG2-1:0] det_floor_window_blocks;
  reg [POWER_WIDTH-1:0] det_floor_window_min;
  reg [POWER_WIDTH-1:0] det_floor_window_max;
  reg det_floor_window_done_s8;

  wire [RELOAD_WIDTH-1:0] det_floor_min_wide = {
    {(RELOAD_WIDTH - POWER_WIDTH) {1'b0}}, det_floor_window_min
  };
  wire [RELOAD_WIDTH-1:0] det_floor_min_scaled =
      (det_floor_min_wide << 6) + (det_floor_min_wide << 2) + (det_floor_min_wide << 1) + det_floor_min_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_floor_window_blocks <= {WINDOW_LOG2{1'b0}};
      det_floor_window_min <= {POWER_WIDTH{1'b0}};
      det_floor_window_max <= {POWER_WIDTH{1'b0}};
      det_floor_window_done_s8 <= 1'b0;
      det_floor_escape_pending <= 1'b0;
      det_floor_reloaded <= {ACC_WIDTH{1'b0}};
    end else begin
      det_floor_window_done_s8 <= det_floor_block_done_s7 & (&det_floor_window_blocks);

      if (det_floor_block_done_s7) begin
        det_floor_window_blocks <= det_floor_window_blocks + 1'b1;
        if (det_floor_window_blocks == {WINDOW_LOG2{1'b0}} || det_floor_block_mean_s7 < det_floor_window_min)
          det_floor_window_min <= det_floor_block_mean_s7;
        if (det_floor_window_blocks == {WINDOW_LOG2{1'b0}} || det_floor_block_mean_s7 > det_floor_window_max)
          det_floor_window_max <= det_floor_block_mean_s7;
      end

      if (det_floor_window_done_s8) begin
        det_floor_escape_pending <= ({1'b0, det_floor_window_min} > det_floor) |
            ({1'b0, det_floor_window_max} < det_floor);
        det_floor_reloaded <= {det_floor_min_scaled, {(ACC_WIDTH - RELOAD_WIDTH) {1'b0}}};
      end else if (det_floor_pass_valid) begin
        det_floor_escape_pending <= 1'b0;
      end
    end
  end

  // ungated noise reference from the block means
  localparam REF_SHIFT = 3;
  localparam REF_FILL_WIDTH = 4;
  localparam REF_PRESCALE_WIDTH = 10;
  localparam [REF_FILL_WIDTH-1:0] REF_FILL_FULL = 4'd8;

  localparam REF_LIMIT_WIDTH = ERH_REF_WIDTH + 2;
  localparam REF_REJECT_WIDTH = 5;
  localparam [REF_REJECT_WIDTH-1:0] REF_REJECT_LIMIT = 5'd20;
  localparam REF_SKIP_WIDTH = 2;
  localparam [REF_SKIP_WIDTH-1:0] REF_SKIP_BLOCKS = 2'd2;

  reg [REF_FILL_WIDTH-1:0] det_ref_fill;
  reg det_ref_full;
  reg [REF_PRESCALE_WIDTH-1:0] det_ref_prescale;
  reg [REF_LIMIT_WIDTH-1:0] det_ref_limit;
  reg [REF_LIMIT_WIDTH-1:0] det_ref_level;
  reg [REF_REJECT_WIDTH-1:0] det_ref_rejects;
  reg [ERH_GAIN_WIDTH-1:0] det_ref_gain;
  reg det_ref_gain_moved;
  reg [REF_SKIP_WIDTH-1:0] det_ref_skip;

  wire det_ref_block_step = det_floor_commit & (&det_floor_block_segments);
  wire [ERH_REF_WIDTH-1:0] det_ref_mean_wide = {{(ERH_REF_WIDTH - POWER_WIDTH) {1'b0}}, det_floor_block_mean_s7};

  // the fill compare is kept in a register of its own because det_ref_ready leaves the unit
  assign det_ref_ready = det_ref_full;

  // block gate at 1.25 times the reference, or the floor while the reference fills
  // a block mean of noise lies within 6 % of either, so the gate only stops blocks that hold a
  // burst outside the planned occupancy; the longest burst touches at most 20 blocks, so after 20
  // refused blocks the noise itself has risen and the next block restarts the average
  // only a block at or below the reference ends the run, because after a rise a block can still
  // pass the gate by chance
  wire [REF_LIMIT_WIDTH-1:0] det_ref_mean_scaled = {2'b00, det_ref_mean_wide[ERH_REF_WIDTH-1-REF_SHIFT:0], {REF_SHIFT{1'b0}}};
  wire det_ref_refused_run = (det_ref_rejects == REF_REJECT_LIMIT);
  wire det_ref_run_end = det_ref_refused_run | (det_ref_mean_scaled <= det_ref_level);
  wire det_ref_restart = (det_ref_fill == {REF_FILL_WIDTH{1'b0}}) | det_ref_refused_run;
  wire det_ref_accept = det_ref_refused_run | (det_ref_mean_scaled <= det_ref_limit);

  // gain drift since reset, the last restart of the average or the last move
  // Block means taken at another AGC gain would scale the noise estimate, so a drift of more than
  // 1/32 empties the average. The next two blocks are skipped because they can still hold powers
  // of samples conditioned at the old gain.
  wire det_ref_skipping = (det_ref_skip != {REF_SKIP_WIDTH{1'b0}});
  wire [ERH_GAIN_WIDTH-1:0] det_ref_gain_drift = (ing_gain > det_ref_gain) ? ing_gain - det_ref_gain :
      det_ref_gain - ing_gain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_ref <= {ERH_REF_WIDTH{1'b0}};
      det_ref_fill <= {REF_FILL_WIDTH{1'b0}};
      det_ref_full <= 1'b0;
      det_ref_prescale <= {REF_PRESCALE_WIDTH{1'b0}};
      det_ref_age <= {ERH_REF_AGE_WIDTH{1'b0}};
      det_ref_limit <= {REF_LIMIT_WIDTH{1'b0}};
      det_ref_level <= {REF_LIMIT_WIDTH{1'b0}};
      det_ref_rejects <= {REF_REJECT_WIDTH{1'b0}};
      // Reset to the reset value of the AGC gain, so that a gain change ahead of the first
      // taken block is judged as a move like any later one.
      det_ref_gain <= ERH_AGC_GAIN_RESET;
      det_ref_gain_moved <= 1'b0;
      det_ref_skip <= {REF_SKIP_WIDTH{1'b0}};
    end else begin
      // the clock of a move is left out because its drift still reads the gain it replaces
      det_ref_gain_moved <= !det_ref_gain_moved && (det_ref_gain_drift > {5'd0, det_ref_gain[ERH_GAIN_WIDTH-1:5]});
      if (det_ref_ready) det_ref_limit <= {2'b00, det_ref} + {4'b0000, det_ref[ERH_REF_WIDTH-1:2]};
      else det_ref_limit <= {1'b0, det_floor, 3'b000} + {3'b000, det_floor, 1'b0};
      if (det_ref_ready) det_ref_level <= {2'b00, det_ref};
      else det_ref_level <= {1'b0, det_floor, 3'b000};

      // a move in the clock of a block wins over the block
      if (det_ref_gain_moved) begin
        det_ref_fill <= {REF_FILL_WIDTH{1'b0}};
        det_ref_full <= 1'b0;
        det_ref_rejects <= {REF_REJECT_WIDTH{1'b0}};
        det_ref_gain <= ing_gain;
        det_ref_skip <= REF_SKIP_BLOCKS;
      end else if (det_floor_block_done_s7 && det_ref_skipping) begin
        det_ref_skip <= det_ref_skip - 1'b1;
      end else if (det_floor_block_done_s7) begin
        if (det_ref_accept) begin
          if (det_ref_restart) begin
            det_ref <= det_ref_mean_wide << REF_SHIFT;
            det_ref_gain <= ing_gain;
          end else begin
            det_ref <= det_ref - (det_ref >> REF_SHIFT) + det_ref_mean_wide;
          end
          if (!det_ref_ready) begin
            det_ref_fill <= det_ref_fill + 1'b1;
            det_ref_full <= (det_ref_fill == REF_FILL_FULL - 1'b1);
          end
          if (det_ref_run_end) det_ref_rejects <= {REF_REJECT_WIDTH{1'b0}};
        end else begin
          det_ref_rejects <= det_ref_rejects + 1'b1;
        end
      end

      if (det_floor_pass_valid) begin
        if (det_ref_block_step) begin
          det_ref_prescale <= {REF_PRESCALE_WIDTH{1'b0}};
          det_ref_age <= {ERH_REF_AGE_WIDTH{1'b0}};
        end else begin
          det_ref_prescale <= det_ref_prescale + 1'b1;
          if ((&det_ref_prescale) && !(&det_ref_age)) det_ref_age <= det_ref_age + 1'b1;
        end
      end
    end
  end

endmodule
