module tb_decoder;

  parameter ENGINES = 8;
  parameter MAX_K = 6144;
  parameter LLR_WIDTH = 6;

  `include "erh_defs.vh"

  localparam W = LLR_WIDTH;
  localparam L_MAX = MAX_K / ENGINES;
  localparam ADDR_WIDTH = $clog2(L_MAX);
  localparam STREAM_MAX = 3 * MAX_K + 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = ~clk;

  // stimulus
  reg                       sync_bank_req;
  reg                       demap_llr_valid;
  reg  [           4*W-1:0] demap_llr_data;
  reg  [               2:0] demap_llr_count;
  reg                       demap_llr_first;
  reg                       demap_llr_last;
  reg                       demap_llr_abort;
  reg  [ERH_DESC_WIDTH-1:0] demap_desc;
  reg  [               4:0] cfg_ext_scale;
  reg  [               4:0] cfg_iter_cap;
  reg                       out_hd_ready;

  // llr buffer
  wire                      llr_bank_ack;
  wire                      llr_bank_ok;
  wire [               1:0] llr_bank_id;
  wire                      llr_res_valid;
  wire [               5:0] llr_res_slot;
  wire                      llr_res_truncated;
  wire                      llr_full_valid;
  wire [               1:0] llr_full_bank;
  wire [ERH_DESC_WIDTH-1:0] llr_full_desc;
  wire [     ENGINES*W-1:0] llr_rd_sys;
  wire [     ENGINES*W-1:0] llr_rd_par1;
  wire [     ENGINES*W-1:0] llr_rd_par2;
  wire [          12*W-1:0] llr_tail;
  wire [               5:0] llr_bank_state;

  // decoder
  wire                      iter_take;
  wire [               1:0] iter_rd_bank;
  wire [    ADDR_WIDTH-1:0] iter_rd_sys_addr;
  wire [    ADDR_WIDTH-1:0] iter_rd_par_addr;
  wire                      iter_release;
  wire [               1:0] iter_release_bank;
  wire                      iter_hd_valid;
  wire [    ADDR_WIDTH-1:0] iter_hd_addr;
  wire [       ENGINES-1:0] iter_hd_bits;
  wire                      iter_hd_last;
  wire [ERH_DESC_WIDTH-1:0] iter_hd_desc;
  wire [               7:0] iter_hd_iterations;
  wire                      iter_busy;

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

  erh_iter #(
      .ENGINES  (ENGINES),
      .MAX_K    (MAX_K),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_iter (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_mode         (1'b0),
      .cfg_ext_scale     (cfg_ext_scale),
      .cfg_iter_cap      (cfg_iter_cap),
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

  // model vectors
  integer k_bits;
  integer size_index;
  integer modcod;
  integer bits_per_symbol;
  integer symbols;
  integer ext_scale;
  integer iter_cap;
  integer half_iterations;
  integer vector_engines;
  integer vector_width;
  integer lane_length;
  integer llr_stream                     [0:STREAM_MAX-1];
  reg     expected_hd                    [     0:MAX_K-1];

  // run settings
  integer blocks;
  integer max_stall;
  integer errors = 0;
  longint cycle = 0;
  longint watchdog_limit = 64'd5_000_000;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic finish_failed(input string message);
    $display("TEST FAILED");
    $error("%s", message);
    $finish;
  endtask

  task automatic mismatch(input string message);
    errors = errors + 1;
    $display("mismatch: %s", message);
    if (errors >= 20) finish_failed("too many mismatches");
  endtask

  always @(posedge clk) begin
    if (cycle > watchdog_limit)
      finish_failed($sformatf("watchdog expired after %0d cycles", cycle));
  end

  // vector files

  task automatic read_meta(input string folder);
    integer file;
    integer status;
    integer value;
    reg [8*24-1:0] name;
    reg [8*24-1:0] text;
    file = $fopen({folder, "/meta.txt"}, "r");
    if (file == 0) finish_failed({"cannot open ", folder, "/meta.txt"});
    k_bits = -1;
    while (!$feof(
        file
    )) begin
      status = $fscanf(file, "%s %s\n", name, text);
      if (status == 2) begin
        status = $sscanf(text, "%d", value);
        if (name == "k") k_bits = value;
        else if (name == "size_index") size_index = value;
        else if (name == "modcod") modcod = value;
        else if (name == "bits_per_symbol") bits_per_symbol = value;
        else if (name == "symbols") symbols = value;
        else if (name == "ext_scale") ext_scale = value;
        else if (name == "iter_cap") iter_cap = value;
        else if (name == "half_iterations") half_iterations = value;
        else if (name == "engines") vector_engines = value;
        else if (name == "llr_width") vector_width = value;
      end
    end
    $fclose(file);
    if (k_bits < 0) finish_failed("meta.txt has no k");
    if (vector_engines != ENGINES || vector_width != LLR_WIDTH) begin
      finish_failed($sformatf(
                    "vectors are for %0d engines and width %0d, the build has %0d and %0d",
                    vector_engines,
                    vector_width,
                    ENGINES,
                    LLR_WIDTH
                    ));
    end
    if (k_bits > MAX_K) finish_failed($sformatf("K = %0d is above MAX_K", k_bits));
    if (symbols * bits_per_symbol > STREAM_MAX) finish_failed("llr stream too long");
    lane_length = k_bits / ENGINES;
  endtask

  task automatic read_values(input string path, input integer count, input bit single_bit);
    integer file;
    integer status;
    integer value;
    file = $fopen(path, "r");
    if (file == 0) finish_failed({"cannot open ", path});
    for (int n = 0; n < count; n++) begin
      status = $fscanf(file, "%d", value);
      if (status != 1) finish_failed($sformatf("%s ends after %0d values", path, n));
      if (single_bit) expected_hd[n] = value[0];
      else llr_stream[n] = value;
    end
    $fclose(file);
  endtask

  task automatic read_single(input string path, output integer value);
    integer file;
    integer status;
    file = $fopen(path, "r");
    if (file == 0) finish_failed({"cannot open ", path});
    status = $fscanf(file, "%d", value);
    if (status != 1) finish_failed({"no value in ", path});
    $fclose(file);
  endtask

  // burst descriptor, every field set so that a swap shows
  function automatic reg [ERH_DESC_WIDTH-1:0] descriptor(input integer block, input reg [1:0] bank);
    reg [ERH_DESC_WIDTH-1:0] desc;
    desc = '0;
    desc[ERH_DESC_SLOT_LSB+:6] = block[5:0];
    desc[ERH_DESC_MODCOD_LSB+:4] = modcod[3:0];
    desc[ERH_DESC_SIZE_LSB+:5] = size_index[4:0];
    desc[ERH_DESC_BANK_LSB+:2] = bank;
    desc[ERH_DESC_FREQ_LSB+:16] = 16'h1357 + block[15:0];
    desc[ERH_DESC_TIMING_LSB+:16] = 16'h2468 + 16'(block * 3);
    desc[ERH_DESC_ESN0_LSB+:16] = 16'h0a00 + 16'(block * 5);
    desc[ERH_DESC_FADE_BIT] = block[0];
    return desc;
  endfunction

  // blocks in fill order for the output checker, and every burst for the result checker
  reg     [ERH_DESC_WIDTH-1:0] sent_desc       [0:255];
  integer                      sent = 0;
  reg     [               5:0] result_slot     [0:511];
  reg                          result_truncated[0:511];
  integer                      bursts = 0;
  integer                      results = 0;
  integer                      refused = 0;
  integer                      truncated = 0;

  // llr stream, one symbol every four clocks
  task automatic send_block(input integer block, input bit truncate);
    reg [1:0] bank;
    reg [ERH_DESC_WIDTH-1:0] desc;
    integer count;
    bit granted;
    integer wait_clocks;
    granted = 0;
    while (!granted) begin
      @(negedge clk);
      sync_bank_req = 1'b1;
      @(negedge clk);
      sync_bank_req = 1'b0;
      wait_clocks   = 0;
      while (!llr_bank_ack) begin
        @(negedge clk);
        wait_clocks = wait_clocks + 1;
        if (wait_clocks > 4) finish_failed("no bank acknowledge");
      end
      granted = llr_bank_ok;
      bank = llr_bank_id;
      // a refused burst would be dropped upstream, so the same block is offered again later
      if (!granted) begin
        refused = refused + 1;
        repeat (200) @(negedge clk);
      end
    end

    desc = descriptor(bursts, bank);
    demap_desc = desc;
    result_slot[bursts] = desc[ERH_DESC_SLOT_LSB+:6];
    result_truncated[bursts] = truncate;
    bursts = bursts + 1;
    if (!truncate) begin
      sent_desc[block] = desc;
      sent = sent + 1;
    end
    count = truncate ? symbols / 2 : symbols;
    for (int s = 0; s < count; s++) begin
      @(negedge clk);
      demap_llr_valid = 1'b1;
      demap_llr_count = bits_per_symbol[2:0];
      demap_llr_first = (s == 0);
      demap_llr_last  = (s == symbols - 1);
      demap_llr_data  = '0;
      for (int j = 0; j < bits_per_symbol; j++) begin
        demap_llr_data[j*W+:W] = llr_stream[s*bits_per_symbol+j][W-1:0];
      end
      @(negedge clk);
      demap_llr_valid = 1'b0;
      demap_llr_first = 1'b0;
      demap_llr_last  = 1'b0;
      demap_llr_data  = 'x;
      repeat (2) @(negedge clk);
    end

    if (truncate) begin
      @(negedge clk);
      demap_llr_abort = 1'b1;
      @(negedge clk);
      demap_llr_abort = 1'b0;
      truncated = truncated + 1;
    end
  endtask

  // one result per burst, in burst order
  always @(negedge clk) begin
    if (rst_n && llr_res_valid) begin
      if (results >= bursts) begin
        mismatch("llr_res_valid without a burst");
      end else begin
        if (llr_res_slot != result_slot[results])
          mismatch($sformatf("llr_res_slot %0d, expected %0d", llr_res_slot, result_slot[results]));
        if (llr_res_truncated != result_truncated[results])
          mismatch($sformatf("burst %0d: llr_res_truncated %0d", results, llr_res_truncated));
      end
      results = results + 1;
    end
  end

  // payload buffer of the output unit, two halves, each freed a random time after its copy
  integer free_halves = 2;
  integer drain_timer     [      0:1];
  bit     copying = 1'b0;
  integer received = 0;
  integer words;
  reg     seen_addr       [0:L_MAX-1];
  integer block_errors;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < 2; h++) begin
        if (drain_timer[h] > 0) begin
          drain_timer[h] = drain_timer[h] - 1;
          if (drain_timer[h] == 0) free_halves = free_halves + 1;
        end
      end

      if (iter_hd_valid) begin
        if (!copying) begin
          if (free_halves == 0) mismatch("a copy started with no free payload-buffer half");
          free_halves = free_halves - 1;
          copying = 1'b1;
          words = 0;
          block_errors = 0;
          for (int a = 0; a < L_MAX; a++) seen_addr[a] = 1'b0;
        end
        if (int'(iter_hd_addr) >= lane_length) begin
          mismatch($sformatf("hard-decision address %0d beyond the lane", iter_hd_addr));
        end else begin
          if (seen_addr[iter_hd_addr])
            mismatch($sformatf("address %0d copied twice", iter_hd_addr));
          seen_addr[iter_hd_addr] = 1'b1;
          for (int i = 0; i < ENGINES; i++) begin
            if (iter_hd_bits[i] !== expected_hd[i*lane_length+int'(iter_hd_addr)])
              block_errors = block_errors + 1;
          end
        end
        words = words + 1;
        if (iter_hd_last) begin
          if (words != lane_length)
            mismatch($sformatf("block %0d: %0d words for L = %0d", received, words, lane_length));
          if (block_errors != 0)
            mismatch($sformatf(
                     "block %0d: %0d hard decisions differ from the model", received, block_errors
                     ));
          if (iter_hd_iterations != half_iterations[7:0]) begin
            mismatch($sformatf(
                     "block %0d: %0d half-iterations, model %0d",
                     received,
                     iter_hd_iterations,
                     half_iterations
                     ));
          end
          if (received >= sent) mismatch("a block came out that was never sent");
          else if (iter_hd_desc !== sent_desc[received])
            mismatch($sformatf("block %0d: descriptor differs", received));
          $display(
              "block %0d: %0d words, %0d half-iterations, %0d hard-decision mismatches, cycle %0d",
              received, words, iter_hd_iterations, block_errors, cycle);
          received = received + 1;
          copying  = 1'b0;
          start_drain();
        end
      end else if (copying) begin
        mismatch("the hard-decision copy stalled");
      end
      out_hd_ready = (free_halves > 0);
    end
  end

  task automatic start_drain();
    integer stall;
    stall = (max_stall > 0) ? 1 + ($urandom % max_stall) : 1;
    if (drain_timer[0] == 0) drain_timer[0] = stall;
    else drain_timer[1] = stall;
  endtask

  string  folder;
  integer gap;
  integer truncate_every;
  longint truncate_budget;
  integer model_iterations;

  initial begin
    sync_bank_req = 1'b0;
    demap_llr_valid = 1'b0;
    demap_llr_data = '0;
    demap_llr_count = '0;
    demap_llr_first = 1'b0;
    demap_llr_last = 1'b0;
    demap_llr_abort = 1'b0;
    demap_desc = '0;
    out_hd_ready = 1'b0;
    drain_timer[0] = 0;
    drain_timer[1] = 0;

    if (!$value$plusargs("vectors=%s", folder)) finish_failed("no +vectors=FOLDER given");
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 3;
    if (!$value$plusargs("stall=%d", max_stall)) max_stall = 2000;
    if (!$value$plusargs("truncate_every=%d", truncate_every)) truncate_every = 0;
    if (blocks < 1 || blocks > 256) finish_failed("+blocks must be 1 to 256");
    read_meta(folder);
    read_values({folder, "/llr_stream.txt"}, symbols * bits_per_symbol, 0);
    read_values({folder, "/final_hd.txt"}, k_bits, 1);
    read_single({folder, "/iterations.txt"}, model_iterations);
    if (model_iterations != half_iterations) finish_failed("iterations.txt and meta.txt disagree");
    truncate_budget = (truncate_every > 0) ? 64'(blocks) * (4 * symbols + 1000) : 0;
    cfg_ext_scale = ext_scale[4:0];
    cfg_iter_cap = iter_cap[4:0];
    watchdog_limit = 64'(20000) + blocks * (8 * symbols + 2 * half_iterations * (lane_length + 400) + max_stall + 4 * lane_length) + truncate_budget;
    $display("K = %0d, MODCOD %0d, %0d symbols, %0d blocks, %0d engines, LLR width %0d", k_bits,
             modcod, symbols, blocks, ENGINES, LLR_WIDTH);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // with +truncate_every=N a truncated burst goes ahead of every Nth block
    for (int b = 0; b < blocks; b++) begin
      if (truncate_every > 0 && b % truncate_every == truncate_every - 1) begin
        send_block(b, 1'b1);
        gap = $urandom % 64;
        repeat (gap) @(negedge clk);
      end
      send_block(b, 1'b0);
      gap = $urandom % 64;
      repeat (gap) @(negedge clk);
    end

    wait (received == blocks);
    repeat (50) @(negedge clk);
    if (results != bursts)
      mismatch($sformatf("%0d llr buffer results for %0d bursts", results, bursts));
    if (llr_bank_state != {3{ERH_BANK_FREE}})
      mismatch($sformatf("banks not free at the end: %b", llr_bank_state));
    if (errors != 0) finish_failed($sformatf("%0d mismatches", errors));
    $display("%0d blocks bit-exact, %0d truncated bursts, %0d bank requests refused, %0d cycles",
             blocks, truncated, refused, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
