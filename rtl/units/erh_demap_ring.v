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

  reg [3:0] ring_state;
  reg [7:0] ring_ratio_held;
  reg ring_phase_root;
  reg [17:0] ring_divisor;
  reg [40:0] ring_limit;
  reg [15:0] ring_root;
  reg [3:0] ring_bit;
  reg [49:0] ring_root_sq_div;
  reg [33:0] ring_root_div;
  reg [49:0] ring_cand_scaled;
  /* verilator lint_off UNUSEDSIGNAL */
  // the outer radius keeps bits 20:5 of the product
  reg [23:0] ring_outer_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [17:0] ring_r1_sq;
  reg [17:0] ring_r2_sq;
  reg [26:0] ring_r1_quad_low;
  reg [26:0] ring_r1_quad_high;
  reg [26:0] ring_r2_quad_low;
  reg [26:0] ring_r2_quad_high;
  reg [33:0] ring_r1_quad;
  reg [33:0] ring_r2_quad;

  // (root + 2^b)^2 d = root^2 d + 2^(b+1) root d + 2^(2b) d, so the search needs no multiplier
  wire [15:0] ring_candidate = ring_root | (16'd1 << ring_bit);
  wire [49:0] ring_cand_next = ring_root_sq_div + ({16'd0, ring_root_div} << (ring_bit + 4'd1)) +
      ({32'd0, ring_divisor} << {ring_bit, 1'b0});
  wire ring_fits = ring_cand_scaled <= {9'd0, ring_limit};
  /* verilator lint_off UNUSEDSIGNAL */
  // full-width products whose low or high bits are dropped by the rounding below
  wire [31:0] ring_r1_sq_full = {16'd0, ring_r1} * {16'd0, ring_r1};
  wire [31:0] ring_r2_sq_full = {16'd0, ring_r2} * {16'd0, ring_r2};
  wire [35:0] ring_r1_quad_full = {ring_r1_quad_high, 9'd0} + {9'd0, ring_r1_quad_low};
  wire [35:0] ring_r2_quad_full = {ring_r2_quad_high, 9'd0} + {9'd0, ring_r2_quad_low};
  wire [35:0] ring_kurt_sum = {2'b00, ring_r1_quad} + {1'b0, ring_r2_quad, 1'b0} + {2'b00, ring_r2_quad};
  wire [33:0] ring_kurt = ring_kurt_sum[35:2];
  wire [33:0] ring_kurt_gap = {17'd0, ONE_U14, 1'b0} - ring_kurt;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ring_ready = (ring_state == STATE_DONE) && (ring_ratio_held == cfg_ring_ratio);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_state <= STATE_IDLE;
      ring_ratio_held <= 8'd0;
      ring_phase_root <= 1'b0;
      ring_divisor <= 18'd0;
      ring_limit <= 41'd0;
      ring_root <= 16'd0;
      ring_bit <= 4'd0;
      ring_root_sq_div <= 50'd0;
      ring_root_div <= 34'd0;
      ring_cand_scaled <= 50'd0;
      ring_outer_prod <= 24'd0;
      ring_r1_sq <= 18'd0;
      ring_r2_sq <= 18'd0;
      ring_r1_quad_low <= 27'd0;
      ring_r1_quad_high <= 27'd0;
      ring_r2_quad_low <= 27'd0;
      ring_r2_quad_high <= 27'd0;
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
          ring_divisor <= 18'd1024 + 18'd3 * cfg_ring_ratio * cfg_ring_ratio;
          ring_limit <= RADIUS_LIMIT;
          ring_phase_root <= 1'b0;
          ring_root <= 16'd0;
          ring_root_sq_div <= 50'd0;
          ring_root_div <= 34'd0;
          ring_bit <= 4'd15;
          ring_state <= STATE_SQUARE;
        end

        STATE_SQUARE: begin
          ring_cand_scaled <= ring_cand_next;
          ring_state <= STATE_TEST;
        end

        STATE_TEST: begin
          if (ring_fits) begin
            ring_root <= ring_candidate;
            ring_root_sq_div <= ring_cand_scaled;
            ring_root_div <= ring_root_div + ({16'd0, ring_divisor} << ring_bit);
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

        STATE_OUTER: begin
          ring_r1 <= ring_root;
          ring_outer_prod <= {8'd0, ring_root} * {16'd0, ring_ratio_held};
          ring_state <= STATE_RADIUS2;
        end

        STATE_RADIUS2: begin
          ring_r2 <= ring_outer_prod[20:5];
          ring_state <= STATE_POWER2;
        end

        STATE_POWER2: begin
          ring_r1_sq <= ring_r1_sq_full[31:14];
          ring_r2_sq <= ring_r2_sq_full[31:14];
          ring_state <= STATE_QUAD;
        end

        STATE_QUAD: begin
          ring_r1_quad_low <= {9'd0, ring_r1_sq} * {18'd0, ring_r1_sq[8:0]};
          ring_r1_quad_high <= {9'd0, ring_r1_sq} * {18'd0, ring_r1_sq[17:9]};
          ring_r2_quad_low <= {9'd0, ring_r2_sq} * {18'd0, ring_r2_sq[8:0]};
          ring_r2_quad_high <= {9'd0, ring_r2_sq} * {18'd0, ring_r2_sq[17:9]};
          ring_state <= STATE_POWER4;
        end

        STATE_POWER4: begin
          ring_r1_quad <= {12'd0, ring_r1_quad_full[35:14]};
          ring_r2_quad <= {12'd0, ring_r2_quad_full[35:14]};
          ring_state   <= STATE_KURT;
        end

        // second root: sqrt(2 - kurtosis) for the moment estimator
        STATE_KURT: begin
          ring_divisor <= 18'd1;
          ring_limit <= (ring_kurt >= {17'd0, ONE_U14, 1'b0}) ? 41'd0 : {ring_kurt_gap[26:0], 14'd0};
          ring_phase_root <= 1'b1;
          ring_root <= 16'd0;
          ring_root_sq_div <= 50'd0;
          ring_root_div <= 34'd0;
          ring_bit <= 4'd15;
          ring_state <= STATE_SQUARE;
        end

        default: ring_state <= STATE_IDLE;
      endcase
    end
  end

endmodule
