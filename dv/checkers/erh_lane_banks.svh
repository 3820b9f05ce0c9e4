// lane-to-bank selections, include inside a checker with ENGINES and BANK_WIDTH

// every bank taken by exactly one lane
function automatic logic banks_distinct(input logic [ENGINES*BANK_WIDTH-1:0] banks);
  logic [ENGINES-1:0] seen;
  seen = '0;
  for (int lane = 0; lane < ENGINES; lane++) begin
    seen[banks[lane*BANK_WIDTH+:BANK_WIDTH]] = 1'b1;
  end
  return &seen;
endfunction
