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
  localparam RW = GW + 2;
  localparam PW = ERH_SYNC_ACC_WIDTH;
  localparam SW = 24;
  localparam NW = 24;
  localparam SCORE_WIDTH = 2 * NW - 3;
  localparam [2:0] MAX_BLOCKS = 3'd4;
  localparam [PW-1:0] GRID_STEP = 24'd1986;
  localparam [PW-1:0] FINE_STEP = 24'd993;
  localparam [PW-1:0] ALIAS_STEP = 24'd63552;
  localparam CW = 7;
  localparam [CW-1:0] COARSE_COUNT = 7'd69;
  localparam [CW-1:0] ALIAS_COUNT = 7'd2;
  localparam [CW-1:0] FINE_COUNT = 7'd18;
  localparam [3:0] FINE_LAST = 4'd8;
  localparam PILOT_SHIFT = 6;
  localparam FOURTH_SHIFT = 5;
  localparam [7:0] FOURTH_WEIGHT = 8'd23;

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

  function [GW-1:0] fq_clamp_sum;
    input signed [SW-1:0] value;
    input shift_fourth;
    reg signed [SW-1:0] shifted;
    begin
      shifted = shift_fourth ? (value >>> FOURTH_SHIFT) : (value >>> PILOT_SHIFT);
      if (shifted[SW-1:GW-1] == {(SW - GW + 1) {shifted[SW-1]}}) begin
        fq_clamp_sum = shifted[GW-1:0];
      end else begin
        fq_clamp_sum = {shifted[SW-1], {(GW - 1) {!shifted[SW-1]}}};
      end
    end
  endfunction

  // max(|re|, |im|) + min(|re|, |im|) / 2
  function [GW:0] fq_amag;
    input [GW-1:0] value_i;
    input [GW-1:0] value_q;
    reg [GW-1:0] abs_i;
    reg [GW-1:0] abs_q;
    begin
      abs_i   = value_i[GW-1] ? -value_i : value_i;
      abs_q   = value_q[GW-1] ? -value_q : value_q;
      fq_amag = (abs_i > abs_q) ? {1'b0, abs_i} + {2'b00, abs_q[GW-1:1]} : {1'b0, abs_q} + {2'b00, abs_i[GW-1:1]};
    end
  endfunction

  // distance from the uw centre in symbols
  function [11:0] fq_pilot_distance;
    input [1:0] block;
    begin
      case (block)
        2'd0: fq_pilot_distance = 12'd292;
        2'd1: fq_pilot_distance = 12'd556;
        2'd2: fq_pilot_distance = 12'd820;
        default: fq_pilot_distance = 12'd1084;
      endcase
    end
  endfunction

  function [11:0] fq_block_distance;
    input [1:0] block;
    begin
      case (block)
        2'd0: fq_block_distance = 12'd36;
        2'd1: fq_block_distance = 12'd300;
        2'd2: fq_block_distance = 12'd564;
        default: fq_block_distance = 12'd828;
      endcase
    end
  endfunction

  reg [STATE_WIDTH-1:0] fq_state;
  reg [STAGE_WIDTH-1:0] fq_stage;
  reg                   fq_qpsk_r;
  reg [            2:0] fq_blocks;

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

  // hold terms and their magnitude sums
  reg  [GW-1:0] fq_uw_i_mem        [0:7];
  reg  [GW-1:0] fq_uw_q_mem        [0:7];
  reg  [GW-1:0] fq_pilot_i_mem     [0:3];
  reg  [GW-1:0] fq_pilot_q_mem     [0:3];
  reg  [  15:0] fq_pilot_angle_mem [0:3];
  reg  [   3:0] fq_pilot_faded_mem;
  reg  [NW-1:0] fq_norm_pilot;
  reg  [NW-1:0] fq_norm_block      [0:3];
  wire          fq_block_write;
  wire [TW-1:0] fq_term_i_abs;
  wire [TW-1:0] fq_term_q_abs;
  wire [  TW:0] fq_term_amag;

  assign fq_block_write = fq_pilot_valid_s0 && (fq_blocks != MAX_BLOCKS);
  assign fq_term_i_abs = fq_term_i_s0[TW-1] ? -fq_term_i_s0 : fq_term_i_s0;
  assign fq_term_q_abs = fq_term_q_s0[TW-1] ? -fq_term_q_s0 : fq_term_q_s0;
  assign fq_term_amag = (fq_term_i_abs > fq_term_q_abs) ? {1'b0, fq_term_i_abs} + {2'b00, fq_term_q_abs[TW-1:1]} :
                                                           {1'b0, fq_term_q_abs} + {2'b00, fq_term_i_abs[TW-1:1]};

  always @(posedge clk) begin
    if (fq_uw_valid_s0) begin
      fq_uw_i_mem[fq_uw_index_s0] <= fq_uw_i_s0;
      fq_uw_q_mem[fq_uw_index_s0] <= fq_uw_q_s0;
    end
    if (fq_block_write) begin
      fq_pilot_i_mem[fq_blocks[1:0]] <= fq_pilot_i_s0;
      fq_pilot_q_mem[fq_blocks[1:0]] <= fq_pilot_q_s0;
      fq_pilot_angle_mem[fq_blocks[1:0]] <= fq_pilot_angle_s0;
    end
  end

  reg            fq_amag_valid;
  reg     [GW:0] fq_amag_value;
  reg            fq_term_amag_valid;
  reg     [ 1:0] fq_term_amag_block;
  reg     [TW:0] fq_term_amag_value;

  integer        block_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_qpsk_r <= 1'b0;
      fq_blocks <= 3'd0;
      fq_pilot_faded_mem <= 4'd0;
      fq_norm_pilot <= {NW{1'b0}};
      fq_amag_valid <= 1'b0;
      fq_amag_value <= {(GW + 1) {1'b0}};
      fq_term_amag_valid <= 1'b0;
      fq_term_amag_block <= 2'd0;
      fq_term_amag_value <= {(TW + 1) {1'b0}};
      for (block_index = 0; block_index < 4; block_index = block_index + 1) begin
        fq_norm_block[block_index] <= {NW{1'b0}};
      end
    end else if (fq_clear_s0) begin
      fq_amag_valid <= 1'b0;
      fq_term_amag_valid <= 1'b0;
      fq_qpsk_r <= fq_qpsk_s0;
      fq_blocks <= 3'd0;
      fq_pilot_faded_mem <= 4'd0;
      fq_norm_pilot <= {NW{1'b0}};
      for (block_index = 0; block_index < 4; block_index = block_index + 1) begin
        fq_norm_block[block_index] <= {NW{1'b0}};
      end
    end else begin
      fq_amag_valid <= fq_uw_valid_s0 || (fq_block_write && !fq_pilot_faded_s0);
      fq_amag_value <= fq_uw_valid_s0 ? fq_amag(fq_uw_i_s0, fq_uw_q_s0) : fq_amag(fq_pilot_i_s0, fq_pilot_q_s0);
      if (fq_amag_valid) begin
        fq_norm_pilot <= fq_norm_pilot + {{(NW - GW - 1) {1'b0}}, fq_amag_value};
      end
      fq_term_amag_valid <= fq_term_valid_s0;
      fq_term_amag_block <= fq_term_addr_s0[5:4];
      fq_term_amag_value <= fq_term_amag;
      if (fq_block_write) begin
        fq_pilot_faded_mem[fq_blocks[1:0]] <= fq_pilot_faded_s0;
        fq_blocks <= fq_blocks + 3'd1;
      end
      if (fq_term_amag_valid) begin
        fq_norm_block[fq_term_amag_block] <= fq_norm_block[fq_term_amag_block] +
                                             {{(NW - TW - 1) {1'b0}}, fq_term_amag_value};
      end
    end
  end

  // candidate and term counters
  reg        [   6:0] fq_term;
  reg        [   6:0] fq_term_last;
  reg        [   6:0] fq_pilot_end;
  reg        [   6:0] fq_fourth_end;
  reg        [CW-1:0] fq_issued;
  reg        [CW-1:0] fq_stage_count;
  reg signed [CW-1:0] fq_k;
  reg        [   3:0] fq_fine_index;
  reg        [PW-1:0] fq_grid;
  reg        [PW-1:0] fq_mid_r;
  reg        [PW-1:0] fq_step_r;
  reg        [NW-1:0] fq_norm_fourth;
  reg        [NW-1:0] fq_norm_first;
  reg        [NW-1:0] fq_norm_second;
  wire                fq_issue;
  wire                fq_issue_uw;
  wire                fq_issue_pilot;
  wire       [   5:0] fq_fourth_index;
  wire       [   1:0] fq_fourth_block;
  wire       [PW-1:0] fq_grid_fourth;

  assign fq_issue = (fq_state == FQ_SCORE);
  assign fq_issue_uw = (fq_term < 7'd8);
  assign fq_issue_pilot = !fq_issue_uw && (fq_term < fq_pilot_end);
  assign fq_fourth_index = fq_term[5:0] - fq_pilot_end[5:0];
  assign fq_fourth_block = fq_fourth_index[5:4];
  assign fq_grid_fourth = {fq_grid[PW-3:0], 2'd0};

  // the fourth-power normalizer of the blocks in, ready one clock after any term
  always @(posedge clk) begin
    fq_norm_first <= fq_norm_block[0] + ((fq_blocks > 3'd1) ? fq_norm_block[1] : {NW{1'b0}});
    fq_norm_second <= ((fq_blocks > 3'd2) ? fq_norm_block[2] : {NW{1'b0}}) +
                      ((fq_blocks > 3'd3) ? fq_norm_block[3] : {NW{1'b0}});
  end

  // candidate frequencies in flight, in issue order
  wire          fq_delta_full_unused;
  wire          fq_delta_empty_unused;
  wire [   3:0] fq_delta_count_unused;
  wire [PW-1:0] fq_delta_head;
  reg           fq_delta_pop;

  erh_fifo #(
      .DEPTH(8),
      .WIDTH(PW)
  ) u_candidates (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (fq_issue && (fq_term == 7'd0)),
      .fifo_wdata(fq_grid),
      .fifo_full (fq_delta_full_unused),
      .fifo_pop  (fq_delta_pop),
      .fifo_rdata(fq_delta_head),
      .fifo_empty(fq_delta_empty_unused),
      .fifo_count(fq_delta_count_unused)
  );

  // fourth-power terms, even slots in one memory and odd slots in the other
  wire            fq_ram_read;
  wire [     5:0] fq_ram_addr;
  wire [2*TW-1:0] fq_even_rdata;
  wire [2*TW-1:0] fq_odd_rdata;

  assign fq_ram_read = fq_issue && !fq_issue_uw && !fq_issue_pilot;
  assign fq_ram_addr = fq_term_valid_s0 ? fq_term_addr_s0 : fq_fourth_index;

  erh_ram_1rw #(
      .DEPTH(64),
      .WIDTH(2 * TW)
  ) u_even_terms (
      .clk      (clk),
      .ram_en   ((fq_term_valid_s0 && !fq_term_odd_s0) || fq_ram_read),
      .ram_we   (fq_term_valid_s0 && !fq_term_odd_s0),
      .ram_addr (fq_ram_addr),
      .ram_wdata({fq_term_q_s0, fq_term_i_s0}),
      .ram_rdata(fq_even_rdata)
  );

  erh_ram_1rw #(
      .DEPTH(64),
      .WIDTH(2 * TW)
  ) u_odd_terms (
      .clk      (clk),
      .ram_en   ((fq_term_valid_s0 && fq_term_odd_s0) || fq_ram_read),
      .ram_we   (fq_term_valid_s0 && fq_term_odd_s0),
      .ram_addr (fq_ram_addr),
      .ram_wdata({fq_term_q_s0, fq_term_i_s0}),
      .ram_rdata(fq_odd_rdata)
  );

  // issue stage: factor, distance and base angle of both lanes
  reg           fq_valid_s1;
  reg           fq_fourth_s1;
  reg           fq_pilot_end_s1;
  reg           fq_last_s1;
  reg  [PW-1:0] fq_factor_s1;
  reg  [  11:0] fq_distance_a_s1;
  reg  [  11:0] fq_distance_b_s1;
  reg  [PW-1:0] fq_base_s1;
  reg  [GW-1:0] fq_term_i_s1;
  reg  [GW-1:0] fq_term_q_s1;
  wire [   2:0] fq_uw_slot;
  wire [   1:0] fq_pilot_slot;
  wire [  11:0] fq_uw_distance;
  wire [  11:0] fq_fourth_distance;
  wire          fq_pilot_faded_now;

  assign fq_uw_slot = fq_term[2:0];
  assign fq_pilot_slot = fq_term[1:0];
  // 8j - 28 as a 12-bit signed number
  assign fq_uw_distance = {6'd0, fq_uw_slot, 3'd0} - 12'd28;
  assign fq_fourth_distance = fq_block_distance(fq_fourth_block) + {4'd0, fq_fourth_index[3:0], 4'd0};
  assign fq_pilot_faded_now = fq_pilot_faded_mem[fq_pilot_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_valid_s1 <= 1'b0;
    end else begin
      fq_valid_s1 <= fq_issue;
    end
  end

  always @(posedge clk) begin
    fq_fourth_s1 <= !fq_issue_uw && !fq_issue_pilot;
    fq_pilot_end_s1 <= (fq_term == fq_pilot_end - 7'd1);
    fq_last_s1 <= (fq_term == fq_term_last);
    fq_base_s1 <= fq_issue_uw ? fq_mid_r : {PW{1'b0}};
    if (fq_issue_uw) begin
      fq_factor_s1 <= fq_step_r + fq_grid;
      fq_distance_a_s1 <= fq_uw_distance;
      fq_term_i_s1 <= fq_uw_i_mem[fq_uw_slot];
      fq_term_q_s1 <= fq_uw_q_mem[fq_uw_slot];
    end else if (fq_issue_pilot) begin
      fq_factor_s1 <= fq_grid;
      fq_distance_a_s1 <= fq_pilot_distance(fq_pilot_slot);
      fq_term_i_s1 <= fq_pilot_faded_now ? {GW{1'b0}} : fq_pilot_i_mem[fq_pilot_slot];
      fq_term_q_s1 <= fq_pilot_faded_now ? {GW{1'b0}} : fq_pilot_q_mem[fq_pilot_slot];
    end else begin
      fq_factor_s1 <= fq_grid_fourth;
      fq_distance_a_s1 <= fq_fourth_distance;
      fq_term_i_s1 <= {GW{1'b0}};
      fq_term_q_s1 <= {GW{1'b0}};
    end
    fq_distance_b_s1 <= fq_fourth_distance + 12'd8;
  end

  // angle products
  reg                  fq_valid_s2;
  reg                  fq_fourth_s2;
  reg                  fq_pilot_end_s2;
  reg                  fq_last_s2;
  reg         [PW-1:0] fq_base_s2;
  reg         [PW-1:0] fq_product_a_s2;
  reg         [  15:0] fq_product_b_s2;
  reg         [GW-1:0] fq_term_a_i_s2;
  reg         [GW-1:0] fq_term_a_q_s2;
  reg         [GW-1:0] fq_term_b_i_s2;
  reg         [GW-1:0] fq_term_b_q_s2;
  // only the angle modulo a turn is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  35:0] fq_product_a;
  wire signed [  35:0] fq_product_b;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fq_product_a = $signed(fq_factor_s1) * $signed(fq_distance_a_s1);
  assign fq_product_b = $signed(fq_factor_s1) * $signed(fq_distance_b_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_valid_s2 <= 1'b0;
    end else begin
      fq_valid_s2 <= fq_valid_s1;
    end
  end

  always @(posedge clk) begin
    fq_fourth_s2 <= fq_fourth_s1;
    fq_pilot_end_s2 <= fq_pilot_end_s1;
    fq_last_s2 <= fq_last_s1;
    fq_base_s2 <= fq_base_s1;
    fq_product_a_s2 <= fq_product_a[PW-1:0];
    fq_product_b_s2 <= fq_product_b[PW-1:8];
    if (fq_fourth_s1) begin
      fq_term_a_i_s2 <= {{(GW - TW) {fq_even_rdata[TW-1]}}, fq_even_rdata[TW-1:0]};
      fq_term_a_q_s2 <= {{(GW - TW) {fq_even_rdata[2*TW-1]}}, fq_even_rdata[2*TW-1:TW]};
    end else begin
      fq_term_a_i_s2 <= fq_term_i_s1;
      fq_term_a_q_s2 <= fq_term_q_s1;
    end
    fq_term_b_i_s2 <= {{(GW - TW) {fq_odd_rdata[TW-1]}}, fq_odd_rdata[TW-1:0]};
    fq_term_b_q_s2 <= {{(GW - TW) {fq_odd_rdata[2*TW-1]}}, fq_odd_rdata[2*TW-1:TW]};
  end

  // rotation angles
  reg           fq_valid_s3;
  reg           fq_fourth_s3;
  reg  [   2:0] fq_tag_s3;
  reg  [  15:0] fq_angle_a_s3;
  reg  [  15:0] fq_angle_b_s3;
  reg  [GW-1:0] fq_term_a_i_s3;
  reg  [GW-1:0] fq_term_a_q_s3;
  reg  [GW-1:0] fq_term_b_i_s3;
  reg  [GW-1:0] fq_term_b_q_s3;
  // the cordic takes the upper 16 bits of the angle
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PW-1:0] fq_angle_a;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fq_angle_a = fq_base_s2 + fq_product_a_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_valid_s3 <= 1'b0;
    end else begin
      fq_valid_s3 <= fq_valid_s2;
    end
  end

  always @(posedge clk) begin
    fq_fourth_s3 <= fq_fourth_s2;
    fq_tag_s3 <= {fq_fourth_s2, fq_pilot_end_s2, fq_last_s2};
    fq_angle_a_s3 <= -fq_angle_a[PW-1:8];
    fq_angle_b_s3 <= -fq_product_b_s2;
    fq_term_a_i_s3 <= fq_term_a_i_s2;
    fq_term_a_q_s3 <= fq_term_a_q_s2;
    fq_term_b_i_s3 <= fq_term_b_i_s2;
    fq_term_b_q_s3 <= fq_term_b_q_s2;
  end

  // term rotations, lane b carries the odd fourth-power slots beside lane a
  wire          fq_rot_a_valid;
  wire [   2:0] fq_rot_a_tag;
  wire [RW-1:0] fq_rot_a_x;
  wire [RW-1:0] fq_rot_a_y;
  wire [  15:0] fq_rot_a_angle_unused;
  wire          fq_rot_b_valid_unused;
  wire          fq_rot_b_tag_unused;
  wire [RW-1:0] fq_rot_b_x;
  wire [RW-1:0] fq_rot_b_y;
  wire [  15:0] fq_rot_b_angle_unused;

  erh_sync_cordic #(
      .VECTORING (0),
      .WIDTH     (GW),
      .ITERATIONS(14),
      .STEPS     (1),
      .TAG_WIDTH (3)
  ) u_rotate_a (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid_in (fq_valid_s3),
      .cordic_tag_in   (fq_tag_s3),
      .cordic_x_in     (fq_term_a_i_s3),
      .cordic_y_in     (fq_term_a_q_s3),
      .cordic_angle_in (fq_angle_a_s3),
      .cordic_valid_out(fq_rot_a_valid),
      .cordic_tag_out  (fq_rot_a_tag),
      .cordic_x_out    (fq_rot_a_x),
      .cordic_y_out    (fq_rot_a_y),
      .cordic_angle_out(fq_rot_a_angle_unused)
  );

  erh_sync_cordic #(
      .VECTORING (0),
      .WIDTH     (GW),
      .ITERATIONS(14),
      .STEPS     (1),
      .TAG_WIDTH (1)
  ) u_rotate_b (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid_in (fq_valid_s3 && fq_fourth_s3),
      .cordic_tag_in   (1'b0),
      .cordic_x_in     (fq_term_b_i_s3),
      .cordic_y_in     (fq_term_b_q_s3),
      .cordic_angle_in (fq_angle_b_s3),
      .cordic_valid_out(fq_rot_b_valid_unused),
      .cordic_tag_out  (fq_rot_b_tag_unused),
      .cordic_x_out    (fq_rot_b_x),
      .cordic_y_out    (fq_rot_b_y),
      .cordic_angle_out(fq_rot_b_angle_unused)
  );

  // coherent sums, one for the uw and pilots and one for the fourth powers
  reg signed  [SW-1:0] fq_sum_p_i;
  reg signed  [SW-1:0] fq_sum_p_q;
  reg signed  [SW-1:0] fq_sum_f_i;
  reg signed  [SW-1:0] fq_sum_f_q;
  reg                  fq_vec_valid_in;
  reg                  fq_vec_last_in;
  reg                  fq_proj_valid_in;
  reg         [GW-1:0] fq_proj_x_in;
  reg         [GW-1:0] fq_proj_y_in;
  reg         [GW-1:0] fq_vec_x_in;
  reg         [GW-1:0] fq_vec_y_in;
  wire                 fq_rot_fourth;
  wire                 fq_rot_pilot_end;
  wire                 fq_rot_last;
  wire signed [SW-1:0] fq_rot_a_i_wide;
  wire signed [SW-1:0] fq_rot_a_q_wide;
  wire signed [SW-1:0] fq_rot_b_i_wide;
  wire signed [SW-1:0] fq_rot_b_q_wide;
  wire signed [SW-1:0] fq_sum_p_i_next;
  wire signed [SW-1:0] fq_sum_p_q_next;
  wire signed [SW-1:0] fq_sum_f_i_next;
  wire signed [SW-1:0] fq_sum_f_q_next;

  assign {fq_rot_fourth, fq_rot_pilot_end, fq_rot_last} = fq_rot_a_tag;
  assign fq_rot_a_i_wide = {{(SW - RW) {fq_rot_a_x[RW-1]}}, fq_rot_a_x};
  assign fq_rot_a_q_wide = {{(SW - RW) {fq_rot_a_y[RW-1]}}, fq_rot_a_y};
  assign fq_rot_b_i_wide = {{(SW - RW) {fq_rot_b_x[RW-1]}}, fq_rot_b_x};
  assign fq_rot_b_q_wide = {{(SW - RW) {fq_rot_b_y[RW-1]}}, fq_rot_b_y};
  assign fq_sum_p_i_next = fq_sum_p_i + fq_rot_a_i_wide;
  assign fq_sum_p_q_next = fq_sum_p_q + fq_rot_a_q_wide;
  assign fq_sum_f_i_next = fq_sum_f_i + fq_rot_a_i_wide + fq_rot_b_i_wide;
  assign fq_sum_f_q_next = fq_sum_f_q + fq_rot_a_q_wide + fq_rot_b_q_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_sum_p_i <= {SW{1'b0}};
      fq_sum_p_q <= {SW{1'b0}};
      fq_sum_f_i <= {SW{1'b0}};
      fq_sum_f_q <= {SW{1'b0}};
      fq_vec_valid_in <= 1'b0;
      fq_vec_last_in <= 1'b0;
      fq_vec_x_in <= {GW{1'b0}};
      fq_vec_y_in <= {GW{1'b0}};
      fq_proj_valid_in <= 1'b0;
      fq_proj_x_in <= {GW{1'b0}};
      fq_proj_y_in <= {GW{1'b0}};
    end else begin
      fq_vec_valid_in  <= 1'b0;
      fq_proj_valid_in <= 1'b0;
      if (fq_rot_a_valid && !fq_rot_fourth) begin
        if (fq_rot_pilot_end) begin
          fq_sum_p_i <= {SW{1'b0}};
          fq_sum_p_q <= {SW{1'b0}};
          fq_vec_valid_in <= 1'b1;
          fq_vec_last_in <= fq_rot_last;
          fq_vec_x_in <= fq_clamp_sum(fq_sum_p_i_next, 1'b0);
          fq_vec_y_in <= fq_clamp_sum(fq_sum_p_q_next, 1'b0);
        end else begin
          fq_sum_p_i <= fq_sum_p_i_next;
          fq_sum_p_q <= fq_sum_p_q_next;
        end
      end
      if (fq_rot_a_valid && fq_rot_fourth) begin
        if (fq_rot_last) begin
          fq_sum_f_i <= {SW{1'b0}};
          fq_sum_f_q <= {SW{1'b0}};
          fq_proj_valid_in <= 1'b1;
          fq_proj_x_in <= fq_clamp_sum(fq_sum_f_i_next, 1'b1);
          fq_proj_y_in <= fq_clamp_sum(fq_sum_f_q_next, 1'b1);
        end else begin
          fq_sum_f_i <= fq_sum_f_i_next;
          fq_sum_f_q <= fq_sum_f_q_next;
        end
      end
    end
  end

  // magnitude and angle of the uw and pilot sum
  wire          fq_vec_valid;
  wire          fq_vec_last;
  wire [RW-1:0] fq_vec_mag;
  wire [RW-1:0] fq_vec_y_unused;
  wire [  15:0] fq_vec_angle;

  erh_sync_cordic #(
      .VECTORING (1),
      .WIDTH     (GW),
      .ITERATIONS(14),
      .STEPS     (1),
      .TAG_WIDTH (1)
  ) u_magnitude (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid_in (fq_vec_valid_in),
      .cordic_tag_in   (fq_vec_last_in),
      .cordic_x_in     (fq_vec_x_in),
      .cordic_y_in     (fq_vec_y_in),
      .cordic_angle_in (16'd0),
      .cordic_valid_out(fq_vec_valid),
      .cordic_tag_out  (fq_vec_last),
      .cordic_x_out    (fq_vec_mag),
      .cordic_y_out    (fq_vec_y_unused),
      .cordic_angle_out(fq_vec_angle)
  );

  // the fourth-power sum turned back by four times the candidate's phase, its real part taken
  reg  [RW-1:0] fq_mag_p;
  reg  [  15:0] fq_angle_p;
  wire          fq_proj_valid;
  wire          fq_proj_tag_unused;
  wire [RW-1:0] fq_proj_x;
  wire [RW-1:0] fq_proj_y_unused;
  wire [  15:0] fq_proj_angle_unused;
  wire [  15:0] fq_proj_angle;
  wire [RW-1:0] fq_proj_gain;

  assign fq_proj_angle = -{fq_angle_p[13:0], 2'b00};
  // qpsk points at odd multiples of 45 degrees have a negative fourth power
  assign fq_proj_gain  = fq_proj_x[RW-1] ? -fq_proj_x : {RW{1'b0}};

  erh_sync_cordic #(
      .VECTORING (0),
      .WIDTH     (GW),
      .ITERATIONS(14),
      .STEPS     (1),
      .TAG_WIDTH (1)
  ) u_project (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid_in (fq_proj_valid_in),
      .cordic_tag_in   (1'b0),
      .cordic_x_in     (fq_proj_x_in),
      .cordic_y_in     (fq_proj_y_in),
      .cordic_angle_in (fq_proj_angle),
      .cordic_valid_out(fq_proj_valid),
      .cordic_tag_out  (fq_proj_tag_unused),
      .cordic_x_out    (fq_proj_x),
      .cordic_y_out    (fq_proj_y_unused),
      .cordic_angle_out(fq_proj_angle_unused)
  );

  // candidate scores: the uw and pilot magnitude alone, or with the fourth power weighed in the fine stage
  reg                   fq_final_valid;
  reg [         RW-1:0] fq_final_mag_p;
  reg [           15:0] fq_final_angle;
  reg [         RW-1:0] fq_final_mag_f;
  reg                   fq_weight_valid;
  reg [         RW-1:0] fq_weight_mag_p;
  reg [           15:0] fq_weight_angle;
  reg [      RW+NW-1:0] fq_weight_product_p;
  // the weight has 8 fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [         RW+7:0] fq_weight_product_f;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                   fq_norm_valid;
  reg [           15:0] fq_norm_angle;
  reg [      RW+NW-1:0] fq_norm_product_p;
  reg [      RW+NW-1:0] fq_norm_product_f;
  reg [         RW-1:0] fq_norm_mag_p;
  reg                   fq_score_valid;
  reg [SCORE_WIDTH-1:0] fq_score;
  reg [           15:0] fq_score_angle;
  reg [SCORE_WIDTH-1:0] fq_best_score;
  reg [           15:0] fq_best_angle;
  reg [         PW-1:0] fq_best_delta;
  reg [         CW-1:0] fq_scored;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_mag_p <= {RW{1'b0}};
      fq_angle_p <= 16'd0;
      fq_final_valid <= 1'b0;
      fq_final_mag_p <= {RW{1'b0}};
      fq_final_angle <= 16'd0;
      fq_final_mag_f <= {RW{1'b0}};
      fq_weight_valid <= 1'b0;
      fq_weight_mag_p <= {RW{1'b0}};
      fq_weight_angle <= 16'd0;
      fq_norm_valid <= 1'b0;
      fq_norm_angle <= 16'd0;
      fq_norm_mag_p <= {RW{1'b0}};
      fq_score_valid <= 1'b0;
      fq_score <= {SCORE_WIDTH{1'b0}};
      fq_score_angle <= 16'd0;
      fq_best_score <= {SCORE_WIDTH{1'b0}};
      fq_best_angle <= 16'd0;
      fq_best_delta <= {PW{1'b0}};
      fq_scored <= {CW{1'b0}};
      fq_delta_pop <= 1'b0;
    end else begin
      fq_final_valid <= 1'b0;
      fq_delta_pop   <= 1'b0;
      if (fq_vec_valid) begin
        fq_mag_p   <= fq_vec_mag;
        fq_angle_p <= fq_vec_angle;
      end
      if (fq_vec_valid && fq_vec_last) begin
        fq_final_valid <= 1'b1;
        fq_final_mag_p <= fq_vec_mag;
        fq_final_angle <= fq_vec_angle;
        fq_final_mag_f <= {RW{1'b0}};
      end else if (fq_proj_valid) begin
        fq_final_valid <= 1'b1;
        fq_final_mag_p <= fq_mag_p;
        fq_final_angle <= fq_angle_p;
        fq_final_mag_f <= fq_proj_gain;
      end

      fq_weight_valid <= fq_final_valid;
      fq_weight_mag_p <= fq_final_mag_p;
      fq_weight_angle <= fq_final_angle;

      fq_norm_valid   <= fq_weight_valid;
      fq_norm_angle   <= fq_weight_angle;
      fq_norm_mag_p   <= fq_weight_mag_p;

      fq_score_valid  <= fq_norm_valid;
      fq_score_angle  <= fq_norm_angle;
      if (fq_stage == STAGE_FINE) begin
        fq_score <= {1'b0, fq_norm_product_p} + {1'b0, fq_norm_product_f};
      end else begin
        fq_score <= {{(SCORE_WIDTH - RW) {1'b0}}, fq_norm_mag_p};
      end

      // a later candidate must score strictly higher, so a tie stays with the earlier one
      if (fq_state == FQ_NEXT) begin
        fq_scored <= {CW{1'b0}};
      end else if (fq_score_valid) begin
        fq_scored <= fq_scored + 1'b1;
        fq_delta_pop <= 1'b1;
        if ((fq_scored == {CW{1'b0}}) || (fq_score > fq_best_score)) begin
          fq_best_score <= fq_score;
          fq_best_angle <= fq_score_angle;
          fq_best_delta <= fq_delta_head;
        end
      end
    end
  end

  always @(posedge clk) begin
    fq_weight_product_p <= fq_final_mag_p * fq_norm_fourth;
    fq_weight_product_f <= fq_final_mag_f * FOURTH_WEIGHT;
    fq_norm_product_p   <= fq_weight_product_p;
    fq_norm_product_f   <= fq_weight_product_f[RW+7:8] * fq_norm_pilot;
  end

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
      .an_pilot_angles({fq_pilot_angle_mem[3], fq_pilot_angle_mem[2], fq_pilot_angle_mem[1], fq_pilot_angle_mem[0]}),
      .an_pilot_faded(fq_pilot_faded_mem),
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
  assign fq_fine_wanted = fq_qpsk_r && (fq_blocks != 3'd0);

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
              fq_norm_fourth  <= fq_norm_first + fq_norm_second;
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

  // busy is registered, one clock ahead of the state it stands for
  reg fq_busy_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_busy_r <= 1'b0;
    end else begin
      fq_busy_r <= fq_start || ((fq_state == FQ_IDLE) ? fq_start_s0 : !((fq_state == FQ_ANCHORS) && an_done));
    end
  end

  assign fq_busy = fq_busy_r;

endmodule
