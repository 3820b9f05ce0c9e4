// modcod table
// include inside a module body after erh_defs.vh and erh_air.vh

// constant lookups, left out of coverage like the generated tables
/* verilator coverage_off */
function erh_modcod_valid;
  input [3:0] modcod;
  begin
    erh_modcod_valid = (modcod < ERH_MODCOD_COUNT);
  end
endfunction

function [1:0] erh_modcod_const;
  input [3:0] modcod;
  begin
    case (modcod)
      4'd0, 4'd1, 4'd2, 4'd3, 4'd4: erh_modcod_const = ERH_CONST_QPSK;
      4'd5, 4'd6, 4'd7, 4'd8: erh_modcod_const = ERH_CONST_8PSK;
      default: erh_modcod_const = ERH_CONST_16APSK;
    endcase
  end
endfunction

function [2:0] erh_modcod_bits;
  input [3:0] modcod;
  begin
    case (modcod)
      4'd0, 4'd1, 4'd2, 4'd3, 4'd4: erh_modcod_bits = 3'd2;
      4'd5, 4'd6, 4'd7, 4'd8: erh_modcod_bits = 3'd3;
      default: erh_modcod_bits = 3'd4;
    endcase
  end
endfunction

function [2:0] erh_modcod_rate;
  input [3:0] modcod;
  begin
    case (modcod)
      4'd0: erh_modcod_rate = ERH_RATE_1_3;
      4'd1: erh_modcod_rate = ERH_RATE_1_2;
      4'd2: erh_modcod_rate = ERH_RATE_2_3;
      4'd3: erh_modcod_rate = ERH_RATE_3_4;
      4'd4: erh_modcod_rate = ERH_RATE_4_5;
      4'd5: erh_modcod_rate = ERH_RATE_1_2;
      4'd6: erh_modcod_rate = ERH_RATE_2_3;
      4'd7: erh_modcod_rate = ERH_RATE_3_4;
      4'd8: erh_modcod_rate = ERH_RATE_4_5;
      4'd9: erh_modcod_rate = ERH_RATE_2_3;
      4'd10: erh_modcod_rate = ERH_RATE_3_4;
      default: erh_modcod_rate = ERH_RATE_4_5;
    endcase
  end
endfunction
/* verilator coverage_on */
