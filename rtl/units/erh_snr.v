module erh_snr (
    input wire clk,
    input wire rst_n,

    input wire sync_sym_valid,
    input wire [11:0] sync_sym_i,
    input wire [11:0] sync_sym_q,
    input wire [1:0] sync_sym_kind,
    input wire sync_sym_first,
    input wire sync_sym_last,
    input wire sync_sym_abort,
    input wire [65:0] sync_desc,

    input wire [7:0] cfg_fade_level,
    input wire [7:0] cfg_ring_ratio,

    output reg snr_sym_valid,
    output reg [11:0] snr_sym_i,
    output reg [11:0] snr_sym_q,
    output reg [1:0] snr_sym_kind,
    output reg snr_sym_first,
    output reg snr_sym_last,
    output reg snr_sym_abort,
    output reg [65:0] snr_desc,
    output reg [11:0] snr_amp_ref,
    output reg [11:0] snr_llr_scale
);

  /* verilator lint_off UNUSEDPARAM */
  // the shared include files define constants for every unit
  `include "erh_defs.vh"
  `include "erh_air.vh"
  `include "erh_modcod.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DELAY_DEPTH = 32;
  localparam DELAY_PTR_WIDTH = 5;
  localparam STAMP_WIDTH = 8;
  localparam [STAMP_WIDTH-1:0] TAP_LATENCY = 8'd32;
  localparam [STAMP_WIDTH-1:0] OUT_LATENCY = 8'd96;
  localparam ENTRY_WIDTH = 31;

  localparam [15:0] COEF_K45 = 16'd23170;
  localparam [15:0] COEF_C15 = 16'd31651;
  localparam [15:0] COEF_S15 = 16'd8481;
  localparam [15:0] RADIUS_ONE = 16'h4000;

  localparam signed [19:0] LOG_MIN = -20'sd27213;
  localparam signed [19:0] LOG_MAX = 20'sd81640;
  localparam signed [19:0] LOG_4DB = 20'sd5443;
  localparam signed [19:0] LOG_9DB = 20'sd12246;
  localparam signed [19:0] LOG_11DB = 20'sd14967;
  localparam signed [19:0] LOG_13DB = 20'sd17689;
  localparam signed [19:0] LOG_15DB = 20'sd20410;
  localparam [13:0] DB_PER_LOG = 14'd12330;

  // ring geometry
  wire ring_ready;
  wire [15:0] ring_r1;
  wire [15:0] ring_r2;
  wire [15:0] ring_kurt_root;

  erh_demap_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ring_ratio(cfg_ring_ratio),
      .ring_ready(ring_ready),
      .ring_r1(ring_r1),
      .ring_r2(ring_r2),
      .ring_kurt_root(ring_kurt_root)
  );

  // delay line with a tap for the decision-directed path
  reg [ENTRY_WIDTH-1:0] snr_delay_entry[0:DELAY_DEPTH-1];
  reg [STAMP_WIDTH-1:0] snr_delay_stamp[0:DELAY_DEPTH-1];
  reg [DELAY_PTR_WIDTH:0] snr_wr_ptr;
  reg [DELAY_PTR_WIDTH:0] snr_tap_ptr;
  reg [DELAY_PTR_WIDTH:0] snr_out_ptr;
  reg [STAMP_WIDTH-1:0] snr_now;
  reg snr_in_tag;

  wire snr_in_push = sync_sym_valid || sync_sym_abort;
  wire snr_tag_next = (sync_sym_valid && sync_sym_first) ? !snr_in_tag : snr_in_tag;
  wire [ENTRY_WIDTH-1:0] snr_in_entry = {
    snr_tag_next,
    sync_sym_abort && !sync_sym_valid,
    sync_sym_valid,
    sync_sym_last,
    sync_sym_first,
    sync_sym_kind,
    sync_sym_q,
    sync_sym_i
  };

  wire [DELAY_PTR_WIDTH-1:0] snr_tap_index = snr_tap_ptr[DELAY_PTR_WIDTH-1:0];
  wire [DELAY_PTR_WIDTH-1:0] snr_out_index = snr_out_ptr[DELAY_PTR_WIDTH-1:0];
  wire snr_tap_pop = (snr_tap_ptr != snr_wr_ptr) && (snr_now - snr_delay_stamp[snr_tap_index] == TAP_LATENCY);
  wire snr_out_pop = (snr_out_ptr != snr_wr_ptr) && (snr_now - snr_delay_stamp[snr_out_index] == OUT_LATENCY);
  wire [ENTRY_WIDTH-1:0] snr_tap_entry = snr_delay_entry[snr_tap_index];
  wire [ENTRY_WIDTH-1:0] snr_out_entry = snr_delay_entry[snr_out_index];

  always @(posedge clk) begin
    if (snr_in_push) begin
      snr_delay_entry[snr_wr_ptr[DELAY_PTR_WIDTH-1:0]] <= snr_in_entry;
      snr_delay_stamp[snr_wr_ptr[DELAY_PTR_WIDTH-1:0]] <= snr_now;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_wr_ptr <= {(DELAY_PTR_WIDTH + 1) {1'b0}};
      snr_tap_ptr <= {(DELAY_PTR_WIDTH + 1) {1'b0}};
      snr_out_ptr <= {(DELAY_PTR_WIDTH + 1) {1'b0}};
      snr_now <= {STAMP_WIDTH{1'b0}};
      snr_in_tag <= 1'b0;
    end else begin
      snr_now <= snr_now + 1'b1;
      snr_in_tag <= snr_tag_next;
      if (snr_in_push) snr_wr_ptr <= snr_wr_ptr + 1'b1;
      if (snr_tap_pop) snr_tap_ptr <= snr_tap_ptr + 1'b1;
      if (snr_out_pop) snr_out_ptr <= snr_out_ptr + 1'b1;
    end
  end

  // per-burst context, one slot per tag
  reg [65:0] snr_desc_slot[0:1];
  reg [1:0] snr_in_const;
  reg [15:0] snr_in_r1;
  reg [15:0] snr_in_r2;
  reg [15:0] snr_in_kurt_root;
  reg snr_sync_fade;

  always @(posedge clk) begin
    if (sync_sym_valid && sync_sym_first) begin
      snr_desc_slot[snr_tag_next] <= sync_desc;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_in_const <= ERH_CONST_QPSK;
      snr_in_r1 <= RADIUS_ONE;
      snr_in_r2 <= RADIUS_ONE;
      snr_in_kurt_root <= RADIUS_ONE;
      snr_sync_fade <= 1'b0;
    end else if (sync_sym_valid) begin
      if (sync_sym_first) begin
        snr_in_const <= erh_modcod_const(sync_desc[ERH_DESC_MODCOD_LSB+:ERH_MODCOD_WIDTH]);
        if (ring_ready) begin
          snr_in_r1 <= ring_r1;
          snr_in_r2 <= ring_r2;
          snr_in_kurt_root <= ring_kurt_root;
        end
      end
      snr_sync_fade <= (sync_sym_first ? 1'b0 : snr_sync_fade) || sync_desc[ERH_DESC_FADE_BIT];
    end
  end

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
      snr_bit_i_s1 <= snr_known_bit_i;
      snr_bit_q_s1 <= snr_known_bit_q;
      snr_block_end_s1 <= snr_block_end && (sync_sym_kind != ERH_SYM_PAYLOAD);
    end
  end

  // power and known-symbol correlation
  wire signed [23:0] snr_i_sq = snr_i_s1 * snr_i_s1;
  wire signed [23:0] snr_q_sq = snr_q_s1 * snr_q_s1;
  wire signed [12:0] snr_i_ext = {snr_i_s1[11], snr_i_s1};
  wire signed [12:0] snr_q_ext = {snr_q_s1[11], snr_q_s1};
  wire signed [12:0] snr_i_signed = snr_bit_i_s1 ? -snr_i_ext : snr_i_ext;
  wire signed [12:0] snr_q_signed = snr_bit_q_s1 ? -snr_q_ext : snr_q_ext;
  wire signed [12:0] snr_q_cross = snr_bit_i_s1 ? -snr_q_ext : snr_q_ext;
  wire signed [12:0] snr_i_cross = snr_bit_q_s1 ? -snr_i_ext : snr_i_ext;

  reg snr_valid_s2;
  reg snr_first_s2;
  reg snr_last_s2;
  reg [1:0] snr_kind_s2;
  reg snr_block_end_s2;
  reg [23:0] snr_power_s2;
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
      snr_power_s2 <= snr_i_sq + snr_q_sq;
      snr_corr_i_s2 <= snr_i_signed + snr_q_signed;
      snr_corr_q_s2 <= snr_q_cross - snr_i_cross;
    end
  end

  // block accumulators
  reg signed [20:0] snr_block_ci;
  reg signed [20:0] snr_block_cq;
  reg [30:0] snr_block_power;
  reg snr_block_new;
  wire signed [20:0] snr_block_ci_next = ((snr_kind_s2 == ERH_SYM_UW && snr_first_s2) || snr_block_new ?
      21'sd0 : snr_block_ci) + {{7{snr_corr_i_s2[13]}}, snr_corr_i_s2};
  wire signed [20:0] snr_block_cq_next = ((snr_kind_s2 == ERH_SYM_UW && snr_first_s2) || snr_block_new ?
      21'sd0 : snr_block_cq) + {{7{snr_corr_q_s2[13]}}, snr_corr_q_s2};
  wire [30:0] snr_block_power_next = ((snr_kind_s2 == ERH_SYM_UW && snr_first_s2) || snr_block_new ?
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

  // block energy at the block end
  reg snr_block_valid_s3;
  reg snr_block_uw_s3;
  reg signed [20:0] snr_block_ci_s3;
  reg [30:0] snr_block_power_s3;
  reg [40:0] snr_block_coh_s3;
  /* verilator lint_off UNUSEDSIGNAL */
  // full-width products whose low or high bits are dropped by the rounding below
  wire [41:0] snr_block_ci_sq = snr_block_ci_next * snr_block_ci_next;
  wire [41:0] snr_block_cq_sq = snr_block_cq_next * snr_block_cq_next;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_block_valid_s3 <= 1'b0;
    end else begin
      snr_block_valid_s3 <= snr_valid_s2 && snr_block_end_s2;
    end
  end

  always @(posedge clk) begin
    if (snr_valid_s2 && snr_block_end_s2) begin
      snr_block_uw_s3 <= (snr_kind_s2 == ERH_SYM_UW);
      snr_block_ci_s3 <= snr_block_ci_next;
      snr_block_power_s3 <= snr_block_power_next;
      snr_block_coh_s3 <= snr_block_ci_sq[40:0] + snr_block_cq_sq[40:0];
    end
  end

  // fade test and data-aided totals
  reg [48:0] snr_fade_threshold;
  reg signed [26:0] snr_da_corr;
  reg [47:0] snr_da_energy;
  reg [9:0] snr_da_count;
  reg [9:0] snr_da_dof;
  reg snr_fade_flag;
  reg snr_ref_start;

  wire [54:0] snr_pilot_scaled = {snr_block_coh_s3, 14'd0};
  wire snr_pilot_faded = !snr_block_uw_s3 && ({6'd0, snr_fade_threshold} > snr_pilot_scaled);
  wire [47:0] snr_block_residual = snr_block_uw_s3 ?
      {10'd0, snr_block_power_s3, 7'd0} - {7'd0, snr_block_coh_s3} :
      {10'd0, snr_block_power_s3, 7'd0} - {4'd0, snr_block_coh_s3, 3'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_fade_threshold <= 49'd0;
      snr_da_corr <= 27'sd0;
      snr_da_energy <= 48'd0;
      snr_da_count <= 10'd0;
      snr_da_dof <= 10'd0;
      snr_fade_flag <= 1'b0;
      snr_ref_start <= 1'b0;
    end else begin
      snr_ref_start <= 1'b0;
      if (snr_block_valid_s3) begin
        if (snr_block_uw_s3) begin
          snr_fade_threshold <= snr_block_coh_s3 * cfg_fade_level;
          snr_da_corr <= {{6{snr_block_ci_s3[20]}}, snr_block_ci_s3};
          snr_da_energy <= snr_block_residual;
          snr_da_count <= 10'd64;
          snr_da_dof <= 10'd63;
          snr_fade_flag <= 1'b0;
          snr_ref_start <= 1'b1;
        end else if (snr_pilot_faded) begin
          snr_fade_flag <= 1'b1;
        end else begin
          snr_da_corr <= snr_da_corr + {{6{snr_block_ci_s3[20]}}, snr_block_ci_s3};
          snr_da_energy <= snr_da_energy + snr_block_residual;
          snr_da_count <= snr_da_count + 10'd8;
          snr_da_dof <= snr_da_dof + 10'd7;
          snr_ref_start <= 1'b1;
        end
      end
    end
  end

  // payload moments, fourth power over two clocks
  reg snr_pay_first_pending;
  reg [36:0] snr_pay_sum2;
  reg [13:0] snr_pay_count;
  reg [23:0] snr_m4_power;
  reg [35:0] snr_m4_low;
  reg [35:0] snr_m4_high;
  reg [2:0] snr_m4_pipe;
  reg snr_m4_first;
  reg snr_m4_last;
  reg [59:0] snr_pay_sum4;

  wire snr_pay_s2 = snr_valid_s2 && (snr_kind_s2 == ERH_SYM_PAYLOAD);
  wire [35:0] snr_m4_product = {12'd0, snr_m4_power} * {24'd0, snr_m4_pipe[0] ? snr_m4_power[11:0] : snr_m4_power[23:12]};
  wire [59:0] snr_m4_square = {12'd0, snr_m4_high, 12'd0} + {24'd0, snr_m4_low};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_pay_first_pending <= 1'b1;
      snr_pay_sum2 <= 37'd0;
      snr_pay_count <= 14'd0;
      snr_m4_pipe <= 3'd0;
      snr_m4_first <= 1'b0;
      snr_m4_last <= 1'b0;
      snr_pay_sum4 <= 60'd0;
    end else begin
      snr_m4_pipe <= {snr_m4_pipe[1:0], snr_pay_s2};
      if (snr_valid_s2 && snr_first_s2) begin
        snr_pay_first_pending <= 1'b1;
      end
      if (snr_pay_s2) begin
        snr_pay_first_pending <= 1'b0;
        snr_m4_first <= snr_pay_first_pending || snr_first_s2;
        snr_m4_last <= snr_last_s2;
        snr_pay_sum2 <= ((snr_pay_first_pending || snr_first_s2) ? 37'd0 : snr_pay_sum2) + {13'd0, snr_power_s2};
        snr_pay_count <= ((snr_pay_first_pending || snr_first_s2) ? 14'd0 : snr_pay_count) + 14'd1;
      end
      if (snr_m4_pipe[2]) begin
        snr_pay_sum4 <= (snr_m4_first ? 60'd0 : snr_pay_sum4) + snr_m4_square;
      end
    end
  end

  always @(posedge clk) begin
    if (snr_pay_s2) snr_m4_power <= snr_power_s2;
    if (snr_m4_pipe[0]) snr_m4_low <= snr_m4_product;
    if (snr_m4_pipe[1]) snr_m4_high <= snr_m4_product;
  end

  // burst snapshot for the final estimate
  reg signed [26:0] fin_da_corr;
  reg [47:0] fin_da_energy;
  reg [9:0] fin_da_count;
  reg [9:0] fin_da_dof;
  reg [36:0] fin_pay_sum2;
  reg [59:0] fin_pay_sum4;
  reg [13:0] fin_pay_count;
  reg [1:0] fin_const;
  reg [15:0] fin_kurt_root;
  reg fin_fade;
  reg fin_tag;
  reg snr_last_tag;

  always @(posedge clk) begin
    if (sync_sym_valid && sync_sym_last) begin
      snr_last_tag <= snr_tag_next;
    end
    if (snr_m4_pipe[2] && snr_m4_last) begin
      fin_da_corr <= snr_da_corr;
      fin_da_energy <= snr_da_energy;
      fin_da_count <= snr_da_count;
      fin_da_dof <= snr_da_dof;
      fin_pay_sum2 <= snr_pay_sum2;
      fin_pay_sum4 <= (snr_m4_first ? 60'd0 : snr_pay_sum4) + snr_m4_square;
      fin_pay_count <= snr_pay_count;
      fin_const <= snr_in_const;
      fin_kurt_root <= (snr_in_const == ERH_CONST_16APSK) ? snr_in_kurt_root : RADIUS_ONE;
      fin_fade <= snr_fade_flag || snr_sync_fade;
      fin_tag <= snr_last_tag;
    end
  end

  // shared log and exp units
  reg [63:0] math_log_in;
  wire [17:0] math_log_out;
  reg signed [19:0] math_exp_in;
  wire signed [7:0] math_exp_int;
  wire [16:0] math_exp_mant;

  erh_snr_math u_math (
      .clk(clk),
      .math_log_in(math_log_in),
      .math_log_out(math_log_out),
      .math_exp_in(math_exp_in),
      .math_exp_int(math_exp_int),
      .math_exp_mant(math_exp_mant)
  );

  // reference and final programs
  localparam [1:0] CALC_IDLE = 2'd0;
  localparam [1:0] CALC_REF = 2'd1;
  localparam [1:0] CALC_FINAL = 2'd2;

  reg [1:0] calc_mode;
  reg [5:0] calc_step;
  reg calc_ref_pending;
  reg calc_final_pending;
  reg calc_final_start;

  reg [17:0] calc_log_x;
  reg [17:0] calc_log_count;
  reg [17:0] calc_log_dof;
  reg [17:0] calc_log_energy;
  reg [17:0] calc_log_total;
  reg [17:0] calc_log_total_dof;
  reg [17:0] calc_log_root;
  reg [17:0] calc_log_den;

  reg [11:0] ref_amp;
  reg [11:0] ref_scale;
  reg [14:0] ref_gain_outer;
  reg [14:0] ref_gain_inner;
  reg [29:0] ref_energy_outer;
  reg [29:0] ref_energy_inner;

  reg [5:0] calc_shift;
  reg [16:0] calc_t;
  reg [35:0] calc_f;
  reg [35:0] calc_disc;
  reg calc_disc_bad;
  /* verilator lint_off UNUSEDSIGNAL */
  // wide working registers of which the program reads a slice
  reg [37:0] calc_rem;
  reg [17:0] calc_root;
  reg [35:0] calc_work;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [19:0] calc_den;
  reg signed [19:0] calc_est_da;
  reg signed [19:0] calc_est_dd;
  reg signed [19:0] calc_est_mom;
  reg signed [19:0] calc_est;
  reg signed [15:0] calc_esn0;
  reg calc_esn0_valid;
  reg calc_esn0_fade;
  reg calc_esn0_tag;

  /* verilator lint_off UNUSEDSIGNAL */
  // the residual sum is non-negative once the payload power is added
  wire signed [47:0] tap_dd_total;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [47:0] calc_total_energy = fin_da_energy + {4'd0, fin_pay_sum2, 7'd0} + {tap_dd_total[46:0], 1'b0};
  wire [26:0] calc_corr_clamped = (fin_da_corr[26] || fin_da_corr == 27'sd0) ? 27'd1 : fin_da_corr;
  wire [26:0] ref_corr_clamped = (snr_da_corr[26] || snr_da_corr == 27'sd0) ? 27'd1 : snr_da_corr;

  reg [5:0] calc_sum2_msb;
  integer msb_index;
  always @(*) begin
    calc_sum2_msb = 6'd0;
    for (msb_index = 0; msb_index < 37; msb_index = msb_index + 1) begin
      if (fin_pay_sum2[msb_index]) calc_sum2_msb = msb_index[5:0];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // full-width products whose low or high bits are dropped by the rounding below
  wire [59:0] calc_f_full = fin_pay_sum4 >> {calc_shift, 1'b0};
  wire [36:0] calc_t_full = fin_pay_sum2 >> calc_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [37:0] calc_trial = {18'd0, calc_root, 2'b01};
  wire [37:0] calc_rem_shifted = {calc_rem[35:0], calc_disc[35:34]};
  wire [33:0] calc_t_sq = calc_t * calc_t;
  wire [49:0] calc_sf = calc_f * fin_pay_count;
  wire [32:0] calc_ct = calc_t * fin_kurt_root;
  /* verilator lint_off UNUSEDSIGNAL */
  // full-width products whose low or high bits are dropped by the rounding below
  wire signed [20:0] calc_avg = calc_est_mom + calc_est_da;
  wire signed [33:0] calc_db = calc_est * $signed({1'b0, DB_PER_LOG}) + 34'sd32768;
  /* verilator lint_on UNUSEDSIGNAL */

  // amplitude and scale from exp2
  wire [4:0] calc_amp_shift = 5'd15 - math_exp_int[4:0];
  wire [16:0] calc_amp_round = (math_exp_mant + (17'd1 << (calc_amp_shift - 5'd1))) >> calc_amp_shift;
  /* verilator lint_off UNUSEDSIGNAL */
  // full-width products whose low or high bits are dropped by the rounding below
  wire [27:0] calc_gain_outer = {16'd0, ref_amp} * {12'd0, (snr_in_const == ERH_CONST_16APSK) ? snr_in_r2 : RADIUS_ONE};
  wire [27:0] calc_gain_inner = {16'd0, ref_amp} * {12'd0, snr_in_r1};
  wire [16:0] calc_gain_outer_round = calc_gain_outer[27:11] + 17'd1;
  wire [16:0] calc_gain_inner_round = calc_gain_inner[27:11] + 17'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    math_log_in = 64'd1;
    math_exp_in = 20'sd0;
    if (calc_mode == CALC_REF) begin
      case (calc_step)
        6'd0: math_log_in = {37'd0, ref_corr_clamped};
        6'd1: math_log_in = {54'd0, snr_da_count};
        6'd2: math_log_in = {54'd0, snr_da_dof};
        6'd3: math_log_in = (snr_da_energy == 48'd0) ? 64'd1 : {16'd0, snr_da_energy};
        default: math_log_in = 64'd1;
      endcase
      if (calc_step == 6'd7) begin
        math_exp_in = $signed({2'b00, calc_log_x}) + 20'sd2048 - $signed({2'b00, calc_log_count});
      end else if (calc_step == 6'd8) begin
        math_exp_in = 20'sd32768 + $signed({2'b00, calc_log_dof}) - $signed({2'b00, calc_log_energy});
      end
    end else if (calc_mode == CALC_FINAL) begin
      case (calc_step)
        6'd24: math_log_in = {37'd0, calc_corr_clamped};
        6'd25: math_log_in = {54'd0, fin_da_count};
        6'd26: math_log_in = {54'd0, fin_da_dof};
        6'd27: math_log_in = (fin_da_energy == 48'd0) ? 64'd1 : {16'd0, fin_da_energy};
        6'd28: math_log_in = (calc_total_energy == 48'd0 || calc_total_energy[47]) ? 64'd1 : {16'd0, calc_total_energy};
        6'd29: math_log_in = {50'd0, fin_pay_count} + {54'd0, fin_da_dof};
        6'd30: math_log_in = (calc_root == 18'd0) ? 64'd1 : {46'd0, calc_root};
        6'd31: math_log_in = (calc_den <= 20'sd0) ? 64'd1 : {44'd0, calc_den};
        default: math_log_in = 64'd1;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_mode <= CALC_IDLE;
      calc_step <= 6'd0;
      calc_ref_pending <= 1'b0;
      calc_final_pending <= 1'b0;
      ref_amp <= 12'd0;
      ref_scale <= 12'd0;
      ref_gain_outer <= 15'd0;
      ref_gain_inner <= 15'd0;
      ref_energy_outer <= 30'd0;
      ref_energy_inner <= 30'd0;
      calc_esn0_valid <= 1'b0;
      calc_esn0 <= 16'sd0;
      calc_esn0_fade <= 1'b0;
      calc_esn0_tag <= 1'b0;
    end else begin
      calc_esn0_valid <= 1'b0;
      if (snr_ref_start) calc_ref_pending <= 1'b1;
      if (calc_final_start) calc_final_pending <= 1'b1;

      case (calc_mode)
        CALC_IDLE: begin
          calc_step <= 6'd0;
          if (calc_final_pending) begin
            calc_final_pending <= 1'b0;
            calc_mode <= CALC_FINAL;
          end else if (calc_ref_pending) begin
            calc_ref_pending <= 1'b0;
            calc_mode <= CALC_REF;
          end
        end

        CALC_REF: begin
          calc_step <= calc_step + 6'd1;
          case (calc_step)
            6'd3: calc_log_x <= math_log_out;
            6'd4: calc_log_count <= math_log_out;
            6'd5: calc_log_dof <= math_log_out;
            6'd6: calc_log_energy <= math_log_out;
            // amplitude reference, twice the amplitude, saturated
            6'd8: begin
              if (math_exp_int > 8'sd11) ref_amp <= 12'd4095;
              else if (math_exp_int < -8'sd1) ref_amp <= 12'd0;
              else if (calc_amp_round > 17'd4095) ref_amp <= 12'd4095;
              else ref_amp <= calc_amp_round[11:0];
            end
            // llr scale as five exponent bits over seven mantissa bits
            6'd9: begin
              if (math_exp_int >= 8'sd0) ref_scale <= {5'd0, 7'd127};
              else if (math_exp_int < -8'sd31) ref_scale <= {5'd31, 7'd0};
              else ref_scale <= {5'd0 - math_exp_int[4:0], math_exp_mant[14:8]};
            end
            6'd10: begin
              ref_gain_outer <= calc_gain_outer_round[15:1];
              ref_gain_inner <= calc_gain_inner_round[15:1];
            end
            6'd11: begin
              ref_energy_outer <= ref_gain_outer * ref_gain_outer;
              ref_energy_inner <= ref_gain_inner * ref_gain_inner;
              calc_mode <= CALC_IDLE;
            end
            default: ;
          endcase
        end

        CALC_FINAL: begin
          calc_step <= calc_step + 6'd1;
          case (calc_step)
            // normalize the payload moments
            6'd0: calc_shift <= (calc_sum2_msb > 6'd16) ? calc_sum2_msb - 6'd16 : 6'd0;
            6'd1: begin
              calc_t <= calc_t_full[16:0];
              calc_f <= calc_f_full[35:0];
            end
            6'd2: begin
              calc_disc_bad <= ({1'b0, calc_t_sq, 1'b0} <= calc_sf[35:0]) || (calc_sf[49:36] != 14'd0);
              calc_disc <= {1'b0, calc_t_sq, 1'b0} - calc_sf[35:0];
              calc_rem <= 38'd0;
              calc_root <= 18'd0;
            end
            // integer square root, two bits per clock
            6'd3, 6'd4, 6'd5, 6'd6, 6'd7, 6'd8, 6'd9, 6'd10, 6'd11,
            6'd12, 6'd13, 6'd14, 6'd15, 6'd16, 6'd17, 6'd18, 6'd19, 6'd20: begin
              calc_disc <= {calc_disc[33:0], 2'b00};
              if (calc_rem_shifted >= calc_trial) begin
                calc_rem  <= calc_rem_shifted - calc_trial;
                calc_root <= {calc_root[16:0], 1'b1};
              end else begin
                calc_rem  <= calc_rem_shifted;
                calc_root <= {calc_root[16:0], 1'b0};
              end
            end
            6'd21: begin
              if (calc_disc_bad) calc_root <= 18'd0;
              calc_work <= {3'd0, calc_ct};
            end
            6'd22: calc_den <= $signed({1'b0, calc_work[32:14]}) - $signed({2'b00, calc_root});
            6'd27: calc_log_x <= math_log_out;
            6'd28: calc_log_count <= math_log_out;
            6'd29: calc_log_dof <= math_log_out;
            6'd30: calc_log_energy <= math_log_out;
            6'd31: calc_log_total <= math_log_out;
            6'd32: calc_log_total_dof <= math_log_out;
            6'd33: calc_log_root <= math_log_out;
            6'd34: calc_log_den <= math_log_out;
            // three estimates in log2 units of 1/4096
            6'd35: begin
              calc_est_da <= $signed(
                  {1'b0, calc_log_x, 1'b0}
              ) + 20'sd24576 - $signed(
                  {1'b0, calc_log_count, 1'b0}
              ) - $signed(
                  {2'b00, calc_log_energy}
              ) + $signed(
                  {2'b00, calc_log_dof}
              );
              calc_est_dd <= $signed(
                  {1'b0, calc_log_x, 1'b0}
              ) + 20'sd24576 - $signed(
                  {1'b0, calc_log_count, 1'b0}
              ) - $signed(
                  {2'b00, calc_log_total}
              ) + $signed(
                  {2'b00, calc_log_total_dof}
              );
              if (calc_root == 18'd0) calc_est_mom <= LOG_MIN;
              else if (calc_den <= 20'sd0) calc_est_mom <= LOG_MAX;
              else calc_est_mom <= $signed({2'b00, calc_log_root}) - $signed({2'b00, calc_log_den});
            end
            // estimator choice by the data-aided estimate
            6'd36: begin
              case (fin_const)
                ERH_CONST_QPSK: begin
                  if (calc_est_da >= LOG_9DB) calc_est <= calc_est_dd;
                  else if (calc_est_da >= LOG_4DB) calc_est <= calc_est_mom;
                  else calc_est <= calc_avg[20:1];
                end
                ERH_CONST_8PSK: begin
                  if (calc_est_da >= LOG_13DB) calc_est <= calc_est_dd;
                  else if (calc_est_da >= LOG_4DB) calc_est <= calc_est_mom;
                  else calc_est <= calc_avg[20:1];
                end
                default: begin
                  if (calc_est_da >= LOG_15DB) calc_est <= calc_est_dd;
                  else if (calc_est_da >= LOG_11DB) calc_est <= calc_est_da;
                  else calc_est <= calc_avg[20:1];
                end
              endcase
            end
            6'd37: begin
              if (calc_est < LOG_MIN) calc_est <= LOG_MIN;
              else if (calc_est > LOG_MAX) calc_est <= LOG_MAX;
            end
            6'd38: begin
              calc_esn0 <= calc_db[31:16];
              calc_esn0_valid <= 1'b1;
              calc_esn0_fade <= fin_fade;
              calc_esn0_tag <= fin_tag;
              calc_mode <= CALC_IDLE;
            end
            default: ;
          endcase
        end

        default: calc_mode <= CALC_IDLE;
      endcase
    end
  end

  // decision-directed residual on the tap
  wire tap_valid = snr_tap_pop && snr_tap_entry[28];
  wire tap_abort = snr_tap_pop && snr_tap_entry[29];
  wire tap_first = snr_tap_entry[26];
  wire tap_last = snr_tap_entry[27];
  wire [1:0] tap_kind = snr_tap_entry[25:24];
  wire signed [11:0] tap_i = snr_tap_entry[11:0];
  wire signed [11:0] tap_q = snr_tap_entry[23:12];

  reg tap_prev_known;
  reg tap_pay_first;
  reg [1:0] tap_const;
  reg [14:0] tap_gain_outer;
  reg [14:0] tap_gain_inner;
  reg [29:0] tap_energy_outer;
  reg [29:0] tap_energy_inner;
  reg [4:0] tap_pipe;
  reg [4:0] tap_first_pipe;
  reg [4:0] tap_last_pipe;
  reg [11:0] tap_x_s1;
  reg [11:0] tap_y_s1;
  reg [16:0] tap_pu_s2;
  reg [16:0] tap_po_s2;
  reg signed [31:0] tap_prod_outer;
  reg signed [31:0] tap_prod_inner;
  reg signed [47:0] tap_dd_sum;
  reg signed [47:0] tap_dd_final;

  wire tap_payload = tap_valid && (tap_kind == ERH_SYM_PAYLOAD);
  wire [11:0] tap_abs_i = tap_i[11] ? 12'd0 - tap_i : tap_i;
  wire [11:0] tap_abs_q = tap_q[11] ? 12'd0 - tap_q : tap_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // full-width products whose low or high bits are dropped by the rounding below
  wire [28:0] tap_u_full = ({17'd0, tap_x_s1} + {17'd0, tap_y_s1}) * {13'd0, COEF_K45} + 29'd1024;
  wire [28:0] tap_a_full = tap_x_s1 * COEF_C15 + tap_y_s1 * COEF_S15 + 29'd1024;
  wire [28:0] tap_b_full = tap_x_s1 * COEF_S15 + tap_y_s1 * COEF_C15 + 29'd1024;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [16:0] tap_pu = tap_u_full[27:11];
  wire [16:0] tap_pa = tap_a_full[27:11];
  wire [16:0] tap_pb = tap_b_full[27:11];
  wire [16:0] tap_px = {1'b0, tap_x_s1, 4'd0};
  wire [16:0] tap_py = {1'b0, tap_y_s1, 4'd0};
  wire [16:0] tap_max_psk = (tap_px > tap_py) ? ((tap_px > tap_pu) ? tap_px : tap_pu) : ((tap_py > tap_pu) ? tap_py : tap_pu);
  wire [16:0] tap_max_apsk = (tap_pa > tap_pb) ? ((tap_pa > tap_pu) ? tap_pa : tap_pu) : ((tap_pb > tap_pu) ? tap_pb : tap_pu);
  wire [31:0] tap_product = {17'd0, tap_pipe[2] ? tap_gain_inner : tap_gain_outer} * {15'd0, tap_pipe[2] ? tap_pu_s2 : tap_po_s2};
  wire signed [32:0] tap_metric_outer = $signed({3'd0, tap_energy_outer}) - $signed({1'b0, tap_prod_outer});
  wire signed [32:0] tap_metric_inner = $signed({3'd0, tap_energy_inner}) - $signed({1'b0, tap_prod_inner});
  wire signed [32:0] tap_metric = (tap_const == ERH_CONST_16APSK && tap_metric_inner < tap_metric_outer) ?
      tap_metric_inner : tap_metric_outer;
  wire signed [47:0] tap_dd_next = (tap_first_pipe[4] ? 48'sd0 : tap_dd_sum) + {{15{tap_metric[32]}}, tap_metric};
  /* verilator lint_off UNUSEDSIGNAL */
  // full-width products whose low or high bits are dropped by the rounding below
  wire [65:0] tap_desc = snr_desc_slot[snr_tap_entry[30]];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] tap_modcod = tap_desc[ERH_DESC_MODCOD_LSB+:ERH_MODCOD_WIDTH];

  assign tap_dd_total = tap_dd_final;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_prev_known <= 1'b0;
      tap_pay_first <= 1'b1;
      tap_const <= ERH_CONST_QPSK;
      tap_gain_outer <= 15'd0;
      tap_gain_inner <= 15'd0;
      tap_energy_outer <= 30'd0;
      tap_energy_inner <= 30'd0;
      tap_pipe <= 5'd0;
      tap_first_pipe <= 5'd0;
      tap_last_pipe <= 5'd0;
      tap_dd_sum <= 48'sd0;
      tap_dd_final <= 48'sd0;
      calc_final_start <= 1'b0;
    end else begin
      tap_pipe <= {tap_pipe[3:0], tap_payload};
      tap_first_pipe <= {tap_first_pipe[3:0], tap_payload && tap_pay_first};
      tap_last_pipe <= {tap_last_pipe[3:0], tap_payload && tap_last};
      calc_final_start <= 1'b0;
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
        if (tap_payload && tap_prev_known) begin
          tap_gain_outer   <= ref_gain_outer;
          tap_gain_inner   <= ref_gain_inner;
          tap_energy_outer <= ref_energy_outer;
          tap_energy_inner <= ref_energy_inner;
        end
      end
      if (tap_pipe[4]) begin
        tap_dd_sum <= tap_dd_next;
        if (tap_last_pipe[4]) begin
          tap_dd_final <= tap_dd_next;
          calc_final_start <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (tap_payload) begin
      tap_x_s1 <= tap_abs_i;
      tap_y_s1 <= tap_abs_q;
    end
    if (tap_pipe[0]) begin
      tap_pu_s2 <= tap_pu;
      tap_po_s2 <= (tap_const == ERH_CONST_QPSK) ? tap_pu : (tap_const == ERH_CONST_8PSK) ? tap_max_psk : tap_max_apsk;
    end
    if (tap_pipe[1]) tap_prod_outer <= tap_product;
    if (tap_pipe[2]) tap_prod_inner <= tap_product;
  end

  // output side
  wire out_valid = snr_out_pop && snr_out_entry[28];
  wire out_abort = snr_out_pop && snr_out_entry[29];
  wire [1:0] out_kind = snr_out_entry[25:24];
  reg out_prev_known;
  reg out_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_sym_valid <= 1'b0;
      snr_sym_i <= 12'd0;
      snr_sym_q <= 12'd0;
      snr_sym_kind <= 2'd0;
      snr_sym_first <= 1'b0;
      snr_sym_last <= 1'b0;
      snr_sym_abort <= 1'b0;
      snr_desc <= {ERH_DESC_WIDTH{1'b0}};
      snr_amp_ref <= 12'd0;
      snr_llr_scale <= 12'd0;
      out_prev_known <= 1'b0;
      out_tag <= 1'b0;
    end else begin
      snr_sym_valid <= out_valid;
      snr_sym_abort <= out_abort;
      if (out_valid) begin
        snr_sym_i <= snr_out_entry[11:0];
        snr_sym_q <= snr_out_entry[23:12];
        snr_sym_kind <= out_kind;
        snr_sym_first <= snr_out_entry[26];
        snr_sym_last <= snr_out_entry[27];
        out_prev_known <= (out_kind != ERH_SYM_PAYLOAD);
        if (out_kind == ERH_SYM_PAYLOAD && out_prev_known) begin
          snr_amp_ref   <= ref_amp;
          snr_llr_scale <= ref_scale;
        end
        if (snr_out_entry[26]) begin
          out_tag <= snr_out_entry[30];
          snr_desc <= snr_desc_slot[snr_out_entry[30]];
          snr_desc[ERH_DESC_ESN0_LSB+:ERH_ESN0_WIDTH] <= {ERH_ESN0_WIDTH{1'b0}};
        end
      end else begin
        snr_sym_first <= 1'b0;
        snr_sym_last  <= 1'b0;
      end
      if (out_abort) out_prev_known <= 1'b0;
      if (calc_esn0_valid && calc_esn0_tag == out_tag) begin
        snr_desc[ERH_DESC_ESN0_LSB+:ERH_ESN0_WIDTH] <= calc_esn0;
        snr_desc[ERH_DESC_FADE_BIT] <= calc_esn0_fade || snr_desc[ERH_DESC_FADE_BIT];
      end
    end
  end

endmodule
