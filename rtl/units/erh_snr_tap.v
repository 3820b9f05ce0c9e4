module erh_snr_tap (
    clk,
    rst_n,
    tap_valid,
    tap_abort,
    tap_first,
    tap_last,
    tap_erase,
    tap_kind,
    tap_i,
    tap_q,
    tap_modcod,
    ref_gain_outer,
    ref_gain_inner,
    ref_energy_outer,
    ref_energy_inner,
    tap_dd_done,
    tap_dd_final
);

  /* verilator lint_off UNUSEDPARAM */
  // the shared include files define constants for every unit
  `include "erh_defs.vh"
  `include "erh_air.vh"
  `include "erh_modcod.vh"
  `include "erh_snr.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire tap_valid;
  input wire tap_abort;
  input wire tap_first;
  input wire tap_last;
  input wire tap_erase;
  input wire [ERH_SYM_KIND_WIDTH-1:0] tap_kind;
  input wire signed [ERH_SYM_WIDTH-1:0] tap_i;
  input wire signed [ERH_SYM_WIDTH-1:0] tap_q;
  input wire [ERH_MODCOD_WIDTH-1:0] tap_modcod;

  input wire [ERH_SNR_GAIN_WIDTH-1:0] ref_gain_outer;
  input wire [ERH_SNR_GAIN_WIDTH-1:0] ref_gain_inner;
  input wire [ERH_SNR_GAIN_ENERGY_WIDTH-1:0] ref_energy_outer;
  input wire [ERH_SNR_GAIN_ENERGY_WIDTH-1:0] ref_energy_inner;

  output reg tap_dd_done;
  output reg signed [ERH_SNR_DD_WIDTH-1:0] tap_dd_final;

  // projections in sixteenths of an lsb, rounded from products over 2^11
  localparam COEF_WIDTH = 16;
  localparam [COEF_WIDTH-1:0] COEF_K45 = 16'd23170;
  localparam [COEF_WIDTH-1:0] COEF_C15 = 16'd31651;
  localparam [COEF_WIDTH-1:0] COEF_S15 = 16'd8481;
  localparam PROJECTION_SHIFT = 11;
  localparam SIXTEENTH_BITS = 4;
  localparam PRODUCT_WIDTH = ERH_SYM_WIDTH + COEF_WIDTH;
  localparam PAIR_PRODUCT_WIDTH = PRODUCT_WIDTH + 1;
  localparam PROJECTION_WIDTH = PRODUCT_WIDTH - PROJECTION_SHIFT;
  localparam [PAIR_PRODUCT_WIDTH-1:0] PROJECTION_HALF = 1 << (PROJECTION_SHIFT - 1);

  // ring metric g^2 - g po
  localparam GAIN_PRODUCT_WIDTH = ERH_SNR_GAIN_WIDTH + PROJECTION_WIDTH;
  localparam METRIC_WIDTH = GAIN_PRODUCT_WIDTH + 1;

  // stages from the tap to the metric
  localparam PIPE_DEPTH = 5;

  reg tap_prev_known;
  reg tap_load_s1;
  reg tap_pay_first;
  reg [ERH_CONST_WIDTH-1:0] tap_const;
  reg [ERH_SNR_GAIN_WIDTH-1:0] tap_gain_outer;
  reg [ERH_SNR_GAIN_WIDTH-1:0] tap_gain_inner;
  reg [ERH_SNR_GAIN_ENERGY_WIDTH-1:0] tap_energy_outer;
  reg [ERH_SNR_GAIN_ENERGY_WIDTH-1:0] tap_energy_inner;
  reg [PIPE_DEPTH-1:0] tap_pipe;
  reg [PIPE_DEPTH-1:0] tap_erase_pipe;
  reg [PIPE_DEPTH-1:0] tap_first_pipe;
  reg [PIPE_DEPTH-1:0] tap_last_pipe;
  reg [ERH_SYM_WIDTH-1:0] tap_x_s1;
  reg [ERH_SYM_WIDTH-1:0] tap_y_s1;
  reg [PAIR_PRODUCT_WIDTH-1:0] tap_uk_s2;
  reg [PRODUCT_WIDTH-1:0] tap_xc_s2;
  reg [PRODUCT_WIDTH-1:0] tap_xs_s2;
  reg [PRODUCT_WIDTH-1:0] tap_yc_s2;
  reg [PRODUCT_WIDTH-1:0] tap_ys_s2;
  reg [ERH_SYM_WIDTH-1:0] tap_x_s2;
  reg [ERH_SYM_WIDTH-1:0] tap_y_s2;
  reg [PROJECTION_WIDTH-1:0] tap_pu_s3;
  reg [PROJECTION_WIDTH-1:0] tap_po_s3;
  reg [GAIN_PRODUCT_WIDTH-1:0] tap_prod_outer;
  reg [GAIN_PRODUCT_WIDTH-1:0] tap_prod_inner;
  reg signed [METRIC_WIDTH-1:0] tap_metric_s5;
  reg signed [ERH_SNR_DD_WIDTH-1:0] tap_dd_sum;

  wire tap_payload = tap_valid && (tap_kind == ERH_SYM_PAYLOAD);
  wire [ERH_SYM_WIDTH-1:0] tap_abs_i = tap_i[ERH_SYM_WIDTH-1] ? {ERH_SYM_WIDTH{1'b0}} - tap_i : tap_i;
  wire [ERH_SYM_WIDTH-1:0] tap_abs_q = tap_q[ERH_SYM_WIDTH-1] ? {ERH_SYM_WIDTH{1'b0}} - tap_q : tap_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // sums whose low or high bits are dropped by the rounding below
  wire [PAIR_PRODUCT_WIDTH-1:0] tap_u_full = tap_uk_s2 + PROJECTION_HALF;
  wire [PAIR_PRODUCT_WIDTH-1:0] tap_a_full = {1'b0, tap_xc_s2} + {1'b0, tap_ys_s2} + PROJECTION_HALF;
  wire [PAIR_PRODUCT_WIDTH-1:0] tap_b_full = {1'b0, tap_xs_s2} + {1'b0, tap_yc_s2} + PROJECTION_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PROJECTION_WIDTH-1:0] tap_pu = tap_u_full[PROJECTION_SHIFT+:PROJECTION_WIDTH];
  wire [PROJECTION_WIDTH-1:0] tap_pa = tap_a_full[PROJECTION_SHIFT+:PROJECTION_WIDTH];
  wire [PROJECTION_WIDTH-1:0] tap_pb = tap_b_full[PROJECTION_SHIFT+:PROJECTION_WIDTH];
  wire [PROJECTION_WIDTH-1:0] tap_px = {1'b0, tap_x_s2, {SIXTEENTH_BITS{1'b0}}};
  wire [PROJECTION_WIDTH-1:0] tap_py = {1'b0, tap_y_s2, {SIXTEENTH_BITS{1'b0}}};
  wire [PROJECTION_WIDTH-1:0] tap_max_psk = (tap_px > tap_py) ? ((tap_px > tap_pu) ? tap_px : tap_pu) : ((tap_py > tap_pu) ? tap_py : tap_pu);
  wire [PROJECTION_WIDTH-1:0] tap_max_apsk = (tap_pa > tap_pb) ? ((tap_pa > tap_pu) ? tap_pa : tap_pu) : ((tap_pb > tap_pu) ? tap_pb : tap_pu);
  localparam ENERGY_PAD = METRIC_WIDTH - ERH_SNR_GAIN_ENERGY_WIDTH;
  localparam METRIC_GROWTH = ERH_SNR_DD_WIDTH - METRIC_WIDTH;

  wire signed [METRIC_WIDTH-1:0] tap_metric_outer = $signed(
      {{ENERGY_PAD{1'b0}}, tap_energy_outer}
  ) - $signed(
      {1'b0, tap_prod_outer}
  );
  wire signed [METRIC_WIDTH-1:0] tap_metric_inner = $signed(
      {{ENERGY_PAD{1'b0}}, tap_energy_inner}
  ) - $signed(
      {1'b0, tap_prod_inner}
  );
  wire signed [METRIC_WIDTH-1:0] tap_metric = (tap_const == ERH_CONST_16APSK && tap_metric_inner < tap_metric_outer) ?
      tap_metric_inner : tap_metric_outer;
  wire signed [ERH_SNR_DD_WIDTH-1:0] tap_dd_next = (tap_first_pipe[4] ? {ERH_SNR_DD_WIDTH{1'b0}} : tap_dd_sum) +
      (tap_erase_pipe[4] ? {ERH_SNR_DD_WIDTH{1'b0}} : {{METRIC_GROWTH{tap_metric_s5[METRIC_WIDTH-1]}}, tap_metric_s5});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_prev_known <= 1'b0;
      tap_load_s1 <= 1'b0;
      tap_pay_first <= 1'b1;
      tap_const <= ERH_CONST_QPSK;
      tap_gain_outer <= {ERH_SNR_GAIN_WIDTH{1'b0}};
      tap_gain_inner <= {ERH_SNR_GAIN_WIDTH{1'b0}};
      tap_energy_outer <= {ERH_SNR_GAIN_ENERGY_WIDTH{1'b0}};
      tap_energy_inner <= {ERH_SNR_GAIN_ENERGY_WIDTH{1'b0}};
      tap_pipe <= {PIPE_DEPTH{1'b0}};
      tap_erase_pipe <= {PIPE_DEPTH{1'b0}};
      tap_first_pipe <= {PIPE_DEPTH{1'b0}};
      tap_last_pipe <= {PIPE_DEPTH{1'b0}};
      tap_dd_sum <= {ERH_SNR_DD_WIDTH{1'b0}};
      tap_dd_final <= {ERH_SNR_DD_WIDTH{1'b0}};
      tap_dd_done <= 1'b0;
    end else begin
      tap_pipe <= {tap_pipe[3:0], tap_payload};
      tap_erase_pipe <= {tap_erase_pipe[3:0], tap_payload && tap_erase};
      tap_first_pipe <= {tap_first_pipe[3:0], tap_payload && tap_pay_first};
      tap_last_pipe <= {tap_last_pipe[3:0], tap_payload && tap_last};
      tap_dd_done <= 1'b0;
      // the gains are taken a clock after the tap, which keeps the tap compare off the load enables
      tap_load_s1 <= tap_payload && tap_prev_known && !tap_abort;
      if (tap_load_s1) begin
        tap_gain_outer   <= ref_gain_outer;
        tap_gain_inner   <= ref_gain_inner;
        tap_energy_outer <= ref_energy_outer;
        tap_energy_inner <= ref_energy_inner;
      end
      if (tap_abort) begin
        tap_prev_known <= 1'b0;
        tap_pay_first  <= 1'b1;
      end else if (tap_valid) begin
        tap_prev_known <= (tap_kind != ERH_SYM_PAYLOAD);
        if (tap_first) begin
          tap_const <= erh_modcod_const(tap_modcod);
          tap_pay_first <= 1'b1;
        end
        if (tap_payload) tap_pay_first <= 1'b0;
      end
      if (tap_pipe[4]) begin
        tap_dd_sum <= tap_dd_next;
        if (tap_last_pipe[4]) begin
          tap_dd_final <= tap_dd_next;
          tap_dd_done  <= 1'b1;
        end
      end
    end
  end

  // projections, each product registered before its sum
  always @(posedge clk) begin
    if (tap_payload) begin
      tap_x_s1 <= tap_abs_i;
      tap_y_s1 <= tap_abs_q;
    end
    if (tap_pipe[0]) begin
      tap_uk_s2 <= ({{(COEF_WIDTH + 1) {1'b0}}, tap_x_s1} + {{(COEF_WIDTH + 1) {1'b0}}, tap_y_s1}) *
          {{(ERH_SYM_WIDTH + 1) {1'b0}}, COEF_K45};
      tap_xc_s2 <= tap_x_s1 * COEF_C15;
      tap_xs_s2 <= tap_x_s1 * COEF_S15;
      tap_yc_s2 <= tap_y_s1 * COEF_C15;
      tap_ys_s2 <= tap_y_s1 * COEF_S15;
      tap_x_s2 <= tap_x_s1;
      tap_y_s2 <= tap_y_s1;
    end
    if (tap_pipe[1]) begin
      tap_pu_s3 <= tap_pu;
      tap_po_s3 <= (tap_const == ERH_CONST_QPSK) ? tap_pu : (tap_const == ERH_CONST_8PSK) ? tap_max_psk : tap_max_apsk;
    end
    if (tap_pipe[2]) begin
      tap_prod_outer <= {{PROJECTION_WIDTH{1'b0}}, tap_gain_outer} * {{ERH_SNR_GAIN_WIDTH{1'b0}}, tap_po_s3};
      tap_prod_inner <= {{PROJECTION_WIDTH{1'b0}}, tap_gain_inner} * {{ERH_SNR_GAIN_WIDTH{1'b0}}, tap_pu_s3};
    end
    if (tap_pipe[3]) tap_metric_s5 <= tap_metric;
  end

endmodule
