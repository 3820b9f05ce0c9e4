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
  localparam EXT_WIDTH = LLR_WIDTH + 2;
  localparam E_WIDTH = MW + 1;
  localparam PRODUCT_WIDTH = E_WIDTH + 6;
  localparam STAGES = 6;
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
  reg [MW-1:0] ext_a_s1;
  reg [MW-1:0] ext_a_s2;
  reg [MW-1:0] ext_a_s3;
  reg [MW-1:0] ext_a_s4;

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
          ext_t_s1[2*state+input_bit] <= ext_alpha[state*MW+:MW] + ext_g + ext_beta[NEXT*MW+:MW];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    ext_a_s1 <= ext_g_a;
    ext_a_s2 <= ext_a_s1;
    ext_a_s3 <= ext_a_s2;
    ext_a_s4 <= ext_a_s3;
  end

  // maxstar tree, one level per stage
  reg  [MW-1:0] ext_level1_s2[0:7];
  reg  [MW-1:0] ext_level2_s3[0:3];
  reg  [MW-1:0] ext_m_s4     [0:1];

  wire [MW-1:0] ext_level1   [0:7];
  wire [MW-1:0] ext_level2   [0:3];
  wire [MW-1:0] ext_level3   [0:1];

  genvar node;
  generate
    for (input_bit = 0; input_bit < 2; input_bit = input_bit + 1) begin : g_tree
      for (node = 0; node < 4; node = node + 1) begin : g_level1
        wire [MW-1:0] ext_left;
        wire [MW-1:0] ext_right;
        assign ext_left  = ext_t_s1[2*(2*node)+input_bit];
        assign ext_right = ext_t_s1[2*(2*node+1)+input_bit];
        erh_siso_maxstar #(
            .METRIC_WIDTH(MW)
        ) u_maxstar (
            .maxstar_a   (ext_left),
            .maxstar_b   (ext_right),
            .maxstar_diff(ext_left - ext_right),
            .maxstar_out (ext_level1[4*input_bit+node])
        );
      end
      for (node = 0; node < 2; node = node + 1) begin : g_level2
        wire [MW-1:0] ext_left;
        wire [MW-1:0] ext_right;
        assign ext_left  = ext_level1_s2[4*input_bit+2*node];
        assign ext_right = ext_level1_s2[4*input_bit+2*node+1];
        erh_siso_maxstar #(
            .METRIC_WIDTH(MW)
        ) u_maxstar (
            .maxstar_a   (ext_left),
            .maxstar_b   (ext_right),
            .maxstar_diff(ext_left - ext_right),
            .maxstar_out (ext_level2[2*input_bit+node])
        );
      end
      wire [MW-1:0] ext_top_left;
      wire [MW-1:0] ext_top_right;
      assign ext_top_left  = ext_level2_s3[2*input_bit];
      assign ext_top_right = ext_level2_s3[2*input_bit+1];
      erh_siso_maxstar #(
          .METRIC_WIDTH(MW)
      ) u_maxstar_top (
          .maxstar_a   (ext_top_left),
          .maxstar_b   (ext_top_right),
          .maxstar_diff(ext_top_left - ext_top_right),
          .maxstar_out (ext_level3[input_bit])
      );
    end
  endgenerate

  integer index;
  always @(posedge clk) begin
    for (index = 0; index < 8; index = index + 1) begin
      ext_level1_s2[index] <= ext_level1[index];
    end
    for (index = 0; index < 4; index = index + 1) begin
      ext_level2_s3[index] <= ext_level2[index];
    end
    ext_m_s4[0] <= ext_level3[0];
    ext_m_s4[1] <= ext_level3[1];
  end

  // llr, extrinsic and hard decision
  wire [           MW-1:0] ext_llr;
  wire [      E_WIDTH-1:0] ext_e;
  reg  [      E_WIDTH-1:0] ext_e_s5;
  reg                      ext_hd_s5;
  reg  [PRODUCT_WIDTH-1:0] ext_product_s6;
  reg                      ext_hd_s6;

  assign ext_llr = ext_m_s4[0] - ext_m_s4[1];
  assign ext_e   = {ext_llr[MW-1], ext_llr} - {ext_a_s4[MW-1], ext_a_s4};

  always @(posedge clk) begin
    ext_e_s5  <= ext_e;
    ext_hd_s5 <= ext_llr[MW-1];
  end

  // scaling by sixteenths
  always @(posedge clk) begin
    ext_product_s6 <= $signed(ext_e_s5) * $signed({1'b0, ext_scale});
    ext_hd_s6 <= ext_hd_s5;
  end

  // round half up, then saturate
  /* verilator lint_off UNUSEDSIGNAL */
  // the four fraction bits only carry the rounding
  wire signed [PRODUCT_WIDTH-1:0] ext_rounded_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PRODUCT_WIDTH-5:0] ext_rounded;

  assign ext_rounded_full = $signed(ext_product_s6) + $signed({{(PRODUCT_WIDTH - 4) {1'b0}}, 4'd8});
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
    siso_out_hd   <= ext_hd_s6;
    if (ext_rounded > EXT_MAX) begin
      siso_out_ext <= EXT_MAX[EXT_WIDTH-1:0];
    end else if (ext_rounded < EXT_MIN) begin
      siso_out_ext <= EXT_MIN[EXT_WIDTH-1:0];
    end else begin
      siso_out_ext <= ext_rounded[EXT_WIDTH-1:0];
    end
  end

endmodule
