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

  localparam [15:0] COEF_K45 = 16'd23170;
  localparam [15:0] COEF_C15 = 16'd31651;
  localparam [15:0] COEF_S15 = 16'd8481;

  reg tap_prev_known;
  reg tap_load_s1;
  reg tap_pay_first;
  reg [1:0] tap_const;
  reg [14:0] tap_gain_outer;
  reg [14:0] tap_gain_inner;
  reg [29:0] tap_energy_outer;
  reg [29:0] tap_energy_inner;
  reg [4:0] tap_pipe;
  reg [4:0] tap_erase_pipe;
  reg [4:0] tap_first_pipe;
  reg [4:0] tap_last_pipe;
  reg [11:0] tap_x_s1;
  reg [11:0] tap_y_s1;
  reg [28:0] tap_uk_s2;
  reg [27:0] tap_xc_s2;
  reg [27:0] tap_xs_s2;
  reg [27:0] tap_yc_s2;
  reg [27:0] tap_ys_s2;
  reg [11:0] tap_x_s2;
  reg [11:0] tap_y_s2;
  reg [16:0] tap_pu_s3;
  reg [16:0] tap_po_s3;
  reg [31:0] tap_prod_outer;
  reg [31:0] tap_prod_inner;
  reg signed [32:0] tap_metric_s5;
  reg signed [47:0] tap_dd_sum;

  wire tap_payload = tap_valid && (tap_kind == ERH_SYM_PAYLOAD);
  wire [11:0] tap_abs_i = tap_i[11] ? 12'd0 - tap_i : tap_i;
  wire [11:0] tap_abs_q = tap_q[11] ? 12'd0 - tap_q : tap_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // sums whose low or high bits are dropped by the rounding below
  wire [28:0] tap_u_full = tap_uk_s2 + 29'd1024;
  wire [28:0] tap_a_full = {1'b0, tap_xc_s2} + {1'b0, tap_ys_s2} + 29'd1024;
  wire [28:0] tap_b_full = {1'b0, tap_xs_s2} + {1'b0, tap_yc_s2} + 29'd1024;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [16:0] tap_pu = tap_u_full[27:11];
  wire [16:0] tap_pa = tap_a_full[27:11];
  wire [16:0] tap_pb = tap_b_full[27:11];
  wire [16:0] tap_px = {1'b0, tap_x_s2, 4'd0};
  wire [16:0] tap_py = {1'b0, tap_y_s2, 4'd0};
  wire [16:0] tap_max_psk = (tap_px > tap_py) ? ((tap_px > tap_pu) ? tap_px : tap_pu) : ((tap_py > tap_pu) ? tap_py : tap_pu);
  wire [16:0] tap_max_apsk = (tap_pa > tap_pb) ? ((tap_pa > tap_pu) ? tap_pa : tap_pu) : ((tap_pb > tap_pu) ? tap_pb : tap_pu);
  wire signed [32:0] tap_metric_outer = $signed(
      {3'd0, tap_energy_outer}
  ) - $signed(
      {1'b0, tap_prod_outer}
  );
  wire signed [32:0] tap_metric_inner = $signed(
      {3'd0, tap_energy_inner}
  ) - $signed(
      {1'b0, tap_prod_inner}
  );
  wire signed [32:0] tap_metric = (tap_const == ERH_CONST_16APSK && tap_metric_inner < tap_metric_outer) ?
      tap_metric_inner : tap_metric_outer;
  wire signed [47:0] tap_dd_next = (tap_first_pipe[4] ? 48'sd0 : tap_dd_sum) +
      (tap_erase_pipe[4] ? 48'sd0 : {{15{tap_metric_s5[32]}}, tap_metric_s5});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_prev_known <= 1'b0;
      tap_load_s1 <= 1'b0;
      tap_pay_first <= 1'b1;
      tap_const <= ERH_CONST_QPSK;
      tap_gain_outer <= 15'd0;
      tap_gain_inner <= 15'd0;
      tap_energy_outer <= 30'd0;
      tap_energy_inner <= 30'd0;
      tap_pipe <= 5'd0;
      tap_erase_pipe <= 5'd0;
      tap_first_pipe <= 5'd0;
      tap_last_pipe <= 5'd0;
      tap_dd_sum <= 48'sd0;
      tap_dd_final <= 48'sd0;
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
      tap_uk_s2 <= ({17'd0, tap_x_s1} + {17'd0, tap_y_s1}) * {13'd0, COEF_K45};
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
      tap_prod_outer <= {17'd0, tap_gain_outer} * {15'd0, tap_po_s3};
      tap_prod_inner <= {17'd0, tap_gain_inner} * {15'd0, tap_pu_s3};
    end
    if (tap_pipe[3]) tap_metric_s5 <= tap_metric;
  end

endmodule
