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

  localparam [40:0] RADIUS_LIMIT = 41'h100_0000_0000;
  localparam [15:0] ONE_U14 = 16'h4000;

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_START = 4'd1;
  localparam [3:0] STATE_SQUARE = 4'd2;
  localparam [3:0] STATE_TEST = 4'd3;
  localparam [3:0] STATE_OUTER = 4'd4;
  localparam [3:0] STATE_POWER2 = 4'd5;
  localparam [3:0] STATE_POWER4 = 4'd6;
  localparam [3:0] STATE_KURT = 4'd7;
  localparam [3:0] STATE_FINISH = 4'd8;
  localparam [3:0] STATE_DONE = 4'd9;
  localparam [3:0] STATE_RADIUS2 = 4'd10;
  localparam [3:0] STATE_QUAD = 4'd11;
  localparam [3:0] STATE_SQUARE2 = 4'd12;

  reg [3:0] ring_state;
  reg [7:0] ring_ratio_held;
  reg ring_phase_root;
  reg [40:0] ring_limit;
  reg [15:0] ring_root;
  reg [3:0] ring_bit;
  reg [40:0] ring_root_sq_div;
  reg [49:0] ring_root_term;
  reg [49:0] ring_root_term_fit;
  reg [47:0] ring_div_term;
  reg [42:0] ring_cand_scaled;
  reg ring_cand_big;
  reg [19:0] ring_outer_low;
  reg [19:0] ring_outer_high;
  reg [23:0] ring_r1_sq_low;
  reg [23:0] ring_r1_sq_high;
  reg [23:0] ring_r2_sq_low;
  reg [23:0] ring_r2_sq_high;
  reg [17:0] ring_r1_sq;
  reg [17:0] ring_r2_sq;
  reg [23:0] ring_r1_quad_part[0:2];
  reg [23:0] ring_r2_quad_part[0:2];
  reg [33:0] ring_r1_quad;
  reg [33:0] ring_r2_quad;

  // (root + 2^b)^2 d = root^2 d + 2^(b+1) root d + 2^(2b) d, so the search needs no multiplier.
  // The two shifted terms are kept in registers and stepped with the bit, so the candidate
  // sum has no shifter in front of it.
  wire [15:0] ring_candidate = ring_root | (16'd1 << ring_bit);
  // A term at 2^41 or above cannot fit under the limit of at most 2^40, so the candidate is
  // summed on 43 bits and such a term only flags it.
  wire [42:0] ring_cand_next = {2'b00, ring_root_sq_div} + {2'b00, ring_root_term[40:0]}
      + {2'b00, ring_div_term[40:0]};
  wire ring_cand_next_big = (|ring_root_term[49:41]) | (|ring_div_term[47:41]);
  wire ring_fits = ~ring_cand_big & (ring_cand_scaled <= {2'b00, ring_limit});
  /* verilator lint_off UNUSEDSIGNAL */
  // full-width sums whose low or high bits are dropped by the rounding below
  wire [23:0] ring_outer_prod = {ring_outer_high, 4'd0} + {4'd0, ring_outer_low};
  wire [31:0] ring_r1_sq_full = {ring_r1_sq_high, 8'd0} + {8'd0, ring_r1_sq_low};
  wire [31:0] ring_r2_sq_full = {ring_r2_sq_high, 8'd0} + {8'd0, ring_r2_sq_low};
  wire [35:0] ring_r1_quad_full = {ring_r1_quad_part[2], 12'd0} + {6'd0, ring_r1_quad_part[1], 6'd0}
      + {12'd0, ring_r1_quad_part[0]};
  wire [35:0] ring_r2_quad_full = {ring_r2_quad_part[2], 12'd0} + {6'd0, ring_r2_quad_part[1], 6'd0}
      + {12'd0, ring_r2_quad_part[0]};
  wire [35:0] ring_kurt_sum = {2'b00, ring_r1_quad} + {1'b0, ring_r2_quad, 1'b0} + {2'b00, ring_r2_quad};
  wire [33:0] ring_kurt = ring_kurt_sum[35:2];
  wire [33:0] ring_kurt_gap = {17'd0, ONE_U14, 1'b0} - ring_kurt;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [17:0] ring_divisor_next = 18'd1024 + 18'd3 * cfg_ring_ratio * cfg_ring_ratio;
  integer part;

  assign ring_ready = (ring_state == STATE_DONE) && (ring_ratio_held == cfg_ring_ratio);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_state <= STATE_IDLE;
      ring_ratio_held <= 8'd0;
      ring_phase_root <= 1'b0;
      ring_limit <= 41'd0;
      ring_root <= 16'd0;
      ring_bit <= 4'd0;
      ring_root_sq_div <= 41'd0;
      ring_root_term <= 50'd0;
      ring_root_term_fit <= 50'd0;
      ring_div_term <= 48'd0;
      ring_cand_scaled <= 43'd0;
      ring_cand_big <= 1'b0;
      ring_outer_low <= 20'd0;
      ring_outer_high <= 20'd0;
      ring_r1_sq_low <= 24'd0;
      ring_r1_sq_high <= 24'd0;
      ring_r2_sq_low <= 24'd0;
      ring_r2_sq_high <= 24'd0;
      ring_r1_sq <= 18'd0;
      ring_r2_sq <= 18'd0;
      for (part = 0; part < 3; part = part + 1) begin
        ring_r1_quad_part[part] <= 24'd0;
        ring_r2_quad_part[part] <= 24'd0;
      end
      ring_r1_quad <= 34'd0;
      ring_r2_quad <= 34'd0;
      ring_r1 <= 16'd0;
      ring_r2 <= 16'd0;
      ring_kurt_root <= 16'd0;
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
          ring_div_term <= {ring_divisor_next, 30'd0};
          ring_limit <= RADIUS_LIMIT;
          ring_phase_root <= 1'b0;
          ring_root <= 16'd0;
          ring_root_sq_div <= 41'd0;
          ring_root_term <= 50'd0;
          ring_bit <= 4'd15;
          ring_state <= STATE_SQUARE;
        end

        STATE_SQUARE: begin
          ring_cand_scaled <= ring_cand_next;
          ring_cand_big <= ring_cand_next_big;
          ring_root_term_fit <= {1'b0, ring_root_term[49:1]} + {2'b00, ring_div_term};
          ring_state <= STATE_TEST;
        end

        // the terms of the next bit: 2^b root d and 2^(2b-2) d
        STATE_TEST: begin
          ring_div_term <= {2'b00, ring_div_term[47:2]};
          if (ring_fits) begin
            ring_root <= ring_candidate;
            ring_root_sq_div <= ring_cand_scaled[40:0];
            ring_root_term <= ring_root_term_fit;
          end else begin
            ring_root_term <= {1'b0, ring_root_term[49:1]};
          end
          if (ring_bit == 4'd0) begin
            ring_state <= ring_phase_root ? STATE_FINISH : STATE_OUTER;
          end else begin
            ring_bit   <= ring_bit - 4'd1;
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
          ring_outer_low <= {4'd0, ring_root} * {16'd0, ring_ratio_held[3:0]};
          ring_outer_high <= {4'd0, ring_root} * {16'd0, ring_ratio_held[7:4]};
          ring_r1_sq_low <= {8'd0, ring_root} * {16'd0, ring_root[7:0]};
          ring_r1_sq_high <= {8'd0, ring_root} * {16'd0, ring_root[15:8]};
          ring_state <= STATE_RADIUS2;
        end

        STATE_RADIUS2: begin
          ring_r2 <= ring_outer_prod[20:5];
          ring_r1_sq <= ring_r1_sq_full[31:14];
          ring_state <= STATE_POWER2;
        end

        STATE_POWER2: begin
          ring_r2_sq_low <= {8'd0, ring_r2} * {16'd0, ring_r2[7:0]};
          ring_r2_sq_high <= {8'd0, ring_r2} * {16'd0, ring_r2[15:8]};
          ring_state <= STATE_SQUARE2;
        end

        STATE_SQUARE2: begin
          ring_r2_sq <= ring_r2_sq_full[31:14];
          ring_state <= STATE_QUAD;
        end

        STATE_QUAD: begin
          for (part = 0; part < 3; part = part + 1) begin
            ring_r1_quad_part[part] <= {6'd0, ring_r1_sq} * {18'd0, ring_r1_sq[6*part+:6]};
            ring_r2_quad_part[part] <= {6'd0, ring_r2_sq} * {18'd0, ring_r2_sq[6*part+:6]};
          end
          ring_state <= STATE_POWER4;
        end

        STATE_POWER4: begin
          ring_r1_quad <= {12'd0, ring_r1_quad_full[35:14]};
          ring_r2_quad <= {12'd0, ring_r2_quad_full[35:14]};
          ring_state   <= STATE_KURT;
        end

        // second root: sqrt(2 - kurtosis) for the moment estimator
        STATE_KURT: begin
          ring_div_term <= {18'd1, 30'd0};
          ring_limit <= (ring_kurt >= {17'd0, ONE_U14, 1'b0}) ? 41'd0 : {ring_kurt_gap[26:0], 14'd0};
          ring_phase_root <= 1'b1;
          ring_root <= 16'd0;
          ring_root_sq_div <= 41'd0;
          ring_root_term <= 50'd0;
          ring_bit <= 4'd15;
          ring_state <= STATE_SQUARE;
        end

        default: ring_state <= STATE_IDLE;
      endcase
    end
  end

endmodule
