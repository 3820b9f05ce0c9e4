module erh_detect_corr (
    clk,
    rst_n,
    det_mf_valid,
    det_mf_i,
    det_mf_q,
    det_mf_time,
    cfg_det_energy,
    det_corr_pre_valid,
    det_corr_pre_time,
    det_corr_pre_energy,
    det_corr_pre_half,
    det_corr_cand_valid,
    det_corr_cand_time,
    det_corr_cand_stat,
    det_corr_cand_energy_ok,
    det_corr_cand_d_i,
    det_corr_cand_d_q,
    det_corr_cand_window,
    det_corr_cand_power
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_air.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire det_mf_valid;
  input wire [ERH_MF_WIDTH-1:0] det_mf_i;
  input wire [ERH_MF_WIDTH-1:0] det_mf_q;
  input wire [ERH_TIME_WIDTH-1:0] det_mf_time;
  input wire [ERH_DET_ENERGY_WIDTH-1:0] cfg_det_energy;
  output reg det_corr_pre_valid;
  output reg [ERH_TIME_WIDTH-1:0] det_corr_pre_time;
  output reg [ERH_CORR_ENERGY_WIDTH-1:0] det_corr_pre_energy;
  output reg [ERH_CORR_HALF_WIDTH-1:0] det_corr_pre_half;
  output reg det_corr_cand_valid;
  output reg [ERH_TIME_WIDTH-1:0] det_corr_cand_time;
  output reg [ERH_METRIC_WIDTH-1:0] det_corr_cand_stat;
  output reg det_corr_cand_energy_ok;
  output reg [ERH_CORR_DIFF_WIDTH-1:0] det_corr_cand_d_i;
  output reg [ERH_CORR_DIFF_WIDTH-1:0] det_corr_cand_d_q;
  output reg [ERH_CORR_WINDOW_WIDTH-1:0] det_corr_cand_window;
  output reg [ERH_CORR_POWER_WIDTH-1:0] det_corr_cand_power;

  localparam SW = ERH_MF_WIDTH;
  localparam ENTRY = 2 * SW;
  localparam SPAN = 2 * ERH_UW_SYMBOLS - 1;
  localparam CAND_OFFSET = SPAN;
  localparam WINDOW_HALF = 8;
  localparam DEPTH = CAND_OFFSET + WINDOW_HALF + 2;
  localparam LINE_DEPTH = DEPTH - 1;
  localparam SEGMENTS = 16;
  localparam SEG_SYMBOLS = ERH_UW_SYMBOLS / SEGMENTS;
  localparam SEG_WIDTH = 16;
  localparam PROD_WIDTH = 2 * SEG_WIDTH - 2;
  localparam PAIR_WIDTH = PROD_WIDTH + 1;
  localparam QUAD_WIDTH = PAIR_WIDTH + 2;
  localparam D_WIDTH = 34;
  localparam D_SHIFT = 16;
  localparam DQ_WIDTH = ERH_CORR_DIFF_WIDTH;
  localparam DQ_MAX = (1 << (DQ_WIDTH - 1)) - 1;
  localparam POWER_WIDTH = ERH_CORR_POWER_WIDTH;
  localparam ENERGY_WIDTH = ERH_CORR_ENERGY_WIDTH;
  localparam ENERGY_SHIFT = 13;
  localparam EQ_WIDTH = 16;
  localparam WINDOW_WIDTH = ERH_CORR_WINDOW_WIDTH;
  localparam HALF_WIDTH = ERH_CORR_HALF_WIDTH;
  localparam MAG_WIDTH = 31;
  localparam STAGES = 12;

  // line positions of the tapped samples
  localparam POS_ENERGY_OLD = SPAN + 1;
  localparam POS_HALF_OLD = ERH_UW_SYMBOLS;
  localparam POS_WINDOW_NEW = CAND_OFFSET - WINDOW_HALF + 1;
  localparam POS_WINDOW_OLD = CAND_OFFSET + WINDOW_HALF + 1;
  localparam POS_CAND = CAND_OFFSET;

  reg [LINE_DEPTH*ENTRY-1:0] det_corr_line;
  reg signed [SW-1:0] det_corr_in_i;
  reg signed [SW-1:0] det_corr_in_q;
  reg [ERH_TIME_WIDTH-1:0] det_corr_in_time;
  reg [ERH_DET_ENERGY_WIDTH-1:0] det_corr_cfg_energy;
  reg [STAGES:1] det_corr_stage;
  reg [7:0] det_corr_fill;
  reg det_corr_cand_s1;
  reg det_corr_cand_s5;
  reg det_corr_cand_s9;
  reg [16:0] det_corr_time_low;
  reg [15:0] det_corr_time_high;
  reg [31:0] det_corr_time_s1;
  reg [31:0] det_corr_time_s5;
  reg [31:0] det_corr_time_s9;

  // input registers
  // Every input pin but the clock and reset ends in a register here because the block is laid out
  // alone and timed in its parent with the full input delay of the constraints. The sample is
  // written into the line in stage 1, and stage 1 reads the line through the input register.
  always @(posedge clk) begin
    det_corr_in_i <= det_mf_i;
    det_corr_in_q <= det_mf_q;
    det_corr_in_time <= det_mf_time;
    det_corr_cfg_energy <= cfg_det_energy;
  end

  // the line holds one entry less than the step reads, the newest being the input register
  wire [DEPTH*ENTRY-1:0] det_corr_line_s1 = {det_corr_line, det_corr_in_i, det_corr_in_q};

  // sample line and step bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_corr_line <= {LINE_DEPTH * ENTRY{1'b0}};
      det_corr_fill <= 8'd0;
      det_corr_cand_s1 <= 1'b0;
      det_corr_time_low <= 17'd0;
      det_corr_time_high <= 16'd0;
    end else if (det_corr_stage[1]) begin
      det_corr_line <= det_corr_line_s1[LINE_DEPTH*ENTRY-1:0];
      det_corr_cand_s1 <= (det_corr_fill == CAND_OFFSET);
      det_corr_time_low <= {1'b0, det_corr_in_time[15:0]} - CAND_OFFSET;
      det_corr_time_high <= det_corr_in_time[31:16];
      if (det_corr_fill != CAND_OFFSET) det_corr_fill <= det_corr_fill + 8'd1;
    end
  end

  // the candidate time is moved back in two halves, the upper one a clock later, and is first
  // read at stage 4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_corr_time_s1 <= 32'd0;
    end else if (det_corr_stage[2]) begin
      det_corr_time_s1 <= {det_corr_time_high - {15'd0, det_corr_time_low[16]}, det_corr_time_low[15:0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_corr_stage   <= {STAGES{1'b0}};
      det_corr_cand_s5 <= 1'b0;
      det_corr_cand_s9 <= 1'b0;
      det_corr_time_s5 <= 32'd0;
      det_corr_time_s9 <= 32'd0;
    end else begin
      det_corr_stage <= {det_corr_stage[STAGES-1:1], det_mf_valid};
      if (det_corr_stage[4]) begin
        det_corr_cand_s5 <= det_corr_cand_s1;
        det_corr_time_s5 <= det_corr_time_s1;
      end
      if (det_corr_stage[8]) begin
        det_corr_cand_s9 <= det_corr_cand_s5;
        det_corr_time_s9 <= det_corr_time_s5;
      end
    end
  end

  // coherent segments, adds only
  reg [SEGMENTS*SEG_WIDTH-1:0] det_corr_y_i_s1;
  reg [SEGMENTS*SEG_WIDTH-1:0] det_corr_y_q_s1;

  genvar seg;
  genvar sym;
  generate
    for (seg = 0; seg < SEGMENTS; seg = seg + 1) begin : g_segment
      wire signed [SEG_WIDTH-1:0] term_i[0:SEG_SYMBOLS-1];
      wire signed [SEG_WIDTH-1:0] term_q[0:SEG_SYMBOLS-1];
      for (sym = 0; sym < SEG_SYMBOLS; sym = sym + 1) begin : g_symbol
        localparam integer INDEX = seg * SEG_SYMBOLS + sym;
        localparam integer POS = SPAN - 1 - 2 * INDEX;
        wire signed [SW-1:0] sample_i = det_corr_line_s1[POS*ENTRY+SW+:SW];
        wire signed [SW-1:0] sample_q = det_corr_line_s1[POS*ENTRY+:SW];
        wire signed [SEG_WIDTH-1:0] y_i = {{(SEG_WIDTH - SW) {sample_i[SW-1]}}, sample_i};
        wire signed [SEG_WIDTH-1:0] y_q = {{(SEG_WIDTH - SW) {sample_q[SW-1]}}, sample_q};
        wire bit_i = ERH_UW_BITS[2*INDEX];
        wire bit_q = ERH_UW_BITS[2*INDEX+1];
        // conj(u) * y with u = (1 - 2 bit_i) + j (1 - 2 bit_q)
        assign term_i[sym] = (bit_i ? -y_i : y_i) + (bit_q ? -y_q : y_q);
        assign term_q[sym] = (bit_i ? -y_q : y_q) - (bit_q ? -y_i : y_i);
      end
      // after the load the segments move down one group per clock, so the slots read fixed places;
      // the zeros shifted in stand for the missing pair of the last segment
      wire [SEG_WIDTH-1:0] shift_i;
      wire [SEG_WIDTH-1:0] shift_q;
      if (seg + 4 < SEGMENTS) begin : g_shift
        assign shift_i = det_corr_y_i_s1[(seg+4)*SEG_WIDTH+:SEG_WIDTH];
        assign shift_q = det_corr_y_q_s1[(seg+4)*SEG_WIDTH+:SEG_WIDTH];
      end else begin : g_fill
        assign shift_i = {SEG_WIDTH{1'b0}};
        assign shift_q = {SEG_WIDTH{1'b0}};
      end

      always @(posedge clk) begin
        if (det_corr_stage[1]) begin
          det_corr_y_i_s1[seg*SEG_WIDTH+:SEG_WIDTH] <= term_i[0] + term_i[1] + term_i[2] + term_i[3];
          det_corr_y_q_s1[seg*SEG_WIDTH+:SEG_WIDTH] <= term_q[0] + term_q[1] + term_q[2] + term_q[3];
        end else if (det_corr_stage[2] | det_corr_stage[3] | det_corr_stage[4]) begin
          det_corr_y_i_s1[seg*SEG_WIDTH+:SEG_WIDTH] <= shift_i;
          det_corr_y_q_s1[seg*SEG_WIDTH+:SEG_WIDTH] <= shift_q;
        end
      end
    end
  endgenerate

  // differential products, four segment pairs per clock
  reg signed [PAIR_WIDTH-1:0] det_corr_pair_re_s3[0:3];
  reg signed [PAIR_WIDTH-1:0] det_corr_pair_im_s3[0:3];

  genvar slot;
  generate
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_slot
      wire signed [SEG_WIDTH-1:0] a_i;
      wire signed [SEG_WIDTH-1:0] a_q;
      wire signed [SEG_WIDTH-1:0] b_i;
      wire signed [SEG_WIDTH-1:0] b_q;
      reg signed [PROD_WIDTH-1:0] prod_ii_s2;
      reg signed [PROD_WIDTH-1:0] prod_qq_s2;
      reg signed [PROD_WIDTH-1:0] prod_qi_s2;
      reg signed [PROD_WIDTH-1:0] prod_iq_s2;

      // a slot pairs a segment with the one after it
      assign a_i = det_corr_y_i_s1[(slot+1)*SEG_WIDTH+:SEG_WIDTH];
      assign a_q = det_corr_y_q_s1[(slot+1)*SEG_WIDTH+:SEG_WIDTH];
      assign b_i = det_corr_y_i_s1[slot*SEG_WIDTH+:SEG_WIDTH];
      assign b_q = det_corr_y_q_s1[slot*SEG_WIDTH+:SEG_WIDTH];

      always @(posedge clk) begin
        prod_ii_s2 <= a_i * b_i;
        prod_qq_s2 <= a_q * b_q;
        prod_qi_s2 <= a_q * b_i;
        prod_iq_s2 <= a_i * b_q;
        det_corr_pair_re_s3[slot] <= prod_ii_s2 + prod_qq_s2;
        det_corr_pair_im_s3[slot] <= prod_qi_s2 - prod_iq_s2;
      end
    end
  endgenerate

  reg signed [QUAD_WIDTH-1:0] det_corr_quad_re_s4;
  reg signed [QUAD_WIDTH-1:0] det_corr_quad_im_s4;
  reg signed [D_WIDTH-1:0] det_corr_d_re;
  reg signed [D_WIDTH-1:0] det_corr_d_im;

  function signed [QUAD_WIDTH-1:0] widen_pair;
    input signed [PAIR_WIDTH-1:0] value;
    begin
      widen_pair = {{(QUAD_WIDTH - PAIR_WIDTH) {value[PAIR_WIDTH-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    det_corr_quad_re_s4 <= widen_pair(
        det_corr_pair_re_s3[0]
    ) + widen_pair(
        det_corr_pair_re_s3[1]
    ) + widen_pair(
        det_corr_pair_re_s3[2]
    ) + widen_pair(
        det_corr_pair_re_s3[3]
    );
    det_corr_quad_im_s4 <= widen_pair(
        det_corr_pair_im_s3[0]
    ) + widen_pair(
        det_corr_pair_im_s3[1]
    ) + widen_pair(
        det_corr_pair_im_s3[2]
    ) + widen_pair(
        det_corr_pair_im_s3[3]
    );
  end

  wire signed [D_WIDTH-1:0] det_corr_quad_re_wide = {
    {(D_WIDTH - QUAD_WIDTH) {det_corr_quad_re_s4[QUAD_WIDTH-1]}}, det_corr_quad_re_s4
  };
  wire signed [D_WIDTH-1:0] det_corr_quad_im_wide = {
    {(D_WIDTH - QUAD_WIDTH) {det_corr_quad_im_s4[QUAD_WIDTH-1]}}, det_corr_quad_im_s4
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_corr_d_re <= {D_WIDTH{1'b0}};
      det_corr_d_im <= {D_WIDTH{1'b0}};
    end else if (det_corr_stage[5]) begin
      det_corr_d_re <= det_corr_quad_re_wide;
      det_corr_d_im <= det_corr_quad_im_wide;
    end else if (det_corr_stage[6] | det_corr_stage[7] | det_corr_stage[8]) begin
      det_corr_d_re <= det_corr_d_re + det_corr_quad_re_wide;
      det_corr_d_im <= det_corr_d_im + det_corr_quad_im_wide;
    end
  end

  // scaled D and its magnitude
  function signed [DQ_WIDTH-1:0] scale_d;
    input signed [D_WIDTH-1:0] value;
    reg signed [D_WIDTH-1:0] rounded;
    begin
      rounded = (value + (1 <<< (D_SHIFT - 1))) >>> D_SHIFT;
      if (rounded > DQ_MAX) scale_d = DQ_MAX;
      else if (rounded < -DQ_MAX) scale_d = -DQ_MAX;
      else scale_d = rounded[DQ_WIDTH-1:0];
    end
  endfunction

  reg signed [DQ_WIDTH-1:0] det_corr_dq_i_s9;
  reg signed [DQ_WIDTH-1:0] det_corr_dq_q_s9;
  reg [MAG_WIDTH-2:0] det_corr_sq_i_s10;
  reg [MAG_WIDTH-2:0] det_corr_sq_q_s10;
  reg [MAG_WIDTH-1:0] det_corr_mag_s11;

  always @(posedge clk) begin
    if (det_corr_stage[9]) begin
      det_corr_dq_i_s9 <= scale_d(det_corr_d_re);
      det_corr_dq_q_s9 <= scale_d(det_corr_d_im);
    end
    if (det_corr_stage[10]) begin
      det_corr_sq_i_s10 <= square16(det_corr_dq_i_s9);
      det_corr_sq_q_s10 <= square16(det_corr_dq_q_s9);
    end
    if (det_corr_stage[11])
      det_corr_mag_s11 <= {1'b0, det_corr_sq_i_s10} + {1'b0, det_corr_sq_q_s10};
  end

  // the top bits are zero because the scaled D saturates at +-32767
  /* verilator lint_off UNUSEDSIGNAL */
  function [MAG_WIDTH-2:0] square16;
    input signed [DQ_WIDTH-1:0] value;
    reg signed [2*DQ_WIDTH-1:0] product;
    begin
      product  = value * value;
      square16 = product[MAG_WIDTH-2:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // sample powers for the window energy and the floor
  reg [2*SW-3:0] det_corr_sq_a_i;
  reg [2*SW-3:0] det_corr_sq_a_q;
  reg [2*SW-3:0] det_corr_sq_b_i;
  reg [2*SW-3:0] det_corr_sq_b_q;
  reg [POWER_WIDTH-1:0] det_corr_power_new_s2;
  reg [POWER_WIDTH-1:0] det_corr_power_old_s2;
  reg [POWER_WIDTH-1:0] det_corr_power_win_new_s3;
  reg [POWER_WIDTH-1:0] det_corr_power_win_old_s3;
  reg [POWER_WIDTH-1:0] det_corr_power_cand_s4;
  reg [POWER_WIDTH-1:0] det_corr_power_half_old_s4;
  reg [ENERGY_WIDTH-1:0] det_corr_energy;
  reg [ENERGY_WIDTH-1:0] det_corr_energy_prev;
  reg [WINDOW_WIDTH-1:0] det_corr_window;
  reg [HALF_WIDTH-1:0] det_corr_half;
  reg [HALF_WIDTH-1:0] det_corr_half_prev;

  // the top bits are zero because the filter output saturates at +-2047
  /* verilator lint_off UNUSEDSIGNAL */
  function [2*SW-3:0] square12;
    input signed [SW-1:0] value;
    reg signed [2*SW-1:0] product;
    begin
      product  = value * value;
      square12 = product[2*SW-3:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [SW-1:0] det_corr_sq_a_in_i;
  reg signed [SW-1:0] det_corr_sq_a_in_q;
  reg signed [SW-1:0] det_corr_sq_b_in_i;
  reg signed [SW-1:0] det_corr_sq_b_in_q;

  // The taps of each square are taken a clock ahead so that no wide select sits in front of the
  // squares. The first pair is the input register and the line tap that leaves with it, chosen in
  // stage 1 by a two-way select.
  wire signed [SW-1:0] det_corr_sq_a_sel_i = det_corr_stage[1] ? det_corr_in_i : det_corr_sq_a_in_i;
  wire signed [SW-1:0] det_corr_sq_a_sel_q = det_corr_stage[1] ? det_corr_in_q : det_corr_sq_a_in_q;
  wire signed [SW-1:0] det_corr_sq_b_sel_i =
      det_corr_stage[1] ? det_corr_line_s1[POS_ENERGY_OLD*ENTRY+SW+:SW] : det_corr_sq_b_in_i;
  wire signed [SW-1:0] det_corr_sq_b_sel_q =
      det_corr_stage[1] ? det_corr_line_s1[POS_ENERGY_OLD*ENTRY+:SW] : det_corr_sq_b_in_q;

  always @(posedge clk) begin
    if (det_corr_stage[1]) begin
      det_corr_sq_a_in_i <= det_corr_line_s1[POS_WINDOW_NEW*ENTRY+SW+:SW];
      det_corr_sq_a_in_q <= det_corr_line_s1[POS_WINDOW_NEW*ENTRY+:SW];
      det_corr_sq_b_in_i <= det_corr_line_s1[POS_WINDOW_OLD*ENTRY+SW+:SW];
      det_corr_sq_b_in_q <= det_corr_line_s1[POS_WINDOW_OLD*ENTRY+:SW];
    end else if (det_corr_stage[2]) begin
      det_corr_sq_a_in_i <= det_corr_line[POS_CAND*ENTRY+SW+:SW];
      det_corr_sq_a_in_q <= det_corr_line[POS_CAND*ENTRY+:SW];
      det_corr_sq_b_in_i <= det_corr_line[POS_HALF_OLD*ENTRY+SW+:SW];
      det_corr_sq_b_in_q <= det_corr_line[POS_HALF_OLD*ENTRY+:SW];
    end
  end

  always @(posedge clk) begin
    det_corr_sq_a_i <= square12(det_corr_sq_a_sel_i);
    det_corr_sq_a_q <= square12(det_corr_sq_a_sel_q);
    det_corr_sq_b_i <= square12(det_corr_sq_b_sel_i);
    det_corr_sq_b_q <= square12(det_corr_sq_b_sel_q);
    if (det_corr_stage[2]) begin
      det_corr_power_new_s2 <= {1'b0, det_corr_sq_a_i} + {1'b0, det_corr_sq_a_q};
      det_corr_power_old_s2 <= {1'b0, det_corr_sq_b_i} + {1'b0, det_corr_sq_b_q};
    end
    if (det_corr_stage[3]) begin
      det_corr_power_win_new_s3 <= {1'b0, det_corr_sq_a_i} + {1'b0, det_corr_sq_a_q};
      det_corr_power_win_old_s3 <= {1'b0, det_corr_sq_b_i} + {1'b0, det_corr_sq_b_q};
    end
    if (det_corr_stage[4]) begin
      det_corr_power_cand_s4 <= {1'b0, det_corr_sq_a_i} + {1'b0, det_corr_sq_a_q};
      det_corr_power_half_old_s4 <= {1'b0, det_corr_sq_b_i} + {1'b0, det_corr_sq_b_q};
    end
  end

  // running sums, exact because the line starts from zero
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_corr_energy <= {ENERGY_WIDTH{1'b0}};
      det_corr_energy_prev <= {ENERGY_WIDTH{1'b0}};
      det_corr_window <= {WINDOW_WIDTH{1'b0}};
      det_corr_half <= {HALF_WIDTH{1'b0}};
      det_corr_half_prev <= {HALF_WIDTH{1'b0}};
    end else begin
      if (det_corr_stage[3]) begin
        det_corr_energy <= det_corr_energy_prev + {{(ENERGY_WIDTH - POWER_WIDTH) {1'b0}}, det_corr_power_new_s2} -
            {{(ENERGY_WIDTH - POWER_WIDTH) {1'b0}}, det_corr_power_old_s2};
        det_corr_energy_prev <= det_corr_energy;
      end
      if (det_corr_stage[4])
        det_corr_window <= det_corr_window + {{(WINDOW_WIDTH - POWER_WIDTH) {1'b0}}, det_corr_power_win_new_s3} -
            {{(WINDOW_WIDTH - POWER_WIDTH) {1'b0}}, det_corr_power_win_old_s3};
      // later half of the window, interleaved like the energy
      if (det_corr_stage[5]) begin
        det_corr_half <= det_corr_half_prev + {{(HALF_WIDTH - POWER_WIDTH) {1'b0}}, det_corr_power_new_s2} -
            {{(HALF_WIDTH - POWER_WIDTH) {1'b0}}, det_corr_power_half_old_s4};
        det_corr_half_prev <= det_corr_half;
      end
    end
  end

  // energy bound for the correlation
  // the square and the scaling are formed in byte parts, which meet in the add of stage 8
  reg [EQ_WIDTH-1:0] det_corr_eq_s5;
  reg [EQ_WIDTH+7:0] det_corr_eq2_low_s6;
  reg [EQ_WIDTH+7:0] det_corr_eq2_high_s6;
  reg [EQ_WIDTH+15:0] det_corr_epow_low_s7;
  reg [EQ_WIDTH+15:0] det_corr_epow_high_s7;
  reg [2*EQ_WIDTH+7:0] det_corr_epow_s8;
  reg [WINDOW_WIDTH-1:0] det_corr_window_s8;
  reg [POWER_WIDTH-1:0] det_corr_power_s8;
  wire [ENERGY_WIDTH-ENERGY_SHIFT-1:0] det_corr_energy_scaled = det_corr_energy[ENERGY_WIDTH-1:ENERGY_SHIFT] +
      {{(ENERGY_WIDTH - ENERGY_SHIFT - 1) {1'b0}}, det_corr_energy[ENERGY_SHIFT-1]};

  always @(posedge clk) begin
    if (det_corr_stage[5])
      det_corr_eq_s5 <= (|det_corr_energy_scaled[ENERGY_WIDTH-ENERGY_SHIFT-1:EQ_WIDTH]) ?
          {EQ_WIDTH{1'b1}} : det_corr_energy_scaled[EQ_WIDTH-1:0];
    if (det_corr_stage[6]) begin
      det_corr_eq2_low_s6  <= det_corr_eq_s5 * det_corr_eq_s5[7:0];
      det_corr_eq2_high_s6 <= det_corr_eq_s5 * det_corr_eq_s5[15:8];
    end
    if (det_corr_stage[7]) begin
      det_corr_epow_low_s7  <= det_corr_cfg_energy * det_corr_eq2_low_s6;
      det_corr_epow_high_s7 <= det_corr_cfg_energy * det_corr_eq2_high_s6;
    end
    if (det_corr_stage[8]) begin
      det_corr_epow_s8 <= {8'd0, det_corr_epow_low_s7} + {det_corr_epow_high_s7, 8'd0};
      det_corr_window_s8 <= det_corr_window;
      det_corr_power_s8  <= det_corr_power_cand_s4;
    end
  end

  // candidate statistic, early half from the previous step
  reg [MAG_WIDTH-1:0] det_corr_mag_prev;
  reg det_corr_energy_ok_prev;
  reg [DQ_WIDTH-1:0] det_corr_dq_i_prev;
  reg [DQ_WIDTH-1:0] det_corr_dq_q_prev;
  wire det_corr_energy_ok_s12 = ({2'b00, det_corr_mag_s11, 8'd0} >= {1'b0, det_corr_epow_s8});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_corr_mag_prev <= {MAG_WIDTH{1'b0}};
      det_corr_energy_ok_prev <= 1'b0;
      det_corr_dq_i_prev <= {DQ_WIDTH{1'b0}};
      det_corr_dq_q_prev <= {DQ_WIDTH{1'b0}};
      det_corr_cand_valid <= 1'b0;
      det_corr_cand_time <= 32'd0;
      det_corr_cand_stat <= 32'd0;
      det_corr_cand_energy_ok <= 1'b0;
      det_corr_cand_d_i <= 16'd0;
      det_corr_cand_d_q <= 16'd0;
      det_corr_cand_window <= {WINDOW_WIDTH{1'b0}};
      det_corr_cand_power <= {POWER_WIDTH{1'b0}};
    end else begin
      det_corr_cand_valid <= det_corr_stage[12] & det_corr_cand_s9;
      if (det_corr_stage[12]) begin
        det_corr_cand_time <= det_corr_time_s9;
        det_corr_cand_stat <= {1'b0, det_corr_mag_prev} + {1'b0, det_corr_mag_s11};
        det_corr_cand_energy_ok <= det_corr_energy_ok_prev;
        det_corr_cand_d_i <= det_corr_dq_i_prev;
        det_corr_cand_d_q <= det_corr_dq_q_prev;
        det_corr_cand_window <= det_corr_window_s8;
        det_corr_cand_power <= det_corr_power_s8;
        det_corr_mag_prev <= det_corr_mag_s11;
        det_corr_energy_ok_prev <= det_corr_energy_ok_s12;
        det_corr_dq_i_prev <= det_corr_dq_i_s9;
        det_corr_dq_q_prev <= det_corr_dq_q_s9;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_corr_pre_valid  <= 1'b0;
      det_corr_pre_time   <= 32'd0;
      det_corr_pre_energy <= {ENERGY_WIDTH{1'b0}};
      det_corr_pre_half   <= {HALF_WIDTH{1'b0}};
    end else begin
      det_corr_pre_valid <= det_corr_stage[6] & det_corr_cand_s5;
      // the previous slot's sums belong to the candidate of this slot
      if (det_corr_stage[6]) begin
        det_corr_pre_time   <= det_corr_time_s5;
        det_corr_pre_energy <= det_corr_energy_prev;
        det_corr_pre_half   <= det_corr_half_prev;
      end
    end
  end

endmodule
