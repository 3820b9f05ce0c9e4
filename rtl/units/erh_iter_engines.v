module erh_iter_engines #(
    parameter ENGINES = 8,
    parameter MAX_K = 6144,
    parameter LLR_WIDTH = 6
) (
    clk,
    siso_clk,
    rst_n,
    iter_setup,
    iter_half_go,
    iter_interleaved,
    iter_length,
    iter_scale,
    rx_valid,
    rx_start,
    rx_sel,
    rx_ext,
    llr_rd_sys_q,
    llr_rd_par1_q,
    llr_rd_par2_q,
    llr_tail_q,
    ret_valid,
    ret_last,
    ret_addr,
    ret_word
);

  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam E = ENGINES;
  localparam W = LLR_WIDTH;
  localparam MW = W + 8;
  localparam STATES = ERH_TRELLIS_STATES;
  localparam METRICS_WIDTH = STATES * MW;
  localparam TAIL_WIDTH = (ERH_TAIL_BITS / 2) * W;
  localparam SCALE_WIDTH = ERH_EXT_SCALE_WIDTH;
  localparam EXT_WIDTH = W + 2;
  localparam WORD_WIDTH = W + 3;
  localparam LANE_MAX = MAX_K / ENGINES;
  localparam ADDR_WIDTH = $clog2(LANE_MAX);
  localparam LEN_WIDTH = $clog2(LANE_MAX + 1);
  localparam BANK_WIDTH = $clog2(ENGINES);
  localparam SEL_WIDTH = E * BANK_WIDTH;

  localparam [MW-1:0] METRIC_UNLIKELY = -512;
  localparam [METRICS_WIDTH-1:0] METRIC_KNOWN = {{(STATES - 1) {METRIC_UNLIKELY}}, {MW{1'b0}}};
  localparam [METRICS_WIDTH-1:0] METRIC_EQUAL = {METRICS_WIDTH{1'b0}};

  input wire clk;
  input wire siso_clk;
  input wire rst_n;
  input wire iter_setup;
  input wire iter_half_go;
  input wire iter_interleaved;
  input wire [LEN_WIDTH-1:0] iter_length;
  input wire [SCALE_WIDTH-1:0] iter_scale;
  input wire rx_valid;
  input wire rx_start;
  input wire [SEL_WIDTH-1:0] rx_sel;
  input wire [E*EXT_WIDTH-1:0] rx_ext;
  input wire [E*W-1:0] llr_rd_sys_q;
  input wire [E*W-1:0] llr_rd_par1_q;
  input wire [E*W-1:0] llr_rd_par2_q;
  input wire [ERH_TAIL_BITS*W-1:0] llr_tail_q;
  output reg ret_valid;
  output reg ret_last;
  output reg [ADDR_WIDTH-1:0] ret_addr;
  output reg [E*WORD_WIDTH-1:0] ret_word;

  // engine input stage, every engine pin driven by a register
  reg                    in_valid;
  reg                    siso_start;
  reg  [        E*W-1:0] in_par;
  wire [        E*W-1:0] in_sys;
  wire [E*EXT_WIDTH-1:0] in_ext;
  reg  [ TAIL_WIDTH-1:0] iter_tail_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid   <= 1'b0;
      siso_start <= 1'b0;
    end else begin
      in_valid   <= rx_valid;
      siso_start <= rx_start;
    end
  end

  always @(posedge clk) begin
    in_par <= iter_interleaved ? llr_rd_par2_q : llr_rd_par1_q;
    if (rx_start) begin
      iter_tail_sel <= iter_interleaved ? llr_tail_q[TAIL_WIDTH+:TAIL_WIDTH] : llr_tail_q[0+:TAIL_WIDTH];
    end
  end

  erh_qpp_net #(
      .ENGINES(E),
      .WIDTH  (W),
      .INVERSE(0)
  ) u_sys_net (
      .clk    (clk),
      .rst_n  (rst_n),
      .net_in (llr_rd_sys_q),
      .net_sel(rx_sel),
      .net_out(in_sys)
  );

  erh_qpp_net #(
      .ENGINES(E),
      .WIDTH  (EXT_WIDTH),
      .INVERSE(0)
  ) u_ext_net (
      .clk    (clk),
      .rst_n  (rst_n),
      .net_in (rx_ext),
      .net_sel(rx_sel),
      .net_out(in_ext)
  );

  // engines and edge metrics
  // Lanes run in lockstep, so only lane 0 paces the write-back, and the edge
  // metrics that no neighbour takes (alpha of the last lane, beta of lane 0) are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  E-1:0] siso_out_valid;
  wire [                  E-1:0] siso_out_last;
  wire [       E*ADDR_WIDTH-1:0] siso_out_addr;
  wire [        E*EXT_WIDTH-1:0] siso_out_ext;
  wire [                  E-1:0] siso_out_hd;
  wire [                  E-1:0] siso_alpha_edge_valid;
  wire [    E*METRICS_WIDTH-1:0] siso_alpha_edge;
  wire [                  E-1:0] siso_beta_edge_valid;
  wire [    E*METRICS_WIDTH-1:0] siso_beta_edge;
  /* verilator lint_on UNUSEDSIGNAL */

  // Each kind of half-iteration starts from the edges of the last one of its kind. The set that
  // drives the engine pins is swapped with the kept one at every start, and the engines' new
  // edges then overwrite it, because every engine has sampled it by the time they arrive.
  reg  [(E-1)*METRICS_WIDTH-1:0] edge_alpha_start;
  reg  [(E-1)*METRICS_WIDTH-1:0] edge_alpha_kept;
  reg  [(E-1)*METRICS_WIDTH-1:0] edge_beta_start;
  reg  [(E-1)*METRICS_WIDTH-1:0] edge_beta_kept;

  genvar lane;
  generate
    for (lane = 0; lane < E; lane = lane + 1) begin : g_engine
      wire [METRICS_WIDTH-1:0] siso_alpha_init;
      wire [METRICS_WIDTH-1:0] siso_beta_init;
      wire [   TAIL_WIDTH-1:0] siso_tail;

      if (lane == 0) begin : g_first
        assign siso_alpha_init = METRIC_KNOWN;
      end else begin : g_alpha
        assign siso_alpha_init = edge_alpha_start[(lane-1)*METRICS_WIDTH+:METRICS_WIDTH];
      end

      if (lane == E - 1) begin : g_last
        assign siso_beta_init = METRIC_EQUAL;
        assign siso_tail = iter_tail_sel;
      end else begin : g_beta
        assign siso_beta_init = edge_beta_start[lane*METRICS_WIDTH+:METRICS_WIDTH];
        assign siso_tail = {TAIL_WIDTH{1'b0}};
      end

      erh_siso #(
          .LLR_WIDTH(W),
          .LANE_MAX (LANE_MAX)
      ) u_siso (
          .clk(siso_clk),
          .rst_n(rst_n),
          .iter_start(siso_start),
          .iter_length(iter_length),
          .iter_alpha_init(siso_alpha_init),
          .iter_beta_init(siso_beta_init),
          .iter_tail_enable(lane == E - 1),
          .iter_tail(siso_tail),
          .iter_ext_scale(iter_scale),
          .iter_in_valid(in_valid),
          .iter_in_sys(in_sys[lane*W+:W]),
          .iter_in_par(in_par[lane*W+:W]),
          .iter_in_apriori(in_ext[lane*EXT_WIDTH+:EXT_WIDTH]),
          .siso_out_valid(siso_out_valid[lane]),
          .siso_out_addr(siso_out_addr[lane*ADDR_WIDTH+:ADDR_WIDTH]),
          .siso_out_ext(siso_out_ext[lane*EXT_WIDTH+:EXT_WIDTH]),
          .siso_out_hd(siso_out_hd[lane]),
          .siso_out_last(siso_out_last[lane]),
          .siso_alpha_edge_valid(siso_alpha_edge_valid[lane]),
          .siso_alpha_edge(siso_alpha_edge[lane*METRICS_WIDTH+:METRICS_WIDTH]),
          .siso_beta_edge_valid(siso_beta_edge_valid[lane]),
          .siso_beta_edge(siso_beta_edge[lane*METRICS_WIDTH+:METRICS_WIDTH])
      );

      // lane E - 1 hands no alpha on, lane 0 no beta
      if (lane < E - 1) begin : g_alpha_store
        always @(posedge clk) begin
          if (iter_setup) begin
            edge_alpha_start[lane*METRICS_WIDTH+:METRICS_WIDTH] <= METRIC_EQUAL;
            edge_alpha_kept[lane*METRICS_WIDTH+:METRICS_WIDTH]  <= METRIC_EQUAL;
          end else if (iter_half_go) begin
            edge_alpha_start[lane*METRICS_WIDTH+:METRICS_WIDTH] <=
                edge_alpha_kept[lane*METRICS_WIDTH+:METRICS_WIDTH];
            edge_alpha_kept[lane*METRICS_WIDTH+:METRICS_WIDTH] <=
                edge_alpha_start[lane*METRICS_WIDTH+:METRICS_WIDTH];
          end else if (siso_alpha_edge_valid[lane]) begin
            edge_alpha_start[lane*METRICS_WIDTH+:METRICS_WIDTH] <=
                siso_alpha_edge[lane*METRICS_WIDTH+:METRICS_WIDTH];
          end
        end
      end

      if (lane > 0) begin : g_beta_store
        always @(posedge clk) begin
          if (iter_setup) begin
            edge_beta_start[(lane-1)*METRICS_WIDTH+:METRICS_WIDTH] <= METRIC_EQUAL;
            edge_beta_kept[(lane-1)*METRICS_WIDTH+:METRICS_WIDTH]  <= METRIC_EQUAL;
          end else if (iter_half_go) begin
            edge_beta_start[(lane-1)*METRICS_WIDTH+:METRICS_WIDTH] <=
                edge_beta_kept[(lane-1)*METRICS_WIDTH+:METRICS_WIDTH];
            edge_beta_kept[(lane-1)*METRICS_WIDTH+:METRICS_WIDTH] <=
                edge_beta_start[(lane-1)*METRICS_WIDTH+:METRICS_WIDTH];
          end else if (siso_beta_edge_valid[lane]) begin
            edge_beta_start[(lane-1)*METRICS_WIDTH+:METRICS_WIDTH] <=
                siso_beta_edge[lane*METRICS_WIDTH+:METRICS_WIDTH];
          end
        end
      end
    end
  endgenerate

  // return stage, every engine output pin lands in a register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
      ret_last  <= 1'b0;
    end else begin
      ret_valid <= siso_out_valid[0];
      ret_last  <= siso_out_last[0];
    end
  end

  integer index;
  always @(posedge clk) begin
    ret_addr <= siso_out_addr[ADDR_WIDTH-1:0];
    for (index = 0; index < E; index = index + 1) begin
      ret_word[index*WORD_WIDTH+:WORD_WIDTH] <= {
        siso_out_hd[index], siso_out_ext[index*EXT_WIDTH+:EXT_WIDTH]
      };
    end
  end

endmodule
