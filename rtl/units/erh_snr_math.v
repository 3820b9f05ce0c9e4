module erh_snr_math (
    clk,
    math_log_in,
    math_log_out,
    math_exp_in,
    math_exp_int,
    math_exp_mant
);

  /* verilator lint_off UNUSEDPARAM */
  // the shared include files define constants for every unit
  `include "erh_snr.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;

  input wire [ERH_SNR_LOG_IN_WIDTH-1:0] math_log_in;
  output reg [ERH_SNR_LOG_WIDTH-1:0] math_log_out;

  input wire signed [ERH_SNR_EXP_IN_WIDTH-1:0] math_exp_in;
  output reg signed [ERH_SNR_EXP_INT_WIDTH-1:0] math_exp_int;
  output reg [ERH_SNR_MANT_WIDTH-1:0] math_exp_mant;

  // log2 fields: leading-one position, table index, interpolation fraction
  localparam LOG_EXP_WIDTH = $clog2(ERH_SNR_LOG_IN_WIDTH);
  localparam [LOG_EXP_WIDTH-1:0] LOG_MSB_TOP = {LOG_EXP_WIDTH{1'b1}};
  localparam LOG_FRAC_WIDTH = ERH_SNR_LOG_WIDTH - LOG_EXP_WIDTH;
  localparam LOG_INDEX_WIDTH = 6;
  localparam LOG_INTERP_WIDTH = 8;
  localparam LOG_INDEX_LSB = ERH_SNR_LOG_IN_WIDTH - 1 - LOG_INDEX_WIDTH;
  localparam LOG_INTERP_LSB = LOG_INDEX_LSB - LOG_INTERP_WIDTH;
  localparam LOG_TABLE_WIDTH = LOG_FRAC_WIDTH + 1;
  localparam LOG_STEP_WIDTH = LOG_TABLE_WIDTH + LOG_INTERP_WIDTH;
  localparam LOG_ROUND_WIDTH = LOG_STEP_WIDTH - LOG_INTERP_WIDTH;
  localparam [LOG_STEP_WIDTH-1:0] LOG_ROUND = 1 << (LOG_INTERP_WIDTH - 1);

  // exp2 fields: integer part, table index, interpolation fraction
  localparam EXP_INDEX_WIDTH = 6;
  localparam EXP_INTERP_WIDTH = 6;
  localparam EXP_FRAC_WIDTH = EXP_INDEX_WIDTH + EXP_INTERP_WIDTH;
  localparam EXP_STEP_WIDTH = ERH_SNR_MANT_WIDTH - 1 - EXP_INDEX_WIDTH;
  localparam EXP_PRODUCT_WIDTH = EXP_STEP_WIDTH + EXP_INTERP_WIDTH;
  localparam [EXP_PRODUCT_WIDTH-1:0] EXP_ROUND = 1 << (EXP_INTERP_WIDTH - 1);

  // log2 table, entry i is round(4096 log2(1 + i/64))
  function [LOG_TABLE_WIDTH-1:0] log_table;
    input [LOG_INDEX_WIDTH:0] index;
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

  // exp2 table, entry j is round(32768 2^(j/64))
  function [ERH_SNR_MANT_WIDTH-1:0] exp_table;
    input [EXP_INDEX_WIDTH-1:0] index;
    begin
      case (index)
        6'd0: exp_table = 17'd32768;
        6'd1: exp_table = 17'd33125;
        6'd2: exp_table = 17'd33486;
        6'd3: exp_table = 17'd33850;
        6'd4: exp_table = 17'd34219;
        6'd5: exp_table = 17'd34591;
        6'd6: exp_table = 17'd34968;
        6'd7: exp_table = 17'd35349;
        6'd8: exp_table = 17'd35734;
        6'd9: exp_table = 17'd36123;
        6'd10: exp_table = 17'd36516;
        6'd11: exp_table = 17'd36914;
        6'd12: exp_table = 17'd37316;
        6'd13: exp_table = 17'd37722;
        6'd14: exp_table = 17'd38133;
        6'd15: exp_table = 17'd38548;
        6'd16: exp_table = 17'd38968;
        6'd17: exp_table = 17'd39392;
        6'd18: exp_table = 17'd39821;
        6'd19: exp_table = 17'd40255;
        6'd20: exp_table = 17'd40693;
        6'd21: exp_table = 17'd41136;
        6'd22: exp_table = 17'd41584;
        6'd23: exp_table = 17'd42037;
        6'd24: exp_table = 17'd42495;
        6'd25: exp_table = 17'd42958;
        6'd26: exp_table = 17'd43425;
        6'd27: exp_table = 17'd43898;
        6'd28: exp_table = 17'd44376;
        6'd29: exp_table = 17'd44859;
        6'd30: exp_table = 17'd45348;
        6'd31: exp_table = 17'd45842;
        6'd32: exp_table = 17'd46341;
        6'd33: exp_table = 17'd46846;
        6'd34: exp_table = 17'd47356;
        6'd35: exp_table = 17'd47871;
        6'd36: exp_table = 17'd48393;
        6'd37: exp_table = 17'd48920;
        6'd38: exp_table = 17'd49452;
        6'd39: exp_table = 17'd49991;
        6'd40: exp_table = 17'd50535;
        6'd41: exp_table = 17'd51085;
        6'd42: exp_table = 17'd51642;
        6'd43: exp_table = 17'd52204;
        6'd44: exp_table = 17'd52773;
        6'd45: exp_table = 17'd53347;
        6'd46: exp_table = 17'd53928;
        6'd47: exp_table = 17'd54515;
        6'd48: exp_table = 17'd55109;
        6'd49: exp_table = 17'd55709;
        6'd50: exp_table = 17'd56316;
        6'd51: exp_table = 17'd56929;
        6'd52: exp_table = 17'd57549;
        6'd53: exp_table = 17'd58176;
        6'd54: exp_table = 17'd58809;
        6'd55: exp_table = 17'd59449;
        6'd56: exp_table = 17'd60097;
        6'd57: exp_table = 17'd60751;
        6'd58: exp_table = 17'd61413;
        6'd59: exp_table = 17'd62081;
        6'd60: exp_table = 17'd62757;
        6'd61: exp_table = 17'd63441;
        6'd62: exp_table = 17'd64132;
        default: exp_table = 17'd64830;
      endcase
    end
  endfunction

  // exp2 step table, entry j is exp_table(j + 1) - exp_table(j)
  function [EXP_STEP_WIDTH-1:0] exp_step_table;
    input [EXP_INDEX_WIDTH-1:0] index;
    begin
      case (index)
        6'd0: exp_step_table = 10'd357;
        6'd1: exp_step_table = 10'd361;
        6'd2: exp_step_table = 10'd364;
        6'd3: exp_step_table = 10'd369;
        6'd4: exp_step_table = 10'd372;
        6'd5: exp_step_table = 10'd377;
        6'd6: exp_step_table = 10'd381;
        6'd7: exp_step_table = 10'd385;
        6'd8: exp_step_table = 10'd389;
        6'd9: exp_step_table = 10'd393;
        6'd10: exp_step_table = 10'd398;
        6'd11: exp_step_table = 10'd402;
        6'd12: exp_step_table = 10'd406;
        6'd13: exp_step_table = 10'd411;
        6'd14: exp_step_table = 10'd415;
        6'd15: exp_step_table = 10'd420;
        6'd16: exp_step_table = 10'd424;
        6'd17: exp_step_table = 10'd429;
        6'd18: exp_step_table = 10'd434;
        6'd19: exp_step_table = 10'd438;
        6'd20: exp_step_table = 10'd443;
        6'd21: exp_step_table = 10'd448;
        6'd22: exp_step_table = 10'd453;
        6'd23: exp_step_table = 10'd458;
        6'd24: exp_step_table = 10'd463;
        6'd25: exp_step_table = 10'd467;
        6'd26: exp_step_table = 10'd473;
        6'd27: exp_step_table = 10'd478;
        6'd28: exp_step_table = 10'd483;
        6'd29: exp_step_table = 10'd489;
        6'd30: exp_step_table = 10'd494;
        6'd31: exp_step_table = 10'd499;
        6'd32: exp_step_table = 10'd505;
        6'd33: exp_step_table = 10'd510;
        6'd34: exp_step_table = 10'd515;
        6'd35: exp_step_table = 10'd522;
        6'd36: exp_step_table = 10'd527;
        6'd37: exp_step_table = 10'd532;
        6'd38: exp_step_table = 10'd539;
        6'd39: exp_step_table = 10'd544;
        6'd40: exp_step_table = 10'd550;
        6'd41: exp_step_table = 10'd557;
        6'd42: exp_step_table = 10'd562;
        6'd43: exp_step_table = 10'd569;
        6'd44: exp_step_table = 10'd574;
        6'd45: exp_step_table = 10'd581;
        6'd46: exp_step_table = 10'd587;
        6'd47: exp_step_table = 10'd594;
        6'd48: exp_step_table = 10'd600;
        6'd49: exp_step_table = 10'd607;
        6'd50: exp_step_table = 10'd613;
        6'd51: exp_step_table = 10'd620;
        6'd52: exp_step_table = 10'd627;
        6'd53: exp_step_table = 10'd633;
        6'd54: exp_step_table = 10'd640;
        6'd55: exp_step_table = 10'd648;
        6'd56: exp_step_table = 10'd654;
        6'd57: exp_step_table = 10'd662;
        6'd58: exp_step_table = 10'd668;
        6'd59: exp_step_table = 10'd676;
        6'd60: exp_step_table = 10'd684;
        6'd61: exp_step_table = 10'd691;
        6'd62: exp_step_table = 10'd698;
        default: exp_step_table = 10'd706;
      endcase
    end
  endfunction

  // log2: normalize, then interpolate between table entries
  reg [LOG_EXP_WIDTH-1:0] log_msb;
  integer bit_index;

  always @(*) begin
    log_msb = {LOG_EXP_WIDTH{1'b0}};
    for (bit_index = 0; bit_index < ERH_SNR_LOG_IN_WIDTH; bit_index = bit_index + 1) begin
      if (math_log_in[bit_index]) log_msb = bit_index[LOG_EXP_WIDTH-1:0];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // only the bits below the leading one are used
  wire [ERH_SNR_LOG_IN_WIDTH-1:0] log_norm = math_log_in << (LOG_MSB_TOP - log_msb);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [LOG_EXP_WIDTH-1:0] log_exponent_s1;
  reg [LOG_INDEX_WIDTH-1:0] log_index_s1;
  reg [LOG_INTERP_WIDTH-1:0] log_frac_s1;

  always @(posedge clk) begin
    log_exponent_s1 <= log_msb;
    log_index_s1 <= log_norm[LOG_INDEX_LSB+:LOG_INDEX_WIDTH];
    log_frac_s1 <= log_norm[LOG_INTERP_LSB+:LOG_INTERP_WIDTH];
  end

  wire [LOG_TABLE_WIDTH-1:0] log_low = log_table({1'b0, log_index_s1});
  wire [LOG_TABLE_WIDTH-1:0] log_high = log_table({1'b0, log_index_s1} + 1'b1);

  reg [LOG_EXP_WIDTH-1:0] log_exponent_s2;
  reg [LOG_TABLE_WIDTH-1:0] log_low_s2;
  reg [LOG_STEP_WIDTH-1:0] log_step_s2;

  always @(posedge clk) begin
    log_exponent_s2 <= log_exponent_s1;
    log_low_s2 <= log_low;
    log_step_s2 <= ({{LOG_INTERP_WIDTH{1'b0}}, log_high} - {{LOG_INTERP_WIDTH{1'b0}}, log_low}) * log_frac_s1;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the rounding drops the fraction bits of the step
  wire [LOG_STEP_WIDTH-1:0] log_step_round = log_step_s2 + LOG_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    math_log_out <= {log_exponent_s2, {LOG_FRAC_WIDTH{1'b0}}} + {{LOG_EXP_WIDTH - 1{1'b0}}, log_low_s2} +
        {{LOG_EXP_WIDTH - 1{1'b0}}, log_step_round[LOG_INTERP_WIDTH+:LOG_ROUND_WIDTH]};
  end

  // exp2 of a signed log value
  wire [EXP_INDEX_WIDTH-1:0] exp_index = math_exp_in[EXP_INTERP_WIDTH+:EXP_INDEX_WIDTH];
  wire [EXP_INTERP_WIDTH-1:0] exp_frac = math_exp_in[EXP_INTERP_WIDTH-1:0];

  reg signed [ERH_SNR_EXP_INT_WIDTH-1:0] exp_int_s1;
  reg [ERH_SNR_MANT_WIDTH-1:0] exp_low_s1;
  reg [EXP_PRODUCT_WIDTH-1:0] exp_step_s1;

  always @(posedge clk) begin
    exp_int_s1  <= math_exp_in[EXP_FRAC_WIDTH+:ERH_SNR_EXP_INT_WIDTH];
    exp_low_s1  <= exp_table(exp_index);
    exp_step_s1 <= exp_step_table(exp_index) * exp_frac;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the rounding drops the fraction bits of the step
  wire [EXP_PRODUCT_WIDTH-1:0] exp_step_round = exp_step_s1 + EXP_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    math_exp_int  <= exp_int_s1;
    math_exp_mant <= exp_low_s1 + {{EXP_INDEX_WIDTH + 1{1'b0}}, exp_step_round[EXP_INTERP_WIDTH+:EXP_STEP_WIDTH]};
  end

endmodule
