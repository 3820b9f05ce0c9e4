module tb_llrbuf #(
    parameter int ENGINES = 8,
    parameter int MAX_K = 6144,
    parameter int LLR_WIDTH = 6
);

  /* verilator lint_off UNUSEDPARAM */
  `include "erh_blocksize.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int W = LLR_WIDTH;
  localparam int ADDR_WIDTH = $clog2(MAX_K / ENGINES);
  localparam int LLR_MAX = (1 << (W - 1)) - 1;
  localparam int WATCHDOG_CYCLES = 3_000_000;

  // bank state codes
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FILLING = 2'd1;
  localparam logic [1:0] FULL = 2'd2;
  localparam logic [1:0] DECODING = 2'd3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic sync_bank_req = 1'b0;
  logic llr_bank_ack;
  logic llr_bank_ok;
  logic [1:0] llr_bank_id;
  logic demap_llr_valid = 1'b0;
  logic [4*W-1:0] demap_llr_data = '0;
  logic [2:0] demap_llr_count = '0;
  logic demap_llr_first = 1'b0;
  logic demap_llr_last = 1'b0;
  logic demap_llr_abort = 1'b0;
  logic [65:0] demap_desc = '0;
  logic llr_res_valid;
  logic [5:0] llr_res_slot;
  logic llr_res_truncated;
  logic llr_full_valid;
  logic [1:0] llr_full_bank;
  logic [65:0] llr_full_desc;
  logic iter_take = 1'b0;
  logic [1:0] iter_rd_bank = '0;
  logic [ADDR_WIDTH-1:0] iter_rd_sys_addr = '0;
  logic [ADDR_WIDTH-1:0] iter_rd_par_addr = '0;
  logic [ENGINES*W-1:0] llr_rd_sys;
  logic [ENGINES*W-1:0] llr_rd_par1;
  logic [ENGINES*W-1:0] llr_rd_par2;
  logic [12*W-1:0] llr_tail;
  logic iter_release = 1'b0;
  logic [1:0] iter_release_bank = '0;
  logic [5:0] llr_bank_state;

  always #1 clk = ~clk;

  erh_llrbuf #(
      .ENGINES  (ENGINES),
      .MAX_K    (MAX_K),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_llrbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .sync_bank_req    (sync_bank_req),
      .llr_bank_ack     (llr_bank_ack),
      .llr_bank_ok      (llr_bank_ok),
      .llr_bank_id      (llr_bank_id),
      .demap_llr_valid  (demap_llr_valid),
      .demap_llr_data   (demap_llr_data),
      .demap_llr_count  (demap_llr_count),
      .demap_llr_first  (demap_llr_first),
      .demap_llr_last   (demap_llr_last),
      .demap_llr_abort  (demap_llr_abort),
      .demap_desc       (demap_desc),
      .llr_res_valid    (llr_res_valid),
      .llr_res_slot     (llr_res_slot),
      .llr_res_truncated(llr_res_truncated),
      .llr_full_valid   (llr_full_valid),
      .llr_full_bank    (llr_full_bank),
      .llr_full_desc    (llr_full_desc),
      .iter_take        (iter_take),
      .iter_rd_bank     (iter_rd_bank),
      .iter_rd_sys_addr (iter_rd_sys_addr),
      .iter_rd_par_addr (iter_rd_par_addr),
      .llr_rd_sys       (llr_rd_sys),
      .llr_rd_par1      (llr_rd_par1),
      .llr_rd_par2      (llr_rd_par2),
      .llr_tail         (llr_tail),
      .iter_release     (iter_release),
      .iter_release_bank(iter_release_bank),
      .llr_bank_state   (llr_bank_state)
  );

  // MODCOD table of the air interface: puncturing period and bits per symbol
  function automatic int period_of(input int modcod);
    case (modcod)
      0: return 1;
      1, 5: return 2;
      2, 6, 9: return 4;
      3, 7, 10: return 6;
      default: return 8;
    endcase
  endfunction

  function automatic int bits_of(input int modcod);
    if (modcod <= 4) return 2;
    if (modcod <= 8) return 3;
    return 4;
  endfunction

  function automatic int random_llr();
    int magnitude;
    magnitude = $urandom_range(1, LLR_MAX);
    return ($urandom_range(0, 1) != 0) ? -magnitude : magnitude;
  endfunction

  class burst_c;
    int modcod;
    int size;
    int k;
    int lane_len;
    int bank;
    int slot;
    int bits;
    int symbols;
    int sys[];
    int par1[];
    int par2[];
    int tail[12];
    int stream[];
    logic [65:0] desc_early;
    logic [65:0] desc_last;

    // coded-bit order: u, kept z1, kept z2 per position, then the tail, then padding
    function new(int modcod_in, int size_in, int bank_in, int slot_in);
      int period;
      int count;
      logic [15:0] esn0;
      modcod = modcod_in;
      size = size_in;
      bank = bank_in;
      slot = slot_in;
      k = int'(erh_size_k(size[4:0]));
      lane_len = k / ENGINES;
      bits = bits_of(modcod);
      period = period_of(modcod);
      sys = new[k];
      par1 = new[k];
      par2 = new[k];
      stream = new[3 * k + 12 + 4];
      count = 0;
      for (int position = 0; position < k; position++) begin
        sys[position]   = random_llr();
        stream[count++] = sys[position];
        par1[position]  = 0;
        par2[position]  = 0;
        if (position % period == 0) begin
          par1[position]  = random_llr();
          stream[count++] = par1[position];
        end
        if (position % period == period / 2) begin
          par2[position]  = random_llr();
          stream[count++] = par2[position];
        end
      end
      for (int index = 0; index < 12; index++) begin
        tail[index] = random_llr();
        stream[count++] = tail[index];
      end
      while (count % bits != 0) stream[count++] = random_llr();
      symbols = count / bits;
      esn0 = 16'($urandom());
      desc_early = {
        1'b0, esn0, 16'($urandom()), 16'($urandom()), 2'(bank), 5'(size), 4'(modcod), 6'(slot)
      };
      desc_last = desc_early;
      desc_last[64:49] = esn0 ^ 16'h5a5a;
      desc_last[65] = 1'b1;
    endfunction
  endclass

  // bench model of the bank states
  logic [1:0] model_state[3] = '{FREE, FREE, FREE};
  int error_count = 0;
  longint cycle_count = 0;

  task automatic fail(input string message);
    error_count++;
    $display("TEST FAILED");
    $error("%s", message);
    $finish;
  endtask

  function automatic int lowest_free();
    for (int bank = 0; bank < 3; bank++) begin
      if (model_state[bank] == FREE) return bank;
    end
    return -1;
  endfunction

  task automatic check_states(input string where);
    for (int bank = 0; bank < 3; bank++) begin
      if (llr_bank_state[bank*2+:2] !== model_state[bank]) begin
        fail($sformatf(
             "%s: bank %0d state %0d, expected %0d",
             where,
             bank,
             llr_bank_state[bank*2+:2],
             model_state[bank]
             ));
      end
    end
  endtask

  // results seen on the plan side
  typedef struct {
    int slot;
    int truncated;
  } result_t;
  result_t results[$];

  always @(negedge clk) begin
    cycle_count++;
    if (rst_n && llr_res_valid) begin
      results.push_back('{slot: int'(llr_res_slot), truncated: int'(llr_res_truncated)});
    end
    if (cycle_count > longint'(WATCHDOG_CYCLES)) fail("watchdog expired");
  end

  task automatic expect_result(input int slot, input int truncated);
    int waited;
    waited = 0;
    while (results.size() == 0) begin
      @(negedge clk);
      if (++waited > 100) fail($sformatf("no result for slot %0d", slot));
    end
    if (results[0].slot != slot || results[0].truncated != truncated) begin
      fail($sformatf(
           "result slot %0d truncated %0d, expected slot %0d truncated %0d",
           results[0].slot,
           results[0].truncated,
           slot,
           truncated
           ));
    end
    void'(results.pop_front());
  endtask

  // synchronizer side
  task automatic request_bank(output int bank);
    int expected;
    expected = lowest_free();
    sync_bank_req = 1'b1;
    @(negedge clk);
    sync_bank_req = 1'b0;
    if (llr_bank_ack !== 1'b1) fail("no ack one clock after the request");
    if (expected < 0) begin
      if (llr_bank_ok !== 1'b0) fail("bank granted with every bank in use");
      bank = -1;
    end else begin
      if (llr_bank_ok !== 1'b1) fail($sformatf("no bank granted, bank %0d is FREE", expected));
      if (int'(llr_bank_id) != expected)
        fail($sformatf("bank %0d granted, lowest FREE is %0d", llr_bank_id, expected));
      if (llr_bank_state[expected*2+:2] !== FILLING)
        fail("granted bank is not FILLING with the ack");
      model_state[expected] = FILLING;
      bank = expected;
    end
    @(negedge clk);
    if (llr_bank_ack !== 1'b0) fail("ack longer than one clock");
  endtask

  // demapper side, one symbol every four clocks or more
  task automatic send_symbols(input burst_c burst, input int first_symbol, input int last_symbol,
                              input int gap_percent);
    for (int symbol = first_symbol; symbol < last_symbol; symbol++) begin
      logic [4*W-1:0] data;
      for (int bit_index = 0; bit_index < 4; bit_index++) begin
        if (bit_index < burst.bits)
          data[bit_index*W+:W] = W'(burst.stream[symbol*burst.bits+bit_index]);
        else data[bit_index*W+:W] = W'($urandom());
      end
      demap_llr_valid = 1'b1;
      demap_llr_data = data;
      demap_llr_count = 3'(burst.bits);
      demap_llr_first = (symbol == 0);
      demap_llr_last = (symbol == burst.symbols - 1);
      demap_desc = demap_llr_last ? burst.desc_last : burst.desc_early;
      @(negedge clk);
      demap_llr_valid = 1'b0;
      demap_llr_first = 1'b0;
      demap_llr_last  = 1'b0;
      demap_llr_data  = '0;
      repeat (3) @(negedge clk);
      while ($urandom_range(0, 99) < gap_percent) @(negedge clk);
    end
  endtask

  task automatic send_burst(input burst_c burst, input int gap_percent);
    send_symbols(burst, 0, burst.symbols, gap_percent);
  endtask

  task automatic abort_burst(input burst_c burst);
    demap_desc = burst.desc_early;
    demap_llr_abort = 1'b1;
    @(negedge clk);
    demap_llr_abort = 1'b0;
  endtask

  // decoder side
  task automatic take_bank(input burst_c burst);
    int waited;
    waited = 0;
    while (llr_full_valid !== 1'b1) begin
      @(negedge clk);
      if (++waited > 100) fail("no FULL bank presented");
    end
    if (int'(llr_full_bank) != burst.bank)
      fail($sformatf("bank %0d presented, bank %0d filled first", llr_full_bank, burst.bank));
    if (llr_full_desc !== burst.desc_last) fail("descriptor is not the one of the last symbol");
    iter_take = 1'b1;
    @(negedge clk);
    iter_take = 1'b0;
    model_state[burst.bank] = DECODING;
    if (llr_bank_state[burst.bank*2+:2] !== DECODING) fail("taken bank is not DECODING");
  endtask

  task automatic read_bank(input burst_c burst);
    int lane_len;
    lane_len = burst.lane_len;
    for (int addr = 0; addr <= lane_len; addr++) begin
      if (addr > 0) begin
        int sys_addr;
        int par_addr;
        sys_addr = addr - 1;
        par_addr = lane_len - addr;
        for (int lane = 0; lane < ENGINES; lane++) begin
          int sys_position;
          int par_position;
          sys_position = lane * lane_len + sys_addr;
          par_position = lane * lane_len + par_addr;
          if (llr_rd_sys[lane*W+:W] !== W'(burst.sys[sys_position])) begin
            fail($sformatf(
                 "K=%0d modcod %0d: systematic at %0d is %0d, expected %0d",
                 burst.k,
                 burst.modcod,
                 sys_position,
                 $signed(
                     llr_rd_sys[lane*W+:W]
                 ),
                 burst.sys[sys_position]
                 ));
          end
          if (llr_rd_par1[lane*W+:W] !== W'(burst.par1[par_position])) begin
            fail($sformatf(
                 "K=%0d modcod %0d: parity 1 at %0d is %0d, expected %0d",
                 burst.k,
                 burst.modcod,
                 par_position,
                 $signed(
                     llr_rd_par1[lane*W+:W]
                 ),
                 burst.par1[par_position]
                 ));
          end
          if (llr_rd_par2[lane*W+:W] !== W'(burst.par2[par_position])) begin
            fail($sformatf(
                 "K=%0d modcod %0d: parity 2 at %0d is %0d, expected %0d",
                 burst.k,
                 burst.modcod,
                 par_position,
                 $signed(
                     llr_rd_par2[lane*W+:W]
                 ),
                 burst.par2[par_position]
                 ));
          end
        end
        for (int index = 0; index < 12; index++) begin
          if (llr_tail[index*W+:W] !== W'(burst.tail[index])) begin
            fail($sformatf(
                 "K=%0d modcod %0d: tail %0d is %0d, expected %0d",
                 burst.k,
                 burst.modcod,
                 index,
                 $signed(
                     llr_tail[index*W+:W]
                 ),
                 burst.tail[index]
                 ));
          end
        end
      end
      if (addr < lane_len) begin
        iter_rd_bank = 2'(burst.bank);
        iter_rd_sys_addr = ADDR_WIDTH'(addr);
        iter_rd_par_addr = ADDR_WIDTH'(lane_len - 1 - addr);
        @(negedge clk);
      end
    end
  endtask

  task automatic release_bank(input burst_c burst);
    iter_release = 1'b1;
    iter_release_bank = 2'(burst.bank);
    @(negedge clk);
    iter_release = 1'b0;
    model_state[burst.bank] = FREE;
    if (llr_bank_state[burst.bank*2+:2] !== FREE) fail("released bank is not FREE");
  endtask

  task automatic finish_fill(input burst_c burst);
    expect_result(burst.slot, 0);
    model_state[burst.bank] = FULL;
  endtask

  task automatic decode(input burst_c burst);
    take_bank(burst);
    read_bank(burst);
    release_bank(burst);
  endtask

  // one MODCOD per rate first, then the others
  localparam int RATE_MODCODS[5] = '{0, 5, 9, 3, 11};
  localparam int MORE_MODCODS[7] = '{1, 2, 4, 6, 7, 8, 10};

  // sizes of this build
  int sizes[$];
  int next_slot = 0;

  function automatic burst_c new_burst(input int modcod, input int size, input int bank);
    burst_c burst;
    burst = new(modcod, size, bank, next_slot);
    next_slot = (next_slot + 1) % 64;
    return burst;
  endfunction

  initial begin
    int bank;
    int checked_bursts;
    burst_c first_burst;
    burst_c second_burst;
    burst_c third_burst;
    burst_c fourth_burst;

    checked_bursts = 0;
    for (int size = 0; size < 32; size++) begin
      if (int'(erh_size_k(size[4:0])) <= MAX_K) sizes.push_back(size);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check_states("after reset");
    if (llr_full_valid !== 1'b0) fail("FULL bank presented after reset");

    // every rate at the smallest, a middle and the largest size of the build
    for (int rate = 0; rate < 5; rate++) begin
      int chosen[3];
      chosen[0] = sizes[0];
      chosen[1] = sizes[sizes.size()/2+rate];
      chosen[2] = sizes[sizes.size()-1];
      for (int pick = 0; pick < 3; pick++) begin
        request_bank(bank);
        first_burst = new_burst(RATE_MODCODS[rate], chosen[pick], bank);
        send_burst(first_burst, (pick == 1) ? 40 : 0);
        finish_fill(first_burst);
        check_states("after a fill");
        decode(first_burst);
        check_states("after a release");
        checked_bursts++;
      end
    end

    // remaining MODCODs, with a decode overlapping the next fill
    request_bank(bank);
    first_burst = new_burst(MORE_MODCODS[0], sizes[1], bank);
    send_burst(first_burst, 0);
    finish_fill(first_burst);
    for (int index = 1; index < 7; index++) begin
      request_bank(bank);
      second_burst = new_burst(MORE_MODCODS[index], sizes[(index*5)%sizes.size()], bank);
      fork
        decode(first_burst);
        send_burst(second_burst, 10);
      join
      finish_fill(second_burst);
      first_burst = second_burst;
      checked_bursts++;
    end
    decode(first_burst);
    checked_bursts++;
    check_states("after overlapped decoding");

    // the next bank is granted while the previous burst is still arriving
    request_bank(bank);
    first_burst = new_burst(10, sizes[2], bank);
    send_symbols(first_burst, 0, first_burst.symbols / 2, 0);
    request_bank(bank);
    second_burst = new_burst(7, sizes[3], bank);
    send_symbols(first_burst, first_burst.symbols / 2, first_burst.symbols, 0);
    finish_fill(first_burst);
    send_burst(second_burst, 0);
    finish_fill(second_burst);
    check_states("after an early grant");

    // all three in use, then none to give, then fill order 1, 2, 0
    request_bank(bank);
    third_burst = new_burst(4, sizes[0], bank);
    send_burst(third_burst, 0);
    finish_fill(third_burst);
    request_bank(bank);
    if (bank != -1) fail("fourth request was granted");
    check_states("with every bank FULL");
    decode(first_burst);
    request_bank(bank);
    fourth_burst = new_burst(9, sizes[4], bank);
    send_burst(fourth_burst, 0);
    finish_fill(fourth_burst);
    if (fourth_burst.bank != 0) fail("the released bank 0 was not the one refilled");
    take_bank(second_burst);
    take_bank(third_burst);
    release_bank(third_burst);
    check_states("with two banks taken and one returned");
    read_bank(second_burst);
    release_bank(second_burst);
    decode(fourth_burst);
    checked_bursts += 3;
    check_states("after fill order");

    // abort in the middle of a burst and before its first payload symbol
    request_bank(bank);
    first_burst = new_burst(11, sizes[5], bank);
    send_symbols(first_burst, 0, first_burst.symbols / 3, 0);
    abort_burst(first_burst);
    expect_result(first_burst.slot, 1);
    model_state[first_burst.bank] = FREE;
    check_states("after an abort in the payload");
    request_bank(bank);
    second_burst = new_burst(2, sizes[6], bank);
    repeat (5) @(negedge clk);
    abort_burst(second_burst);
    expect_result(second_burst.slot, 1);
    model_state[second_burst.bank] = FREE;
    check_states("after an abort before the payload");
    request_bank(bank);
    third_burst = new_burst(11, sizes[5], bank);
    send_burst(third_burst, 0);
    finish_fill(third_burst);
    decode(third_burst);
    checked_bursts++;

    // an abort of the next burst in every clock around the end of the previous one
    for (int offset = 1; offset <= 10; offset++) begin
      request_bank(bank);
      first_burst = new_burst(9, sizes[0], bank);
      request_bank(bank);
      second_burst = new_burst(0, sizes[0], bank);
      send_symbols(first_burst, 0, first_burst.symbols - 1, 0);
      fork
        send_symbols(first_burst, first_burst.symbols - 1, first_burst.symbols, 0);
        begin
          repeat (offset) @(negedge clk);
          abort_burst(second_burst);
        end
      join
      repeat (10) @(negedge clk);
      if (results.size() != 2)
        fail($sformatf("abort at offset %0d: %0d results", offset, results.size()));
      if (results[0].truncated == 1) begin
        result_t swapped;
        swapped = results[0];
        results[0] = results[1];
        results[1] = swapped;
      end
      expect_result(first_burst.slot, 0);
      expect_result(second_burst.slot, 1);
      model_state[first_burst.bank]  = FULL;
      model_state[second_burst.bank] = FREE;
      check_states("after an abort next to a fill");
      decode(first_burst);
      checked_bursts++;
    end

    repeat (10) @(negedge clk);
    if (results.size() != 0) fail("unexpected extra result");
    check_states("at the end");
    $display("bursts read back %0d", checked_bursts);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
