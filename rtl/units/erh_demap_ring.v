module erh_demap_ring (
    clk,
    rst_n,
    cfg_ring_ratio,
    ring_ready,
    ring_r1,
    ring_r2,
    ring_kurt_root
);

  /* verilator lint_off UNUSEDPARAM */
  // the shared include files define constants for every unit
  `include "erh_defs.vh"
  `include "erh_snr.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [ERH_RING_RATIO_WIDTH-1:0] cfg_ring_ratio;
  output wire ring_ready;
  output reg [ERH_RADIUS_WIDTH-1:0] ring_r1;
  output reg [ERH_RADIUS_WIDTH-1:0] ring_r2;
  output reg [ERH_RADIUS_WIDTH-1:0] ring_kurt_root;

  // radii in U2.14, ratio in U3.5
  localparam ROOT_WIDTH = ERH_RADIUS_WIDTH;
  localparam ROOT_FRAC = ROOT_WIDTH - 2;
  localparam BIT_WIDTH = $clog2(ROOT_WIDTH);
  localparam RATIO_WIDTH = ERH_RING_RATIO_WIDTH;
  localparam RATIO_FRAC = 5;
  localparam RATIO_PART = RATIO_WIDTH / 2;

  // inner radius search on d = 2^10 (1 + 3 gamma^2)
  localparam DIVISOR_WIDTH = 2 * RATIO_WIDTH + 2;
  localparam integer DIVISOR_ONE = 1 << (2 * RATIO_FRAC);
  localparam TERM_SHIFT = 2 * (ROOT_WIDTH - 1);
  localparam DIV_TERM_WIDTH = DIVISOR_WIDTH + TERM_SHIFT;
  localparam ROOT_TERM_WIDTH = DIV_TERM_WIDTH + 2;
  localparam LIMIT_WIDTH = 2 * ROOT_FRAC + 2 * RATIO_FRAC + 3;
  localparam CAND_WIDTH = LIMIT_WIDTH + 2;

  // powers of the radii
  localparam OUTER_PART_WIDTH = ROOT_WIDTH + RATIO_PART;
  localparam OUTER_WIDTH = ROOT_WIDTH + RATIO_WIDTH;
  localparam SQ_SLICE = 8;
  localparam SQ_PART_WIDTH = ROOT_WIDTH + SQ_SLICE;
  localparam SQ_FULL_WIDTH = 2 * ROOT_WIDTH;
  localparam SQ_WIDTH = SQ_FULL_WIDTH - ROOT_FRAC;
  localparam QUAD_SLICE = SQ_WIDTH / 3;
  localparam QUAD_PART_WIDTH = SQ_WIDTH + QUAD_SLICE;
  localparam QUAD_FULL_WIDTH = 2 * SQ_WIDTH;
  localparam QUAD_KEPT = QUAD_FULL_WIDTH - ROOT_FRAC;
  localparam QUAD_WIDTH = QUAD_FULL_WIDTH - 2;
  localparam KURT_SUM_WIDTH = QUAD_WIDTH + 2;

  localparam [LIMIT_WIDTH-1:0] RADIUS_LIMIT = {1'b1, {(LIMIT_WIDTH - 1) {1'b0}}};
  localparam [ROOT_WIDTH-1:0] ONE_U14 = {2'b01, {ROOT_FRAC{1'b0}}};
  localparam [QUAD_WIDTH-1:0] TWO_U14 = {{(QUAD_WIDTH - ROOT_WIDTH - 1) {1'b0}}, ONE_U14, 1'b0};
  localparam integer BIT_TOP = ROOT_WIDTH - 1;

  localparam STATE_WIDTH = 4;
  localparam [STATE_WIDTH-1:0] STATE_IDLE = 4'd0;
  localparam [STATE_WIDTH-1:0] STATE_START = 4'd1;
  localparam [STATE_WIDTH-1:0] STATE_SQUARE = 4'd2;
  localparam [STATE_WIDTH-1:0] STATE_TEST = 4'd3;
  localparam [STATE_WIDTH-1:0] STATE_OUTER = 4'd4;
  localparam [STATE_WIDTH-1:0] STATE_POWER2 = 4'd5;
  localparam [STATE_WIDTH-1:0] STATE_POWER4 = 4'd6;
  localparam [STATE_WIDTH-1:0] STATE_KURT = 4'd7;
  localparam [STATE_WIDTH-1:0] STATE_FINISH = 4'd8;
  localparam [STATE_WIDTH-1:0] STATE_DONE = 4'd9;
  localparam [STATE_WIDTH-1:0] STATE_RADIUS2 = 4'd10;
  localparam [STATE_WIDTH-1:0] STATE_QUAD = 4'd11;
  localparam [STATE_WIDTH-1:0] STATE_SQUARE2 = 4'd12;

  reg [STATE_WIDTH-1:0] ring_state;
  reg [RATIO_WIDTH-1:0] ring_ratio_held;
  reg ring_phase_root;
  reg [LIMIT_WIDTH-1:0] ring_limit;
  reg [ROOT_WIDTH-1:0] ring_root;
  reg [BIT_WIDTH-1:0] ring_bit;
  reg [LIMIT_WIDTH-1:0] ring_root_sq_div;
  reg [ROOT_TERM_WIDTH-1:0] ring_root_term;
  reg [ROOT_TERM_WIDTH-1:0] ring_root_term_fit;
  reg [DIV_TERM_WIDTH-1:0] ring_div_term;
  reg [CAND_WIDTH-1:0] ring_cand_scaled;
  reg ring_cand_big;
  reg [OUTER_PART_WIDTH-1:0] ring_outer_low;
  reg [OUTER_PART_WIDTH-1:0] ring_outer_high;
  reg [SQ_PART_WIDTH-1:0] ring_r1_sq_low;
  reg [SQ_PART_WIDTH-1:0] ring_r1_sq_high;
  reg [SQ_PART_WIDTH-1:0] ring_r2_sq_low;
  reg [SQ_PART_WIDTH-1:0] ring_r2_sq_high;
  reg [SQ_WIDTH-1:0] ring_r1_sq;
  reg [SQ_WIDTH-1:0] ring_r2_sq;
  reg [QUAD_PART_WIDTH-1:0] ring_r1_quad_part[0:2];
  reg [QUAD_PART_WIDTH-1:0] ring_r2_quad_part[0:2];
  reg [QUAD_WIDTH-1:0] ring_r1_quad;
  reg [QUAD_WIDTH-1:0] ring_r2_quad;

  // (root + 2^b)^2 d = root^2 d + 2^(b+1) root d + 2^(2b) d, so the search needs no multiplier.
  // The two shifted terms are kept in registers and stepped with the bit, so the candidate
  // sum has no shifter in front of it.
  wire [ROOT_WIDTH-1:0] ring_candidate =
      ring_root | ({{(ROOT_WIDTH - 1) {1'b0}}, 1'b1} << ring_bit);
  // A term at 2^41 or above cannot fit under the limit of at most 2^40, so the candidate is
  // summed on 43 bits and such a term only flags it.
  wire [CAND_WIDTH-1:0] ring_cand_next = {2'b00, ring_root_sq_div}
      + {2'b00, ring_root_term[LIMIT_WIDTH-1:0]} + {2'b00, ring_div_term[LIMIT_WIDTH-1:0]};
  wire ring_cand_next_big = (|ring_root_term[ROOT_TERM_WIDTH-1:LIMIT_WIDTH])
      | (|ring_div_term[DIV_TERM_WIDTH-1:LIMIT_WIDTH]);
  wire ring_fits = ~ring_cand_big & (ring_cand_scaled <= {2'b00, ring_limit});
  /* verilator lint_off UNUSEDSIGNAL */
  // full-width sums whose low or high bits are dropped by the rounding below
  wire [OUTER_WIDTH-1:0] ring_outer_prod = {ring_outer_high, {RATIO_PART{1'b0}}}
      + {{RATIO_PART{1'b0}}, ring_outer_low};
  wire [SQ_FULL_WIDTH-1:0] ring_r1_sq_full = {ring_r1_sq_high, {SQ_SLICE{1'b0}}}
      + {{SQ_SLICE{1'b0}}, ring_r1_sq_low};
  wire [SQ_FULL_WIDTH-1:0] ring_r2_sq_full = {ring_r2_sq_high, {SQ_SLICE{1'b0}}}
      + {{SQ_SLICE{1'b0}}, ring_r2_sq_low};
  wire [QUAD_FULL_WIDTH-1:0] ring_r1_quad_full = {ring_r1_quad_part[2], {(2 * QUAD_SLICE) {1'b0}}}
      + {{QUAD_SLICE{1'b0}}, ring_r1_quad_part[1], {QUAD_SLICE{1'b0}}}
      + {{(2 * QUAD_SLICE) {1'b0}}, ring_r1_quad_part[0]};
  wire [QUAD_FULL_WIDTH-1:0] ring_r2_quad_full = {ring_r2_quad_part[2], {(2 * QUAD_SLICE) {1'b0}}}
      + {{QUAD_SLICE{1'b0}}, ring_r2_quad_part[1], {QUAD_SLICE{1'b0}}}
      + {{(2 * QUAD_SLICE) {1'b0}}, ring_r2_quad_part[0]};
  wire [KURT_SUM_WIDTH-1:0] ring_kurt_sum = {2'b00, ring_r1_quad} + {1'b0, ring_r2_quad, 1'b0}
      + {2'b00, ring_r2_quad};
  wire [QUAD_WIDTH-1:0] ring_kurt = ring_kurt_sum[KURT_SUM_WIDTH-1:2];
  wire [QUAD_WIDTH-1:0] ring_kurt_gap = TWO_U14 - ring_kurt;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [DIVISOR_WIDTH-1:0] ring_divisor_next =
      DIVISOR_ONE[DIVISOR_WIDTH-1:0] + 2'd3 * cfg_ring_ratio * cfg_ring_ratio;
  integer part;

  assign ring_ready = (ring_state == STATE_DONE) && (ring_ratio_held == cfg_ring_ratio);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_state <= STATE_IDLE;
      ring_ratio_held <= {RATIO_WIDTH{1'b0}};
      ring_phase_root <= 1'b0;
      ring_limit <= {LIMIT_WIDTH{1'b0}};
      ring_root <= {ROOT_WIDTH{1'b0}};
      ring_bit <= {BIT_WIDTH{1'b0}};
      ring_root_sq_div <= {LIMIT_WIDTH{1'b0}};
      ring_root_term <= {ROOT_TERM_WIDTH{1'b0}};
      ring_root_term_fit <= {ROOT_TERM_WIDTH{1'b0}};
      ring_div_term <= {DIV_TERM_WIDTH{1'b0}};
      ring_cand_scaled <= {CAND_WIDTH{1'b0}};
      ring_cand_big <= 1'b0;
      ring_outer_low <= {OUTER_PART_WIDTH{1'b0}};
      ring_outer_high <= {OUTER_PART_WIDTH{1'b0}};
      ring_r1_sq_low <= {SQ_PART_WIDTH{1'b0}};
      ring_r1_sq_high <= {SQ_PART_WIDTH{1'b0}};
      ring_r2_sq_low <= {SQ_PART_WIDTH{1'b0}};
      ring_r2_sq_high <= {SQ_PART_WIDTH{1'b0}};
      ring_r1_sq <= {SQ_WIDTH{1'b0}};
      ring_r2_sq <= {SQ_WIDTH{1'b0}};
      for (part = 0; part < 3; part = part + 1) begin
        ring_r1_quad_part[part] <= {QUAD_PART_WIDTH{1'b0}};
        ring_r2_quad_part[part] <= {QUAD_PART_WIDTH{1'b0}};
      end
      ring_r1_quad <= {QUAD_WIDTH{1'b0}};
      ring_r2_quad <= {QUAD_WIDTH{1'b0}};
      ring_r1 <= {ROOT_WIDTH{1'b0}};
      ring_r2 <= {ROOT_WIDTH{1'b0}};
      ring_kurt_root <= {ROOT_WIDTH{1'b0}};
    end else begin
      case (ring_state)
        STATE_IDLE, STATE_DONE: begin
          if (ring_state == STATE_IDLE || ring_ratio_held != cfg_ring_ratio) begin
            ring_state <= STATE_START;
          end
        end

        // inner radius: largest r1 with r1^2 (1 + 3 gamma^2) <= 4
        STATE_START: begin
          ring_ratio_held <= cfg_ring_ratio;
          ring_div_term <= {ring_divisor_next, {TERM_SHIFT{1'b0}}};
          ring_limit <= RADIUS_LIMIT;
          ring_phase_root <= 1'b0;
          ring_root <= {ROOT_WIDTH{1'b0}};
          ring_root_sq_div <= {LIMIT_WIDTH{1'b0}};
          ring_root_term <= {ROOT_TERM_WIDTH{1'b0}};
          ring_bit <= BIT_TOP[BIT_WIDTH-1:0];
          ring_state <= STATE_SQUARE;
        end

        STATE_SQUARE: begin
          ring_cand_scaled <= ring_cand_next;
          ring_cand_big <= ring_cand_next_big;
          ring_root_term_fit <= {1'b0, ring_root_term[ROOT_TERM_WIDTH-1:1]} + {2'b00, ring_div_term};
          ring_state <= STATE_TEST;
        end

        // the terms of the next bit: 2^b root d and 2^(2b-2) d
        STATE_TEST: begin
          ring_div_term <= {2'b00, ring_div_term[DIV_TERM_WIDTH-1:2]};
          if (ring_fits) begin
            ring_root <= ring_candidate;
            ring_root_sq_div <= ring_cand_scaled[LIMIT_WIDTH-1:0];
            ring_root_term <= ring_root_term_fit;
          end else begin
            ring_root_term <= {1'b0, ring_root_term[ROOT_TERM_WIDTH-1:1]};
          end
          if (ring_bit == {BIT_WIDTH{1'b0}}) begin
            ring_state <= ring_phase_root ? STATE_FINISH : STATE_OUTER;
          end else begin
            ring_bit   <= ring_bit - 1'b1;
            ring_state <= STATE_SQUARE;
          end
        end

        STATE_FINISH: begin
          ring_kurt_root <= ring_root;
          ring_state <= STATE_DONE;
        end

        // products in registered parts, summed in the next state
        STATE_OUTER: begin
          ring_r1 <= ring_root;
          ring_outer_low <= {{RATIO_PART{1'b0}}, ring_root}
              * {{ROOT_WIDTH{1'b0}}, ring_ratio_held[0+:RATIO_PART]};
          ring_outer_high <= {{RATIO_PART{1'b0}}, ring_root}
              * {{ROOT_WIDTH{1'b0}}, ring_ratio_held[RATIO_PART+:RATIO_PART]};
          ring_r1_sq_low <= {{SQ_SLICE{1'b0}}, ring_root} * {{ROOT_WIDTH{1'b0}}, ring_root[0+:SQ_SLICE]};
          ring_r1_sq_high <= {{SQ_SLICE{1'b0}}, ring_root}
              * {{ROOT_WIDTH{1'b0}}, ring_root[SQ_SLICE+:SQ_SLICE]};
          ring_state <= STATE_RADIUS2;
        end

        STATE_RADIUS2: begin
          ring_r2 <= ring_outer_prod[RATIO_FRAC+:ROOT_WIDTH];
          ring_r1_sq <= ring_r1_sq_full[ROOT_FRAC+:SQ_WIDTH];
          ring_state <= STATE_POWER2;
        end

        STATE_POWER2: begin
          ring_r2_sq_low <= {{SQ_SLICE{1'b0}}, ring_r2} * {{ROOT_WIDTH{1'b0}}, ring_r2[0+:SQ_SLICE]};
          ring_r2_sq_high <= {{SQ_SLICE{1'b0}}, ring_r2} * {{ROOT_WIDTH{1'b0}}, ring_r2[SQ_SLICE+:SQ_SLICE]};
          ring_state <= STATE_SQUARE2;
        end

        STATE_SQUARE2: begin
          ring_r2_sq <= ring_r2_sq_full[ROOT_FRAC+:SQ_WIDTH];
          ring_state <= STATE_QUAD;
        end

        STATE_QUAD: begin
          for (part = 0; part < 3; part = part + 1) begin
            ring_r1_quad_part[part] <= {{QUAD_SLICE{1'b0}}, ring_r1_sq}
                * {{SQ_WIDTH{1'b0}}, ring_r1_sq[QUAD_SLICE*part+:QUAD_SLICE]};
            ring_r2_quad_part[part] <= {{QUAD_SLICE{1'b0}}, ring_r2_sq}
                * {{SQ_WIDTH{1'b0}}, ring_r2_sq[QUAD_SLICE*part+:QUAD_SLICE]};
          end
          ring_state <= STATE_POWER4;
        end

        STATE_POWER4: begin
          ring_r1_quad <= {
            {(QUAD_WIDTH - QUAD_KEPT) {1'b0}}, ring_r1_quad_full[ROOT_FRAC+:QUAD_KEPT]
          };
          ring_r2_quad <= {
            {(QUAD_WIDTH - QUAD_KEPT) {1'b0}}, ring_r2_quad_full[ROOT_FRAC+:QUAD_KEPT]
          };
          ring_state <= STATE_KURT;
        end

        // second root: sqrt(2 - kurtosis) for the moment estimator
        STATE_KURT: begin
          ring_div_term <= {{(DIVISOR_WIDTH - 1) {1'b0}}, 1'b1, {TERM_SHIFT{1'b0}}};
          ring_limit <= (ring_kurt >= TWO_U14) ? {LIMIT_WIDTH{1'b0}}
              : {ring_kurt_gap[LIMIT_WIDTH-ROOT_FRAC-1:0], {ROOT_FRAC{1'b0}}};
          ring_phase_root <= 1'b1;
          ring_root <= {ROOT_WIDTH{1'b0}};
          ring_root_sq_div <= {LIMIT_WIDTH{1'b0}};
          ring_root_term <= {ROOT_TERM_WIDTH{1'b0}};
          ring_bit <= BIT_TOP[BIT_WIDTH-1:0];
          ring_state <= STATE_SQUARE;
        end

        default: ring_state <= STATE_IDLE;
      endcase
    end
  end

endmodule
