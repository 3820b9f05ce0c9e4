module erh_siso_acs #(
    parameter METRIC_WIDTH = 14,
    parameter BACKWARD = 0
) (
    acs_metric,
    acs_metric_corr,
    acs_g_a,
    acs_g_b,
    acs_g_ab,
    acs_g_amb,
    acs_g_nab,
    acs_g_namb,
    acs_next,
    acs_next_corr
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [ERH_TRELLIS_STATES * METRIC_WIDTH-1:0] acs_metric;
  input wire [ERH_TRELLIS_STATES * ERH_MAXSTAR_CORR_WIDTH-1:0] acs_metric_corr;
  input wire [METRIC_WIDTH-1:0] acs_g_a;
  input wire [METRIC_WIDTH-1:0] acs_g_b;
  input wire [METRIC_WIDTH-1:0] acs_g_ab;
  input wire [METRIC_WIDTH-1:0] acs_g_amb;
  /* verilator lint_off UNUSEDSIGNAL */
  // the backward trellis always lists u = 0 first, so it never needs the negated terms
  input wire [METRIC_WIDTH-1:0] acs_g_nab;
  input wire [METRIC_WIDTH-1:0] acs_g_namb;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [ERH_TRELLIS_STATES * METRIC_WIDTH-1:0] acs_next;
  output wire [ERH_TRELLIS_STATES * ERH_MAXSTAR_CORR_WIDTH-1:0] acs_next_corr;

  localparam MW = METRIC_WIDTH;
  localparam CW = ERH_MAXSTAR_CORR_WIDTH;

  // A state metric is held as the chosen candidate plus its max-star correction. The
  // correction is added inside the sums of the next step, so the loop holds one carry
  // network, the compare, and no add after the table.

  // The two branches that meet in a state always differ in both u and c,
  // so their metric difference is one of +-(A + B) or +-(A - B), all precomputed.
  genvar state;
  generate
    for (state = 0; state < 8; state = state + 1) begin : g_state
      localparam R1 = (state >> 2) & 1;
      localparam R2 = (state >> 1) & 1;
      localparam R3 = state & 1;

      // forward: the two predecessors differ in r3
      // backward: the two successors differ in u
      localparam U0 = BACKWARD ? 0 : (R1 ^ R3);
      localparam FEEDBACK0 = BACKWARD ? (R2 ^ R3) : R1;
      localparam SOURCE0 = BACKWARD ? ((FEEDBACK0 << 2) | (R1 << 1) | R2) : ((R2 << 2) | (R3 << 1));
      localparam SOURCE1 = BACKWARD ? (((1 - FEEDBACK0) << 2) | (R1 << 1) | R2) : (SOURCE0 | 1);
      localparam PARITY0 = BACKWARD ? (FEEDBACK0 ^ R1 ^ R3) : (R1 ^ ((SOURCE0 >> 2) & 1));

      wire [MW-1:0] acs_m0;
      wire [MW-1:0] acs_m1;
      wire [MW-1:0] acs_corr0;
      wire [MW-1:0] acs_corr1;
      wire [MW-1:0] acs_branch0;
      wire [MW-1:0] acs_branch1;
      wire [MW-1:0] acs_g0;
      wire [MW-1:0] acs_g1;
      wire [MW-1:0] acs_gdiff;
      // Both candidates are kept as whole sums, so that synthesis selects between finished
      // sums and does not move the adder behind the select, which would put a second carry
      // chain after the compare in the loop.
      (* keep *) wire [MW-1:0] acs_cand0;
      (* keep *) wire [MW-1:0] acs_cand1;
      wire [MW-1:0] acs_diff;
      wire          acs_b_larger;

      assign acs_m0 = acs_metric[SOURCE0*MW+:MW];
      assign acs_m1 = acs_metric[SOURCE1*MW+:MW];
      assign acs_corr0 = {{(MW - CW) {1'b0}}, acs_metric_corr[SOURCE0*CW+:CW]};
      assign acs_corr1 = {{(MW - CW) {1'b0}}, acs_metric_corr[SOURCE1*CW+:CW]};

      if (U0 == 0 && PARITY0 == 0) begin : g_00
        assign acs_branch0 = acs_g_ab;
        assign acs_branch1 = {MW{1'b0}};
        assign acs_gdiff = acs_g_ab;
      end else if (U0 == 0) begin : g_01
        assign acs_branch0 = acs_g_a;
        assign acs_branch1 = acs_g_b;
        assign acs_gdiff = acs_g_amb;
      end else if (PARITY0 == 0) begin : g_10
        assign acs_branch0 = acs_g_b;
        assign acs_branch1 = acs_g_a;
        assign acs_gdiff = acs_g_namb;
      end else begin : g_11
        assign acs_branch0 = {MW{1'b0}};
        assign acs_branch1 = acs_g_ab;
        assign acs_gdiff = acs_g_nab;
      end

      // each sum is one expression, so that it is built as one adder tree
      assign acs_g0 = acs_branch0 + acs_corr0;
      assign acs_g1 = acs_branch1 + acs_corr1;
      assign acs_cand0 = acs_m0 + acs_g0;
      assign acs_cand1 = acs_m1 + acs_g1;
      assign acs_diff = acs_m0 - acs_m1 + acs_gdiff + acs_corr0 - acs_corr1;

      erh_siso_maxstar_corr #(
          .METRIC_WIDTH(MW)
      ) u_corr (
          .corr_diff    (acs_diff),
          .corr_b_larger(acs_b_larger),
          .corr_value   (acs_next_corr[state*CW+:CW])
      );

      assign acs_next[state*MW+:MW] = acs_b_larger ? acs_cand1 : acs_cand0;
    end
  endgenerate

endmodule
