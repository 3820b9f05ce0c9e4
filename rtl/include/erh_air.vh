// unique word, pilots, crc and puncturing
// include inside a module body

// bit 2n is the I bit and bit 2n+1 the Q bit of symbol n, 0 maps to +1
localparam [127:0] ERH_UW_BITS = 128'ha93989c97b04922e7ac70ba00cbe0214;
localparam [15:0] ERH_PILOT_BITS = 16'h59bf;

// crc-24, msb first, all-ones initial value, no final inversion
localparam [23:0] ERH_CRC_POLY = 24'h864cfb;
localparam [23:0] ERH_CRC_INIT = 24'hffffff;
localparam ERH_CRC_WIDTH = 24;

// code rates
localparam ERH_RATE_WIDTH = 3;
localparam [2:0] ERH_RATE_1_3 = 3'd0;
localparam [2:0] ERH_RATE_1_2 = 3'd1;
localparam [2:0] ERH_RATE_2_3 = 3'd2;
localparam [2:0] ERH_RATE_3_4 = 3'd3;
localparam [2:0] ERH_RATE_4_5 = 3'd4;

// puncturing period in trellis positions
// parity 1 is kept at phase 0 and parity 2 at phase period/2, both kept at rate 1/3
// a constant lookup, left out of coverage like the generated tables
/* verilator coverage_off */
function [3:0] erh_punct_period;
  input [2:0] rate;
  begin
    case (rate)
      ERH_RATE_1_3: erh_punct_period = 4'd1;
      ERH_RATE_1_2: erh_punct_period = 4'd2;
      ERH_RATE_2_3: erh_punct_period = 4'd4;
      ERH_RATE_3_4: erh_punct_period = 4'd6;
      default: erh_punct_period = 4'd8;
    endcase
  end
endfunction
/* verilator coverage_on */
