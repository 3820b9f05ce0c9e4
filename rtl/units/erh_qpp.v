// QPP_LATENCY = 12 clocks from qpp_start or qpp_step to the qpp_valid that carries its result
module erh_qpp #(
    parameter ENGINES = 8,
    parameter MAX_K = 6144,
    parameter ADDR_WIDTH = $clog2(MAX_K / ENGINES),
    parameter BANK_WIDTH = $clog2(ENGINES)
) (
    clk,
    rst_n,
    qpp_start,
    qpp_size,
    qpp_step,
    qpp_valid,
    qpp_addr,
    qpp_lane_bank
);

  /* verilator lint_off UNUSEDPARAM */
  // generated table, its size bounds are not needed here
  `include "erh_blocksize.vh"
  `include "erh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire qpp_start;
  input wire [ERH_SIZE_WIDTH-1:0] qpp_size;
  input wire qpp_step;
  output reg qpp_valid;
  output wire [ADDR_WIDTH-1:0] qpp_addr;
  output wire [ENGINES*BANK_WIDTH-1:0] qpp_lane_bank;

  localparam QPP_LATENCY = 12;

  localparam K_WIDTH = $clog2(MAX_K + 1);
  localparam LEN_WIDTH = $clog2(MAX_K / ENGINES + 1);
  localparam REM_WIDTH = K_WIDTH + 1;
  localparam PHASE_WIDTH = 4;
  localparam DELAY = QPP_LATENCY - 1;

  // start-up phases, the conversion to (bank, address) repeats up to ENGINES - 1 times
  localparam [PHASE_WIDTH-1:0] PHASE_IDLE = 4'd0;
  localparam [PHASE_WIDTH-1:0] PHASE_SPLIT = 4'd1;
  localparam [PHASE_WIDTH-1:0] PHASE_REDUCE = 4'd2;
  localparam [PHASE_WIDTH-1:0] PHASE_CONVERT = 4'd3;
  localparam [PHASE_WIDTH-1:0] PHASE_LAST = 4'd9;

  // coefficient lookup
  wire [K_WIDTH-1:0] qpp_k_lookup;
  wire [K_WIDTH-1:0] qpp_f1_lookup;
  wire [K_WIDTH-1:0] qpp_f2_lookup;

  /* verilator lint_off WIDTHTRUNC */
  // the table functions return 16 bits, and every size this build accepts fits K_WIDTH
  assign qpp_k_lookup  = erh_size_k(qpp_size);
  assign qpp_f1_lookup = erh_size_f1(qpp_size);
  assign qpp_f2_lookup = erh_size_f2(qpp_size);
  /* verilator lint_on WIDTHTRUNC */

  // start-up sequence
  reg  [PHASE_WIDTH-1:0] qpp_phase;
  reg  [    K_WIDTH-1:0] qpp_k_s1;
  reg  [    K_WIDTH-1:0] qpp_f1_s1;
  reg  [    K_WIDTH-1:0] qpp_f2_s1;
  reg  [  LEN_WIDTH-1:0] qpp_len_s2;
  reg  [  REM_WIDTH-1:0] qpp_g_rem_s2;
  reg  [  REM_WIDTH-1:0] qpp_d_rem_s2;
  reg  [ BANK_WIDTH-1:0] qpp_g_bank_s2;
  reg  [ BANK_WIDTH-1:0] qpp_d_bank_s2;

  wire [  REM_WIDTH-1:0] qpp_k_wide;
  wire [  REM_WIDTH-1:0] qpp_len_wide;
  wire [    REM_WIDTH:0] qpp_g_less_k;
  wire [    REM_WIDTH:0] qpp_d_less_k;
  wire [    REM_WIDTH:0] qpp_g_less_len;
  wire [    REM_WIDTH:0] qpp_d_less_len;

  assign qpp_k_wide = {1'b0, qpp_k_s1};
  assign qpp_len_wide = {{(REM_WIDTH - LEN_WIDTH) {1'b0}}, qpp_len_s2};
  assign qpp_g_less_k = {1'b0, qpp_g_rem_s2} - {1'b0, qpp_k_wide};
  assign qpp_d_less_k = {1'b0, qpp_d_rem_s2} - {1'b0, qpp_k_wide};
  assign qpp_g_less_len = {1'b0, qpp_g_rem_s2} - {1'b0, qpp_len_wide};
  assign qpp_d_less_len = {1'b0, qpp_d_rem_s2} - {1'b0, qpp_len_wide};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qpp_phase <= PHASE_IDLE;
      qpp_k_s1 <= {K_WIDTH{1'b0}};
      qpp_f1_s1 <= {K_WIDTH{1'b0}};
      qpp_f2_s1 <= {K_WIDTH{1'b0}};
      qpp_len_s2 <= {LEN_WIDTH{1'b0}};
      qpp_g_rem_s2 <= {REM_WIDTH{1'b0}};
      qpp_d_rem_s2 <= {REM_WIDTH{1'b0}};
      qpp_g_bank_s2 <= {BANK_WIDTH{1'b0}};
      qpp_d_bank_s2 <= {BANK_WIDTH{1'b0}};
    end else if (qpp_start) begin
      qpp_phase <= PHASE_SPLIT;
      qpp_k_s1  <= qpp_k_lookup;
      qpp_f1_s1 <= qpp_f1_lookup;
      qpp_f2_s1 <= qpp_f2_lookup;
    end else begin
      case (qpp_phase)
        PHASE_IDLE: begin
        end

        // g(0) = f1 + f2 and the step of g, 2 f2, both below 2K
        PHASE_SPLIT: begin
          qpp_len_s2 <= qpp_k_s1[K_WIDTH-1:BANK_WIDTH];
          qpp_g_rem_s2 <= {1'b0, qpp_f1_s1} + {1'b0, qpp_f2_s1};
          qpp_d_rem_s2 <= {qpp_f2_s1, 1'b0};
          qpp_g_bank_s2 <= {BANK_WIDTH{1'b0}};
          qpp_d_bank_s2 <= {BANK_WIDTH{1'b0}};
          qpp_phase <= PHASE_REDUCE;
        end

        PHASE_REDUCE: begin
          if (!qpp_g_less_k[REM_WIDTH]) begin
            qpp_g_rem_s2 <= qpp_g_less_k[REM_WIDTH-1:0];
          end
          if (!qpp_d_less_k[REM_WIDTH]) begin
            qpp_d_rem_s2 <= qpp_d_less_k[REM_WIDTH-1:0];
          end
          qpp_phase <= PHASE_CONVERT;
        end

        // one lane length off per phase until the remainder is an address
        default: begin
          if (!qpp_g_less_len[REM_WIDTH]) begin
            qpp_g_rem_s2  <= qpp_g_less_len[REM_WIDTH-1:0];
            qpp_g_bank_s2 <= qpp_g_bank_s2 + 1'b1;
          end
          if (!qpp_d_less_len[REM_WIDTH]) begin
            qpp_d_rem_s2  <= qpp_d_less_len[REM_WIDTH-1:0];
            qpp_d_bank_s2 <= qpp_d_bank_s2 + 1'b1;
          end
          qpp_phase <= (qpp_phase == PHASE_LAST) ? PHASE_IDLE : qpp_phase + 1'b1;
        end
      endcase
    end
  end

  // lane offsets at t = 0
  // Block sizes are multiples of 64, so L is a multiple of ENGINES and pi(iL) = (i f1 mod E, 0).
  // The lane starts then differ from lane 0 in the bank digit only.
  wire [BANK_WIDTH-1:0] qpp_f1_bank;
  wire [BANK_WIDTH-1:0] qpp_f2_twice_bank;
  wire [BANK_WIDTH-1:0] qpp_pi_start[0:ENGINES-1];
  wire [BANK_WIDTH-1:0] qpp_g_start[0:ENGINES-1];

  assign qpp_f1_bank = qpp_f1_s1[BANK_WIDTH-1:0];
  assign qpp_f2_twice_bank = qpp_f2_s1[BANK_WIDTH-1:0] + qpp_f2_s1[BANK_WIDTH-1:0];

  assign qpp_pi_start[0] = {BANK_WIDTH{1'b0}};
  assign qpp_g_start[0] = qpp_g_bank_s2;

  genvar lane;
  generate
    for (lane = 1; lane < ENGINES; lane = lane + 1) begin : g_lane_start
      assign qpp_pi_start[lane] = qpp_pi_start[lane-1] + qpp_f1_bank;
      assign qpp_g_start[lane]  = qpp_g_start[lane-1] + qpp_f2_twice_bank;
    end
  endgenerate

  // start and step delay
  // A step in the clock of a start is dropped. Starts must be QPP_LATENCY clocks apart, because
  // the start-up registers are loaded into the recursion only when the delayed start comes out.
  reg [DELAY-1:0] qpp_start_delay;
  reg [DELAY-1:0] qpp_step_delay;
  wire qpp_load;
  wire qpp_advance;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qpp_start_delay <= {DELAY{1'b0}};
      qpp_step_delay  <= {DELAY{1'b0}};
    end else begin
      qpp_start_delay <= {qpp_start_delay[DELAY-2:0], qpp_start};
      qpp_step_delay  <= {qpp_step_delay[DELAY-2:0], qpp_step & ~qpp_start};
    end
  end

  assign qpp_load = qpp_start_delay[DELAY-1];
  assign qpp_advance = qpp_step_delay[DELAY-1];

  // recursion on the shared address digit
  // pi(iL + t) mod L and g(iL + t) mod L are the same on every lane, so one
  // address recursion and its two carries serve all lanes.
  reg [LEN_WIDTH-1:0] qpp_len_run;
  reg [ADDR_WIDTH-1:0] qpp_pi_addr_run;
  reg [ADDR_WIDTH-1:0] qpp_g_addr_run;
  reg [ADDR_WIDTH-1:0] qpp_d_addr_run;
  reg [BANK_WIDTH-1:0] qpp_d_bank_run;

  wire [ADDR_WIDTH:0] qpp_pi_sum;
  wire [ADDR_WIDTH:0] qpp_g_sum;
  wire [ADDR_WIDTH+1:0] qpp_pi_wrap;
  wire [ADDR_WIDTH+1:0] qpp_g_wrap;
  wire qpp_pi_carry;
  wire qpp_g_carry;
  wire [ADDR_WIDTH-1:0] qpp_pi_addr_next;
  wire [ADDR_WIDTH-1:0] qpp_g_addr_next;

  assign qpp_pi_sum = {1'b0, qpp_pi_addr_run} + {1'b0, qpp_g_addr_run};
  assign qpp_g_sum = {1'b0, qpp_g_addr_run} + {1'b0, qpp_d_addr_run};
  assign qpp_pi_wrap = {1'b0, qpp_pi_sum} - {{(ADDR_WIDTH + 2 - LEN_WIDTH) {1'b0}}, qpp_len_run};
  assign qpp_g_wrap = {1'b0, qpp_g_sum} - {{(ADDR_WIDTH + 2 - LEN_WIDTH) {1'b0}}, qpp_len_run};
  assign qpp_pi_carry = ~qpp_pi_wrap[ADDR_WIDTH+1];
  assign qpp_g_carry = ~qpp_g_wrap[ADDR_WIDTH+1];
  assign qpp_pi_addr_next = qpp_pi_carry ? qpp_pi_wrap[ADDR_WIDTH-1:0] : qpp_pi_sum[ADDR_WIDTH-1:0];
  assign qpp_g_addr_next = qpp_g_carry ? qpp_g_wrap[ADDR_WIDTH-1:0] : qpp_g_sum[ADDR_WIDTH-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qpp_len_run <= {LEN_WIDTH{1'b0}};
      qpp_pi_addr_run <= {ADDR_WIDTH{1'b0}};
      qpp_g_addr_run <= {ADDR_WIDTH{1'b0}};
      qpp_d_addr_run <= {ADDR_WIDTH{1'b0}};
      qpp_d_bank_run <= {BANK_WIDTH{1'b0}};
      qpp_valid <= 1'b0;
    end else begin
      qpp_valid <= qpp_load | qpp_advance;
      if (qpp_load) begin
        qpp_len_run <= qpp_len_s2;
        qpp_pi_addr_run <= {ADDR_WIDTH{1'b0}};
        qpp_g_addr_run <= qpp_g_rem_s2[ADDR_WIDTH-1:0];
        qpp_d_addr_run <= qpp_d_rem_s2[ADDR_WIDTH-1:0];
        qpp_d_bank_run <= qpp_d_bank_s2;
      end else if (qpp_advance) begin
        qpp_pi_addr_run <= qpp_pi_addr_next;
        qpp_g_addr_run  <= qpp_g_addr_next;
      end
    end
  end

  // bank digit per lane
  // The banks reset to the identity so that the selects are a permutation before the first start.
  generate
    for (lane = 0; lane < ENGINES; lane = lane + 1) begin : g_lane
      localparam [BANK_WIDTH-1:0] LANE_BANK = lane;
      reg [BANK_WIDTH-1:0] qpp_pi_bank_run;
      reg [BANK_WIDTH-1:0] qpp_g_bank_run;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qpp_pi_bank_run <= LANE_BANK;
          qpp_g_bank_run  <= {BANK_WIDTH{1'b0}};
        end else if (qpp_load) begin
          qpp_pi_bank_run <= qpp_pi_start[lane];
          qpp_g_bank_run  <= qpp_g_start[lane];
        end else if (qpp_advance) begin
          qpp_pi_bank_run <= qpp_pi_bank_run + qpp_g_bank_run + {{(BANK_WIDTH - 1) {1'b0}}, qpp_pi_carry};
          qpp_g_bank_run  <= qpp_g_bank_run + qpp_d_bank_run + {{(BANK_WIDTH - 1) {1'b0}}, qpp_g_carry};
        end
      end

      assign qpp_lane_bank[lane*BANK_WIDTH+:BANK_WIDTH] = qpp_pi_bank_run;
    end
  endgenerate

  assign qpp_addr = qpp_pi_addr_run;

endmodule
