module erh_siso_ext #(
    parameter LLR_WIDTH = 6,
    parameter ADDR_WIDTH = 10,
    parameter METRIC_WIDTH = LLR_WIDTH + 8
) (
    clk,
    rst_n,
    ext_valid,
    ext_addr,
    ext_last,
    ext_alpha,
    ext_beta,
    ext_beta_corr,
    ext_g_a,
    ext_g_b,
    ext_g_ab,
    ext_scale,
    siso_out_valid,
    siso_out_addr,
    siso_out_ext,
    siso_out_hd,
    siso_out_last
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ext_valid;
  input wire [ADDR_WIDTH-1:0] ext_addr;
  input wire ext_last;
  input wire [ERH_TRELLIS_STATES * METRIC_WIDTH-1:0] ext_alpha;
  input wire [ERH_TRELLIS_STATES * METRIC_WIDTH-1:0] ext_beta;
  input wire [ERH_TRELLIS_STATES * ERH_MAXSTAR_CORR_WIDTH-1:0] ext_beta_corr;
  input wire [METRIC_WIDTH-1:0] ext_g_a;
  input wire [METRIC_WIDTH-1:0] ext_g_b;
  input wire [METRIC_WIDTH-1:0] ext_g_ab;
  input wire [ERH_EXT_SCALE_WIDTH-1:0] ext_scale;
  output reg siso_out_valid;
  output reg [ADDR_WIDTH-1:0] siso_out_addr;
  output reg [LLR_WIDTH+1:0] siso_out_ext;
  output reg siso_out_hd;
  output reg siso_out_last;

  localparam MW = METRIC_WIDTH;
  localparam CW = ERH_MAXSTAR_CORR_WIDTH;
  localparam EXT_WIDTH = LLR_WIDTH + 2;
  localparam E_WIDTH = MW + 1;
  localparam PRODUCT_WIDTH = E_WIDTH + 6;
  localparam STAGES = 9;
  localparam signed [PRODUCT_WIDTH-5:0] EXT_MAX = (1 <<< (EXT_WIDTH - 1)) - 1;
  localparam signed [PRODUCT_WIDTH-5:0] EXT_MIN = -EXT_MAX;

  // control pipeline
  reg [           STAGES-1:0] ext_valid_pipe;
  reg [           STAGES-1:0] ext_last_pipe;
  reg [ADDR_WIDTH*STAGES-1:0] ext_addr_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_valid_pipe <= {STAGES{1'b0}};
      ext_last_pipe  <= {STAGES{1'b0}};
    end else begin
      ext_valid_pipe <= {ext_valid_pipe[STAGES-2:0], ext_valid};
      ext_last_pipe  <= {ext_last_pipe[STAGES-2:0], ext_valid & ext_last};
    end
  end

  always @(posedge clk) begin
    ext_addr_pipe <= {ext_addr_pipe[ADDR_WIDTH*(STAGES-1)-1:0], ext_addr};
  end

  // transition sums, index 2 * state + u
  reg [MW-1:0] ext_t_s1 [0:15];
  reg [MW-1:0] ext_a_pipe[1:7];

  genvar state;
  genvar input_bit;
  generate
    for (state = 0; state < 8; state = state + 1) begin : g_sum
      for (input_bit = 0; input_bit < 2; input_bit = input_bit + 1) begin : g_input
        localparam FEEDBACK = input_bit ^ ((state >> 1) & 1) ^ (state & 1);
        localparam NEXT = (FEEDBACK << 2) | (((state >> 2) & 1) << 1) | ((state >> 1) & 1);
        localparam PARITY = FEEDBACK ^ ((state >> 2) & 1) ^ (state & 1);

        wire [MW-1:0] ext_g;
        if (input_bit == 0 && PARITY == 0) begin : g_00
          assign ext_g = ext_g_ab;
        end else if (input_bit == 0) begin : g_01
          assign ext_g = ext_g_a;
        end else if (PARITY == 0) begin : g_10
          assign ext_g = ext_g_b;
        end else begin : g_11
          assign ext_g = {MW{1'b0}};
        end

        always @(posedge clk) begin
          ext_t_s1[2*state+input_bit] <= ext_alpha[state*MW+:MW] + ext_g + ext_beta[NEXT*MW+:MW]
              + {{(MW - CW) {1'b0}}, ext_beta_corr[NEXT*CW+:CW]};
        end
      end
    end
  endgenerate

  integer index;
  always @(posedge clk) begin
    ext_a_pipe[1] <= ext_g_a;
    for (index = 2; index <= 7; index = index + 1) begin
      ext_a_pipe[index] <= ext_a_pipe[index-1];
    end
  end

  // maxstar tree, each level in two stages: compare and table, then select and correct
  // Nodes 0 to 7 are level 1, 8 to 11 level 2, 12 and 13 level 3, and within a level the
  // nodes of u = 0 come first.
  reg  [MW-1:0] ext_node_q     [0:13];
  reg  [MW-1:0] ext_left_q     [0:13];
  reg  [MW-1:0] ext_right_q    [0:13];
  reg           ext_b_larger_q [0:13];
  reg  [CW-1:0] ext_corr_q     [0:13];

  wire [MW-1:0] ext_left       [0:13];
  wire [MW-1:0] ext_right      [0:13];
  wire          ext_b_larger   [0:13];
  wire [CW-1:0] ext_corr       [0:13];

  genvar node;
  generate
    for (node = 0; node < 14; node = node + 1) begin : g_node
      localparam LEVEL = (node < 8) ? 1 : ((node < 12) ? 2 : 3);
      localparam FIRST = (LEVEL == 1) ? 0 : ((LEVEL == 2) ? 8 : 12);
      localparam COUNT = (LEVEL == 1) ? 4 : ((LEVEL == 2) ? 2 : 1);
      localparam INPUT_BIT = (node - FIRST) / COUNT;
      localparam PLACE = (node - FIRST) % COUNT;

      if (LEVEL == 1) begin : g_leaf
        assign ext_left[node]  = ext_t_s1[2*(2*PLACE)+INPUT_BIT];
        assign ext_right[node] = ext_t_s1[2*(2*PLACE+1)+INPUT_BIT];
      end else begin : g_inner
        localparam BELOW = (LEVEL == 2) ? 0 : 8;
        localparam BELOW_COUNT = 2 * COUNT;
        assign ext_left[node]  = ext_node_q[BELOW+INPUT_BIT*BELOW_COUNT+2*PLACE];
        assign ext_right[node] = ext_node_q[BELOW+INPUT_BIT*BELOW_COUNT+2*PLACE+1];
      end

      erh_siso_maxstar_corr #(
          .METRIC_WIDTH(MW)
      ) u_corr (
          .corr_diff    (ext_left[node] - ext_right[node]),
          .corr_b_larger(ext_b_larger[node]),
          .corr_value   (ext_corr[node])
      );

      always @(posedge clk) begin
        ext_left_q[node]     <= ext_left[node];
        ext_right_q[node]    <= ext_right[node];
        ext_b_larger_q[node] <= ext_b_larger[node];
        ext_corr_q[node]     <= ext_corr[node];
        ext_node_q[node]     <= (ext_b_larger_q[node] ? ext_right_q[node] : ext_left_q[node])
                              + {{(MW - CW) {1'b0}}, ext_corr_q[node]};
      end
    end
  endgenerate

  // llr, extrinsic and hard decision
  wire [           MW-1:0] ext_llr;
  wire [      E_WIDTH-1:0] ext_e;
  reg  [      E_WIDTH-1:0] ext_e_s8;
  reg                      ext_hd_s8;
  reg  [PRODUCT_WIDTH-1:0] ext_product_s9;
  reg                      ext_hd_s9;

  assign ext_llr = ext_node_q[12] - ext_node_q[13];
  assign ext_e   = {ext_llr[MW-1], ext_llr} - {ext_a_pipe[7][MW-1], ext_a_pipe[7]};

  always @(posedge clk) begin
    ext_e_s8  <= ext_e;
    ext_hd_s8 <= ext_llr[MW-1];
  end

  // scaling by sixteenths
  always @(posedge clk) begin
    ext_product_s9 <= $signed(ext_e_s8) * $signed({1'b0, ext_scale});
    ext_hd_s9 <= ext_hd_s8;
  end

  // round half up, then saturate
  /* verilator lint_off UNUSEDSIGNAL */
  // the four fraction bits only carry the rounding
  wire signed [PRODUCT_WIDTH-1:0] ext_rounded_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PRODUCT_WIDTH-5:0] ext_rounded;

  assign ext_rounded_full = $signed(ext_product_s9) + $signed({{(PRODUCT_WIDTH - 4) {1'b0}}, 4'd8});
  assign ext_rounded = ext_rounded_full[PRODUCT_WIDTH-1:4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      siso_out_valid <= 1'b0;
      siso_out_last  <= 1'b0;
    end else begin
      siso_out_valid <= ext_valid_pipe[STAGES-1];
      siso_out_last  <= ext_last_pipe[STAGES-1];
    end
  end

  always @(posedge clk) begin
    siso_out_addr <= ext_addr_pipe[ADDR_WIDTH*(STAGES-1)+:ADDR_WIDTH];
    siso_out_hd   <= ext_hd_s9;
    if (ext_rounded > EXT_MAX) begin
      siso_out_ext <= EXT_MAX[EXT_WIDTH-1:0];
    end else if (ext_rounded < EXT_MIN) begin
      siso_out_ext <= EXT_MIN[EXT_WIDTH-1:0];
    end else begin
      siso_out_ext <= ext_rounded[EXT_WIDTH-1:0];
    end
  end

endmodule
