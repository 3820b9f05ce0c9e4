module tb_qpp #(
    parameter int ENGINES = 8,
    parameter int MAX_K   = 6144
);

  `include "erh_blocksize.vh"

  localparam int LATENCY = 12;
  localparam int ADDR_WIDTH = $clog2(MAX_K / ENGINES);
  localparam int BANK_WIDTH = $clog2(ENGINES);
  localparam int L_MAX = MAX_K / ENGINES;
  localparam int DATA_WIDTH = 16;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic qpp_start = 1'b0;
  logic [4:0] qpp_size = '0;
  logic qpp_step = 1'b0;
  logic qpp_valid;
  logic [ADDR_WIDTH-1:0] qpp_addr;
  logic [ENGINES*BANK_WIDTH-1:0] qpp_lane_bank;

  logic [ENGINES*DATA_WIDTH-1:0] net_in = '0;
  logic [ENGINES*DATA_WIDTH-1:0] net_forward;
  logic [ENGINES*DATA_WIDTH-1:0] net_back;
  logic [ENGINES*BANK_WIDTH-1:0] net_sel_delayed = '0;

  always #1 clk = ~clk;

  erh_qpp #(
      .ENGINES(ENGINES),
      .MAX_K  (MAX_K)
  ) u_qpp (
      .clk          (clk),
      .rst_n        (rst_n),
      .qpp_start    (qpp_start),
      .qpp_size     (qpp_size),
      .qpp_step     (qpp_step),
      .qpp_valid    (qpp_valid),
      .qpp_addr     (qpp_addr),
      .qpp_lane_bank(qpp_lane_bank)
  );

  erh_qpp_net #(
      .ENGINES(ENGINES),
      .WIDTH  (DATA_WIDTH),
      .INVERSE(0)
  ) u_forward (
      .clk    (clk),
      .rst_n  (rst_n),
      .net_in (net_in),
      .net_sel(qpp_lane_bank),
      .net_out(net_forward)
  );

  erh_qpp_net #(
      .ENGINES(ENGINES),
      .WIDTH  (DATA_WIDTH),
      .INVERSE(1)
  ) u_inverse (
      .clk    (clk),
      .rst_n  (rst_n),
      .net_in (net_forward),
      .net_sel(net_sel_delayed),
      .net_out(net_back)
  );

  // reference permutation, straight from pi(x) = (f1 x + f2 x^2) mod K
  function automatic longint reference_pi(input int size, input longint x);
    longint k;
    longint f1;
    longint f2;
    k  = longint'(erh_size_k(size[4:0]));
    f1 = longint'(erh_size_f1(size[4:0]));
    f2 = longint'(erh_size_f2(size[4:0]));
    return (f1 * x + f2 * x * x) % k;
  endfunction

  typedef struct {
    longint due;
    int size;
    int t;
  } expect_t;

  expect_t pending[$];
  longint edge_count = 0;
  int error_count = 0;
  int checked_words = 0;
  int checked_runs = 0;
  int checked_net = 0;
  int issue_t = 0;
  int issue_size = 0;
  int cover_count[L_MAX];

  logic [ENGINES*DATA_WIDTH-1:0] in_last = '0;
  logic [ENGINES*DATA_WIDTH-1:0] in_before_last = '0;
  logic [ENGINES*BANK_WIDTH-1:0] sel_last = '0;
  int net_primed = 0;

  function automatic logic [ENGINES*DATA_WIDTH-1:0] random_lanes();
    logic [ENGINES*DATA_WIDTH-1:0] value;
    for (int lane = 0; lane < ENGINES; lane++) begin
      value[lane*DATA_WIDTH+:DATA_WIDTH] = DATA_WIDTH'($urandom());
    end
    return value;
  endfunction

  // stop at the first mismatch, the simulators differ in what $error does next
  task automatic fail(input string message);
    error_count++;
    $display("TEST FAILED");
    $error("%s", message);
    $finish;
  endtask

  // monitor
  always @(posedge clk) begin
    expect_t item;
    edge_count++;

    if (rst_n) begin
      if (qpp_start) begin
        issue_t = 0;
        issue_size = int'(qpp_size);
        pending.push_back('{due: edge_count + longint'(LATENCY), size: issue_size, t: 0});
      end else if (qpp_step) begin
        issue_t++;
        pending.push_back('{due: edge_count + longint'(LATENCY), size: issue_size, t: issue_t});
      end
    end

    if (qpp_valid) begin
      if (pending.size() == 0) begin
        fail($sformatf("valid with nothing issued at edge %0d", edge_count));
      end else begin
        item = pending.pop_front();
        if (item.due != edge_count) begin
          fail($sformatf("t=%0d arrived at edge %0d, expected %0d", item.t, edge_count, item.due));
        end
        check_word(item.size, item.t);
      end
    end else if (pending.size() != 0 && pending[0].due <= edge_count) begin
      fail($sformatf(
           "t=%0d of size %0d missing at edge %0d", pending[0].t, pending[0].size, edge_count));
      void'(pending.pop_front());
    end

    // network round trip, forward one clock and inverse one more
    if (net_primed >= 1) begin
      for (int lane = 0; lane < ENGINES; lane++) begin
        int source;
        source = int'(sel_last[lane*BANK_WIDTH+:BANK_WIDTH]);
        if (net_forward[lane*DATA_WIDTH+:DATA_WIDTH] !== in_last[source*DATA_WIDTH+:DATA_WIDTH]) begin
          fail($sformatf("forward lane %0d took the wrong source", lane));
        end
      end
    end
    if (net_primed >= 2) begin
      if (net_back !== in_before_last) begin
        fail($sformatf("inverse did not restore the lanes at edge %0d", edge_count));
      end
      checked_net++;
    end
    if (rst_n) begin
      net_primed <= (net_primed < 2) ? net_primed + 1 : 2;
    end
    in_before_last <= in_last;
    in_last <= net_in;
    sel_last <= qpp_lane_bank;
    net_sel_delayed <= qpp_lane_bank;
    net_in <= random_lanes();

    if (edge_count > longint'(WATCHDOG_CYCLES)) begin
      fail("watchdog expired");
    end
  end

  task automatic check_word(input int size, input int t);
    longint k;
    longint lane_len;
    logic [ENGINES-1:0] seen_banks;
    k = longint'(erh_size_k(size[4:0]));
    lane_len = k / longint'(ENGINES);
    seen_banks = '0;
    if (t == 0) begin
      for (int a = 0; a < L_MAX; a++) cover_count[a] = 0;
    end
    for (int lane = 0; lane < ENGINES; lane++) begin
      longint p;
      int bank;
      int got_bank;
      p = reference_pi(size, longint'(lane) * lane_len + longint'(t));
      bank = int'(p / lane_len);
      got_bank = int'(qpp_lane_bank[lane*BANK_WIDTH+:BANK_WIDTH]);
      if (longint'(qpp_addr) != p % lane_len) begin
        fail($sformatf(
             "K=%0d t=%0d lane %0d: address %0d, expected %0d", k, t, lane, qpp_addr, p % lane_len
             ));
      end
      if (got_bank != bank) begin
        fail($sformatf("K=%0d t=%0d lane %0d: bank %0d, expected %0d", k, t, lane, got_bank, bank));
      end
      if (seen_banks[got_bank]) begin
        fail($sformatf("K=%0d t=%0d: bank %0d hit twice", k, t, got_bank));
      end
      seen_banks[got_bank] = 1'b1;
    end
    if (longint'(qpp_addr) < lane_len) begin
      cover_count[qpp_addr]++;
    end
    checked_words++;
    if (longint'(t) == lane_len - 1) begin
      for (int a = 0; a < int'(lane_len); a++) begin
        if (cover_count[a] != 1) begin
          fail($sformatf("K=%0d: address %0d covered %0d times", k, a, cover_count[a]));
        end
      end
      checked_runs++;
    end
  endtask

  // one run of a size, with a step every clock or with random gaps
  task automatic run_size(input int size, input int gap_percent, input int steps);
    @(posedge clk);
    qpp_start <= 1'b1;
    qpp_size  <= size[4:0];
    qpp_step  <= ($urandom_range(0, 3) == 0);
    for (int t = 1; t <= steps; t++) begin
      @(posedge clk);
      qpp_start <= 1'b0;
      qpp_step  <= 1'b0;
      while ($urandom_range(
          0, 99
      ) < gap_percent) begin
        @(posedge clk);
      end
      qpp_step <= 1'b1;
    end
    @(posedge clk);
    qpp_start <= 1'b0;
    qpp_step  <= 1'b0;
  endtask

  task automatic drain();
    while (pending.size() != 0) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  initial begin
    int sizes_run;
    int runs_expected;
    sizes_run = 0;
    runs_expected = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int size = 0; size < 32; size++) begin
      int k;
      int lane_len;
      int other;
      k = int'(erh_size_k(size[4:0]));
      if (k == 0 || k > MAX_K || (k % ENGINES) != 0) continue;
      lane_len = k / ENGINES;
      sizes_run++;

      // back to back, then an abandoned partial run, then random gaps
      run_size(size, 0, lane_len - 1);
      runs_expected++;
      other = (size + 7) % 32;
      if (int'(erh_size_k(other[4:0])) > MAX_K) other = size;
      run_size(other, 20, LATENCY + $urandom_range(0, 8));
      run_size(size, 30, lane_len - 1);
      runs_expected++;
    end
    drain();

    // restarts while the previous run is still in flight
    for (int size = 0; size < 32; size++) begin
      int k;
      k = int'(erh_size_k(size[4:0]));
      if (k == 0 || k > MAX_K || (k % ENGINES) != 0) continue;
      run_size(size, 0, k / ENGINES - 1);
      runs_expected++;
    end
    drain();

    if (sizes_run == 0) fail("no block size fits this build");
    if (checked_runs != runs_expected)
      fail($sformatf("%0d complete runs checked, %0d expected", checked_runs, runs_expected));
    if (checked_net == 0) fail("network never checked");
    $display("sizes %0d, runs %0d, words %0d, network words %0d", sizes_run, checked_runs,
             checked_words, checked_net);
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
