module tb_decoder;

  parameter ENGINES = 8;
  parameter MAX_K = 6144;
  parameter LLR_WIDTH = 6;

  `include "erh_defs.vh"

  localparam W = LLR_WIDTH;
  localparam L_MAX = MAX_K / ENGINES;
  localparam ADDR_WIDTH = $clog2(L_MAX);
  localparam STREAM_MAX = 3 * MAX_K + 16;
  localparam SET_MAX = 256;
  localparam MODCODS = 12;
  localparam MARGIN_ENTRIES = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = ~clk;

  // stimulus
  reg                         sync_bank_req;
  reg                         demap_llr_valid;
  reg  [             4*W-1:0] demap_llr_data;
  reg  [                 2:0] demap_llr_count;
  reg                         demap_llr_first;
  reg                         demap_llr_last;
  reg                         demap_llr_abort;
  reg  [  ERH_DESC_WIDTH-1:0] demap_desc;
  reg  [                 4:0] cfg_ext_scale;
  reg  [                 4:0] cfg_iter_cap;
  reg                         cfg_iter_stop;
  reg  [      MODCODS*16-1:0] cfg_modcod_thresh;
  reg  [MARGIN_ENTRIES*5-1:0] cfg_margin_table;
  reg                         out_hd_ready;

  // llr buffer
  wire                        llr_bank_ack;
  wire                        llr_bank_ok;
  wire [                 1:0] llr_bank_id;
  wire                        llr_res_valid;
  wire [                 5:0] llr_res_slot;
  wire                        llr_res_truncated;
  wire                        llr_full_valid;
  wire [                 1:0] llr_full_bank;
  wire [  ERH_DESC_WIDTH-1:0] llr_full_desc;
  wire [       ENGINES*W-1:0] llr_rd_sys;
  wire [       ENGINES*W-1:0] llr_rd_par1;
  wire [       ENGINES*W-1:0] llr_rd_par2;
  wire [            12*W-1:0] llr_tail;
  wire [                 5:0] llr_bank_state;

  // decoder
  wire                        iter_take;
  wire [                 1:0] iter_rd_bank;
  wire [      ADDR_WIDTH-1:0] iter_rd_sys_addr;
  wire [      ADDR_WIDTH-1:0] iter_rd_par_addr;
  wire                        iter_release;
  wire [                 1:0] iter_release_bank;
  wire                        iter_hd_valid;
  wire [      ADDR_WIDTH-1:0] iter_hd_addr;
  wire [         ENGINES-1:0] iter_hd_bits;
  wire                        iter_hd_last;
  wire [  ERH_DESC_WIDTH-1:0] iter_hd_desc;
  wire [                 7:0] iter_hd_iterations;
  wire                        iter_busy;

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

  // model vectors, one entry per block set
  integer set_count;
  integer set_k                          [               0:SET_MAX-1];
  integer set_size_index                 [               0:SET_MAX-1];
  integer set_modcod                     [               0:SET_MAX-1];
  integer set_bits                       [               0:SET_MAX-1];
  integer set_symbols                    [               0:SET_MAX-1];
  integer set_esn0                       [               0:SET_MAX-1];
  integer set_half_iterations            [               0:SET_MAX-1];
  integer set_stream_offset              [               0:SET_MAX-1];
  integer set_hd_offset                  [               0:SET_MAX-1];
  integer llr_stream                     [                        ];
  bit     expected_hd                    [                        ];

  // register settings of every set, all equal unless +reconfigure is given
  integer set_ext_scale                  [               0:SET_MAX-1];
  integer set_iter_cap                   [               0:SET_MAX-1];
  integer set_stop                       [               0:SET_MAX-1];
  integer set_thresholds                 [       0:SET_MAX*MODCODS-1];
  integer set_margin_table               [0:SET_MAX*MARGIN_ENTRIES-1];
  bit     reconfigure;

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

  // decoder settings of one set
  task automatic apply_settings(input integer set);
    cfg_ext_scale = set_ext_scale[set][4:0];
    cfg_iter_cap  = set_iter_cap[set][4:0];
    cfg_iter_stop = set_stop[set][0];
    for (int m = 0; m < MODCODS; m++)
      cfg_modcod_thresh[m*16+:16] = set_thresholds[set*MODCODS+m][15:0];
    for (int i = 0; i < MARGIN_ENTRIES; i++)
      cfg_margin_table[i*5+:5] = set_margin_table[set*MARGIN_ENTRIES+i][4:0];
  endtask

  // with +reconfigure the settings change two clocks after every take, to those of the next block
  integer taken = 0;
  integer settle = 0;

  always @(negedge clk) begin
    if (rst_n && iter_take) begin
      taken  = taken + 1;
      settle = 2;
    end else if (settle > 0) begin
      settle = settle - 1;
      if (settle == 0 && reconfigure) apply_settings(taken % set_count);
    end
  end

  // vector files

  function automatic string set_folder(input string folder, input integer set);
    if (set_count == 1) return folder;
    return $sformatf("%s/set_%03d", folder, set);
  endfunction

  task automatic read_meta(input string folder, input integer set);
    integer file;
    integer status;
    integer value;
    integer vector_engines;
    integer vector_width;
    integer vector_ext_scale;
    integer vector_iter_cap;
    integer vector_stop;
    reg [8*24-1:0] name;
    reg [8*24-1:0] text;
    file = $fopen({folder, "/meta.txt"}, "r");
    if (file == 0) finish_failed({"cannot open ", folder, "/meta.txt"});
    set_k[set] = -1;
    set_half_iterations[set] = -1;
    set_esn0[set] = 0;
    vector_engines = -1;
    vector_width = -1;
    vector_ext_scale = -1;
    vector_iter_cap = -1;
    vector_stop = 0;
    while (!$feof(
        file
    )) begin
      status = $fscanf(file, "%s %s\n", name, text);
      if (status == 2) begin
        status = $sscanf(text, "%d", value);
        if (name == "k") set_k[set] = value;
        else if (name == "size_index") set_size_index[set] = value;
        else if (name == "modcod") set_modcod[set] = value;
        else if (name == "bits_per_symbol") set_bits[set] = value;
        else if (name == "symbols") set_symbols[set] = value;
        else if (name == "ext_scale") vector_ext_scale = value;
        else if (name == "iter_cap") vector_iter_cap = value;
        else if (name == "stop_enable") vector_stop = value;
        else if (name == "esn0_field") set_esn0[set] = value;
        else if (name == "half_iterations") set_half_iterations[set] = value;
        else if (name == "engines") vector_engines = value;
        else if (name == "llr_width") vector_width = value;
      end
    end
    $fclose(file);
    if (set_k[set] < 0 || set_half_iterations[set] < 0 || vector_ext_scale < 0 || vector_iter_cap < 0)
      finish_failed({folder, "/meta.txt lacks k, half_iterations, ext_scale or iter_cap"});
    if (vector_engines != ENGINES || vector_width != LLR_WIDTH) begin
      finish_failed($sformatf(
                    "vectors are for %0d engines and width %0d, the build has %0d and %0d",
                    vector_engines,
                    vector_width,
                    ENGINES,
                    LLR_WIDTH
                    ));
    end
    if (set_k[set] > MAX_K) finish_failed($sformatf("K = %0d is above MAX_K", set_k[set]));
    if (set_symbols[set] * set_bits[set] > STREAM_MAX) finish_failed("llr stream too long");
    set_ext_scale[set] = vector_ext_scale;
    set_iter_cap[set] = vector_iter_cap;
    set_stop[set] = vector_stop;
    if (set > 0 && !reconfigure && (vector_ext_scale != set_ext_scale[0]
        || vector_iter_cap != set_iter_cap[0] || vector_stop != set_stop[0]))
      finish_failed({folder, ": EXT_SCALE, ITER_CAP or STOP_ENABLE differs from the first set"});
  endtask

  task automatic read_table(input string path, input integer set, input integer count);
    integer file;
    integer status;
    integer value;
    file = $fopen(path, "r");
    if (file == 0) finish_failed({"cannot open ", path});
    for (int n = 0; n < count; n++) begin
      status = $fscanf(file, "%d", value);
      if (status != 1) finish_failed($sformatf("%s ends after %0d values", path, n));
      if (count == MODCODS) begin
        set_thresholds[set*MODCODS+n] = value;
        if (!reconfigure && value != set_thresholds[n])
          finish_failed({path, " differs from the first set"});
      end else begin
        set_margin_table[set*MARGIN_ENTRIES+n] = value;
        if (!reconfigure && value != set_margin_table[n])
          finish_failed({path, " differs from the first set"});
      end
    end
    $fclose(file);
  endtask

  task automatic read_values(input string path, input integer offset, input integer count,
                             input bit single_bit);
    integer file;
    integer status;
    integer value;
    file = $fopen(path, "r");
    if (file == 0) finish_failed({"cannot open ", path});
    for (int n = 0; n < count; n++) begin
      status = $fscanf(file, "%d", value);
      if (status != 1) finish_failed($sformatf("%s ends after %0d values", path, n));
      if (single_bit) expected_hd[offset+n] = value[0];
      else llr_stream[offset+n] = value;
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
  function automatic reg [ERH_DESC_WIDTH-1:0] descriptor(input integer block, input integer set,
                                                         input reg [1:0] bank);
    reg [ERH_DESC_WIDTH-1:0] desc;
    desc = '0;
    desc[ERH_DESC_SLOT_LSB+:6] = block[5:0];
    desc[ERH_DESC_MODCOD_LSB+:4] = set_modcod[set][3:0];
    desc[ERH_DESC_SIZE_LSB+:5] = set_size_index[set][4:0];
    desc[ERH_DESC_BANK_LSB+:2] = bank;
    desc[ERH_DESC_FREQ_LSB+:16] = 16'h1357 + block[15:0];
    desc[ERH_DESC_TIMING_LSB+:16] = 16'h2468 + 16'(block * 3);
    desc[ERH_DESC_ESN0_LSB+:16] = 16'(set_esn0[set]);
    desc[ERH_DESC_FADE_BIT] = block[0];
    return desc;
  endfunction

  // blocks in fill order for the output checker, and every burst for the result checker
  reg     [ERH_DESC_WIDTH-1:0] sent_desc       [0:255];
  integer                      sent_set        [0:255];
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
    integer set;
    integer symbols;
    integer bits_per_symbol;
    integer offset;
    bit granted;
    integer wait_clocks;
    set = block % set_count;
    symbols = set_symbols[set];
    bits_per_symbol = set_bits[set];
    offset = set_stream_offset[set];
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

    desc = descriptor(bursts, set, bank);
    demap_desc = desc;
    result_slot[bursts] = desc[ERH_DESC_SLOT_LSB+:6];
    result_truncated[bursts] = truncate;
    bursts = bursts + 1;
    if (!truncate) begin
      sent_desc[block] = desc;
      sent_set[block] = set;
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
        demap_llr_data[j*W+:W] = llr_stream[offset+s*bits_per_symbol+j][W-1:0];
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
  integer out_set;
  integer out_length;
  integer out_offset;
  integer position;
  bit     wanted;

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
          out_set = (received < sent) ? sent_set[received] : 0;
          out_length = set_k[out_set] / ENGINES;
          out_offset = set_hd_offset[out_set];
        end
        if (int'(iter_hd_addr) >= out_length) begin
          mismatch($sformatf("hard-decision address %0d beyond the lane", iter_hd_addr));
        end else begin
          if (seen_addr[iter_hd_addr])
            mismatch($sformatf("address %0d copied twice", iter_hd_addr));
          seen_addr[iter_hd_addr] = 1'b1;
          for (int i = 0; i < ENGINES; i++) begin
            position = out_offset + i * out_length + int'(iter_hd_addr);
            wanted   = expected_hd[position];
            if (iter_hd_bits[i] !== wanted) block_errors = block_errors + 1;
          end
        end
        words = words + 1;
        if (iter_hd_last) begin
          if (words != out_length)
            mismatch($sformatf("block %0d: %0d words for L = %0d", received, words, out_length));
          if (block_errors != 0)
            mismatch($sformatf(
                     "block %0d: %0d hard decisions differ from the model", received, block_errors
                     ));
          if (iter_hd_iterations != set_half_iterations[out_set][7:0]) begin
            mismatch($sformatf(
                     "block %0d (set %0d): %0d half-iterations, model %0d",
                     received,
                     out_set,
                     iter_hd_iterations,
                     set_half_iterations[out_set]
                     ));
          end
          if (received >= sent) mismatch("a block came out that was never sent");
          else if (iter_hd_desc !== sent_desc[received])
            mismatch($sformatf("block %0d: descriptor differs", received));
          $display(
              "block %0d (set %0d, K = %0d): %0d words, %0d half-iterations, %0d hard-decision mismatches, cycle %0d",
              received, out_set, set_k[out_set], words, iter_hd_iterations, block_errors, cycle);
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
  integer model_iterations;
  integer stream_total;
  integer hd_total;
  integer list_file;
  integer list_status;
  integer block_budget;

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
    reconfigure = $test$plusargs("reconfigure");

    // a folder with sets.txt holds one block set per folder set_NNN
    set_count   = 1;
    list_file   = $fopen({folder, "/sets.txt"}, "r");
    if (list_file != 0) begin
      list_status = $fscanf(list_file, "%d", set_count);
      $fclose(list_file);
      if (list_status != 1 || set_count < 1 || set_count > SET_MAX)
        finish_failed({folder, "/sets.txt must hold a set count of 1 to 256"});
    end

    stream_total = 0;
    hd_total = 0;
    for (int set = 0; set < set_count; set++) begin
      read_meta(set_folder(folder, set), set);
      read_table({set_folder(folder, set), "/thresholds.txt"}, set, MODCODS);
      read_table({set_folder(folder, set), "/margin_table.txt"}, set, MARGIN_ENTRIES);
      set_stream_offset[set] = stream_total;
      set_hd_offset[set] = hd_total;
      stream_total = stream_total + set_symbols[set] * set_bits[set];
      hd_total = hd_total + set_k[set];
    end
    llr_stream  = new[stream_total];
    expected_hd = new[hd_total];
    for (int set = 0; set < set_count; set++) begin
      read_values({set_folder(folder, set), "/llr_stream.txt"}, set_stream_offset[set],
                  set_symbols[set] * set_bits[set], 0);
      read_values({set_folder(folder, set), "/final_hd.txt"}, set_hd_offset[set], set_k[set], 1);
      read_single({set_folder(folder, set), "/iterations.txt"}, model_iterations);
      if (model_iterations != set_half_iterations[set])
        finish_failed($sformatf("set %0d: iterations.txt and meta.txt disagree", set));
    end

    if (!$value$plusargs("blocks=%d", blocks)) blocks = (set_count > 1) ? set_count : 3;
    if (!$value$plusargs("stall=%d", max_stall)) max_stall = 2000;
    if (!$value$plusargs("truncate_every=%d", truncate_every)) truncate_every = 0;
    if (blocks < 1 || blocks > 256) finish_failed("+blocks must be 1 to 256");

    apply_settings(0);

    watchdog_limit = 64'(20000);
    for (int b = 0; b < blocks; b++) begin
      integer set;
      set = b % set_count;
      block_budget = 8 * set_symbols[set] + max_stall + 4 * set_k[set] / ENGINES;
      block_budget = block_budget + 2 * set_half_iterations[set] * (set_k[set] / ENGINES + 400);
      if (truncate_every > 0) block_budget = block_budget + 4 * set_symbols[set] + 1000;
      watchdog_limit = watchdog_limit + 64'(block_budget);
    end
    $display("%0d block sets, first K = %0d, MODCOD %0d, %0d blocks, %0d engines, LLR width %0d",
             set_count, set_k[0], set_modcod[0], blocks, ENGINES, LLR_WIDTH);
    $display("ITER_CAP %0d, STOP_ENABLE %0d, EXT_SCALE %0d%s", set_iter_cap[0], set_stop[0],
             set_ext_scale[0], reconfigure ? ", changed after every take" : "");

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
    if (taken != blocks) mismatch($sformatf("%0d blocks taken for %0d sent", taken, blocks));
    if (llr_bank_state != {3{ERH_BANK_FREE}})
      mismatch($sformatf("banks not free at the end: %b", llr_bank_state));
    if (errors != 0) finish_failed($sformatf("%0d mismatches", errors));
    $display("%0d blocks bit-exact, %0d truncated bursts, %0d bank requests refused, %0d cycles",
             blocks, truncated, refused, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
