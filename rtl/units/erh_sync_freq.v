module erh_sync_freq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fq_clear,
    input  wire        fq_qpsk,
    input  wire        fq_uw_valid,
    input  wire [ 2:0] fq_uw_index,
    input  wire [17:0] fq_uw_i,
    input  wire [17:0] fq_uw_q,
    input  wire        fq_pilot_valid,
    input  wire [17:0] fq_pilot_i,
    input  wire [17:0] fq_pilot_q,
    input  wire [15:0] fq_pilot_angle,
    input  wire        fq_pilot_faded,
    input  wire        fq_term_valid,
    input  wire [ 5:0] fq_term_addr,
    input  wire        fq_term_odd,
    input  wire [15:0] fq_term_i,
    input  wire [15:0] fq_term_q,
    input  wire        fq_start,
    input  wire [23:0] fq_mid,
    input  wire [23:0] fq_step,
    output reg         fq_job_valid,
    output reg         fq_job_last,
    output reg  [23:0] fq_job_pilot_start,
    output reg  [23:0] fq_job_payload_start,
    output reg  [23:0] fq_job_slope,
    output reg         fq_done,
    output reg  [23:0] fq_loop_phase,
    output reg  [23:0] fq_loop_freq,
    output reg  [23:0] fq_delta,
    output wire        fq_busy
);

  localparam GW = 18;
  localparam TW = 16;
  localparam RW = GW + 2;
  localparam AW = 24;
  localparam MW = 22;
  localparam SCORE_WIDTH = 28;
  localparam KW = 6;
  localparam [2:0] MAX_BLOCKS = 3'd4;
  localparam [23:0] GRID_STEP = 24'd3972;
  localparam [KW-1:0] GRID_HALF = 6'd17;
  localparam [KW-1:0] CANDIDATES = 2 * GRID_HALF + 1;
  localparam PILOT_SHIFT = 6;
  localparam FOURTH_SHIFT = 5;
  localparam [15:0] FOURTH_WEIGHT = 16'd0;
  localparam WEIGHT_SHIFT = 12;
  // round(2^24 / 292) from the uw centre to the first pilot, round(2^24 / 264) between pilots
  localparam [15:0] INV_FIRST = 16'd57456;
  localparam [15:0] INV_PERIOD = 16'd63550;

  localparam STATE_WIDTH = 4;
  localparam [STATE_WIDTH-1:0] FQ_IDLE = 4'd0;
  localparam [STATE_WIDTH-1:0] FQ_SCORE = 4'd1;
  localparam [STATE_WIDTH-1:0] FQ_DRAIN = 4'd2;
  localparam [STATE_WIDTH-1:0] FQ_CHOSEN = 4'd3;
  localparam [STATE_WIDTH-1:0] FQ_LINE = 4'd4;
  localparam [STATE_WIDTH-1:0] FQ_ANCHOR = 4'd5;
  localparam [STATE_WIDTH-1:0] FQ_RESIDUAL = 4'd6;
  localparam [STATE_WIDTH-1:0] FQ_PRODUCT = 4'd7;
  localparam [STATE_WIDTH-1:0] FQ_SLOPE = 4'd8;
  localparam [STATE_WIDTH-1:0] FQ_JOB = 4'd9;
  localparam [STATE_WIDTH-1:0] FQ_SETTLE = 4'd10;
  localparam [STATE_WIDTH-1:0] FQ_FINISH = 4'd11;

  function [GW-1:0] fq_clamp_sum;
    input signed [AW-1:0] value;
    input shift_fourth;
    reg signed [AW-1:0] shifted;
    begin
      shifted = shift_fourth ? (value >>> FOURTH_SHIFT) : (value >>> PILOT_SHIFT);
      if (shifted[AW-1:GW-1] == {(AW - GW + 1) {shifted[AW-1]}}) begin
        fq_clamp_sum = shifted[GW-1:0];
      end else begin
        fq_clamp_sum = {shifted[AW-1], {(GW - 1) {!shifted[AW-1]}}};
      end
    end
  endfunction

  // distance of a term from the uw centre in symbols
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
  reg                   fq_qpsk_r;
  reg [            2:0] fq_blocks;

  assign fq_busy = (fq_state != FQ_IDLE);

  // hold terms
  reg [GW-1:0] fq_uw_i_mem        [0:7];
  reg [GW-1:0] fq_uw_q_mem        [0:7];
  reg [GW-1:0] fq_pilot_i_mem     [0:3];
  reg [GW-1:0] fq_pilot_q_mem     [0:3];
  reg [  15:0] fq_pilot_angle_mem [0:3];
  reg [   3:0] fq_pilot_faded_mem;

  always @(posedge clk) begin
    if (fq_uw_valid) begin
      fq_uw_i_mem[fq_uw_index] <= fq_uw_i;
      fq_uw_q_mem[fq_uw_index] <= fq_uw_q;
    end
    if (fq_pilot_valid && (fq_blocks != MAX_BLOCKS)) begin
      fq_pilot_i_mem[fq_blocks[1:0]] <= fq_pilot_i;
      fq_pilot_q_mem[fq_blocks[1:0]] <= fq_pilot_q;
      fq_pilot_angle_mem[fq_blocks[1:0]] <= fq_pilot_angle;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_qpsk_r <= 1'b0;
      fq_blocks <= 3'd0;
      fq_pilot_faded_mem <= 4'd0;
    end else if (fq_clear) begin
      fq_qpsk_r <= fq_qpsk;
      fq_blocks <= 3'd0;
      fq_pilot_faded_mem <= 4'd0;
    end else if (fq_pilot_valid && (fq_blocks != MAX_BLOCKS)) begin
      fq_pilot_faded_mem[fq_blocks[1:0]] <= fq_pilot_faded;
      fq_blocks <= fq_blocks + 3'd1;
    end
  end

  // candidate and term counters
  reg        [   6:0] fq_term;
  reg        [   6:0] fq_term_last;
  reg        [   6:0] fq_pilot_end;
  reg signed [KW-1:0] fq_k;
  reg        [  23:0] fq_grid;
  reg        [KW-1:0] fq_issued;
  reg        [  23:0] fq_mid_r;
  reg        [  23:0] fq_step_r;
  wire                fq_issue;
  wire                fq_issue_uw;
  wire                fq_issue_pilot;
  wire       [   5:0] fq_fourth_index;
  wire       [   1:0] fq_fourth_block;
  wire       [  23:0] fq_grid_fourth;

  assign fq_issue = (fq_state == FQ_SCORE);
  assign fq_issue_uw = (fq_term < 7'd8);
  assign fq_issue_pilot = !fq_issue_uw && (fq_term < fq_pilot_end);
  assign fq_fourth_index = fq_term[5:0] - fq_pilot_end[5:0];
  assign fq_fourth_block = fq_fourth_index[5:4];
  assign fq_grid_fourth = {fq_grid[21:0], 2'd0};

  // fourth-power terms, even slots in one memory and odd slots in the other
  wire        fq_ram_read;
  wire [ 5:0] fq_ram_addr;
  wire [31:0] fq_even_rdata;
  wire [31:0] fq_odd_rdata;

  assign fq_ram_read = fq_issue && !fq_issue_uw && !fq_issue_pilot;
  assign fq_ram_addr = fq_term_valid ? fq_term_addr : fq_fourth_index[5:0];

  erh_ram_1rw #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_even_terms (
      .clk      (clk),
      .ram_en   ((fq_term_valid && !fq_term_odd) || fq_ram_read),
      .ram_we   (fq_term_valid && !fq_term_odd),
      .ram_addr (fq_ram_addr),
      .ram_wdata({fq_term_q, fq_term_i}),
      .ram_rdata(fq_even_rdata)
  );

  erh_ram_1rw #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_odd_terms (
      .clk      (clk),
      .ram_en   ((fq_term_valid && fq_term_odd) || fq_ram_read),
      .ram_we   (fq_term_valid && fq_term_odd),
      .ram_addr (fq_ram_addr),
      .ram_wdata({fq_term_q, fq_term_i}),
      .ram_rdata(fq_odd_rdata)
  );

  // issue stage: factor, distance and base angle of both lanes
  reg                 fq_valid_s1;
  reg                 fq_fourth_s1;
  reg                 fq_group_end_s1;
  reg                 fq_candidate_end_s1;
  reg signed [KW-1:0] fq_k_s1;
  reg        [  23:0] fq_factor_s1;
  reg        [  11:0] fq_distance_a_s1;
  reg        [  11:0] fq_distance_b_s1;
  reg        [  23:0] fq_base_s1;
  reg        [GW-1:0] fq_term_i_s1;
  reg        [GW-1:0] fq_term_q_s1;
  wire       [   2:0] fq_uw_slot;
  wire       [   1:0] fq_pilot_slot;
  wire       [  11:0] fq_uw_distance;
  wire                fq_pilot_faded_now;

  assign fq_uw_slot = fq_term[2:0];
  assign fq_pilot_slot = fq_term[1:0];
  // 8j - 28 as a 12-bit signed number
  assign fq_uw_distance = {6'd0, fq_uw_slot, 3'd0} - 12'd28;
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
    fq_group_end_s1 <= (fq_term == fq_pilot_end - 7'd1) ||
                       (!fq_issue_uw && !fq_issue_pilot && (fq_fourth_index[3:0] == 4'd15));
    fq_candidate_end_s1 <= (fq_term == fq_term_last);
    fq_k_s1 <= fq_k;
    fq_base_s1 <= fq_issue_uw ? fq_mid_r : 24'd0;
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
      fq_distance_a_s1 <= fq_block_distance(fq_fourth_block) + {4'd0, fq_fourth_index[3:0], 4'd0};
      fq_term_i_s1 <= {GW{1'b0}};
      fq_term_q_s1 <= {GW{1'b0}};
    end
    fq_distance_b_s1 <= fq_block_distance(fq_fourth_block) + {4'd0, fq_fourth_index[3:0], 4'd0} + 12'd8;
  end

  // angle products
  reg                  fq_valid_s2;
  reg                  fq_fourth_s2;
  reg                  fq_group_end_s2;
  reg                  fq_candidate_end_s2;
  reg signed  [KW-1:0] fq_k_s2;
  reg         [  23:0] fq_base_s2;
  reg         [  23:0] fq_product_a_s2;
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
    fq_group_end_s2 <= fq_group_end_s1;
    fq_candidate_end_s2 <= fq_candidate_end_s1;
    fq_k_s2 <= fq_k_s1;
    fq_base_s2 <= fq_base_s1;
    fq_product_a_s2 <= fq_product_a[23:0];
    fq_product_b_s2 <= fq_product_b[23:8];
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
  reg  [   8:0] fq_tag_s3;
  reg  [  15:0] fq_angle_a_s3;
  reg  [  15:0] fq_angle_b_s3;
  reg  [GW-1:0] fq_term_a_i_s3;
  reg  [GW-1:0] fq_term_a_q_s3;
  reg  [GW-1:0] fq_term_b_i_s3;
  reg  [GW-1:0] fq_term_b_q_s3;
  // the cordic takes the upper 16 bits of the angle
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  23:0] fq_angle_a;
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
    fq_tag_s3 <= {fq_fourth_s2, fq_group_end_s2, fq_candidate_end_s2, fq_k_s2};
    fq_angle_a_s3 <= -fq_angle_a[23:8];
    fq_angle_b_s3 <= -fq_product_b_s2;
    fq_term_a_i_s3 <= fq_term_a_i_s2;
    fq_term_a_q_s3 <= fq_term_a_q_s2;
    fq_term_b_i_s3 <= fq_term_b_i_s2;
    fq_term_b_q_s3 <= fq_term_b_q_s2;
  end

  // term rotations, lane b carries odd fourth-power slots beside lane a
  wire          fq_rot_a_valid;
  wire [   8:0] fq_rot_a_tag;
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
      .TAG_WIDTH (9)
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

  // coherent sums
  reg signed  [AW-1:0] fq_sum_p_i;
  reg signed  [AW-1:0] fq_sum_p_q;
  reg signed  [AW-1:0] fq_sum_f_i;
  reg signed  [AW-1:0] fq_sum_f_q;
  reg                  fq_vec_valid_in;
  reg         [   7:0] fq_vec_tag_in;
  reg         [GW-1:0] fq_vec_x_in;
  reg         [GW-1:0] fq_vec_y_in;
  wire                 fq_rot_fourth;
  wire                 fq_rot_group_end;
  wire signed [AW-1:0] fq_rot_a_i_wide;
  wire signed [AW-1:0] fq_rot_a_q_wide;
  wire signed [AW-1:0] fq_rot_b_i_wide;
  wire signed [AW-1:0] fq_rot_b_q_wide;
  wire signed [AW-1:0] fq_sum_p_i_next;
  wire signed [AW-1:0] fq_sum_p_q_next;
  wire signed [AW-1:0] fq_sum_f_i_next;
  wire signed [AW-1:0] fq_sum_f_q_next;

  assign fq_rot_fourth = fq_rot_a_tag[8];
  assign fq_rot_group_end = fq_rot_a_tag[7];
  assign fq_rot_a_i_wide = {{(AW - RW) {fq_rot_a_x[RW-1]}}, fq_rot_a_x};
  assign fq_rot_a_q_wide = {{(AW - RW) {fq_rot_a_y[RW-1]}}, fq_rot_a_y};
  assign fq_rot_b_i_wide = {{(AW - RW) {fq_rot_b_x[RW-1]}}, fq_rot_b_x};
  assign fq_rot_b_q_wide = {{(AW - RW) {fq_rot_b_y[RW-1]}}, fq_rot_b_y};
  assign fq_sum_p_i_next = fq_sum_p_i + fq_rot_a_i_wide;
  assign fq_sum_p_q_next = fq_sum_p_q + fq_rot_a_q_wide;
  assign fq_sum_f_i_next = fq_sum_f_i + fq_rot_a_i_wide + fq_rot_b_i_wide;
  assign fq_sum_f_q_next = fq_sum_f_q + fq_rot_a_q_wide + fq_rot_b_q_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_sum_p_i <= {AW{1'b0}};
      fq_sum_p_q <= {AW{1'b0}};
      fq_sum_f_i <= {AW{1'b0}};
      fq_sum_f_q <= {AW{1'b0}};
      fq_vec_valid_in <= 1'b0;
      fq_vec_tag_in <= 8'd0;
      fq_vec_x_in <= {GW{1'b0}};
      fq_vec_y_in <= {GW{1'b0}};
    end else begin
      fq_vec_valid_in <= 1'b0;
      if (fq_rot_a_valid && !fq_rot_fourth) begin
        if (fq_rot_group_end) begin
          fq_sum_p_i <= {AW{1'b0}};
          fq_sum_p_q <= {AW{1'b0}};
          fq_vec_valid_in <= 1'b1;
          fq_vec_tag_in <= {fq_rot_a_tag[8], fq_rot_a_tag[6:0]};
          fq_vec_x_in <= fq_clamp_sum(fq_sum_p_i_next, 1'b0);
          fq_vec_y_in <= fq_clamp_sum(fq_sum_p_q_next, 1'b0);
        end else begin
          fq_sum_p_i <= fq_sum_p_i_next;
          fq_sum_p_q <= fq_sum_p_q_next;
        end
      end
      if (fq_rot_a_valid && fq_rot_fourth) begin
        if (fq_rot_group_end) begin
          fq_sum_f_i <= {AW{1'b0}};
          fq_sum_f_q <= {AW{1'b0}};
          fq_vec_valid_in <= 1'b1;
          fq_vec_tag_in <= {fq_rot_a_tag[8], fq_rot_a_tag[6:0]};
          fq_vec_x_in <= fq_clamp_sum(fq_sum_f_i_next, 1'b1);
          fq_vec_y_in <= fq_clamp_sum(fq_sum_f_q_next, 1'b1);
        end else begin
          fq_sum_f_i <= fq_sum_f_i_next;
          fq_sum_f_q <= fq_sum_f_q_next;
        end
      end
    end
  end

  // magnitudes
  wire          fq_vec_valid;
  wire [   7:0] fq_vec_tag;
  wire [RW-1:0] fq_vec_mag;
  wire [RW-1:0] fq_vec_y_unused;
  wire [  15:0] fq_vec_angle;

  erh_sync_cordic #(
      .VECTORING (1),
      .WIDTH     (GW),
      .ITERATIONS(14),
      .TAG_WIDTH (8)
  ) u_magnitude (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid_in (fq_vec_valid_in),
      .cordic_tag_in   (fq_vec_tag_in),
      .cordic_x_in     (fq_vec_x_in),
      .cordic_y_in     (fq_vec_y_in),
      .cordic_angle_in (16'd0),
      .cordic_valid_out(fq_vec_valid),
      .cordic_tag_out  (fq_vec_tag),
      .cordic_x_out    (fq_vec_mag),
      .cordic_y_out    (fq_vec_y_unused),
      .cordic_angle_out(fq_vec_angle)
  );

  // candidate scores
  reg         [         RW-1:0] fq_mag_p;
  reg         [           15:0] fq_angle_p;
  reg         [         MW-1:0] fq_mag_f;
  reg                           fq_final_valid;
  reg         [         RW-1:0] fq_final_mag_p;
  reg         [           15:0] fq_final_angle;
  reg         [         MW-1:0] fq_final_mag_f;
  reg signed  [         KW-1:0] fq_final_k;
  reg                           fq_weight_valid;
  reg         [         RW-1:0] fq_weight_mag_p;
  reg         [           15:0] fq_weight_angle;
  // the weight has 12 fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [        MW+15:0] fq_weight_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [         KW-1:0] fq_weight_k;
  reg                           fq_score_valid;
  reg         [SCORE_WIDTH-1:0] fq_score;
  reg         [           15:0] fq_score_angle;
  reg signed  [         KW-1:0] fq_score_k;
  reg         [SCORE_WIDTH-1:0] fq_best_score;
  reg         [           15:0] fq_best_angle;
  reg signed  [         KW-1:0] fq_best_k;
  reg         [         KW-1:0] fq_scored;
  wire                          fq_vec_fourth;
  wire                          fq_vec_last;
  wire signed [         KW-1:0] fq_vec_k;
  wire        [         MW-1:0] fq_mag_f_next;

  assign fq_vec_fourth = fq_vec_tag[7];
  assign fq_vec_last = fq_vec_tag[6];
  assign fq_vec_k = fq_vec_tag[KW-1:0];
  assign fq_mag_f_next = fq_mag_f + {{(MW - RW) {1'b0}}, fq_vec_mag};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_mag_p <= {RW{1'b0}};
      fq_angle_p <= 16'd0;
      fq_mag_f <= {MW{1'b0}};
      fq_final_valid <= 1'b0;
      fq_final_mag_p <= {RW{1'b0}};
      fq_final_angle <= 16'd0;
      fq_final_mag_f <= {MW{1'b0}};
      fq_final_k <= {KW{1'b0}};
      fq_weight_valid <= 1'b0;
      fq_weight_mag_p <= {RW{1'b0}};
      fq_weight_angle <= 16'd0;
      fq_weight_k <= {KW{1'b0}};
      fq_score_valid <= 1'b0;
      fq_score <= {SCORE_WIDTH{1'b0}};
      fq_score_angle <= 16'd0;
      fq_score_k <= {KW{1'b0}};
      fq_best_score <= {SCORE_WIDTH{1'b0}};
      fq_best_angle <= 16'd0;
      fq_best_k <= {KW{1'b0}};
      fq_scored <= {KW{1'b0}};
    end else begin
      fq_final_valid <= 1'b0;
      if (fq_vec_valid) begin
        if (!fq_vec_fourth) begin
          fq_mag_p   <= fq_vec_mag;
          fq_angle_p <= fq_vec_angle;
        end else begin
          fq_mag_f <= fq_mag_f_next;
        end
        if (fq_vec_last) begin
          fq_mag_f <= {MW{1'b0}};
          fq_final_valid <= 1'b1;
          fq_final_mag_p <= fq_vec_fourth ? fq_mag_p : fq_vec_mag;
          fq_final_angle <= fq_vec_fourth ? fq_angle_p : fq_vec_angle;
          fq_final_mag_f <= fq_vec_fourth ? fq_mag_f_next : {MW{1'b0}};
          fq_final_k <= fq_vec_k;
        end
      end

      fq_weight_valid <= fq_final_valid;
      fq_weight_mag_p <= fq_final_mag_p;
      fq_weight_angle <= fq_final_angle;
      fq_weight_k <= fq_final_k;

      fq_score_valid <= fq_weight_valid;
      fq_score <= {{(SCORE_WIDTH - RW) {1'b0}}, fq_weight_mag_p} +
                  {{(SCORE_WIDTH - MW - 16 + WEIGHT_SHIFT) {1'b0}}, fq_weight_product[MW+15:WEIGHT_SHIFT]};
      fq_score_angle <= fq_weight_angle;
      fq_score_k <= fq_weight_k;

      // a later candidate must score strictly higher, so a tie stays nearer the uw estimate
      if (fq_state == FQ_IDLE) begin
        fq_scored <= {KW{1'b0}};
      end else if (fq_score_valid) begin
        fq_scored <= fq_scored + 1'b1;
        if ((fq_scored == {KW{1'b0}}) || (fq_score > fq_best_score)) begin
          fq_best_score <= fq_score;
          fq_best_angle <= fq_score_angle;
          fq_best_k <= fq_score_k;
        end
      end
    end
  end

  always @(posedge clk) begin
    fq_weight_product <= fq_final_mag_f * FOURTH_WEIGHT;
  end

  // anchors of the chosen line
  reg         [23:0] fq_delta_r;
  reg         [23:0] fq_theta;
  reg         [ 1:0] fq_block;
  reg         [23:0] fq_line_product;
  reg         [23:0] fq_line;
  reg         [23:0] fq_residual;
  reg         [23:0] fq_residual_prev;
  reg         [23:0] fq_anchor_prev;
  reg signed  [24:0] fq_residual_step;
  // the slope keeps bits 40:24 of the product
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [40:0] fq_slope_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [23:0] fq_sigma;
  reg         [23:0] fq_anchor;
  wire        [23:0] fq_chosen_grid;
  wire        [15:0] fq_residual_angle;
  wire               fq_block_faded;
  wire        [15:0] fq_inverse;
  wire        [23:0] fq_sigma_half;
  // only the angle modulo a turn is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [35:0] fq_line_full;
  wire signed [29:0] fq_chosen_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fq_chosen_full = $signed(fq_best_k) * $signed({1'b0, GRID_STEP});
  assign fq_chosen_grid = fq_chosen_full[23:0];
  assign fq_line_full = $signed(fq_delta_r) * $signed(fq_pilot_distance(fq_block));
  assign fq_residual_angle = fq_pilot_angle_mem[fq_block] - fq_line[23:8];
  assign fq_block_faded = fq_pilot_faded_mem[fq_block];
  assign fq_inverse = (fq_block == 2'd0) ? INV_FIRST : INV_PERIOD;
  assign fq_sigma_half = {fq_sigma[23], fq_sigma[23:1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_state <= FQ_IDLE;
      fq_term <= 7'd0;
      fq_term_last <= 7'd0;
      fq_pilot_end <= 7'd0;
      fq_k <= {KW{1'b0}};
      fq_grid <= 24'd0;
      fq_issued <= {KW{1'b0}};
      fq_mid_r <= 24'd0;
      fq_step_r <= 24'd0;
      fq_delta_r <= 24'd0;
      fq_theta <= 24'd0;
      fq_block <= 2'd0;
      fq_line_product <= 24'd0;
      fq_line <= 24'd0;
      fq_residual <= 24'd0;
      fq_residual_prev <= 24'd0;
      fq_anchor_prev <= 24'd0;
      fq_residual_step <= 25'sd0;
      fq_slope_product <= 41'sd0;
      fq_sigma <= 24'd0;
      fq_anchor <= 24'd0;
      fq_job_valid <= 1'b0;
      fq_job_last <= 1'b0;
      fq_job_pilot_start <= 24'd0;
      fq_job_payload_start <= 24'd0;
      fq_job_slope <= 24'd0;
      fq_done <= 1'b0;
      fq_loop_phase <= 24'd0;
      fq_loop_freq <= 24'd0;
      fq_delta <= 24'd0;
    end else begin
      fq_job_valid <= 1'b0;
      fq_done <= 1'b0;
      case (fq_state)
        FQ_IDLE: begin
          if (fq_start) begin
            fq_mid_r <= fq_mid;
            fq_step_r <= fq_step;
            fq_term <= 7'd0;
            fq_pilot_end <= 7'd8 + {4'd0, fq_blocks};
            fq_term_last <= 7'd7 + {4'd0, fq_blocks} + (fq_qpsk_r ? {fq_blocks, 4'd0} : 7'd0);
            fq_k <= {KW{1'b0}};
            fq_grid <= 24'd0;
            fq_issued <= {KW{1'b0}};
            fq_state <= FQ_SCORE;
          end
        end

        // candidates k = 0, -1, 1, -2, 2 and so on
        FQ_SCORE: begin
          if (fq_term == fq_term_last) begin
            fq_term   <= 7'd0;
            fq_issued <= fq_issued + 1'b1;
            if (fq_k[KW-1]) begin
              fq_k <= -fq_k;
              fq_grid <= -fq_grid;
            end else begin
              fq_k <= -fq_k - 1'b1;
              fq_grid <= -fq_grid - GRID_STEP;
            end
            if (fq_issued == CANDIDATES - 1'b1) begin
              fq_state <= FQ_DRAIN;
            end
          end else begin
            fq_term <= fq_term + 7'd1;
          end
        end

        FQ_DRAIN: begin
          if (fq_scored == CANDIDATES) begin
            fq_state <= FQ_CHOSEN;
          end
        end

        FQ_CHOSEN: begin
          fq_delta_r <= fq_chosen_grid;
          fq_theta <= {fq_best_angle, 8'd0};
          fq_anchor_prev <= {fq_best_angle, 8'd0};
          fq_residual_prev <= 24'd0;
          fq_block <= 2'd0;
          fq_state <= FQ_LINE;
        end

        FQ_LINE: begin
          fq_line_product <= fq_line_full[23:0];
          fq_state <= FQ_ANCHOR;
        end

        FQ_ANCHOR: begin
          fq_line  <= fq_theta + fq_line_product;
          fq_state <= FQ_RESIDUAL;
        end

        FQ_RESIDUAL: begin
          // a faded block keeps the previous residual and adds no slope
          fq_residual <= fq_block_faded ? fq_residual_prev : {fq_residual_angle, 8'd0};
          fq_residual_step <= fq_block_faded ? 25'sd0 : $signed(
              {fq_residual_angle[15], fq_residual_angle, 8'd0}
          ) - $signed(
              {fq_residual_prev[23], fq_residual_prev}
          );
          fq_state <= FQ_PRODUCT;
        end

        FQ_PRODUCT: begin
          fq_slope_product <= fq_residual_step * $signed({1'b0, fq_inverse});
          fq_anchor <= fq_line + fq_residual;
          fq_state <= FQ_SLOPE;
        end

        FQ_SLOPE: begin
          fq_sigma <= fq_delta_r + {{7{fq_slope_product[40]}}, fq_slope_product[40:24]};
          fq_state <= FQ_JOB;
        end

        FQ_JOB: begin
          fq_job_valid <= 1'b1;
          fq_job_last <= ({1'b0, fq_block} == fq_blocks - 3'd1);
          fq_job_slope <= fq_sigma;
          fq_job_pilot_start <= fq_anchor - {fq_sigma[22:0], 1'b0} - fq_sigma - fq_sigma_half;
          fq_job_payload_start <= (fq_block == 2'd0) ?
                                  fq_anchor_prev + {fq_sigma[18:0], 5'd0} + fq_sigma_half :
                                  fq_anchor_prev + {fq_sigma[21:0], 2'd0} + fq_sigma_half;
          fq_anchor_prev <= fq_anchor;
          fq_residual_prev <= fq_residual;
          if ({1'b0, fq_block} == fq_blocks - 3'd1) begin
            fq_state <= FQ_SETTLE;
          end else begin
            fq_block <= fq_block + 2'd1;
            fq_state <= FQ_LINE;
          end
        end

        // the phase stage queues the last payload job before it takes the loop state
        FQ_SETTLE: begin
          fq_state <= FQ_FINISH;
        end

        default: begin
          fq_done <= 1'b1;
          fq_loop_phase <= fq_anchor + {fq_sigma[21:0], 2'd0} + fq_sigma_half;
          fq_loop_freq <= fq_sigma;
          fq_delta <= fq_delta_r;
          fq_state <= FQ_IDLE;
        end
      endcase
    end
  end

endmodule
