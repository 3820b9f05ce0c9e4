module tb_iter_budget;

  parameter ENGINES = 8;
  parameter MAX_K = 6144;
  parameter LLR_WIDTH = 6;

  `include "erh_defs.vh"
  `include "erh_blocksize.vh"

  localparam E = ENGINES;
  localparam W = LLR_WIDTH;
  localparam LANE_MAX = MAX_K / ENGINES;
  localparam ADDR_WIDTH = $clog2(LANE_MAX);
  localparam LLR_MAX = (1 << (W - 1)) - 1;
  localparam WATCHDOG_CYCLES = 400000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = ~clk;

  reg  [           4:0] cfg_ext_scale;
  reg  [           4:0] cfg_iter_cap;
  reg                   cfg_iter_stop;
  wire [     12*16-1:0] cfg_modcod_thresh = '0;
  wire [      16*5-1:0] cfg_margin_table = {16{5'd16}};
  reg                   llr_full_valid;
  reg  [           1:0] llr_full_bank;
  reg  [          65:0] llr_full_desc;
  wire                  iter_take;
  wire [           1:0] iter_rd_bank;
  wire [ADDR_WIDTH-1:0] iter_rd_sys_addr;
  wire [ADDR_WIDTH-1:0] iter_rd_par_addr;
  reg  [       E*W-1:0] llr_rd_sys;
  reg  [       E*W-1:0] llr_rd_par1;
  reg  [       E*W-1:0] llr_rd_par2;
  reg  [      12*W-1:0] llr_tail;
  wire                  iter_release;
  wire [           1:0] iter_release_bank;
  reg                   out_hd_ready;
  wire                  iter_hd_valid;
  wire [ADDR_WIDTH-1:0] iter_hd_addr;
  wire [         E-1:0] iter_hd_bits;
  wire                  iter_hd_last;
  wire [          65:0] iter_hd_desc;
  wire [           7:0] iter_hd_iterations;
  wire                  iter_busy;

  erh_iter #(
      .ENGINES  (ENGINES),
      .MAX_K    (MAX_K),
      .LLR_WIDTH(LLR_WIDTH)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_mode         (1'b0),
      .cfg_ext_scale     (cfg_ext_scale),
      .cfg_iter_cap      (cfg_iter_cap),
      .cfg_iter_stop     (cfg_iter_stop),
      .cfg_modcod_thresh (cfg_modcod_thresh),
      .cfg_margin_table  (cfg_margin_table),
      .llr_full_valid    (llr_full_valid),
      .llr_full_bank     (llr_full_bank),
      .llr_full_desc     (llr_full_desc),
      .iter_take         (iter_take),
      .iter_rd_bank      (iter_rd_bank),
      .iter_rd_sys_addr  (iter_rd_sys_addr),
      .iter_rd_par_addr  (iter_rd_par_addr),
      .llr_rd_sys        (llr_rd_sys),
      .llr_rd_par1       (llr_rd_par1),
      .llr_rd_par2       (llr_rd_par2),
      .llr_tail          (llr_tail),
      .iter_release      (iter_release),
      .iter_release_bank (iter_release_bank),
      .out_hd_ready      (out_hd_ready),
      .iter_hd_valid     (iter_hd_valid),
      .iter_hd_addr      (iter_hd_addr),
      .iter_hd_bits      (iter_hd_bits),
      .iter_hd_last      (iter_hd_last),
      .iter_hd_desc      (iter_hd_desc),
      .iter_hd_iterations(iter_hd_iterations),
      .iter_busy         (iter_busy)
  );

  // block under test
  integer block_k;
  integer lane_length;
  integer llr_sys     [0:MAX_K-1];
  integer llr_par1    [0:MAX_K-1];
  integer llr_par2    [0:MAX_K-1];
  integer truth       [0:MAX_K-1];
  integer decoded     [0:MAX_K-1];
  integer tail        [     0:11];

  integer cycle = 0;
  integer errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic finish_failed(input string message);
    $display("TEST FAILED");
    $error("%s", message);
    $finish;
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    finish_failed($sformatf("watchdog expired after %0d cycles", cycle));
  end

  // bank read port, one clock of latency
  always @(posedge clk) begin
    for (int i = 0; i < E; i++) begin
      llr_rd_sys[i*W+:W]  <= W'(llr_sys[i*lane_length+iter_rd_sys_addr]);
      llr_rd_par1[i*W+:W] <= W'(llr_par1[i*lane_length+iter_rd_par_addr]);
      llr_rd_par2[i*W+:W] <= W'(llr_par2[i*lane_length+iter_rd_par_addr]);
    end
  end

  // The channel draws from its own generator, so that every simulator sees the same block.
  longint unsigned noise_state = 64'h9e3779b97f4a7c15;

  function automatic int unsigned noise_next();
    noise_state ^= noise_state << 13;
    noise_state ^= noise_state >> 7;
    noise_state ^= noise_state << 17;
    return noise_state[31:0];
  endfunction

  // a few per mille of the systematic and parity signs are flipped
  function automatic integer channel(input integer bit_value, input integer flip_per_mille);
    integer magnitude;
    magnitude = 1 + (noise_next() % LLR_MAX);
    if ((noise_next() % 1000) < flip_per_mille) magnitude = -magnitude;
    channel = bit_value ? -magnitude : magnitude;
  endfunction

  task automatic make_block(input integer size_index, input integer flip_per_mille);
    integer state;
    integer feedback;
    integer r1;
    integer r2;
    integer r3;
    integer f1;
    integer f2;
    integer permuted;
    longint product;
    block_k = erh_size_k(size_index[4:0]);
    f1 = erh_size_f1(size_index[4:0]);
    f2 = erh_size_f2(size_index[4:0]);
    lane_length = block_k / E;
    for (int k = 0; k < block_k; k++) truth[k] = noise_next() % 2;

    // two constituent encoders, the second on the interleaved block
    for (int encoder = 0; encoder < 2; encoder++) begin
      state = 0;
      for (int k = 0; k < block_k; k++) begin
        product = (longint'(f1) * k + longint'(f2) * k * k) % block_k;
        permuted = int'(product);
        r1 = (state >> 2) & 1;
        r2 = (state >> 1) & 1;
        r3 = state & 1;
        feedback = (encoder == 0 ? truth[k] : truth[permuted]) ^ r2 ^ r3;
        if (encoder == 0) begin
          llr_sys[k]  = channel(truth[k], flip_per_mille);
          llr_par1[k] = channel(feedback ^ r1 ^ r3, flip_per_mille);
        end else begin
          llr_par2[k] = channel(feedback ^ r1 ^ r3, flip_per_mille);
        end
        state = (feedback << 2) | (r1 << 1) | r2;
      end
      for (int step = 0; step < 3; step++) begin
        r1 = (state >> 2) & 1;
        r2 = (state >> 1) & 1;
        r3 = state & 1;
        tail[6*encoder+2*step] = channel(r2 ^ r3, 0);
        tail[6*encoder+2*step+1] = channel(r1 ^ r3, 0);
        state = (r1 << 1) | r2;
      end
    end
    for (int j = 0; j < 12; j++) llr_tail[j*W+:W] = W'(tail[j]);
  endtask

  // half-iteration lengths, from the start to the last write-back
  integer half_start;
  reg     half_running = 1'b0;

  always @(posedge clk) begin
    if (rst_n && dut.iter_half_go) begin
      half_start   = cycle;
      half_running = 1'b1;
    end else if (rst_n && half_running && dut.iter_wb_done) begin
      half_running = 1'b0;
      $display("half-iteration %0d (%s): L + %0d cycles", dut.iter_half,
               dut.iter_interleaved ? "interleaved" : "natural", cycle - half_start - lane_length);
    end
  end

  // hand-over monitor
  integer        words;
  integer        copy_start;
  reg            copy_running;
  reg            last_seen;
  reg     [65:0] desc_seen;
  integer        iterations_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (copy_running && !iter_hd_valid && !last_seen) begin
        finish_failed("hand-over stalled");
      end
      if (iter_hd_valid) begin
        if (!copy_running && !out_hd_ready)
          finish_failed("copy started while out_hd_ready was low");
        copy_running = 1'b1;
        if (iter_hd_addr != words[ADDR_WIDTH-1:0])
          finish_failed($sformatf("word %0d has address %0d", words, iter_hd_addr));
        for (int i = 0; i < E; i++) decoded[i*lane_length+words] = iter_hd_bits[i];
        words = words + 1;
        if (iter_hd_last) begin
          last_seen = 1'b1;
          copy_running = 1'b0;
          desc_seen = iter_hd_desc;
          iterations_seen = iter_hd_iterations;
        end
      end
    end
  end

  integer size_index;
  integer cap;
  integer scale;
  integer budget;
  integer flips;
  integer stop;
  integer blocks;
  integer take_cycle;
  integer release_cycle;
  integer bit_errors;

  initial begin
    if (!$value$plusargs("size=%d", size_index)) size_index = 31;
    if (!$value$plusargs("cap=%d", cap)) cap = 8;
    if (!$value$plusargs("scale=%d", scale)) scale = 12;
    if (!$value$plusargs("budget=%d", budget)) budget = 0;
    if (!$value$plusargs("flips=%d", flips)) flips = 30;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 2;
    if (!$value$plusargs("stop=%d", stop)) stop = 0;
    if (erh_size_k(size_index[4:0]) > MAX_K) finish_failed("block size above MAX_K");
    cfg_ext_scale = scale[4:0];
    cfg_iter_cap = cap[4:0];
    cfg_iter_stop = stop != 0;
    llr_full_valid = 1'b0;
    llr_full_bank = 2'd0;
    llr_full_desc = '0;
    out_hd_ready = 1'b0;
    llr_tail = '0;
    lane_length = 1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int block = 0; block < blocks; block++) begin
      make_block(size_index, flips);
      words = 0;
      copy_running = 1'b0;
      last_seen = 1'b0;
      @(negedge clk);
      llr_full_valid = 1'b1;
      llr_full_bank = 2'(block + 1);
      llr_full_desc = {noise_next(), noise_next(), noise_next()};
      llr_full_desc[ERH_DESC_SIZE_LSB+:ERH_SIZE_WIDTH] = size_index[4:0];
      @(posedge clk);
      while (!iter_take) @(posedge clk);
      take_cycle = cycle;
      @(negedge clk);
      llr_full_valid = 1'b0;

      // the output side is ready from the start on the first block and late on later ones
      if (block == 0) begin
        out_hd_ready = 1'b1;
      end else begin
        out_hd_ready = 1'b0;
        wait (dut.iter_state == dut.STATE_COPY_WAIT);
        repeat (37) @(negedge clk);
        out_hd_ready = 1'b1;
      end
      while (!iter_release) @(posedge clk);
      release_cycle = cycle;
      @(negedge clk);
      out_hd_ready = 1'b0;
      if (iter_release_bank != 2'(block + 1)) finish_failed("released the wrong bank");
      if (!last_seen || words != lane_length)
        finish_failed($sformatf("%0d hand-over words for L = %0d", words, lane_length));
      if (desc_seen != llr_full_desc) finish_failed("descriptor changed on its way through");
      if (iterations_seen != 2 * cap)
        finish_failed($sformatf("reported %0d half-iterations", iterations_seen));
      bit_errors = 0;
      for (int k = 0; k < block_k; k++) bit_errors += (decoded[k] != truth[k]);
      $display("block %0d: K = %0d, %0d iterations, take to release %0d cycles, %0d bit errors",
               block, block_k, cap, release_cycle - take_cycle, bit_errors);
      if (bit_errors != 0)
        finish_failed($sformatf("%0d bit errors against the payload", bit_errors));
      if (block == 0 && budget > 0 && release_cycle - take_cycle >= budget) begin
        finish_failed($sformatf("%0d cycles, budget %0d", release_cycle - take_cycle, budget));
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
