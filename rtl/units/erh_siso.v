module erh_siso #(
    parameter LLR_WIDTH = 6,
    parameter LANE_MAX = 768,
    parameter ADDR_WIDTH = $clog2(LANE_MAX),
    parameter LEN_WIDTH = $clog2(LANE_MAX + 1),
    parameter METRIC_WIDTH = LLR_WIDTH + 8
) (
    clk,
    rst_n,
    iter_start,
    iter_length,
    iter_alpha_init,
    iter_beta_init,
    iter_tail_enable,
    iter_tail,
    iter_ext_scale,
    iter_in_valid,
    iter_in_sys,
    iter_in_par,
    iter_in_apriori,
    siso_out_valid,
    siso_out_addr,
    siso_out_ext,
    siso_out_hd,
    siso_out_last,
    siso_alpha_edge_valid,
    siso_alpha_edge,
    siso_beta_edge_valid,
    siso_beta_edge
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire iter_start;
  input wire [LEN_WIDTH-1:0] iter_length;
  input wire [ERH_TRELLIS_STATES * METRIC_WIDTH-1:0] iter_alpha_init;
  input wire [ERH_TRELLIS_STATES * METRIC_WIDTH-1:0] iter_beta_init;
  input wire iter_tail_enable;
  input wire [(ERH_TAIL_BITS / 2) * LLR_WIDTH-1:0] iter_tail;
  input wire [ERH_EXT_SCALE_WIDTH-1:0] iter_ext_scale;
  input wire iter_in_valid;
  input wire [LLR_WIDTH-1:0] iter_in_sys;
  input wire [LLR_WIDTH-1:0] iter_in_par;
  input wire [LLR_WIDTH+1:0] iter_in_apriori;
  output wire siso_out_valid;
  output wire [ADDR_WIDTH-1:0] siso_out_addr;
  output wire [LLR_WIDTH+1:0] siso_out_ext;
  output wire siso_out_hd;
  output wire siso_out_last;
  output reg siso_alpha_edge_valid;
  output reg [ERH_TRELLIS_STATES * METRIC_WIDTH-1:0] siso_alpha_edge;
  output reg siso_beta_edge_valid;
  output reg [ERH_TRELLIS_STATES * METRIC_WIDTH-1:0] siso_beta_edge;

  localparam W = LLR_WIDTH;
  localparam MW = METRIC_WIDTH;
  localparam CW = ERH_MAXSTAR_CORR_WIDTH;
  localparam STATES = ERH_TRELLIS_STATES;
  localparam EXT_WIDTH = W + 2;
  localparam SCALE_WIDTH = ERH_EXT_SCALE_WIDTH;
  localparam TAIL_STEPS = ERH_TAIL_BITS / 4;
  localparam TAIL_STEP_WIDTH = 2 * W;
  localparam TAIL_WIDTH = TAIL_STEPS * TAIL_STEP_WIDTH;
  localparam A_WIDTH = W + 3;
  localparam B_WIDTH = W + 2;
  localparam IN_SYS_LSB = 0;
  localparam IN_PAR_LSB = W;
  localparam IN_APRIORI_LSB = 2 * W;
  localparam IN_WIDTH = IN_APRIORI_LSB + EXT_WIDTH;
  localparam AB_WIDTH = A_WIDTH + B_WIDTH;
  localparam WINDOW_BITS = 5;
  localparam WINDOW_INDEX_WIDTH = ADDR_WIDTH - WINDOW_BITS;
  localparam PERIOD_WIDTH = $clog2((LANE_MAX >> WINDOW_BITS) + 4);
  localparam BUFFER_DEPTH = 4 << WINDOW_BITS;
  localparam BUFFER_ADDR_WIDTH = WINDOW_BITS + 2;
  localparam STACK_DEPTH = 1 << WINDOW_BITS;
  localparam [PERIOD_WIDTH-1:0] PERIOD_ONE = 1;
  localparam [PERIOD_WIDTH-1:0] PERIOD_TWO = 2;
  localparam [PERIOD_WIDTH-1:0] PERIOD_THREE = 3;

  // boundary registers, one on every input pin
  reg                   siso_start_q;
  reg                   siso_in_valid_q;
  reg                   siso_tail_enable_q;
  reg [  LEN_WIDTH-1:0] siso_length_q;
  reg [STATES * MW-1:0] siso_alpha_init_q;
  reg [STATES * MW-1:0] siso_beta_init_q;
  reg [ TAIL_WIDTH-1:0] siso_tail_q;
  reg [SCALE_WIDTH-1:0] siso_ext_scale_q;
  reg [          W-1:0] siso_in_sys_q;
  reg [          W-1:0] siso_in_par_q;
  reg [  EXT_WIDTH-1:0] siso_in_apriori_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      siso_start_q       <= 1'b0;
      siso_in_valid_q    <= 1'b0;
      siso_tail_enable_q <= 1'b0;
    end else begin
      siso_start_q       <= iter_start;
      siso_in_valid_q    <= iter_in_valid;
      siso_tail_enable_q <= iter_tail_enable;
    end
  end

  always @(posedge clk) begin
    siso_length_q     <= iter_length;
    siso_alpha_init_q <= iter_alpha_init;
    siso_beta_init_q  <= iter_beta_init;
    siso_tail_q       <= iter_tail;
    siso_ext_scale_q  <= iter_ext_scale;
    siso_in_sys_q     <= iter_in_sys;
    siso_in_par_q     <= iter_in_par;
    siso_in_apriori_q <= iter_in_apriori;
  end

  // metrics held as candidate and correction, summed where a full value leaves the loop
  function [STATES * METRIC_WIDTH-1:0] metric_sum;
    input [STATES * METRIC_WIDTH-1:0] metric;
    input [STATES * CW-1:0] corr;
    integer state;
    begin
      for (state = 0; state < STATES; state = state + 1) begin
        metric_sum[state*METRIC_WIDTH+:METRIC_WIDTH] = metric[state*METRIC_WIDTH+:METRIC_WIDTH]
            + {{(METRIC_WIDTH - CW) {1'b0}}, corr[state*CW+:CW]};
      end
    end
  endfunction

  // known start or end state: 0 for state 0 and -512 elsewhere
  localparam [MW-1:0] METRIC_UNLIKELY = -512;
  localparam [STATES * MW-1:0] METRIC_KNOWN = {{(STATES - 1) {METRIC_UNLIKELY}}, {MW{1'b0}}};

  // window plan, latched at the start
  reg  [PERIOD_WIDTH-1:0] siso_warm_end;
  reg  [PERIOD_WIDTH-1:0] siso_fwd_end;
  reg  [PERIOD_WIDTH-1:0] siso_back_end;
  reg  [ WINDOW_BITS-1:0] siso_last_m1;
  reg  [ SCALE_WIDTH-1:0] siso_scale;

  wire [   LEN_WIDTH-1:0] siso_length_m1;
  wire [PERIOD_WIDTH-1:0] siso_windows_m1;

  assign siso_length_m1  = siso_length_q - 1'b1;
  assign siso_windows_m1 = siso_length_m1[LEN_WIDTH-1:WINDOW_BITS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      siso_warm_end <= {PERIOD_WIDTH{1'b0}};
      siso_fwd_end  <= {PERIOD_WIDTH{1'b0}};
      siso_back_end <= {PERIOD_WIDTH{1'b0}};
      siso_last_m1  <= {WINDOW_BITS{1'b0}};
      siso_scale    <= {SCALE_WIDTH{1'b0}};
    end else if (siso_start_q) begin
      siso_warm_end <= siso_windows_m1 + PERIOD_ONE;
      siso_fwd_end  <= siso_windows_m1 + PERIOD_TWO;
      siso_back_end <= siso_windows_m1 + PERIOD_THREE;
      siso_last_m1  <= siso_length_m1[WINDOW_BITS-1:0];
      siso_scale    <= siso_ext_scale_q;
    end
  end

  // period grid, slot 0 of period 0 is the start cycle
  reg                     grid_run;
  reg  [PERIOD_WIDTH-1:0] grid_period;
  reg  [ WINDOW_BITS-1:0] grid_slot;
  wire                    grid_done;

  assign grid_done = grid_run & (grid_period == siso_back_end) & (grid_slot == siso_last_m1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_run    <= 1'b0;
      grid_period <= {PERIOD_WIDTH{1'b0}};
      grid_slot   <= {WINDOW_BITS{1'b0}};
    end else if (siso_start_q) begin
      grid_run    <= 1'b1;
      grid_period <= {PERIOD_WIDTH{1'b0}};
      grid_slot   <= {{(WINDOW_BITS - 1) {1'b0}}, 1'b1};
    end else if (grid_run) begin
      grid_slot <= grid_slot + 1'b1;
      if (&grid_slot) begin
        grid_period <= grid_period + 1'b1;
      end
      if (grid_done) begin
        grid_run <= 1'b0;
      end
    end
  end

  // unit commands: forward over window p - 2, warm-up over p - 1, backward over p - 3
  wire                         cmd_fwd_valid;
  wire                         cmd_fwd_last;
  wire [       ADDR_WIDTH-1:0] cmd_fwd_pos;
  wire                         cmd_warm_valid;
  wire                         cmd_warm_from_end;
  wire [      WINDOW_BITS-1:0] cmd_warm_len_m1;
  wire [BUFFER_ADDR_WIDTH-1:0] cmd_warm_pos;
  wire                         cmd_back_valid;
  wire                         cmd_back_from_end;
  wire [      WINDOW_BITS-1:0] cmd_back_len_m1;
  wire [       ADDR_WIDTH-1:0] cmd_back_pos;
  /* verilator lint_off UNUSEDSIGNAL */
  // the period count is wider than a window index, and buffers use only its low bits
  wire [     PERIOD_WIDTH-1:0] cmd_fwd_window;
  wire [     PERIOD_WIDTH-1:0] cmd_warm_window;
  wire [     PERIOD_WIDTH-1:0] cmd_back_window;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd_fwd_window = grid_period - PERIOD_TWO;
  assign cmd_warm_window = grid_period - PERIOD_ONE;
  assign cmd_back_window = grid_period - PERIOD_THREE;

  assign cmd_fwd_last = grid_period == siso_fwd_end;
  assign cmd_fwd_valid = grid_run & (grid_period >= 2) & (grid_period <= siso_fwd_end)
                       & (~cmd_fwd_last | (grid_slot <= siso_last_m1));
  assign cmd_fwd_pos = {cmd_fwd_window[WINDOW_INDEX_WIDTH-1:0], grid_slot};

  assign cmd_warm_from_end = grid_period == siso_warm_end;
  assign cmd_warm_len_m1 = cmd_warm_from_end ? siso_last_m1 : {WINDOW_BITS{1'b1}};
  assign cmd_warm_valid = grid_run & (grid_period >= 2) & (grid_period <= siso_warm_end)
                        & (grid_slot <= cmd_warm_len_m1);
  assign cmd_warm_pos = {
    cmd_warm_window[BUFFER_ADDR_WIDTH-WINDOW_BITS-1:0], cmd_warm_len_m1 - grid_slot
  };

  assign cmd_back_from_end = grid_period == siso_back_end;
  assign cmd_back_len_m1 = cmd_back_from_end ? siso_last_m1 : {WINDOW_BITS{1'b1}};
  assign cmd_back_valid = grid_run & (grid_period >= 3) & (grid_period <= siso_back_end)
                        & (grid_slot <= cmd_back_len_m1);
  assign cmd_back_pos = {cmd_back_window[WINDOW_INDEX_WIDTH-1:0], cmd_back_len_m1 - grid_slot};

  // command registers
  reg                         fwd_c_valid;
  reg                         fwd_c_last;
  reg [       ADDR_WIDTH-1:0] fwd_c_pos;
  reg                         warm_c_valid;
  reg                         warm_c_first;
  reg                         warm_c_last;
  reg                         warm_c_from_end;
  reg [BUFFER_ADDR_WIDTH-1:0] warm_c_pos;
  reg                         back_c_valid;
  reg                         back_c_first;
  reg                         back_c_from_end;
  reg                         back_c_edge;
  reg [       ADDR_WIDTH-1:0] back_c_pos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_c_valid  <= 1'b0;
      fwd_c_last   <= 1'b0;
      warm_c_valid <= 1'b0;
      warm_c_first <= 1'b0;
      warm_c_last  <= 1'b0;
      back_c_valid <= 1'b0;
      back_c_first <= 1'b0;
      back_c_edge  <= 1'b0;
    end else begin
      fwd_c_valid  <= cmd_fwd_valid;
      fwd_c_last   <= cmd_fwd_valid & cmd_fwd_last & (grid_slot == siso_last_m1);
      warm_c_valid <= cmd_warm_valid;
      warm_c_first <= cmd_warm_valid & (grid_slot == {WINDOW_BITS{1'b0}});
      warm_c_last  <= cmd_warm_valid & (grid_slot == cmd_warm_len_m1);
      back_c_valid <= cmd_back_valid;
      back_c_first <= cmd_back_valid & (grid_slot == {WINDOW_BITS{1'b0}});
      back_c_edge  <= cmd_back_valid & (grid_period == 3) & (grid_slot == cmd_back_len_m1);
    end
  end

  always @(posedge clk) begin
    fwd_c_pos       <= cmd_fwd_pos;
    warm_c_pos      <= cmd_warm_pos;
    warm_c_from_end <= cmd_warm_from_end;
    back_c_pos      <= cmd_back_pos;
    back_c_from_end <= cmd_back_from_end;
  end

  // input buffers, four windows deep, one copy per reading recursion
  reg  [ADDR_WIDTH-1:0] in_wr_pos;
  wire [ADDR_WIDTH-1:0] in_wr_addr;
  wire [  IN_WIDTH-1:0] in_wr_data;
  wire [  IN_WIDTH-1:0] fwd_d_data;
  wire [  IN_WIDTH-1:0] warm_d_data;

  assign in_wr_addr = siso_start_q ? {ADDR_WIDTH{1'b0}} : in_wr_pos;
  assign in_wr_data = {siso_in_apriori_q, siso_in_par_q, siso_in_sys_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_wr_pos <= {ADDR_WIDTH{1'b0}};
    end else if (siso_in_valid_q) begin
      in_wr_pos <= in_wr_addr + 1'b1;
    end
  end

  erh_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(IN_WIDTH)
  ) u_fwd_buffer (
      .clk        (clk),
      .ram_rd_en  (fwd_c_valid),
      .ram_rd_addr(fwd_c_pos[BUFFER_ADDR_WIDTH-1:0]),
      .ram_rd_data(fwd_d_data),
      .ram_wr_en  (siso_in_valid_q),
      .ram_wr_addr(in_wr_addr[BUFFER_ADDR_WIDTH-1:0]),
      .ram_wr_data(in_wr_data)
  );

  erh_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(IN_WIDTH)
  ) u_warm_buffer (
      .clk        (clk),
      .ram_rd_en  (warm_c_valid),
      .ram_rd_addr(warm_c_pos),
      .ram_rd_data(warm_d_data),
      .ram_wr_en  (siso_in_valid_q),
      .ram_wr_addr(in_wr_addr[BUFFER_ADDR_WIDTH-1:0]),
      .ram_wr_data(in_wr_data)
  );

  // forward recursion
  reg                    fwd_d_valid;
  reg                    fwd_d_last;
  reg  [ ADDR_WIDTH-1:0] fwd_d_pos;
  reg                    fwd_e_valid;
  reg                    fwd_e_last;
  reg  [ ADDR_WIDTH-1:0] fwd_e_pos;
  reg  [    A_WIDTH-1:0] fwd_e_a;
  reg  [    B_WIDTH-1:0] fwd_e_b;
  reg  [         MW-1:0] fwd_g_a;
  reg  [         MW-1:0] fwd_g_b;
  reg  [         MW-1:0] fwd_g_ab;
  reg  [         MW-1:0] fwd_g_amb;
  reg  [         MW-1:0] fwd_g_nab;
  reg  [         MW-1:0] fwd_g_namb;
  reg  [STATES * MW-1:0] fwd_alpha;
  reg  [STATES * CW-1:0] fwd_alpha_corr;
  wire [STATES * MW-1:0] fwd_alpha_next;
  wire [STATES * CW-1:0] fwd_alpha_next_corr;
  wire [STATES * MW-1:0] fwd_alpha_full;
  wire [    A_WIDTH-1:0] fwd_d_a;
  wire [    B_WIDTH-1:0] fwd_d_b;

  // A = 4 ys + la, B = 4 yp
  assign fwd_d_a = {fwd_d_data[IN_APRIORI_LSB+EXT_WIDTH-1], fwd_d_data[IN_APRIORI_LSB+:EXT_WIDTH]}
                   + {fwd_d_data[IN_SYS_LSB+W-1], fwd_d_data[IN_SYS_LSB+:W], 2'b00};
  assign fwd_d_b = {fwd_d_data[IN_PAR_LSB+:W], 2'b00};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_d_valid <= 1'b0;
      fwd_d_last  <= 1'b0;
      fwd_e_valid <= 1'b0;
      fwd_e_last  <= 1'b0;
    end else begin
      fwd_d_valid <= fwd_c_valid;
      fwd_d_last  <= fwd_c_last;
      fwd_e_valid <= fwd_d_valid;
      fwd_e_last  <= fwd_d_last;
    end
  end

  always @(posedge clk) begin
    fwd_d_pos <= fwd_c_pos;
    fwd_e_pos <= fwd_d_pos;
    fwd_e_a   <= fwd_d_a;
    fwd_e_b   <= fwd_d_b;
  end

  erh_siso_terms #(
      .LLR_WIDTH   (W),
      .METRIC_WIDTH(MW)
  ) u_fwd_terms (
      .clk         (clk),
      .terms_load  (fwd_d_valid),
      .terms_a     (fwd_d_a),
      .terms_b     (fwd_d_b),
      .terms_g_a   (fwd_g_a),
      .terms_g_b   (fwd_g_b),
      .terms_g_ab  (fwd_g_ab),
      .terms_g_amb (fwd_g_amb),
      .terms_g_nab (fwd_g_nab),
      .terms_g_namb(fwd_g_namb)
  );

  erh_siso_acs #(
      .METRIC_WIDTH(MW),
      .BACKWARD    (0)
  ) u_fwd_acs (
      .acs_metric(fwd_alpha),
      .acs_metric_corr(fwd_alpha_corr),
      .acs_g_a   (fwd_g_a),
      .acs_g_b   (fwd_g_b),
      .acs_g_ab  (fwd_g_ab),
      .acs_g_amb (fwd_g_amb),
      .acs_g_nab (fwd_g_nab),
      .acs_g_namb(fwd_g_namb),
      .acs_next  (fwd_alpha_next),
      .acs_next_corr(fwd_alpha_next_corr)
  );

  // the forward metric register holds the start metrics until its first step
  always @(posedge clk) begin
    if (siso_start_q) begin
      fwd_alpha <= siso_alpha_init_q;
      fwd_alpha_corr <= {STATES * CW{1'b0}};
    end else if (fwd_e_valid) begin
      fwd_alpha <= fwd_alpha_next;
      fwd_alpha_corr <= fwd_alpha_next_corr;
    end
  end

  assign fwd_alpha_full = metric_sum(fwd_alpha, fwd_alpha_corr);

  // alpha at address L, summed and registered for the pin
  reg fwd_f_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_f_last            <= 1'b0;
      siso_alpha_edge_valid <= 1'b0;
    end else begin
      fwd_f_last            <= fwd_e_valid & fwd_e_last;
      siso_alpha_edge_valid <= fwd_f_last;
    end
  end

  always @(posedge clk) begin
    if (fwd_f_last) begin
      siso_alpha_edge <= fwd_alpha_full;
    end
  end

  // warm-up recursion
  reg                    warm_d_valid;
  reg                    warm_d_first;
  reg                    warm_d_last;
  reg                    warm_d_from_end;
  reg                    warm_e_valid;
  reg                    warm_e_last;
  reg  [         MW-1:0] warm_g_a;
  reg  [         MW-1:0] warm_g_b;
  reg  [         MW-1:0] warm_g_ab;
  reg  [         MW-1:0] warm_g_amb;
  reg  [         MW-1:0] warm_g_nab;
  reg  [         MW-1:0] warm_g_namb;
  reg  [STATES * MW-1:0] warm_beta;
  reg  [STATES * CW-1:0] warm_beta_corr;
  reg  [STATES * MW-1:0] warm_handoff;
  reg  [STATES * CW-1:0] warm_handoff_corr;
  reg  [STATES * MW-1:0] end_beta;
  reg  [STATES * CW-1:0] end_beta_corr;
  wire [STATES * MW-1:0] warm_beta_next;
  wire [STATES * CW-1:0] warm_beta_next_corr;
  wire [    A_WIDTH-1:0] warm_d_a;
  wire [    B_WIDTH-1:0] warm_d_b;

  // A = 4 ys + la, B = 4 yp
  assign warm_d_a = {warm_d_data[IN_APRIORI_LSB+EXT_WIDTH-1], warm_d_data[IN_APRIORI_LSB+:EXT_WIDTH]}
                   + {warm_d_data[IN_SYS_LSB+W-1], warm_d_data[IN_SYS_LSB+:W], 2'b00};
  assign warm_d_b = {warm_d_data[IN_PAR_LSB+:W], 2'b00};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_d_valid <= 1'b0;
      warm_d_first <= 1'b0;
      warm_d_last  <= 1'b0;
      warm_e_valid <= 1'b0;
      warm_e_last  <= 1'b0;
    end else begin
      warm_d_valid <= warm_c_valid;
      warm_d_first <= warm_c_first;
      warm_d_last  <= warm_c_last;
      warm_e_valid <= warm_d_valid;
      warm_e_last  <= warm_d_last;
    end
  end

  always @(posedge clk) begin
    warm_d_from_end <= warm_c_from_end;
  end

  erh_siso_terms #(
      .LLR_WIDTH   (W),
      .METRIC_WIDTH(MW)
  ) u_warm_terms (
      .clk         (clk),
      .terms_load  (warm_d_valid),
      .terms_a     (warm_d_a),
      .terms_b     (warm_d_b),
      .terms_g_a   (warm_g_a),
      .terms_g_b   (warm_g_b),
      .terms_g_ab  (warm_g_ab),
      .terms_g_amb (warm_g_amb),
      .terms_g_nab (warm_g_nab),
      .terms_g_namb(warm_g_namb)
  );

  erh_siso_acs #(
      .METRIC_WIDTH(MW),
      .BACKWARD    (1)
  ) u_warm_acs (
      .acs_metric(warm_beta),
      .acs_metric_corr(warm_beta_corr),
      .acs_g_a   (warm_g_a),
      .acs_g_b   (warm_g_b),
      .acs_g_ab  (warm_g_ab),
      .acs_g_amb (warm_g_amb),
      .acs_g_nab (warm_g_nab),
      .acs_g_namb(warm_g_namb),
      .acs_next  (warm_beta_next),
      .acs_next_corr(warm_beta_next_corr)
  );

  // a window's result moves to the handoff register in the cycle the next window loads
  always @(posedge clk) begin
    if (warm_d_valid & warm_d_first) begin
      warm_beta <= warm_d_from_end ? end_beta : {STATES * MW{1'b0}};
      warm_beta_corr <= warm_d_from_end ? end_beta_corr : {STATES * CW{1'b0}};
    end else if (warm_e_valid) begin
      warm_beta <= warm_beta_next;
      warm_beta_corr <= warm_beta_next_corr;
    end
    if (warm_e_valid & warm_e_last) begin
      warm_handoff <= warm_beta_next;
      warm_handoff_corr <= warm_beta_next_corr;
    end
  end

  // alpha and branch-term stacks, one window deep
  // Windows alternate the stack direction, so the backward pass frees each entry one cycle
  // before the forward pass refills it. The newest entry is read in the cycle it is
  // written, and the bypass below supplies it.
  reg                    back_d_valid;
  reg                    back_d_first;
  reg                    back_d_from_end;
  reg                    back_d_edge;
  reg                    back_d_final;
  reg  [ ADDR_WIDTH-1:0] back_d_pos;
  reg                    back_c_final;

  wire [WINDOW_BITS-1:0] stack_wr_addr;
  wire [WINDOW_BITS-1:0] stack_rd_addr;
  wire [STATES * MW-1:0] stack_rd_alpha;
  wire [   AB_WIDTH-1:0] stack_rd_ab;
  reg                    stack_bypass_hit;
  reg  [STATES * MW-1:0] stack_bypass_alpha;
  reg  [   AB_WIDTH-1:0] stack_bypass_ab;

  assign stack_wr_addr = fwd_e_pos[WINDOW_BITS] ? ~fwd_e_pos[WINDOW_BITS-1:0] : fwd_e_pos[WINDOW_BITS-1:0];
  assign stack_rd_addr = back_d_pos[WINDOW_BITS] ? ~back_d_pos[WINDOW_BITS-1:0] : back_d_pos[WINDOW_BITS-1:0];

  erh_ram_1r1w #(
      .DEPTH(STACK_DEPTH),
      .WIDTH(STATES * MW)
  ) u_alpha_stack (
      .clk        (clk),
      .ram_rd_en  (back_d_valid),
      .ram_rd_addr(stack_rd_addr),
      .ram_rd_data(stack_rd_alpha),
      .ram_wr_en  (fwd_e_valid),
      .ram_wr_addr(stack_wr_addr),
      .ram_wr_data(fwd_alpha_full)
  );

  erh_ram_1r1w #(
      .DEPTH(STACK_DEPTH),
      .WIDTH(AB_WIDTH)
  ) u_branch_stack (
      .clk        (clk),
      .ram_rd_en  (back_d_valid),
      .ram_rd_addr(stack_rd_addr),
      .ram_rd_data(stack_rd_ab),
      .ram_wr_en  (fwd_e_valid),
      .ram_wr_addr(stack_wr_addr),
      .ram_wr_data({fwd_e_a, fwd_e_b})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stack_bypass_hit <= 1'b0;
    end else begin
      stack_bypass_hit <= back_d_valid & fwd_e_valid & (stack_rd_addr == stack_wr_addr);
    end
  end

  always @(posedge clk) begin
    stack_bypass_alpha <= fwd_alpha_full;
    stack_bypass_ab    <= {fwd_e_a, fwd_e_b};
  end

  // backward recursion
  reg                    back_e_valid;
  reg                    back_e_first;
  reg                    back_e_from_end;
  reg                    back_e_edge;
  reg                    back_e_final;
  reg  [ ADDR_WIDTH-1:0] back_e_pos;
  reg                    back_f_valid;
  reg                    back_f_edge;
  reg                    back_f_final;
  reg  [ ADDR_WIDTH-1:0] back_f_pos;
  reg  [STATES * MW-1:0] back_alpha;
  reg  [STATES * MW-1:0] back_beta;
  reg  [STATES * CW-1:0] back_beta_corr;
  reg  [STATES * MW-1:0] beta_edge;
  reg  [STATES * CW-1:0] beta_edge_corr;
  reg  [         MW-1:0] back_g_a;
  reg  [         MW-1:0] back_g_b;
  reg  [         MW-1:0] back_g_ab;
  reg  [         MW-1:0] back_g_amb;
  reg  [         MW-1:0] back_g_nab;
  reg  [         MW-1:0] back_g_namb;
  reg  [   TAIL_STEPS:0] tail_step;
  wire [STATES * MW-1:0] back_beta_next;
  wire [STATES * CW-1:0] back_beta_next_corr;
  wire [STATES * MW-1:0] back_e_alpha;
  wire [   AB_WIDTH-1:0] back_e_ab;
  wire [    A_WIDTH-1:0] back_e_a;
  wire [    B_WIDTH-1:0] back_e_b;
  wire                   back_terms_load;
  wire [    A_WIDTH-1:0] back_terms_a;
  wire [    B_WIDTH-1:0] back_terms_b;
  wire                   back_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_c_final <= 1'b0;
    end else begin
      back_c_final <= cmd_back_valid & cmd_back_from_end & (grid_slot == cmd_back_len_m1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_d_valid <= 1'b0;
      back_d_first <= 1'b0;
      back_d_edge  <= 1'b0;
      back_d_final <= 1'b0;
      back_e_valid <= 1'b0;
      back_e_first <= 1'b0;
      back_e_edge  <= 1'b0;
      back_e_final <= 1'b0;
      back_f_valid <= 1'b0;
      back_f_edge  <= 1'b0;
      back_f_final <= 1'b0;
    end else begin
      back_d_valid <= back_c_valid;
      back_d_first <= back_c_first;
      back_d_edge  <= back_c_edge;
      back_d_final <= back_c_final;
      back_e_valid <= back_d_valid;
      back_e_first <= back_d_first;
      back_e_edge  <= back_d_edge;
      back_e_final <= back_d_final;
      back_f_valid <= back_e_valid;
      back_f_edge  <= back_e_edge;
      back_f_final <= back_e_final;
    end
  end

  always @(posedge clk) begin
    back_d_pos      <= back_c_pos;
    back_d_from_end <= back_c_from_end;
    back_e_pos      <= back_d_pos;
    back_e_from_end <= back_d_from_end;
    back_f_pos      <= back_e_pos;
  end

  assign back_e_alpha = stack_bypass_hit ? stack_bypass_alpha : stack_rd_alpha;
  assign back_e_ab = stack_bypass_hit ? stack_bypass_ab : stack_rd_ab;
  assign back_e_a = back_e_ab[AB_WIDTH-1:B_WIDTH];
  assign back_e_b = back_e_ab[B_WIDTH-1:0];

  always @(posedge clk) begin
    back_alpha <= back_e_alpha;
  end

  // tail steps 2, 1 and 0 run in cycles 2 to 4 of a tail lane, long before the first window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_step <= {(TAIL_STEPS + 1) {1'b0}};
    end else if (siso_start_q) begin
      tail_step <= {{TAIL_STEPS{1'b0}}, siso_tail_enable_q};
    end else begin
      tail_step <= {tail_step[TAIL_STEPS-1:0], 1'b0};
    end
  end

  wire [W-1:0] tail_sys;
  wire [W-1:0] tail_par;

  assign tail_sys = tail_step[0] ? siso_tail_q[2*TAIL_STEP_WIDTH+:W]
                  : (tail_step[1] ? siso_tail_q[TAIL_STEP_WIDTH+:W] : siso_tail_q[0+:W]);
  assign tail_par = tail_step[0] ? siso_tail_q[2*TAIL_STEP_WIDTH+W+:W]
                  : (tail_step[1] ? siso_tail_q[TAIL_STEP_WIDTH+W+:W] : siso_tail_q[W+:W]);
  assign back_terms_a = (|tail_step[TAIL_STEPS-1:0]) ? {tail_sys[W-1], tail_sys, 2'b00} : back_e_a;
  assign back_terms_b = (|tail_step[TAIL_STEPS-1:0]) ? {tail_par, 2'b00} : back_e_b;

  assign back_terms_load = back_e_valid | (|tail_step[TAIL_STEPS-1:0]);
  assign back_step = back_f_valid | (|tail_step[TAIL_STEPS:1]);

  erh_siso_terms #(
      .LLR_WIDTH   (W),
      .METRIC_WIDTH(MW)
  ) u_back_terms (
      .clk         (clk),
      .terms_load  (back_terms_load),
      .terms_a     (back_terms_a),
      .terms_b     (back_terms_b),
      .terms_g_a   (back_g_a),
      .terms_g_b   (back_g_b),
      .terms_g_ab  (back_g_ab),
      .terms_g_amb (back_g_amb),
      .terms_g_nab (back_g_nab),
      .terms_g_namb(back_g_namb)
  );

  erh_siso_acs #(
      .METRIC_WIDTH(MW),
      .BACKWARD    (1)
  ) u_back_acs (
      .acs_metric(back_beta),
      .acs_metric_corr(back_beta_corr),
      .acs_g_a   (back_g_a),
      .acs_g_b   (back_g_b),
      .acs_g_ab  (back_g_ab),
      .acs_g_amb (back_g_amb),
      .acs_g_nab (back_g_nab),
      .acs_g_namb(back_g_namb),
      .acs_next  (back_beta_next),
      .acs_next_corr(back_beta_next_corr)
  );

  always @(posedge clk) begin
    if (tail_step[0]) begin
      back_beta <= METRIC_KNOWN;
      back_beta_corr <= {STATES * CW{1'b0}};
    end else if (back_e_valid & back_e_first) begin
      back_beta <= back_e_from_end ? end_beta : warm_handoff;
      back_beta_corr <= back_e_from_end ? end_beta_corr : warm_handoff_corr;
    end else if (back_step) begin
      back_beta <= back_beta_next;
      back_beta_corr <= back_beta_next_corr;
    end
  end

  // lane end metrics, from the neighbour or from the tail
  always @(posedge clk) begin
    if (siso_start_q) begin
      end_beta <= siso_beta_init_q;
      end_beta_corr <= {STATES * CW{1'b0}};
    end else if (tail_step[TAIL_STEPS]) begin
      end_beta <= back_beta_next;
      end_beta_corr <= back_beta_next_corr;
    end
  end

  // beta at address 0, summed and registered for the pin
  reg back_g_edge;

  always @(posedge clk) begin
    if (back_f_valid & back_f_edge) begin
      beta_edge      <= back_beta_next;
      beta_edge_corr <= back_beta_next_corr;
    end
    if (back_g_edge) begin
      siso_beta_edge <= metric_sum(beta_edge, beta_edge_corr);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_g_edge          <= 1'b0;
      siso_beta_edge_valid <= 1'b0;
    end else begin
      back_g_edge          <= back_f_valid & back_f_edge;
      siso_beta_edge_valid <= back_g_edge;
    end
  end

  // extrinsic output
  erh_siso_ext #(
      .LLR_WIDTH   (W),
      .ADDR_WIDTH  (ADDR_WIDTH),
      .METRIC_WIDTH(MW)
  ) u_ext (
      .clk           (clk),
      .rst_n         (rst_n),
      .ext_valid     (back_f_valid),
      .ext_addr      (back_f_pos),
      .ext_last      (back_f_final),
      .ext_alpha     (back_alpha),
      .ext_beta      (back_beta),
      .ext_beta_corr (back_beta_corr),
      .ext_g_a       (back_g_a),
      .ext_g_b       (back_g_b),
      .ext_g_ab      (back_g_ab),
      .ext_scale     (siso_scale),
      .siso_out_valid(siso_out_valid),
      .siso_out_addr (siso_out_addr),
      .siso_out_ext  (siso_out_ext),
      .siso_out_hd   (siso_out_hd),
      .siso_out_last (siso_out_last)
  );


endmodule
