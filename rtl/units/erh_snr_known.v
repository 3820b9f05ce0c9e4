module erh_snr_known #(
    parameter DELAY_PTR_WIDTH = 6
) (
    clk,
    rst_n,
    sync_sym_valid,
    sync_sym_i,
    sync_sym_q,
    sync_sym_kind,
    sync_sym_first,
    sync_sym_last,
    sync_sym_abort,
    snr_wr_ptr,
    cfg_fade_level,
    snr_valid_s2,
    snr_first_s2,
    snr_last_s2,
    snr_kind_s2,
    snr_power_s2,
    snr_ptr_s2,
    snr_block_valid_b,
    snr_block_uw_b,
    snr_block_ci_b,
    snr_block_ci_sq_b,
    snr_block_coh_b,
    snr_block_valid_r,
    snr_block_uw_r,
    snr_block_faded_r,
    snr_fade_threshold,
    uw_noise,
    uw_pipe,
    uw_sum_pipe,
    snr_da_corr,
    snr_da_energy,
    snr_da_count,
    snr_da_dof,
    snr_ref_start
);

  /* verilator lint_off UNUSEDPARAM */
  // the shared include files define constants for every unit
  `include "erh_defs.vh"
  `include "erh_air.vh"
  `include "erh_snr.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire sync_sym_valid;
  input wire [ERH_SYM_WIDTH-1:0] sync_sym_i;
  input wire [ERH_SYM_WIDTH-1:0] sync_sym_q;
  input wire [ERH_SYM_KIND_WIDTH-1:0] sync_sym_kind;
  input wire sync_sym_first;
  input wire sync_sym_last;
  input wire sync_sym_abort;
  input wire [DELAY_PTR_WIDTH:0] snr_wr_ptr;
  input wire [ERH_FADE_LEVEL_WIDTH-1:0] cfg_fade_level;

  output reg snr_valid_s2;
  output reg snr_first_s2;
  output reg snr_last_s2;
  output reg [ERH_SYM_KIND_WIDTH-1:0] snr_kind_s2;
  output reg [ERH_SNR_POWER_WIDTH-1:0] snr_power_s2;
  output reg [DELAY_PTR_WIDTH:0] snr_ptr_s2;
  output reg snr_block_valid_b;
  output reg snr_block_uw_b;
  output reg signed [20:0] snr_block_ci_b;
  output reg [41:0] snr_block_ci_sq_b;
  output reg [40:0] snr_block_coh_b;
  output reg snr_block_valid_r;
  output reg snr_block_uw_r;
  output reg snr_block_faded_r;
  output reg [48:0] snr_fade_threshold;
  output reg [ERH_SNR_LIMIT_WIDTH-1:0] uw_noise;
  output reg uw_pipe;
  output reg uw_sum_pipe;
  output reg signed [ERH_SNR_CORR_WIDTH-1:0] snr_da_corr;
  output reg [ERH_SNR_ENERGY_WIDTH-1:0] snr_da_energy;
  output reg [ERH_SNR_COUNT_WIDTH-1:0] snr_da_count;
  output reg [ERH_SNR_COUNT_WIDTH-1:0] snr_da_dof;
  output reg snr_ref_start;

  // known symbol sequence
  reg [5:0] snr_uw_index;
  reg [2:0] snr_pilot_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_uw_index <= 6'd0;
      snr_pilot_index <= 3'd0;
    end else if (sync_sym_valid) begin
      if (sync_sym_first) begin
        snr_uw_index <= (sync_sym_kind == ERH_SYM_UW) ? 6'd1 : 6'd0;
      end else if (sync_sym_kind == ERH_SYM_UW) begin
        snr_uw_index <= snr_uw_index + 6'd1;
      end
      snr_pilot_index <= (sync_sym_kind == ERH_SYM_PILOT && !sync_sym_first) ? snr_pilot_index + 3'd1 : 3'd0;
    end else if (sync_sym_abort) begin
      snr_uw_index <= 6'd0;
      snr_pilot_index <= 3'd0;
    end
  end

  wire [5:0] snr_known_index = (sync_sym_kind == ERH_SYM_UW && !sync_sym_first) ? snr_uw_index :
      (sync_sym_kind == ERH_SYM_UW) ? 6'd0 : {3'd0, snr_pilot_index};
  wire snr_known_bit_i = (sync_sym_kind == ERH_SYM_UW) ? ERH_UW_BITS[{snr_known_index, 1'b0}] :
      ERH_PILOT_BITS[{snr_known_index[2:0], 1'b0}];
  wire snr_known_bit_q = (sync_sym_kind == ERH_SYM_UW) ? ERH_UW_BITS[{snr_known_index, 1'b1}] :
      ERH_PILOT_BITS[{snr_known_index[2:0], 1'b1}];
  wire snr_block_end = (sync_sym_kind == ERH_SYM_UW) ? (snr_known_index == 6'd63) : (snr_known_index == 6'd7);

  // input stage
  reg snr_valid_s1;
  reg snr_first_s1;
  reg snr_last_s1;
  reg [1:0] snr_kind_s1;
  reg signed [11:0] snr_i_s1;
  reg signed [11:0] snr_q_s1;
  reg snr_bit_i_s1;
  reg snr_bit_q_s1;
  reg snr_block_end_s1;
  reg [DELAY_PTR_WIDTH:0] snr_ptr_s1;
  reg [23:0] snr_i_sq_s1;
  reg [23:0] snr_q_sq_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_valid_s1 <= 1'b0;
    end else begin
      snr_valid_s1 <= sync_sym_valid;
    end
  end

  always @(posedge clk) begin
    if (sync_sym_valid) begin
      snr_first_s1 <= sync_sym_first;
      snr_last_s1 <= sync_sym_last;
      snr_kind_s1 <= sync_sym_kind;
      snr_i_s1 <= sync_sym_i;
      snr_q_s1 <= sync_sym_q;
      snr_i_sq_s1 <= $signed(sync_sym_i) * $signed(sync_sym_i);
      snr_q_sq_s1 <= $signed(sync_sym_q) * $signed(sync_sym_q);
      snr_bit_i_s1 <= snr_known_bit_i;
      snr_bit_q_s1 <= snr_known_bit_q;
      snr_block_end_s1 <= snr_block_end && (sync_sym_kind != ERH_SYM_PAYLOAD);
      snr_ptr_s1 <= snr_wr_ptr;
    end
  end

  // power and known-symbol correlation
  wire signed [12:0] snr_i_ext = {snr_i_s1[11], snr_i_s1};
  wire signed [12:0] snr_q_ext = {snr_q_s1[11], snr_q_s1};
  wire signed [12:0] snr_i_signed = snr_bit_i_s1 ? -snr_i_ext : snr_i_ext;
  wire signed [12:0] snr_q_signed = snr_bit_q_s1 ? -snr_q_ext : snr_q_ext;
  wire signed [12:0] snr_q_cross = snr_bit_i_s1 ? -snr_q_ext : snr_q_ext;
  wire signed [12:0] snr_i_cross = snr_bit_q_s1 ? -snr_i_ext : snr_i_ext;

  reg snr_block_end_s2;
  reg snr_block_restart_s2;
  reg signed [13:0] snr_corr_i_s2;
  reg signed [13:0] snr_corr_q_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_valid_s2 <= 1'b0;
    end else begin
      snr_valid_s2 <= snr_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (snr_valid_s1) begin
      snr_first_s2 <= snr_first_s1;
      snr_last_s2 <= snr_last_s1;
      snr_kind_s2 <= snr_kind_s1;
      snr_block_end_s2 <= snr_block_end_s1;
      snr_block_restart_s2 <= (snr_kind_s1 == ERH_SYM_UW) && snr_first_s1;
      snr_power_s2 <= snr_i_sq_s1 + snr_q_sq_s1;
      snr_corr_i_s2 <= snr_i_signed + snr_q_signed;
      snr_corr_q_s2 <= snr_q_cross - snr_i_cross;
      snr_ptr_s2 <= snr_ptr_s1;
    end
  end

  // block accumulators
  reg signed [20:0] snr_block_ci;
  reg signed [20:0] snr_block_cq;
  reg [30:0] snr_block_power;
  reg snr_block_new;
  wire signed [20:0] snr_block_ci_next = (snr_block_restart_s2 || snr_block_new ?
      21'sd0 : snr_block_ci) + {{7{snr_corr_i_s2[13]}}, snr_corr_i_s2};
  wire signed [20:0] snr_block_cq_next = (snr_block_restart_s2 || snr_block_new ?
      21'sd0 : snr_block_cq) + {{7{snr_corr_q_s2[13]}}, snr_corr_q_s2};
  wire [30:0] snr_block_power_next = (snr_block_restart_s2 || snr_block_new ?
      31'd0 : snr_block_power) + {7'd0, snr_power_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_block_ci <= 21'sd0;
      snr_block_cq <= 21'sd0;
      snr_block_power <= 31'd0;
      snr_block_new <= 1'b1;
    end else if (snr_valid_s2) begin
      if (snr_kind_s2 != ERH_SYM_PAYLOAD) begin
        snr_block_ci <= snr_block_ci_next;
        snr_block_cq <= snr_block_cq_next;
        snr_block_power <= snr_block_power_next;
        snr_block_new <= snr_block_end_s2;
      end else begin
        snr_block_new <= 1'b1;
      end
    end
  end

  // block energy at the block end, squares registered before their sum
  reg snr_block_valid_s3;
  reg snr_block_uw_s3;
  reg signed [20:0] snr_block_ci_s3;
  reg [20:0] snr_block_ci_abs_s3;
  reg [20:0] snr_block_cq_abs_s3;
  reg [30:0] snr_block_power_s3;
  reg snr_block_valid_s4;
  reg snr_block_uw_s4;
  reg signed [20:0] snr_block_ci_s4;
  reg [30:0] snr_block_power_s4;
  reg [31:0] snr_block_ci_low_s4;
  reg [30:0] snr_block_ci_high_s4;
  reg [31:0] snr_block_cq_low_s4;
  reg [30:0] snr_block_cq_high_s4;
  reg [30:0] snr_block_power_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_block_valid_s3 <= 1'b0;
      snr_block_valid_s4 <= 1'b0;
      snr_block_valid_b <= 1'b0;
    end else begin
      snr_block_valid_s3 <= snr_valid_s2 && snr_block_end_s2;
      snr_block_valid_s4 <= snr_block_valid_s3;
      snr_block_valid_b <= snr_block_valid_s4;
    end
  end

  // squares from two partial products each
  wire [20:0] snr_block_ci_abs = snr_block_ci_next[20] ? 21'd0 - snr_block_ci_next : snr_block_ci_next;
  wire [20:0] snr_block_cq_abs = snr_block_cq_next[20] ? 21'd0 - snr_block_cq_next : snr_block_cq_next;
  wire [41:0] snr_block_ci_sq = {snr_block_ci_high_s4, 11'd0} + {10'd0, snr_block_ci_low_s4};
  wire [41:0] snr_block_cq_sq = {snr_block_cq_high_s4, 11'd0} + {10'd0, snr_block_cq_low_s4};
  /* verilator lint_off UNUSEDSIGNAL */
  // the two squares never carry into bit 41 of their sum
  wire [41:0] snr_block_coh_sum = snr_block_ci_sq + snr_block_cq_sq;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (snr_valid_s2 && snr_block_end_s2) begin
      snr_block_uw_s3 <= (snr_kind_s2 == ERH_SYM_UW);
      snr_block_ci_s3 <= snr_block_ci_next;
      snr_block_ci_abs_s3 <= snr_block_ci_abs;
      snr_block_cq_abs_s3 <= snr_block_cq_abs;
      snr_block_power_s3 <= snr_block_power_next;
    end
    if (snr_block_valid_s3) begin
      snr_block_uw_s4 <= snr_block_uw_s3;
      snr_block_ci_s4 <= snr_block_ci_s3;
      snr_block_power_s4 <= snr_block_power_s3;
      snr_block_ci_low_s4 <= snr_block_ci_abs_s3 * snr_block_ci_abs_s3[10:0];
      snr_block_ci_high_s4 <= snr_block_ci_abs_s3 * snr_block_ci_abs_s3[20:11];
      snr_block_cq_low_s4 <= snr_block_cq_abs_s3 * snr_block_cq_abs_s3[10:0];
      snr_block_cq_high_s4 <= snr_block_cq_abs_s3 * snr_block_cq_abs_s3[20:11];
    end
    if (snr_block_valid_s4) begin
      snr_block_uw_b <= snr_block_uw_s4;
      snr_block_ci_b <= snr_block_ci_s4;
      snr_block_power_b <= snr_block_power_s4;
      snr_block_coh_b <= snr_block_coh_sum[40:0];
      snr_block_ci_sq_b <= snr_block_ci_sq;
    end
  end

  reg [ERH_FADE_LEVEL_WIDTH-1:0] snr_fade_level;

  // the register value is static, so the extra stage only shortens the path from the register file
  always @(posedge clk) snr_fade_level <= cfg_fade_level;

  // burst thresholds from the uw, products registered before every add
  localparam [15:0] UW_NOISE_RECIPROCAL = 16'd33288;
  localparam [ERH_SNR_LIMIT_WIDTH-1:0] LIMIT_MAX = {ERH_SNR_LIMIT_WIDTH{1'b1}};

  reg [46:0] uw_noise_power;
  reg [53:0] uw_noise_coh;
  /* verilator lint_off UNUSEDSIGNAL */
  // products of which the scaling keeps the upper bits
  reg [44:0] snr_fade_part_low;
  reg [44:0] snr_fade_part_high;
  /* verilator lint_on UNUSEDSIGNAL */

  wire snr_uw_block = snr_block_valid_b && snr_block_uw_b;
  /* verilator lint_off UNUSEDSIGNAL */
  // the scaling keeps the upper bits
  wire [60:0] uw_noise_full = {7'd0, uw_noise_power, 7'd0} - {7'd0, uw_noise_coh};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uw_pipe <= 1'b0;
      uw_sum_pipe <= 1'b0;
    end else begin
      uw_pipe <= snr_uw_block;
      uw_sum_pipe <= uw_pipe;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_fade_threshold <= 49'd0;
      snr_fade_part_low <= 45'd0;
      snr_fade_part_high <= 45'd0;
      uw_noise_power <= 47'd0;
      uw_noise_coh <= 54'd0;
      uw_noise <= {ERH_SNR_LIMIT_WIDTH{1'b0}};
    end else begin
      if (snr_uw_block) begin
        snr_fade_part_low <= snr_block_coh_b * snr_fade_level[3:0];
        snr_fade_part_high <= snr_block_coh_b * snr_fade_level[7:4];
        uw_noise_power <= snr_block_power_b * UW_NOISE_RECIPROCAL;
        uw_noise_coh <= snr_block_coh_b[37:0] * UW_NOISE_RECIPROCAL;
      end
      // the threshold is first needed by the pilot block after the uw, so its sum can wait a clock
      if (uw_pipe) begin
        snr_fade_threshold <= {snr_fade_part_high, 4'd0} + {4'd0, snr_fade_part_low};
        uw_noise <= (|uw_noise_full[60:54]) ? LIMIT_MAX : uw_noise_full[53:24];
      end
    end
  end

  // pilot acceptance on the in-phase sum, which carries no noise bias, and data-aided totals
  reg signed [20:0] snr_block_ci_r;
  reg [47:0] snr_block_residual_r;

  wire [47:0] snr_block_residual = snr_block_uw_b ?
      {10'd0, snr_block_power_b, 7'd0} - {7'd0, snr_block_coh_b} :
      {10'd0, snr_block_power_b, 7'd0} - {4'd0, snr_block_coh_b, 3'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_block_valid_r <= 1'b0;
    end else begin
      snr_block_valid_r <= snr_block_valid_b;
    end
  end

  always @(posedge clk) begin
    if (snr_block_valid_b) begin
      snr_block_uw_r <= snr_block_uw_b;
      snr_block_faded_r <= !snr_block_uw_b &&
          (snr_block_ci_b <= 21'sd0 || {snr_block_ci_sq_b, 14'd0} < {7'd0, snr_fade_threshold});
      snr_block_ci_r <= snr_block_ci_b;
      snr_block_residual_r <= snr_block_residual;
    end
  end


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_da_corr <= 27'sd0;
      snr_da_energy <= 48'd0;
      snr_da_count <= 10'd0;
      snr_da_dof <= 10'd0;
      snr_ref_start <= 1'b0;
    end else begin
      snr_ref_start <= 1'b0;
      if (snr_block_valid_r) begin
        if (snr_block_uw_r) begin
          snr_da_corr <= {{6{snr_block_ci_r[20]}}, snr_block_ci_r};
          snr_da_energy <= snr_block_residual_r;
          snr_da_count <= 10'd64;
          snr_da_dof <= 10'd63;
          snr_ref_start <= 1'b1;
        end else if (!snr_block_faded_r) begin
          snr_da_corr <= snr_da_corr + {{6{snr_block_ci_r[20]}}, snr_block_ci_r};
          snr_da_energy <= snr_da_energy + snr_block_residual_r;
          snr_da_count <= snr_da_count + 10'd8;
          snr_da_dof <= snr_da_dof + 10'd7;
          snr_ref_start <= 1'b1;
        end
      end
    end
  end

endmodule
