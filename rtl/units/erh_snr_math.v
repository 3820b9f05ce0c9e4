module erh_snr_math (
    input wire clk,

    input  wire [63:0] math_log_in,
    output reg  [17:0] math_log_out,

    input wire signed [19:0] math_exp_in,
    output reg signed [7:0] math_exp_int,
    output reg [16:0] math_exp_mant
);

  // log2 table, entry i is round(4096 log2(1 + i/64))
  function [12:0] log_table;
    input [6:0] index;
    begin
      case (index)
        7'd0: log_table = 13'd0;
        7'd1: log_table = 13'd92;
        7'd2: log_table = 13'd182;
        7'd3: log_table = 13'd271;
        7'd4: log_table = 13'd358;
        7'd5: log_table = 13'd445;
        7'd6: log_table = 13'd530;
        7'd7: log_table = 13'd613;
        7'd8: log_table = 13'd696;
        7'd9: log_table = 13'd778;
        7'd10: log_table = 13'd858;
        7'd11: log_table = 13'd937;
        7'd12: log_table = 13'd1016;
        7'd13: log_table = 13'd1093;
        7'd14: log_table = 13'd1169;
        7'd15: log_table = 13'd1244;
        7'd16: log_table = 13'd1319;
        7'd17: log_table = 13'd1392;
        7'd18: log_table = 13'd1465;
        7'd19: log_table = 13'd1536;
        7'd20: log_table = 13'd1607;
        7'd21: log_table = 13'd1677;
        7'd22: log_table = 13'd1746;
        7'd23: log_table = 13'd1814;
        7'd24: log_table = 13'd1882;
        7'd25: log_table = 13'd1949;
        7'd26: log_table = 13'd2015;
        7'd27: log_table = 13'd2080;
        7'd28: log_table = 13'd2145;
        7'd29: log_table = 13'd2208;
        7'd30: log_table = 13'd2272;
        7'd31: log_table = 13'd2334;
        7'd32: log_table = 13'd2396;
        7'd33: log_table = 13'd2457;
        7'd34: log_table = 13'd2518;
        7'd35: log_table = 13'd2578;
        7'd36: log_table = 13'd2637;
        7'd37: log_table = 13'd2696;
        7'd38: log_table = 13'd2754;
        7'd39: log_table = 13'd2812;
        7'd40: log_table = 13'd2869;
        7'd41: log_table = 13'd2926;
        7'd42: log_table = 13'd2982;
        7'd43: log_table = 13'd3037;
        7'd44: log_table = 13'd3092;
        7'd45: log_table = 13'd3146;
        7'd46: log_table = 13'd3200;
        7'd47: log_table = 13'd3254;
        7'd48: log_table = 13'd3307;
        7'd49: log_table = 13'd3359;
        7'd50: log_table = 13'd3412;
        7'd51: log_table = 13'd3463;
        7'd52: log_table = 13'd3514;
        7'd53: log_table = 13'd3565;
        7'd54: log_table = 13'd3615;
        7'd55: log_table = 13'd3665;
        7'd56: log_table = 13'd3715;
        7'd57: log_table = 13'd3764;
        7'd58: log_table = 13'd3812;
        7'd59: log_table = 13'd3861;
        7'd60: log_table = 13'd3908;
        7'd61: log_table = 13'd3956;
        7'd62: log_table = 13'd4003;
        7'd63: log_table = 13'd4050;
        default: log_table = 13'd4096;
      endcase
    end
  endfunction

  // exp2 table, entry i is round(32768 2^(i/64))
  function [16:0] exp_table;
    input [6:0] index;
    begin
      case (index)
        7'd0: exp_table = 17'd32768;
        7'd1: exp_table = 17'd33125;
        7'd2: exp_table = 17'd33486;
        7'd3: exp_table = 17'd33850;
        7'd4: exp_table = 17'd34219;
        7'd5: exp_table = 17'd34591;
        7'd6: exp_table = 17'd34968;
        7'd7: exp_table = 17'd35349;
        7'd8: exp_table = 17'd35734;
        7'd9: exp_table = 17'd36123;
        7'd10: exp_table = 17'd36516;
        7'd11: exp_table = 17'd36914;
        7'd12: exp_table = 17'd37316;
        7'd13: exp_table = 17'd37722;
        7'd14: exp_table = 17'd38133;
        7'd15: exp_table = 17'd38548;
        7'd16: exp_table = 17'd38968;
        7'd17: exp_table = 17'd39392;
        7'd18: exp_table = 17'd39821;
        7'd19: exp_table = 17'd40255;
        7'd20: exp_table = 17'd40693;
        7'd21: exp_table = 17'd41136;
        7'd22: exp_table = 17'd41584;
        7'd23: exp_table = 17'd42037;
        7'd24: exp_table = 17'd42495;
        7'd25: exp_table = 17'd42958;
        7'd26: exp_table = 17'd43425;
        7'd27: exp_table = 17'd43898;
        7'd28: exp_table = 17'd44376;
        7'd29: exp_table = 17'd44859;
        7'd30: exp_table = 17'd45348;
        7'd31: exp_table = 17'd45842;
        7'd32: exp_table = 17'd46341;
        7'd33: exp_table = 17'd46846;
        7'd34: exp_table = 17'd47356;
        7'd35: exp_table = 17'd47871;
        7'd36: exp_table = 17'd48393;
        7'd37: exp_table = 17'd48920;
        7'd38: exp_table = 17'd49452;
        7'd39: exp_table = 17'd49991;
        7'd40: exp_table = 17'd50535;
        7'd41: exp_table = 17'd51085;
        7'd42: exp_table = 17'd51642;
        7'd43: exp_table = 17'd52204;
        7'd44: exp_table = 17'd52773;
        7'd45: exp_table = 17'd53347;
        7'd46: exp_table = 17'd53928;
        7'd47: exp_table = 17'd54515;
        7'd48: exp_table = 17'd55109;
        7'd49: exp_table = 17'd55709;
        7'd50: exp_table = 17'd56316;
        7'd51: exp_table = 17'd56929;
        7'd52: exp_table = 17'd57549;
        7'd53: exp_table = 17'd58176;
        7'd54: exp_table = 17'd58809;
        7'd55: exp_table = 17'd59449;
        7'd56: exp_table = 17'd60097;
        7'd57: exp_table = 17'd60751;
        7'd58: exp_table = 17'd61413;
        7'd59: exp_table = 17'd62081;
        7'd60: exp_table = 17'd62757;
        7'd61: exp_table = 17'd63441;
        7'd62: exp_table = 17'd64132;
        7'd63: exp_table = 17'd64830;
        default: exp_table = 17'd65536;
      endcase
    end
  endfunction

  // log2: normalize, then interpolate between table entries
  reg [5:0] log_msb;
  integer bit_index;

  always @(*) begin
    log_msb = 6'd0;
    for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
      if (math_log_in[bit_index]) log_msb = bit_index[5:0];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // only the bits below the leading one are used
  wire [63:0] log_norm = math_log_in << (6'd63 - log_msb);
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [ 5:0] log_exponent_s1;
  reg  [ 5:0] log_index_s1;
  reg  [ 7:0] log_frac_s1;

  always @(posedge clk) begin
    log_exponent_s1 <= log_msb;
    log_index_s1 <= log_norm[62:57];
    log_frac_s1 <= log_norm[56:49];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // full-width products whose low or high bits are dropped by the rounding below
  wire [12:0] log_low = log_table({1'b0, log_index_s1});
  wire [12:0] log_high = log_table({1'b0, log_index_s1} + 7'd1);
  wire [16:0] log_step = ({4'd0, log_high} - {4'd0, log_low}) * {9'd0, log_frac_s1} + 17'd128;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [ 5:0] log_exponent_s2;
  reg  [12:0] log_low_s2;
  reg  [ 8:0] log_step_s2;

  always @(posedge clk) begin
    log_exponent_s2 <= log_exponent_s1;
    log_low_s2 <= log_low;
    log_step_s2 <= log_step[16:8];
  end

  always @(posedge clk) begin
    math_log_out <= {log_exponent_s2, 12'd0} + {5'd0, log_low_s2} + {9'd0, log_step_s2};
  end

  // exp2 of a signed log value
  wire [ 5:0] exp_index = math_exp_in[11:6];
  /* verilator lint_off UNUSEDSIGNAL */
  // full-width products whose low or high bits are dropped by the rounding below
  wire [16:0] exp_low = exp_table({1'b0, exp_index});
  wire [16:0] exp_high = exp_table({1'b0, exp_index} + 7'd1);
  wire [15:0] exp_step = ({6'd0, exp_high[9:0]} - {6'd0, exp_low[9:0]}) * {10'd0, math_exp_in[5:0]} + 16'd32;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    math_exp_int  <= math_exp_in[19:12];
    math_exp_mant <= exp_low + {7'd0, exp_step[15:6]};
  end

endmodule
