module erh_sync_freq_score (
    clk,
    rst_n,
    sc_issue,
    sc_issue_uw,
    sc_issue_pilot,
    sc_term,
    sc_term_last,
    sc_pilot_end,
    sc_fourth_index,
    sc_grid,
    sc_mid,
    sc_step,
    sc_fine,
    sc_restart,
    sc_uw_i,
    sc_uw_q,
    sc_pilot_i,
    sc_pilot_q,
    sc_pilot_faded,
    sc_even_rdata,
    sc_odd_rdata,
    sc_norm_pilot,
    sc_norm_fourth,
    sc_scored,
    sc_best_angle,
    sc_best_delta
);

  // the shared include file defines more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GW = ERH_SYNC_GAIN_WIDTH;
  localparam TW = ERH_SYNC_TERM_WIDTH;
  localparam RW = GW + 2;
  localparam PW = ERH_SYNC_ACC_WIDTH;
  localparam SW = 24;
  localparam NW = 24;
  localparam SCORE_WIDTH = 2 * NW - 3;
  localparam CW = 7;
  localparam PILOT_SHIFT = 6;
  localparam FOURTH_SHIFT = 5;
  localparam [7:0] FOURTH_WEIGHT = 8'd23;

  input wire clk;
  input wire rst_n;
  input wire sc_issue;
  input wire sc_issue_uw;
  input wire sc_issue_pilot;
  input wire [6:0] sc_term;
  input wire [6:0] sc_term_last;
  input wire [6:0] sc_pilot_end;
  input wire [ERH_SYNC_TERM_ADDR_WIDTH-1:0] sc_fourth_index;
  input wire [PW-1:0] sc_grid;
  input wire [PW-1:0] sc_mid;
  input wire [PW-1:0] sc_step;
  input wire sc_fine;
  input wire sc_restart;
  input wire [GW-1:0] sc_uw_i;
  input wire [GW-1:0] sc_uw_q;
  input wire [GW-1:0] sc_pilot_i;
  input wire [GW-1:0] sc_pilot_q;
  input wire [3:0] sc_pilot_faded;
  input wire [2*TW-1:0] sc_even_rdata;
  input wire [2*TW-1:0] sc_odd_rdata;
  input wire [NW-1:0] sc_norm_pilot;
  input wire [NW-1:0] sc_norm_fourth;
  output reg [CW-1:0] sc_scored;
  output reg [ERH_SYNC_ANGLE_WIDTH-1:0] sc_best_angle;
  output reg [PW-1:0] sc_best_delta;

  function [GW-1:0] sc_clamp_sum;
    input signed [SW-1:0] value;
    input shift_fourth;
    reg signed [SW-1:0] shifted;
    begin
      shifted = shift_fourth ? (value >>> FOURTH_SHIFT) : (value >>> PILOT_SHIFT);
      if (shifted[SW-1:GW-1] == {(SW - GW + 1) {shifted[SW-1]}}) begin
        sc_clamp_sum = shifted[GW-1:0];
      end else begin
        sc_clamp_sum = {shifted[SW-1], {(GW - 1) {!shifted[SW-1]}}};
      end
    end
  endfunction

  // distance from the uw centre in symbols
  function [11:0] sc_pilot_distance;
    input [1:0] block;
    begin
      case (block)
        2'd0: sc_pilot_distance = 12'd292;
        2'd1: sc_pilot_distance = 12'd556;
        2'd2: sc_pilot_distance = 12'd820;
        default: sc_pilot_distance = 12'd1084;
      endcase
    end
  endfunction

  function [11:0] sc_block_distance;
    input [1:0] block;
    begin
      case (block)
        2'd0: sc_block_distance = 12'd36;
        2'd1: sc_block_distance = 12'd300;
        2'd2: sc_block_distance = 12'd564;
        default: sc_block_distance = 12'd828;
      endcase
    end
  endfunction

  wire [   1:0] sc_fourth_block;
  wire [PW-1:0] sc_grid_fourth;

  assign sc_fourth_block = sc_fourth_index[5:4];
  assign sc_grid_fourth  = {sc_grid[PW-3:0], 2'd0};

  // candidate frequencies in flight, in issue order
  wire          sc_delta_full_unused;
  wire          sc_delta_empty_unused;
  wire [   3:0] sc_delta_count_unused;
  wire [PW-1:0] sc_delta_head;
  reg           sc_delta_pop;

  erh_fifo #(
      .DEPTH(8),
      .WIDTH(PW)
  ) u_candidates (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (sc_issue && (sc_term == 7'd0)),
      .fifo_wdata(sc_grid),
      .fifo_full (sc_delta_full_unused),
      .fifo_pop  (sc_delta_pop),
      .fifo_rdata(sc_delta_head),
      .fifo_empty(sc_delta_empty_unused),
      .fifo_count(sc_delta_count_unused)
  );

  // issue stage: factor, distance and base angle of both lanes
  reg           sc_valid_s1;
  reg           sc_fourth_s1;
  reg           sc_pilot_end_s1;
  reg           sc_last_s1;
  reg  [PW-1:0] sc_factor_s1;
  reg  [  11:0] sc_distance_a_s1;
  reg  [  11:0] sc_distance_b_s1;
  reg  [PW-1:0] sc_base_s1;
  reg  [GW-1:0] sc_term_i_s1;
  reg  [GW-1:0] sc_term_q_s1;
  wire [   2:0] sc_uw_slot;
  wire [   1:0] sc_pilot_slot;
  wire [  11:0] sc_uw_distance;
  wire [  11:0] sc_fourth_distance;
  wire          sc_pilot_faded_now;

  assign sc_uw_slot = sc_term[2:0];
  assign sc_pilot_slot = sc_term[1:0];
  // 8j - 28 as a 12-bit signed number
  assign sc_uw_distance = {6'd0, sc_uw_slot, 3'd0} - 12'd28;
  assign sc_fourth_distance = sc_block_distance(sc_fourth_block) + {4'd0, sc_fourth_index[3:0], 4'd0};
  assign sc_pilot_faded_now = sc_pilot_faded[sc_pilot_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_valid_s1 <= 1'b0;
    end else begin
      sc_valid_s1 <= sc_issue;
    end
  end

  always @(posedge clk) begin
    sc_fourth_s1 <= !sc_issue_uw && !sc_issue_pilot;
    sc_pilot_end_s1 <= (sc_term == sc_pilot_end - 7'd1);
    sc_last_s1 <= (sc_term == sc_term_last);
    sc_base_s1 <= sc_issue_uw ? sc_mid : {PW{1'b0}};
    if (sc_issue_uw) begin
      sc_factor_s1 <= sc_step + sc_grid;
      sc_distance_a_s1 <= sc_uw_distance;
      sc_term_i_s1 <= sc_uw_i;
      sc_term_q_s1 <= sc_uw_q;
    end else if (sc_issue_pilot) begin
      sc_factor_s1 <= sc_grid;
      sc_distance_a_s1 <= sc_pilot_distance(sc_pilot_slot);
      sc_term_i_s1 <= sc_pilot_faded_now ? {GW{1'b0}} : sc_pilot_i;
      sc_term_q_s1 <= sc_pilot_faded_now ? {GW{1'b0}} : sc_pilot_q;
    end else begin
      sc_factor_s1 <= sc_grid_fourth;
      sc_distance_a_s1 <= sc_fourth_distance;
      sc_term_i_s1 <= {GW{1'b0}};
      sc_term_q_s1 <= {GW{1'b0}};
    end
    sc_distance_b_s1 <= sc_fourth_distance + 12'd8;
  end

  // angle products
  reg                  sc_valid_s2;
  reg                  sc_fourth_s2;
  reg                  sc_pilot_end_s2;
  reg                  sc_last_s2;
  reg         [PW-1:0] sc_base_s2;
  reg         [PW-1:0] sc_product_a_s2;
  reg         [  15:0] sc_product_b_s2;
  reg         [GW-1:0] sc_term_a_i_s2;
  reg         [GW-1:0] sc_term_a_q_s2;
  reg         [GW-1:0] sc_term_b_i_s2;
  reg         [GW-1:0] sc_term_b_q_s2;
  // only the angle modulo a turn is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  35:0] sc_product_a;
  wire signed [  35:0] sc_product_b;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sc_product_a = $signed(sc_factor_s1) * $signed(sc_distance_a_s1);
  assign sc_product_b = $signed(sc_factor_s1) * $signed(sc_distance_b_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_valid_s2 <= 1'b0;
    end else begin
      sc_valid_s2 <= sc_valid_s1;
    end
  end

  always @(posedge clk) begin
    sc_fourth_s2 <= sc_fourth_s1;
    sc_pilot_end_s2 <= sc_pilot_end_s1;
    sc_last_s2 <= sc_last_s1;
    sc_base_s2 <= sc_base_s1;
    sc_product_a_s2 <= sc_product_a[PW-1:0];
    sc_product_b_s2 <= sc_product_b[PW-1:8];
    if (sc_fourth_s1) begin
      sc_term_a_i_s2 <= {{(GW - TW) {sc_even_rdata[TW-1]}}, sc_even_rdata[TW-1:0]};
      sc_term_a_q_s2 <= {{(GW - TW) {sc_even_rdata[2*TW-1]}}, sc_even_rdata[2*TW-1:TW]};
    end else begin
      sc_term_a_i_s2 <= sc_term_i_s1;
      sc_term_a_q_s2 <= sc_term_q_s1;
    end
    sc_term_b_i_s2 <= {{(GW - TW) {sc_odd_rdata[TW-1]}}, sc_odd_rdata[TW-1:0]};
    sc_term_b_q_s2 <= {{(GW - TW) {sc_odd_rdata[2*TW-1]}}, sc_odd_rdata[2*TW-1:TW]};
  end

  // rotation angles
  reg           sc_valid_s3;
  reg           sc_fourth_s3;
  reg  [   2:0] sc_tag_s3;
  reg  [  15:0] sc_angle_a_s3;
  reg  [  15:0] sc_angle_b_s3;
  reg  [GW-1:0] sc_term_a_i_s3;
  reg  [GW-1:0] sc_term_a_q_s3;
  reg  [GW-1:0] sc_term_b_i_s3;
  reg  [GW-1:0] sc_term_b_q_s3;
  // the cordic takes the upper 16 bits of the angle
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PW-1:0] sc_angle_a;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sc_angle_a = sc_base_s2 + sc_product_a_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_valid_s3 <= 1'b0;
    end else begin
      sc_valid_s3 <= sc_valid_s2;
    end
  end

  always @(posedge clk) begin
    sc_fourth_s3 <= sc_fourth_s2;
    sc_tag_s3 <= {sc_fourth_s2, sc_pilot_end_s2, sc_last_s2};
    sc_angle_a_s3 <= -sc_angle_a[PW-1:8];
    sc_angle_b_s3 <= -sc_product_b_s2;
    sc_term_a_i_s3 <= sc_term_a_i_s2;
    sc_term_a_q_s3 <= sc_term_a_q_s2;
    sc_term_b_i_s3 <= sc_term_b_i_s2;
    sc_term_b_q_s3 <= sc_term_b_q_s2;
  end

  // term rotations, lane b carries the odd fourth-power slots beside lane a
  wire          sc_rot_a_valid;
  wire [   2:0] sc_rot_a_tag;
  wire [RW-1:0] sc_rot_a_x;
  wire [RW-1:0] sc_rot_a_y;
  wire [  15:0] sc_rot_a_angle_unused;
  wire          sc_rot_b_valid_unused;
  wire          sc_rot_b_tag_unused;
  wire [RW-1:0] sc_rot_b_x;
  wire [RW-1:0] sc_rot_b_y;
  wire [  15:0] sc_rot_b_angle_unused;

  erh_sync_cordic #(
      .VECTORING (0),
      .WIDTH     (GW),
      .ITERATIONS(14),
      .STEPS     (1),
      .TAG_WIDTH (3)
  ) u_rotate_a (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid_in (sc_valid_s3),
      .cordic_tag_in   (sc_tag_s3),
      .cordic_x_in     (sc_term_a_i_s3),
      .cordic_y_in     (sc_term_a_q_s3),
      .cordic_angle_in (sc_angle_a_s3),
      .cordic_valid_out(sc_rot_a_valid),
      .cordic_tag_out  (sc_rot_a_tag),
      .cordic_x_out    (sc_rot_a_x),
      .cordic_y_out    (sc_rot_a_y),
      .cordic_angle_out(sc_rot_a_angle_unused)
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
      .cordic_valid_in (sc_valid_s3 && sc_fourth_s3),
      .cordic_tag_in   (1'b0),
      .cordic_x_in     (sc_term_b_i_s3),
      .cordic_y_in     (sc_term_b_q_s3),
      .cordic_angle_in (sc_angle_b_s3),
      .cordic_valid_out(sc_rot_b_valid_unused),
      .cordic_tag_out  (sc_rot_b_tag_unused),
      .cordic_x_out    (sc_rot_b_x),
      .cordic_y_out    (sc_rot_b_y),
      .cordic_angle_out(sc_rot_b_angle_unused)
  );

  // coherent sums, one for the uw and pilots and one for the fourth powers
  reg signed  [SW-1:0] sc_sum_p_i;
  reg signed  [SW-1:0] sc_sum_p_q;
  reg signed  [SW-1:0] sc_sum_f_i;
  reg signed  [SW-1:0] sc_sum_f_q;
  reg                  sc_vec_valid_in;
  reg                  sc_vec_last_in;
  reg                  sc_proj_valid_in;
  reg         [GW-1:0] sc_proj_x_in;
  reg         [GW-1:0] sc_proj_y_in;
  reg         [GW-1:0] sc_vec_x_in;
  reg         [GW-1:0] sc_vec_y_in;
  wire                 sc_rot_fourth;
  wire                 sc_rot_pilot_end;
  wire                 sc_rot_last;
  wire signed [SW-1:0] sc_rot_a_i_wide;
  wire signed [SW-1:0] sc_rot_a_q_wide;
  wire signed [SW-1:0] sc_rot_b_i_wide;
  wire signed [SW-1:0] sc_rot_b_q_wide;
  wire signed [SW-1:0] sc_sum_p_i_next;
  wire signed [SW-1:0] sc_sum_p_q_next;
  wire signed [SW-1:0] sc_sum_f_i_next;
  wire signed [SW-1:0] sc_sum_f_q_next;

  assign {sc_rot_fourth, sc_rot_pilot_end, sc_rot_last} = sc_rot_a_tag;
  assign sc_rot_a_i_wide = {{(SW - RW) {sc_rot_a_x[RW-1]}}, sc_rot_a_x};
  assign sc_rot_a_q_wide = {{(SW - RW) {sc_rot_a_y[RW-1]}}, sc_rot_a_y};
  assign sc_rot_b_i_wide = {{(SW - RW) {sc_rot_b_x[RW-1]}}, sc_rot_b_x};
  assign sc_rot_b_q_wide = {{(SW - RW) {sc_rot_b_y[RW-1]}}, sc_rot_b_y};
  assign sc_sum_p_i_next = sc_sum_p_i + sc_rot_a_i_wide;
  assign sc_sum_p_q_next = sc_sum_p_q + sc_rot_a_q_wide;
  assign sc_sum_f_i_next = sc_sum_f_i + sc_rot_a_i_wide + sc_rot_b_i_wide;
  assign sc_sum_f_q_next = sc_sum_f_q + sc_rot_a_q_wide + sc_rot_b_q_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_sum_p_i <= {SW{1'b0}};
      sc_sum_p_q <= {SW{1'b0}};
      sc_sum_f_i <= {SW{1'b0}};
      sc_sum_f_q <= {SW{1'b0}};
      sc_vec_valid_in <= 1'b0;
      sc_vec_last_in <= 1'b0;
      sc_vec_x_in <= {GW{1'b0}};
      sc_vec_y_in <= {GW{1'b0}};
      sc_proj_valid_in <= 1'b0;
      sc_proj_x_in <= {GW{1'b0}};
      sc_proj_y_in <= {GW{1'b0}};
    end else begin
      sc_vec_valid_in  <= 1'b0;
      sc_proj_valid_in <= 1'b0;
      if (sc_rot_a_valid && !sc_rot_fourth) begin
        if (sc_rot_pilot_end) begin
          sc_sum_p_i <= {SW{1'b0}};
          sc_sum_p_q <= {SW{1'b0}};
          sc_vec_valid_in <= 1'b1;
          sc_vec_last_in <= sc_rot_last;
          sc_vec_x_in <= sc_clamp_sum(sc_sum_p_i_next, 1'b0);
          sc_vec_y_in <= sc_clamp_sum(sc_sum_p_q_next, 1'b0);
        end else begin
          sc_sum_p_i <= sc_sum_p_i_next;
          sc_sum_p_q <= sc_sum_p_q_next;
        end
      end
      if (sc_rot_a_valid && sc_rot_fourth) begin
        if (sc_rot_last) begin
          sc_sum_f_i <= {SW{1'b0}};
          sc_sum_f_q <= {SW{1'b0}};
          sc_proj_valid_in <= 1'b1;
          sc_proj_x_in <= sc_clamp_sum(sc_sum_f_i_next, 1'b1);
          sc_proj_y_in <= sc_clamp_sum(sc_sum_f_q_next, 1'b1);
        end else begin
          sc_sum_f_i <= sc_sum_f_i_next;
          sc_sum_f_q <= sc_sum_f_q_next;
        end
      end
    end
  end

  // magnitude and angle of the uw and pilot sum
  wire          sc_vec_valid;
  wire          sc_vec_last;
  wire [RW-1:0] sc_vec_mag;
  wire [RW-1:0] sc_vec_y_unused;
  wire [  15:0] sc_vec_angle;

  erh_sync_cordic #(
      .VECTORING (1),
      .WIDTH     (GW),
      .ITERATIONS(14),
      .STEPS     (1),
      .TAG_WIDTH (1)
  ) u_magnitude (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid_in (sc_vec_valid_in),
      .cordic_tag_in   (sc_vec_last_in),
      .cordic_x_in     (sc_vec_x_in),
      .cordic_y_in     (sc_vec_y_in),
      .cordic_angle_in (16'd0),
      .cordic_valid_out(sc_vec_valid),
      .cordic_tag_out  (sc_vec_last),
      .cordic_x_out    (sc_vec_mag),
      .cordic_y_out    (sc_vec_y_unused),
      .cordic_angle_out(sc_vec_angle)
  );

  // the fourth-power sum turned back by four times the candidate's phase, its real part taken
  reg  [RW-1:0] sc_mag_p;
  reg  [  15:0] sc_angle_p;
  wire          sc_proj_valid;
  wire          sc_proj_tag_unused;
  wire [RW-1:0] sc_proj_x;
  wire [RW-1:0] sc_proj_y_unused;
  wire [  15:0] sc_proj_angle_unused;
  wire [  15:0] sc_proj_angle;
  wire [RW-1:0] sc_proj_gain;

  assign sc_proj_angle = -{sc_angle_p[13:0], 2'b00};
  // qpsk points at odd multiples of 45 degrees have a negative fourth power
  assign sc_proj_gain  = sc_proj_x[RW-1] ? -sc_proj_x : {RW{1'b0}};

  erh_sync_cordic #(
      .VECTORING (0),
      .WIDTH     (GW),
      .ITERATIONS(14),
      .STEPS     (1),
      .TAG_WIDTH (1)
  ) u_project (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid_in (sc_proj_valid_in),
      .cordic_tag_in   (1'b0),
      .cordic_x_in     (sc_proj_x_in),
      .cordic_y_in     (sc_proj_y_in),
      .cordic_angle_in (sc_proj_angle),
      .cordic_valid_out(sc_proj_valid),
      .cordic_tag_out  (sc_proj_tag_unused),
      .cordic_x_out    (sc_proj_x),
      .cordic_y_out    (sc_proj_y_unused),
      .cordic_angle_out(sc_proj_angle_unused)
  );

  // candidate scores: the uw and pilot magnitude alone, or with the fourth power weighed in the fine stage
  reg                   sc_final_valid;
  reg [         RW-1:0] sc_final_mag_p;
  reg [           15:0] sc_final_angle;
  reg [         RW-1:0] sc_final_mag_f;
  reg                   sc_weight_valid;
  reg [         RW-1:0] sc_weight_mag_p;
  reg [           15:0] sc_weight_angle;
  reg [      RW+NW-1:0] sc_weight_product_p;
  // the weight has 8 fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [         RW+7:0] sc_weight_product_f;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                   sc_norm_valid;
  reg [           15:0] sc_norm_angle;
  reg [      RW+NW-1:0] sc_norm_product_p;
  reg [      RW+NW-1:0] sc_norm_product_f;
  reg [         RW-1:0] sc_norm_mag_p;
  reg                   sc_score_valid;
  reg [SCORE_WIDTH-1:0] sc_score;
  reg [           15:0] sc_score_angle;
  reg [SCORE_WIDTH-1:0] sc_best_score;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_mag_p <= {RW{1'b0}};
      sc_angle_p <= 16'd0;
      sc_final_valid <= 1'b0;
      sc_final_mag_p <= {RW{1'b0}};
      sc_final_angle <= 16'd0;
      sc_final_mag_f <= {RW{1'b0}};
      sc_weight_valid <= 1'b0;
      sc_weight_mag_p <= {RW{1'b0}};
      sc_weight_angle <= 16'd0;
      sc_norm_valid <= 1'b0;
      sc_norm_angle <= 16'd0;
      sc_norm_mag_p <= {RW{1'b0}};
      sc_score_valid <= 1'b0;
      sc_score <= {SCORE_WIDTH{1'b0}};
      sc_score_angle <= 16'd0;
      sc_best_score <= {SCORE_WIDTH{1'b0}};
      sc_best_angle <= 16'd0;
      sc_best_delta <= {PW{1'b0}};
      sc_scored <= {CW{1'b0}};
      sc_delta_pop <= 1'b0;
    end else begin
      sc_final_valid <= 1'b0;
      sc_delta_pop   <= 1'b0;
      if (sc_vec_valid) begin
        sc_mag_p   <= sc_vec_mag;
        sc_angle_p <= sc_vec_angle;
      end
      if (sc_vec_valid && sc_vec_last) begin
        sc_final_valid <= 1'b1;
        sc_final_mag_p <= sc_vec_mag;
        sc_final_angle <= sc_vec_angle;
        sc_final_mag_f <= {RW{1'b0}};
      end else if (sc_proj_valid) begin
        sc_final_valid <= 1'b1;
        sc_final_mag_p <= sc_mag_p;
        sc_final_angle <= sc_angle_p;
        sc_final_mag_f <= sc_proj_gain;
      end

      sc_weight_valid <= sc_final_valid;
      sc_weight_mag_p <= sc_final_mag_p;
      sc_weight_angle <= sc_final_angle;

      sc_norm_valid   <= sc_weight_valid;
      sc_norm_angle   <= sc_weight_angle;
      sc_norm_mag_p   <= sc_weight_mag_p;

      sc_score_valid  <= sc_norm_valid;
      sc_score_angle  <= sc_norm_angle;
      if (sc_fine) begin
        sc_score <= {1'b0, sc_norm_product_p} + {1'b0, sc_norm_product_f};
      end else begin
        sc_score <= {{(SCORE_WIDTH - RW) {1'b0}}, sc_norm_mag_p};
      end

      // a later candidate must score strictly higher, so a tie stays with the earlier one
      if (sc_restart) begin
        sc_scored <= {CW{1'b0}};
      end else if (sc_score_valid) begin
        sc_scored <= sc_scored + 1'b1;
        sc_delta_pop <= 1'b1;
        if ((sc_scored == {CW{1'b0}}) || (sc_score > sc_best_score)) begin
          sc_best_score <= sc_score;
          sc_best_angle <= sc_score_angle;
          sc_best_delta <= sc_delta_head;
        end
      end
    end
  end

  always @(posedge clk) begin
    sc_weight_product_p <= sc_final_mag_p * sc_norm_fourth;
    sc_weight_product_f <= sc_final_mag_f * FOURTH_WEIGHT;
    sc_norm_product_p   <= sc_weight_product_p;
    sc_norm_product_f   <= sc_weight_product_f[RW+7:8] * sc_norm_pilot;
  end

endmodule
