module erh_sync_phase_track (
    clk,
    rst_n,
    trk_valid,
    trk_i,
    trk_q,
    trk_phase,
    trk_pilot,
    trk_final,
    trk_index,
    trk_const,
    trk_ring_threshold,
    trk_err_valid,
    trk_err,
    trk_z_valid,
    trk_z_pilot,
    trk_z_final,
    trk_z_index,
    trk_z_i,
    trk_z_q,
    trk_busy
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_air.vh"
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire trk_valid;
  input wire [ERH_SYNC_INTERP_WIDTH-1:0] trk_i;
  input wire [ERH_SYNC_INTERP_WIDTH-1:0] trk_q;
  input wire [ERH_SYNC_ANGLE_WIDTH-1:0] trk_phase;
  input wire trk_pilot;
  input wire trk_final;
  input wire [ERH_SYNC_PILOT_INDEX_WIDTH-1:0] trk_index;
  input wire [ERH_SYNC_CONST_WIDTH-1:0] trk_const;
  input wire [ERH_SYNC_MAG_WIDTH-1:0] trk_ring_threshold;
  output reg trk_err_valid;
  output reg [ERH_SYNC_ERR_WIDTH-1:0] trk_err;
  output reg trk_z_valid;
  output wire trk_z_pilot;
  output wire trk_z_final;
  output wire [ERH_SYNC_PILOT_INDEX_WIDTH-1:0] trk_z_index;
  output wire [ERH_SYM_WIDTH-1:0] trk_z_i;
  output wire [ERH_SYM_WIDTH-1:0] trk_z_q;
  output wire trk_busy;

  localparam YW = ERH_SYNC_INTERP_WIDTH;
  localparam SW = ERH_SYM_WIDTH;
  localparam [15:0] INV_K = 16'd19898;

  function [SW-1:0] trk_sat_sym;
    input [YW+1:0] value;
    begin
      if (!value[YW+1] && (value[YW:SW-1] != {(YW - SW + 2) {1'b0}})) begin
        trk_sat_sym = {1'b0, {(SW - 1) {1'b1}}};
      end else if (value[YW+1] && (value[YW:SW-1] != {(YW - SW + 2) {1'b1}})) begin
        trk_sat_sym = {1'b1, {(SW - 1) {1'b0}}};
      end else begin
        trk_sat_sym = value[SW-1:0];
      end
    end
  endfunction

  // angle of a known QPSK point, bit 0 maps to +1
  function [15:0] trk_qpsk_angle;
    input bit_i;
    input bit_q;
    begin
      case ({
        bit_i, bit_q
      })
        2'b00:   trk_qpsk_angle = 16'd8192;
        2'b10:   trk_qpsk_angle = 16'd24576;
        2'b11:   trk_qpsk_angle = 16'd40960;
        default: trk_qpsk_angle = 16'd57344;
      endcase
    end
  endfunction

  // angle and level of y, and y turned back by the loop phase
  wire        trk_vec_valid;
  // the tag carries spare bits so both cordics share one layout
  /* verilator lint_off UNUSEDSIGNAL */
  wire [21:0] trk_vec_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] trk_vec_mag;
  wire [15:0] trk_vec_y_unused;
  wire [15:0] trk_vec_angle;
  wire        trk_rot_valid;
  wire [ 4:0] trk_rot_tag;
  wire [15:0] trk_rot_x;
  wire [15:0] trk_rot_y;
  wire [15:0] trk_rot_angle_unused;

  erh_sync_cordic #(
      .VECTORING (1),
      .WIDTH     (YW),
      .ITERATIONS(14),
      .TAG_WIDTH (22)
  ) u_track_angle (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid_in (trk_valid),
      .cordic_tag_in   ({trk_phase, trk_pilot, trk_final, trk_index, 1'b0}),
      .cordic_x_in     (trk_i),
      .cordic_y_in     (trk_q),
      .cordic_angle_in (16'd0),
      .cordic_valid_out(trk_vec_valid),
      .cordic_tag_out  (trk_vec_tag),
      .cordic_x_out    (trk_vec_mag),
      .cordic_y_out    (trk_vec_y_unused),
      .cordic_angle_out(trk_vec_angle)
  );

  erh_sync_cordic #(
      .VECTORING (0),
      .WIDTH     (YW),
      .ITERATIONS(14),
      .TAG_WIDTH (5)
  ) u_track_rotate (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid_in (trk_valid),
      .cordic_tag_in   ({trk_pilot, trk_final, trk_index}),
      .cordic_x_in     (trk_i),
      .cordic_y_in     (trk_q),
      .cordic_angle_in (-trk_phase),
      .cordic_valid_out(trk_rot_valid),
      .cordic_tag_out  (trk_rot_tag),
      .cordic_x_out    (trk_rot_x),
      .cordic_y_out    (trk_rot_y),
      .cordic_angle_out(trk_rot_angle_unused)
  );

  // decision and phase error
  reg               trk_err_valid_e1;
  reg signed [15:0] trk_err_value_e1;
  reg        [16:0] trk_err_scale_e1;
  reg               trk_err_valid_e2;
  // products keep only the bits at and above the rounding point
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [33:0] trk_err_product_e2;
  /* verilator lint_on UNUSEDSIGNAL */

  wire       [15:0] trk_theta_z;
  wire              trk_vec_pilot;
  wire       [ 2:0] trk_vec_index;
  wire              trk_pilot_bit_i;
  wire              trk_pilot_bit_q;
  wire              trk_outer_ring;

  assign trk_theta_z = trk_vec_angle - trk_vec_tag[21:6];
  assign trk_vec_pilot = trk_vec_tag[5];
  assign trk_vec_index = trk_vec_tag[3:1];
  assign trk_pilot_bit_i = ERH_PILOT_BITS[{trk_vec_index, 1'b0}];
  assign trk_pilot_bit_q = ERH_PILOT_BITS[{trk_vec_index, 1'b1}];
  assign trk_outer_ring = ({4'd0, trk_vec_mag} > trk_ring_threshold);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_err_valid_e1 <= 1'b0;
      trk_err_valid_e2 <= 1'b0;
      trk_err_valid <= 1'b0;
    end else begin
      trk_err_valid_e1 <= trk_vec_valid;
      trk_err_valid_e2 <= trk_err_valid_e1;
      trk_err_valid <= trk_err_valid_e2;
    end
  end

  // the error is (M theta - offset) / M, folded onto the nearest point of an M-fold symmetric ring
  always @(posedge clk) begin
    if (trk_vec_pilot) begin
      trk_err_value_e1 <= trk_theta_z - trk_qpsk_angle(trk_pilot_bit_i, trk_pilot_bit_q);
      trk_err_scale_e1 <= 17'd65536;
    end else if (trk_const == ERH_CONST_8PSK) begin
      trk_err_value_e1 <= {trk_theta_z[12:0], 3'd0};
      trk_err_scale_e1 <= 17'd8192;
    end else if ((trk_const == ERH_CONST_16APSK) && trk_outer_ring) begin
      trk_err_value_e1 <= {trk_theta_z[12:0], 3'd0} + {trk_theta_z[13:0], 2'd0} - 16'h8000;
      trk_err_scale_e1 <= 17'd5461;
    end else if (trk_const == ERH_CONST_16APSK) begin
      // inner-ring angles are about three times noisier than outer ones, so they steer the loop at an eighth
      trk_err_value_e1 <= {trk_theta_z[13:0], 2'd0} - 16'h8000;
      trk_err_scale_e1 <= 17'd2048;
    end else begin
      trk_err_value_e1 <= {trk_theta_z[13:0], 2'd0} - 16'h8000;
      trk_err_scale_e1 <= 17'd16384;
    end
    trk_err_product_e2 <= trk_err_value_e1 * $signed({1'b0, trk_err_scale_e1});
    trk_err <= trk_err_product_e2[31:16];
  end

  // rotated symbol, gain removed
  reg        [ 4:0] trk_rot_tag_r1;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [31:0] trk_rot_i_r1;
  reg signed [31:0] trk_rot_q_r1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_z_valid <= 1'b0;
      trk_rot_tag_r1 <= 5'd0;
    end else begin
      trk_z_valid <= trk_rot_valid;
      trk_rot_tag_r1 <= trk_rot_tag;
    end
  end

  always @(posedge clk) begin
    trk_rot_i_r1 <= $signed(trk_rot_x) * $signed({1'b0, INV_K});
    trk_rot_q_r1 <= $signed(trk_rot_y) * $signed({1'b0, INV_K});
  end

  assign trk_z_i = trk_sat_sym(trk_rot_i_r1[YW+16:15]);
  assign trk_z_q = trk_sat_sym(trk_rot_q_r1[YW+16:15]);
  assign trk_z_pilot = trk_rot_tag_r1[4];
  assign trk_z_final = trk_rot_tag_r1[3];
  assign trk_z_index = trk_rot_tag_r1[2:0];

  // symbols still inside the cordics or the error pipeline
  reg [11:0] trk_pipe_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_pipe_valid <= 12'd0;
    end else begin
      trk_pipe_valid <= {trk_pipe_valid[10:0], trk_valid};
    end
  end

  assign trk_busy = (trk_pipe_valid != 12'd0) | trk_z_valid | trk_err_valid_e1 | trk_err_valid_e2 | trk_err_valid;

endmodule
