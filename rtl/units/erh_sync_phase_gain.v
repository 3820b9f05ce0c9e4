module erh_sync_phase_gain (
    clk,
    rst_n,
    cfg_fade_level,
    gn_start,
    gn_sym_valid,
    gn_sym_index,
    gn_sym_i,
    gn_sym_q,
    gn_z_valid,
    gn_z_pilot,
    gn_z_index,
    gn_z_i,
    gn_z_q,
    gn_pilot_issue,
    gn_uw_square,
    gn_uw_power,
    gn_uw_level,
    gn_uw_ref,
    gn_pilot_square,
    gn_pilot_power,
    gn_segment_end,
    gn_segment_i_next,
    gn_segment_q_next,
    gn_pilot_i,
    gn_pilot_q,
    gn_uw_done,
    gn_uw_delta,
    gn_uw_mid,
    gn_uw_level_out,
    gn_pilot_done,
    gn_pilot_angle,
    gn_pilot_below
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_air.vh"
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam YW = ERH_SYNC_INTERP_WIDTH;
  localparam SW = ERH_SYM_WIDTH;
  localparam GW = ERH_SYNC_GAIN_WIDTH;
  localparam [1:0] TAG_UW = 2'd0;
  localparam [1:0] TAG_PILOT = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [ERH_FADE_LEVEL_WIDTH-1:0] cfg_fade_level;
  input wire gn_start;
  input wire gn_sym_valid;
  input wire [5:0] gn_sym_index;
  input wire [YW-1:0] gn_sym_i;
  input wire [YW-1:0] gn_sym_q;
  input wire gn_z_valid;
  input wire gn_z_pilot;
  input wire [ERH_SYNC_PILOT_INDEX_WIDTH-1:0] gn_z_index;
  input wire [SW-1:0] gn_z_i;
  input wire [SW-1:0] gn_z_q;
  input wire gn_pilot_issue;
  input wire gn_uw_square;
  input wire gn_uw_power;
  input wire gn_uw_level;
  input wire gn_uw_ref;
  input wire gn_pilot_square;
  input wire gn_pilot_power;
  output wire gn_segment_end;
  output wire [GW-1:0] gn_segment_i_next;
  output wire [GW-1:0] gn_segment_q_next;
  output reg [GW-1:0] gn_pilot_i;
  output reg [GW-1:0] gn_pilot_q;
  output wire gn_uw_done;
  output wire [ERH_SYNC_ACC_WIDTH-1:0] gn_uw_delta;
  output wire [ERH_SYNC_ACC_WIDTH-1:0] gn_uw_mid;
  output wire [GW+1:0] gn_uw_level_out;
  output wire gn_pilot_done;
  output reg [ERH_SYNC_ANGLE_WIDTH-1:0] gn_pilot_angle;
  output wire gn_pilot_below;

  // uw symbol against its known value, summed over segments of eight
  wire signed [YW-1:0] gn_y_i;
  wire signed [YW-1:0] gn_y_q;
  wire                 gn_uw_bit_i;
  wire                 gn_uw_bit_q;
  wire signed [  YW:0] gn_uw_term_i;
  wire signed [  YW:0] gn_uw_term_q;
  reg signed  [GW-1:0] gn_segment_i;
  reg signed  [GW-1:0] gn_segment_q;

  assign gn_y_i = gn_sym_i;
  assign gn_y_q = gn_sym_q;
  assign gn_uw_bit_i = ERH_UW_BITS[{gn_sym_index, 1'b0}];
  assign gn_uw_bit_q = ERH_UW_BITS[{gn_sym_index, 1'b1}];
  assign gn_uw_term_i = (gn_uw_bit_i ? -{gn_y_i[YW-1], gn_y_i} : {gn_y_i[YW-1], gn_y_i}) +
                        (gn_uw_bit_q ? -{gn_y_q[YW-1], gn_y_q} : {gn_y_q[YW-1], gn_y_q});
  assign gn_uw_term_q = (gn_uw_bit_i ? -{gn_y_q[YW-1], gn_y_q} : {gn_y_q[YW-1], gn_y_q}) -
                        (gn_uw_bit_q ? -{gn_y_i[YW-1], gn_y_i} : {gn_y_i[YW-1], gn_y_i});
  assign gn_segment_end = gn_sym_valid && (gn_sym_index[2:0] == 3'd7);
  assign gn_segment_i_next = gn_segment_i + {{(GW - YW - 1) {gn_uw_term_i[YW]}}, gn_uw_term_i};
  assign gn_segment_q_next = gn_segment_q + {{(GW - YW - 1) {gn_uw_term_q[YW]}}, gn_uw_term_q};

  // pilot symbol against its known value
  wire                 gn_z_bit_i;
  wire                 gn_z_bit_q;
  wire signed [SW+1:0] gn_z_term_i;
  wire signed [SW+1:0] gn_z_term_q;

  assign gn_z_bit_i = ERH_PILOT_BITS[{gn_z_index, 1'b0}];
  assign gn_z_bit_q = ERH_PILOT_BITS[{gn_z_index, 1'b1}];
  assign gn_z_term_i = (gn_z_bit_i ? -{{2{gn_z_i[SW-1]}}, gn_z_i} : {{2{gn_z_i[SW-1]}}, gn_z_i}) +
                       (gn_z_bit_q ? -{{2{gn_z_q[SW-1]}}, gn_z_q} : {{2{gn_z_q[SW-1]}}, gn_z_q});
  assign gn_z_term_q = (gn_z_bit_i ? -{{2{gn_z_q[SW-1]}}, gn_z_q} : {{2{gn_z_q[SW-1]}}, gn_z_q}) -
                       (gn_z_bit_q ? -{{2{gn_z_i[SW-1]}}, gn_z_i} : {{2{gn_z_i[SW-1]}}, gn_z_i});

  // shared cordic for the uw and pilot gains
  reg           gn_valid_in;
  reg  [   1:0] gn_tag_in;
  reg  [GW-1:0] gn_x_in;
  reg  [GW-1:0] gn_y_in;
  wire          gn_valid;
  wire [   1:0] gn_tag;
  wire [GW+1:0] gn_mag;
  wire [GW+1:0] gn_y_unused;
  wire [  15:0] gn_angle;

  erh_sync_cordic #(
      .VECTORING (1),
      .WIDTH     (GW),
      .ITERATIONS(14),
      .STEPS     (1),
      .TAG_WIDTH (2)
  ) u_gain_angle (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid_in (gn_valid_in),
      .cordic_tag_in   (gn_tag_in),
      .cordic_x_in     (gn_x_in),
      .cordic_y_in     (gn_y_in),
      .cordic_angle_in (16'd0),
      .cordic_valid_out(gn_valid),
      .cordic_tag_out  (gn_tag),
      .cordic_x_out    (gn_mag),
      .cordic_y_out    (gn_y_unused),
      .cordic_angle_out(gn_angle)
  );

  assign gn_pilot_done = gn_valid && (gn_tag == TAG_PILOT);

  // uw phase, frequency and level from the eight segment gains
  erh_sync_uwfreq u_uwfreq (
      .clk      (clk),
      .rst_n    (rst_n),
      .uwf_clear(gn_start),
      .uwf_valid(gn_valid && (gn_tag == TAG_UW)),
      .uwf_angle(gn_angle),
      .uwf_mag  (gn_mag),
      .uwf_done (gn_uw_done),
      .uwf_step (gn_uw_delta),
      .uwf_mid  (gn_uw_mid),
      .uwf_level(gn_uw_level_out)
  );

  // noise of the uw symbols, as the power a noise-only pilot sum would reach
  wire [42:0] gn_noise_floor;

  erh_sync_phase_noise u_noise (
      .clk             (clk),
      .rst_n           (rst_n),
      .nz_clear        (gn_start),
      .nz_sym_valid    (gn_sym_valid),
      .nz_sym_i        (gn_y_i),
      .nz_sym_q        (gn_y_q),
      .nz_segment_valid(gn_segment_end),
      .nz_segment_i    (gn_segment_i_next),
      .nz_segment_q    (gn_segment_q_next),
      .nz_floor        (gn_noise_floor)
  );

  // fade reference and pilot power, the squares take their partial products one clock apart
  reg  [GW+1:0] gn_mag_pilot;
  reg  [  29:0] gn_square_low;
  reg  [  29:0] gn_square_high;
  reg  [  39:0] gn_power_uw;
  reg  [  43:0] gn_level_low;
  reg  [  43:0] gn_level_high;
  reg  [  47:0] gn_fade_ref;
  reg  [  39:0] gn_power_pilot;
  reg  [  48:0] gn_fade_limit;
  wire [GW+1:0] gn_square_in;

  assign gn_square_in   = gn_uw_square ? gn_uw_level_out : gn_mag_pilot;
  assign gn_pilot_below = {1'b0, gn_power_pilot, 8'd0} < gn_fade_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gn_segment_i <= {GW{1'b0}};
      gn_segment_q <= {GW{1'b0}};
      gn_pilot_i <= {GW{1'b0}};
      gn_pilot_q <= {GW{1'b0}};
      gn_valid_in <= 1'b0;
      gn_tag_in <= 2'd0;
      gn_x_in <= {GW{1'b0}};
      gn_y_in <= {GW{1'b0}};
      gn_pilot_angle <= 16'd0;
      gn_mag_pilot <= {(GW + 2) {1'b0}};
      gn_square_low <= 30'd0;
      gn_square_high <= 30'd0;
      gn_power_uw <= 40'd0;
      gn_level_low <= 44'd0;
      gn_level_high <= 44'd0;
      gn_fade_ref <= 48'd0;
      gn_power_pilot <= 40'd0;
      gn_fade_limit <= 49'd0;
    end else begin
      if (gn_start || gn_segment_end) begin
        gn_segment_i <= {GW{1'b0}};
        gn_segment_q <= {GW{1'b0}};
      end else if (gn_sym_valid) begin
        gn_segment_i <= gn_segment_i_next;
        gn_segment_q <= gn_segment_q_next;
      end

      if (gn_z_valid && gn_z_pilot) begin
        if (gn_z_index == 3'd0) begin
          gn_pilot_i <= {{(GW - SW - 2) {gn_z_term_i[SW+1]}}, gn_z_term_i};
          gn_pilot_q <= {{(GW - SW - 2) {gn_z_term_q[SW+1]}}, gn_z_term_q};
        end else begin
          gn_pilot_i <= gn_pilot_i + {{(GW - SW - 2) {gn_z_term_i[SW+1]}}, gn_z_term_i};
          gn_pilot_q <= gn_pilot_q + {{(GW - SW - 2) {gn_z_term_q[SW+1]}}, gn_z_term_q};
        end
      end

      // a segment never ends in the clock a pilot sum is issued
      gn_valid_in <= gn_segment_end || gn_pilot_issue;
      if (gn_segment_end) begin
        gn_tag_in <= TAG_UW;
        gn_x_in   <= gn_segment_i_next;
        gn_y_in   <= gn_segment_q_next;
      end else if (gn_pilot_issue) begin
        gn_tag_in <= TAG_PILOT;
        gn_x_in   <= gn_pilot_i;
        gn_y_in   <= gn_pilot_q;
      end

      if (gn_pilot_done) begin
        gn_pilot_angle <= gn_angle;
        gn_mag_pilot   <= gn_mag;
      end
      if (gn_uw_square || gn_pilot_square) begin
        gn_square_low  <= gn_square_in * gn_square_in[9:0];
        gn_square_high <= gn_square_in * gn_square_in[GW+1:10];
      end
      if (gn_uw_power) begin
        gn_power_uw <= {10'd0, gn_square_low} + {gn_square_high, 10'd0};
      end
      if (gn_uw_level) begin
        gn_level_low  <= gn_power_uw * cfg_fade_level[3:0];
        gn_level_high <= gn_power_uw * cfg_fade_level[7:4];
      end
      if (gn_uw_ref) begin
        gn_fade_ref <= {4'd0, gn_level_low} + {gn_level_high, 4'd0};
      end
      if (gn_pilot_power) begin
        gn_power_pilot <= {10'd0, gn_square_low} + {gn_square_high, 10'd0};
        gn_fade_limit  <= {1'b0, gn_fade_ref} + {6'd0, gn_noise_floor};
      end
    end
  end

endmodule
