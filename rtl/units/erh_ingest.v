module erh_ingest (
    clk,
    rst_n,
    s_axis_sample_tvalid,
    s_axis_sample_tready,
    s_axis_sample_tdata,
    s_axis_sample_tlast,
    cfg_agc_enable,
    cfg_agc_target,
    cfg_agc_shift,
    cfg_agc_gain_init,
    cfg_dc_shift,
    det_agc_step,
    ing_valid,
    ing_i,
    ing_q,
    ing_time,
    ing_last,
    ing_overrun_inc,
    ing_saturation_inc,
    ing_gain
);

  // the shared include file defines more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire s_axis_sample_tvalid;
  output wire s_axis_sample_tready;
  input wire [ERH_SAMPLE_BUS_WIDTH-1:0] s_axis_sample_tdata;
  input wire s_axis_sample_tlast;

  input wire cfg_agc_enable;
  input wire [ERH_AGC_TARGET_WIDTH-1:0] cfg_agc_target;
  input wire [ERH_AGC_SHIFT_WIDTH-1:0] cfg_agc_shift;
  input wire [ERH_GAIN_WIDTH-1:0] cfg_agc_gain_init;
  input wire [ERH_DC_SHIFT_WIDTH-1:0] cfg_dc_shift;
  input wire det_agc_step;

  output reg ing_valid;
  output reg [ERH_SAMPLE_WIDTH-1:0] ing_i;
  output reg [ERH_SAMPLE_WIDTH-1:0] ing_q;
  output wire [ERH_TIME_WIDTH-1:0] ing_time;
  output reg ing_last;
  output reg ing_overrun_inc;
  output reg ing_saturation_inc;
  output wire [ERH_GAIN_WIDTH-1:0] ing_gain;

  localparam FIFO_WIDTH = 2 * ERH_SAMPLE_WIDTH + 1;
  localparam DC_WIDTH = ERH_SAMPLE_WIDTH + 16;
  localparam [11:0] SAMPLE_MAX = 12'h7ff;
  localparam [11:0] SAMPLE_MIN = 12'h800;
  localparam [11:0] GAIN_MAX = 12'hfff;
  localparam [11:0] GAIN_MIN = 12'h001;
  localparam integer PACE_LAST = ERH_CLOCKS_PER_SAMPLE - 1;
  localparam [1:0] PACE_CLOCKS = PACE_LAST[1:0];

  function [11:0] saturate;
    input signed [16:0] value;
    begin
      if (value > 17'sd2047) saturate = SAMPLE_MAX;
      else if (value < -17'sd2048) saturate = SAMPLE_MIN;
      else saturate = value[11:0];
    end
  endfunction

  function [12:0] magnitude;
    input [11:0] value;
    begin
      magnitude = value[11] ? (13'd0 - {value[11], value}) : {1'b0, value};
    end
  endfunction

  // input side
  reg port_open;
  wire fifo_full;
  wire fifo_empty;
  wire [FIFO_WIDTH-1:0] fifo_rdata;
  wire [3:0] fifo_count;
  wire sample_in = s_axis_sample_tvalid & s_axis_sample_tready;
  wire fifo_push = sample_in & ~fifo_full;
  wire [11:0] input_i = s_axis_sample_tdata[11:0];
  wire [11:0] input_q = s_axis_sample_tdata[23:12];
  wire input_at_rail = (input_i == SAMPLE_MAX) | (input_i == SAMPLE_MIN) | (input_q == SAMPLE_MAX) |
      (input_q == SAMPLE_MIN);

  reg [1:0] pace_count;
  wire fifo_pop = ~fifo_empty & (pace_count == 2'd0);

  assign s_axis_sample_tready = port_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open <= 1'b0;
      ing_overrun_inc <= 1'b0;
      ing_saturation_inc <= 1'b0;
    end else begin
      port_open <= 1'b1;
      ing_overrun_inc <= sample_in & fifo_full;
      ing_saturation_inc <= fifo_push & input_at_rail;
    end
  end

  erh_fifo #(
      .DEPTH(ERH_INPUT_FIFO_DEPTH),
      .WIDTH(FIFO_WIDTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (fifo_push),
      .fifo_wdata({s_axis_sample_tlast, s_axis_sample_tdata}),
      .fifo_full (fifo_full),
      .fifo_pop  (fifo_pop),
      .fifo_rdata(fifo_rdata),
      .fifo_empty(fifo_empty),
      .fifo_count(fifo_count)
  );

  // pacing, one sample every four clocks

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_count <= 2'd0;
    end else if (fifo_pop) begin
      pace_count <= PACE_CLOCKS;
    end else if (pace_count != 2'd0) begin
      pace_count <= pace_count - 2'd1;
    end
  end

  // dc removal
  reg valid_s1;
  reg last_s1;
  reg signed [11:0] sample_i_s1;
  reg signed [11:0] sample_q_s1;
  reg signed [DC_WIDTH-1:0] dc_i;
  reg signed [DC_WIDTH-1:0] dc_q;
  reg valid_s2;
  reg last_s2;
  reg signed [11:0] clean_i_s2;
  reg signed [11:0] clean_q_s2;
  reg signed [DC_WIDTH:0] dc_error_i_s2;
  reg signed [DC_WIDTH:0] dc_error_q_s2;
  reg [ERH_DC_SHIFT_WIDTH-1:0] dc_shift_s2;
  reg dc_bypass_s2;
  reg dc_bypass_s3;
  reg signed [DC_WIDTH:0] dc_step_i_s3;
  reg signed [DC_WIDTH:0] dc_step_q_s3;
  reg valid_s3;

  wire dc_bypass = cfg_dc_shift == 4'd0;
  wire signed [       16:0] clean_i_wide = {{5{sample_i_s1[11]}}, sample_i_s1} -
      {{5{dc_i[DC_WIDTH-1]}}, dc_i[DC_WIDTH-1:16]};
  wire signed [       16:0] clean_q_wide = {{5{sample_q_s1[11]}}, sample_q_s1} -
      {{5{dc_q[DC_WIDTH-1]}}, dc_q[DC_WIDTH-1:16]};
  wire signed [DC_WIDTH:0] dc_error_i = {sample_i_s1[11], sample_i_s1, 16'd0} - {dc_i[DC_WIDTH-1], dc_i};
  wire signed [DC_WIDTH:0] dc_error_q = {sample_q_s1[11], sample_q_s1, 16'd0} - {dc_q[DC_WIDTH-1], dc_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      last_s1 <= 1'b0;
      sample_i_s1 <= 12'sd0;
      sample_q_s1 <= 12'sd0;
      valid_s2 <= 1'b0;
      last_s2 <= 1'b0;
      clean_i_s2 <= 12'sd0;
      clean_q_s2 <= 12'sd0;
      dc_error_i_s2 <= {(DC_WIDTH + 1) {1'b0}};
      dc_error_q_s2 <= {(DC_WIDTH + 1) {1'b0}};
      dc_shift_s2 <= {ERH_DC_SHIFT_WIDTH{1'b0}};
      dc_bypass_s2 <= 1'b1;
      dc_bypass_s3 <= 1'b1;
      dc_step_i_s3 <= {(DC_WIDTH + 1) {1'b0}};
      dc_step_q_s3 <= {(DC_WIDTH + 1) {1'b0}};
      dc_i <= {DC_WIDTH{1'b0}};
      dc_q <= {DC_WIDTH{1'b0}};
    end else begin
      valid_s1 <= fifo_pop;
      if (fifo_pop) begin
        last_s1 <= fifo_rdata[24];
        sample_i_s1 <= fifo_rdata[11:0];
        sample_q_s1 <= fifo_rdata[23:12];
      end

      valid_s2 <= valid_s1;
      if (valid_s1) begin
        last_s2 <= last_s1;
        clean_i_s2 <= dc_bypass ? sample_i_s1 : saturate(clean_i_wide);
        clean_q_s2 <= dc_bypass ? sample_q_s1 : saturate(clean_q_wide);
        dc_error_i_s2 <= dc_error_i;
        dc_error_q_s2 <= dc_error_q;
        dc_shift_s2 <= cfg_dc_shift;
        dc_bypass_s2 <= dc_bypass;
      end

      // Difference, shift and add take a clock each. The estimate is updated three clocks after
      // its sample, before the next sample reads it, because samples are four clocks apart.
      // Output and update of one sample use the shift it was taken with, so a write between them
      // cannot load a bypassed sample into the estimate.
      if (valid_s2) begin
        dc_step_i_s3 <= dc_error_i_s2 >>> dc_shift_s2;
        dc_step_q_s3 <= dc_error_q_s2 >>> dc_shift_s2;
        dc_bypass_s3 <= dc_bypass_s2;
      end

      if (valid_s3) begin
        if (dc_bypass_s3) begin
          dc_i <= {DC_WIDTH{1'b0}};
          dc_q <= {DC_WIDTH{1'b0}};
        end else begin
          dc_i <= dc_i + dc_step_i_s3[DC_WIDTH-1:0];
          dc_q <= dc_q + dc_step_q_s3[DC_WIDTH-1:0];
        end
      end
    end
  end

  // gain
  reg         [11:0] gain;
  reg                last_s3;
  reg signed  [24:0] product_i_s3;
  reg signed  [24:0] product_q_s3;

  wire signed [24:0] rounded_i = product_i_s3 + 25'sd128;
  wire signed [24:0] rounded_q = product_q_s3 + 25'sd128;
  wire signed [16:0] scaled_i = rounded_i[24:8];
  wire signed [16:0] scaled_q = rounded_q[24:8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      last_s3 <= 1'b0;
      product_i_s3 <= 25'sd0;
      product_q_s3 <= 25'sd0;
      ing_valid <= 1'b0;
      ing_i <= 12'd0;
      ing_q <= 12'd0;
      ing_last <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      if (valid_s2) begin
        last_s3 <= last_s2;
        product_i_s3 <= clean_i_s2 * $signed({1'b0, gain});
        product_q_s3 <= clean_q_s2 * $signed({1'b0, gain});
      end

      ing_valid <= valid_s3;
      if (valid_s3) begin
        ing_i <= saturate(scaled_i);
        ing_q <= saturate(scaled_q);
        ing_last <= last_s3;
      end
    end
  end

  // sample time
  reg [31:0] sample_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_count <= 32'd0;
    end else if (ing_valid) begin
      sample_count <= sample_count + 32'd1;
    end
  end

  assign ing_time = sample_count;

  // agc loop, one step per floor-update sample
  reg                step_s1;
  reg         [12:0] level;
  reg signed  [17:0] level_error_s1;

  wire signed [17:0] gain_step = level_error_s1 >>> cfg_agc_shift;
  wire signed [17:0] gain_next = $signed({6'd0, gain}) + gain_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= 13'd0;
      step_s1 <= 1'b0;
      level_error_s1 <= 18'sd0;
    end else begin
      if (ing_valid) begin
        level <= magnitude(ing_i) + magnitude(ing_q);
      end
      step_s1 <= det_agc_step & cfg_agc_enable;
      if (det_agc_step) begin
        level_error_s1 <= $signed({2'b00, cfg_agc_target}) - $signed({5'd0, level});
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain <= ERH_AGC_GAIN_RESET;
    end else if (~cfg_agc_enable) begin
      gain <= cfg_agc_gain_init;
    end else if (step_s1) begin
      if (gain_next > $signed({6'd0, GAIN_MAX})) gain <= GAIN_MAX;
      else if (gain_next < $signed({6'd0, GAIN_MIN})) gain <= GAIN_MIN;
      else gain <= gain_next[11:0];
    end
  end

  assign ing_gain = gain;

  // the estimate stays within the input range, so the top step bit is a copy of the sign
  wire unused_bits = ^{fifo_count, dc_step_i_s3[DC_WIDTH], dc_step_q_s3[DC_WIDTH], rounded_i[7:0],
      rounded_q[7:0]};

endmodule
