module tb_snr_demap_dump;

  parameter int LLR_WIDTH = 6;

  `include "erh_defs.vh"

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int CONFIG_SETTLE = 300;
  localparam int CONFIG_HOLD = 150;
  localparam int DRAIN_CYCLES = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic sync_sym_valid = 1'b0;
  logic [11:0] sync_sym_i = '0;
  logic [11:0] sync_sym_q = '0;
  logic [1:0] sync_sym_kind = '0;
  logic sync_sym_first = 1'b0;
  logic sync_sym_last = 1'b0;
  logic sync_sym_abort = 1'b0;
  logic [ERH_DESC_WIDTH-1:0] sync_desc = '0;
  logic [7:0] cfg_fade_level = 8'd64;
  logic [21:0] cfg_fade_flag = 22'h18_7080;
  logic [7:0] cfg_ring_ratio = 8'd91;
  logic [27:0] cfg_snr_ref = 28'hDE3_6400;
  logic [25:0] det_ref = '0;
  logic [11:0] det_ref_age = '0;
  logic det_ref_ready = 1'b0;

  logic snr_sym_valid;
  logic [11:0] snr_sym_i;
  logic [11:0] snr_sym_q;
  logic [1:0] snr_sym_kind;
  logic snr_sym_first;
  logic snr_sym_last;
  logic snr_sym_abort;
  logic [ERH_DESC_WIDTH-1:0] snr_desc;
  logic [11:0] snr_amp_ref;
  logic [11:0] snr_llr_scale;
  logic snr_sym_erase;

  // demapper input, from erh_snr or, with +demap_only, from the model's expected snr stream
  bit demap_only = 1'b0;
  logic direct_valid = 1'b0;
  logic [11:0] direct_i = '0;
  logic [11:0] direct_q = '0;
  logic [1:0] direct_kind = '0;
  logic direct_first = 1'b0;
  logic direct_last = 1'b0;
  logic direct_abort = 1'b0;
  logic [ERH_DESC_WIDTH-1:0] direct_desc = '0;
  logic [11:0] direct_amp_ref = '0;
  logic [11:0] direct_llr_scale = '0;
  logic direct_erase = 1'b0;

  wire in_valid = demap_only ? direct_valid : snr_sym_valid;
  wire [11:0] in_i = demap_only ? direct_i : snr_sym_i;
  wire [11:0] in_q = demap_only ? direct_q : snr_sym_q;
  wire [1:0] in_kind = demap_only ? direct_kind : snr_sym_kind;
  wire in_first = demap_only ? direct_first : snr_sym_first;
  wire in_last = demap_only ? direct_last : snr_sym_last;
  wire in_abort = demap_only ? direct_abort : snr_sym_abort;
  wire [ERH_DESC_WIDTH-1:0] in_desc = demap_only ? direct_desc : snr_desc;
  wire [11:0] in_amp_ref = demap_only ? direct_amp_ref : snr_amp_ref;
  wire [11:0] in_llr_scale = demap_only ? direct_llr_scale : snr_llr_scale;
  wire in_erase = demap_only ? direct_erase : snr_sym_erase;

  logic demap_llr_valid;
  logic [4*LLR_WIDTH-1:0] demap_llr_data;
  logic [2:0] demap_llr_count;
  logic demap_llr_first;
  logic demap_llr_last;
  logic demap_llr_abort;
  logic [ERH_DESC_WIDTH-1:0] demap_desc;

  erh_snr u_snr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_fade_level(cfg_fade_level),
      .cfg_fade_flag(cfg_fade_flag),
      .cfg_ring_ratio(cfg_ring_ratio),
      .cfg_snr_ref(cfg_snr_ref),
      .det_ref(det_ref),
      .det_ref_age(det_ref_age),
      .det_ref_ready(det_ref_ready),
      .sync_sym_valid(sync_sym_valid),
      .sync_sym_i(sync_sym_i),
      .sync_sym_q(sync_sym_q),
      .sync_sym_kind(sync_sym_kind),
      .sync_sym_first(sync_sym_first),
      .sync_sym_last(sync_sym_last),
      .sync_sym_abort(sync_sym_abort),
      .sync_desc(sync_desc),
      .snr_sym_valid(snr_sym_valid),
      .snr_sym_i(snr_sym_i),
      .snr_sym_q(snr_sym_q),
      .snr_sym_kind(snr_sym_kind),
      .snr_sym_first(snr_sym_first),
      .snr_sym_last(snr_sym_last),
      .snr_sym_abort(snr_sym_abort),
      .snr_desc(snr_desc),
      .snr_amp_ref(snr_amp_ref),
      .snr_llr_scale(snr_llr_scale),
      .snr_sym_erase(snr_sym_erase)
  );

  erh_demap #(
      .LLR_WIDTH(LLR_WIDTH)
  ) u_demap (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ring_ratio(cfg_ring_ratio),
      .snr_sym_valid(in_valid),
      .snr_sym_i(in_i),
      .snr_sym_q(in_q),
      .snr_sym_kind(in_kind),
      .snr_sym_first(in_first),
      .snr_sym_last(in_last),
      .snr_sym_abort(in_abort),
      .snr_desc(in_desc),
      .snr_amp_ref(in_amp_ref),
      .snr_llr_scale(in_llr_scale),
      .snr_sym_erase(in_erase),
      .demap_llr_valid(demap_llr_valid),
      .demap_llr_data(demap_llr_data),
      .demap_llr_count(demap_llr_count),
      .demap_llr_first(demap_llr_first),
      .demap_llr_last(demap_llr_last),
      .demap_llr_abort(demap_llr_abort),
      .demap_desc(demap_desc)
  );

  // run control
  string stim_folder;
  string dump_folder;
  int gap_percent;
  int snr_delay;
  int demap_delay;
  int max_errors;
  int errors = 0;
  int stim_file;
  int expect_sym_file;
  int expect_llr_file;
  int dump_sym_file = 0;
  int dump_llr_file = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic finish_failed();
    $display("TEST FAILED");
    $error("%0d mismatches, first reported above", errors);
    $finish;
  endtask

  task automatic mismatch(input string message);
    errors++;
    $display("mismatch at cycle %0d: %s", cycle, message);
    if (errors >= max_errors) finish_failed();
  endtask

  task automatic fatal(input string message);
    $display("TEST FAILED");
    $error("%s", message);
    $finish;
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fatal("watchdog expired");
  end

  // input times, for the fixed delays
  // a delay counts from the edge that takes the input to the edge that registers the output, one less than
  // the difference between the two monitor samples
  longint sym_times[$];
  longint llr_times[$];

  always @(posedge clk) begin
    if (rst_n && (sync_sym_valid || sync_sym_abort)) sym_times.push_back(cycle);
    if (rst_n && ((in_valid && in_kind == ERH_SYM_PAYLOAD) || in_abort)) llr_times.push_back(cycle);
  end

  // stream out of the snr unit
  int sym_checked = 0;
  int amp_checked = 0;
  int erase_checked = 0;
  int desc_checked = 0;
  int aborts_checked = 0;

  task automatic check_sym();
    int code, operation, kind, value_i, value_q, first, last, amp, scale, erase, desc_check;
    logic [ERH_DESC_WIDTH-1:0] desc;
    longint latency;
    logic [ERH_DESC_WIDTH-1:0] mask;
    code = $fscanf(expect_sym_file, "%d", operation);
    if (code != 1) begin
      mismatch("snr unit output with no expected event left");
      return;
    end
    latency = (sym_times.size() != 0) ? cycle - sym_times.pop_front() - 1 : -1;
    if (latency != snr_delay)
      mismatch($sformatf("snr event %0d: delay %0d clocks", sym_checked, latency));
    if (operation == 1) begin
      if (dump_sym_file != 0) $fdisplay(dump_sym_file, "%0d", snr_sym_abort ? 1 : 0);
      if (!snr_sym_abort || snr_sym_valid)
        mismatch($sformatf("snr event %0d: abort expected", sym_checked));
      aborts_checked++;
      sym_checked++;
      return;
    end
    code = $fscanf(
        expect_sym_file,
        "%d %d %d %d %d %d %d %d %d %h",
        kind,
        value_i,
        value_q,
        first,
        last,
        amp,
        scale,
        erase,
        desc_check,
        desc
    );
    if (code != 10) fatal("cannot read expect_sym.txt");
    if (dump_sym_file != 0) begin
      $fdisplay(dump_sym_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %h", snr_sym_abort ? 1 : 0,
                snr_sym_kind, $signed(snr_sym_i), $signed(snr_sym_q), snr_sym_first, snr_sym_last,
                snr_amp_ref, snr_llr_scale, snr_sym_erase, latency, snr_desc);
    end
    if (!snr_sym_valid || snr_sym_abort) begin
      mismatch($sformatf("snr event %0d: symbol expected, abort seen", sym_checked));
    end else if (snr_sym_kind != kind[1:0] || $signed(
            snr_sym_i
        ) != value_i || $signed(
            snr_sym_q
        ) != value_q || snr_sym_first != first[0] || snr_sym_last != last[0]) begin
      mismatch($sformatf(
               "snr symbol %0d: kind %0d i %0d q %0d first %0d last %0d, expected %0d %0d %0d %0d %0d",
               sym_checked,
               snr_sym_kind,
               $signed(
                   snr_sym_i
               ),
               $signed(
                   snr_sym_q
               ),
               snr_sym_first,
               snr_sym_last,
               kind,
               value_i,
               value_q,
               first,
               last
               ));
    end else if (kind == ERH_SYM_PAYLOAD && (snr_amp_ref != amp[11:0] || snr_llr_scale != scale[11:0])) begin
      mismatch($sformatf(
               "snr symbol %0d: amp_ref %0d llr_scale %0d, expected %0d %0d",
               sym_checked,
               snr_amp_ref,
               snr_llr_scale,
               amp,
               scale
               ));
    end else if (kind == ERH_SYM_PAYLOAD && snr_sym_erase != erase[0]) begin
      mismatch($sformatf(
               "snr symbol %0d: snr_sym_erase %0d, expected %0d", sym_checked, snr_sym_erase, erase));
    end
    if (kind == ERH_SYM_PAYLOAD) amp_checked++;
    if (kind == ERH_SYM_PAYLOAD && erase != 0) erase_checked++;

    // the fade bit may still rise after the first symbol
    mask = '1;
    if (desc_check == 1) mask[ERH_DESC_FADE_BIT] = 1'b0;
    if (desc_check != 0) begin
      if ((snr_desc & mask) != (desc & mask)) begin
        mismatch($sformatf(
                 "snr symbol %0d: snr_desc %h, expected %h (esn0 %0d/%0d, fade %0d/%0d, esn0_ref %0d/%0d)",
                 sym_checked,
                 snr_desc,
                 desc,
                 $signed(
                     snr_desc[ERH_DESC_ESN0_LSB+:16]
                 ),
                 $signed(
                     desc[ERH_DESC_ESN0_LSB+:16]
                 ),
                 snr_desc[ERH_DESC_FADE_BIT],
                 desc[ERH_DESC_FADE_BIT],
                 snr_desc[ERH_DESC_ESN0_REF_BIT],
                 desc[ERH_DESC_ESN0_REF_BIT]
                 ));
      end
      desc_checked++;
    end
    sym_checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n && !demap_only && (snr_sym_valid || snr_sym_abort)) check_sym();
  end

  // llrs out of the demapper
  int llr_checked = 0;
  int bursts_checked = 0;
  int llr_aborts_checked = 0;

  task automatic check_llr();
    int code, operation, count, first, last;
    int llr[4];
    int seen[4];
    logic [ERH_DESC_WIDTH-1:0] desc;
    longint latency;
    bit differs;
    code = $fscanf(expect_llr_file, "%d", operation);
    if (code != 1) begin
      mismatch("demapper output with no expected event left");
      return;
    end
    latency = (llr_times.size() != 0) ? cycle - llr_times.pop_front() - 1 : -1;
    if (latency != demap_delay) begin
      mismatch($sformatf("llr event %0d: delay %0d clocks after the snr unit", llr_checked, latency
               ));
    end
    if (operation == 1) begin
      if (dump_llr_file != 0) $fdisplay(dump_llr_file, "%0d", demap_llr_abort ? 1 : 0);
      if (!demap_llr_abort || demap_llr_valid)
        mismatch($sformatf("llr event %0d: abort expected", llr_checked));
      llr_aborts_checked++;
      llr_checked++;
      return;
    end
    code = $fscanf(
        expect_llr_file,
        "%d %d %d %d %d %d %d %h",
        count,
        first,
        last,
        llr[0],
        llr[1],
        llr[2],
        llr[3],
        desc
    );
    if (code != 8) fatal("cannot read expect_llr.txt");
    for (int j = 0; j < 4; j++) seen[j] = $signed(demap_llr_data[j*LLR_WIDTH+:LLR_WIDTH]);
    if (dump_llr_file != 0) begin
      $fdisplay(dump_llr_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %h", demap_llr_abort ? 1 : 0,
                demap_llr_count, demap_llr_first, demap_llr_last, seen[0], seen[1], seen[2],
                seen[3], latency, demap_desc);
    end
    differs = 1'b0;
    for (int j = 0; j < 4; j++) if (seen[j] != llr[j]) differs = 1'b1;
    if (!demap_llr_valid || demap_llr_abort) begin
      mismatch($sformatf("llr event %0d: llrs expected, abort seen", llr_checked));
    end else if (demap_llr_count != count[2:0] || demap_llr_first != first[0] || demap_llr_last != last[0]) begin
      mismatch($sformatf(
               "llr symbol %0d: count %0d first %0d last %0d, expected %0d %0d %0d",
               llr_checked,
               demap_llr_count,
               demap_llr_first,
               demap_llr_last,
               count,
               first,
               last
               ));
    end else if (differs) begin
      mismatch($sformatf(
               "llr symbol %0d: llrs %0d %0d %0d %0d, expected %0d %0d %0d %0d",
               llr_checked,
               seen[0],
               seen[1],
               seen[2],
               seen[3],
               llr[0],
               llr[1],
               llr[2],
               llr[3]
               ));
    end else if (last != 0 && demap_desc != desc) begin
      mismatch($sformatf(
               "llr symbol %0d: demap_desc %h, expected %h (esn0 %0d/%0d, fade %0d/%0d)",
               llr_checked,
               demap_desc,
               desc,
               $signed(
                   demap_desc[ERH_DESC_ESN0_LSB+:16]
               ),
               $signed(
                   desc[ERH_DESC_ESN0_LSB+:16]
               ),
               demap_desc[ERH_DESC_FADE_BIT],
               desc[ERH_DESC_FADE_BIT]
               ));
    end
    if (last != 0) bursts_checked++;
    llr_checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n && (demap_llr_valid || demap_llr_abort)) check_llr();
  end

  // stimulus
  // symbol k + 23 of a segment must enter within 163 clocks of symbol k, which the synchronizer's release
  // meets, so the gaps of the last 23 symbols are held to 60 clocks over their 92 clocks of spacing
  localparam int GAP_REACH = 23;
  localparam int GAP_BUDGET = 60;
  int gap_recent[$];

  task automatic idle_gap();
    int gap = 0;
    int recent = 0;
    if ($urandom_range(99) < gap_percent) gap = $urandom_range(12, 1);
    foreach (gap_recent[n]) recent += gap_recent[n];
    if (recent + gap > GAP_BUDGET) gap = GAP_BUDGET - recent;
    gap_recent.push_back(gap);
    if (gap_recent.size() >= GAP_REACH) void'(gap_recent.pop_front());
    repeat (gap) @(posedge clk);
  endtask

  // in tight mode the symbol after an abort is driven on the edge that ends the abort
  bit tight = 1'b0;
  bit at_edge = 1'b0;

  task automatic drive_symbol(input int kind, input int value_i, input int value_q, input int first,
                              input int last, input logic [ERH_DESC_WIDTH-1:0] desc);
    if (!at_edge) @(posedge clk);
    at_edge = 1'b0;
    sync_sym_abort <= 1'b0;
    sync_sym_valid <= 1'b1;
    sync_sym_i <= value_i[11:0];
    sync_sym_q <= value_q[11:0];
    sync_sym_kind <= kind[1:0];
    sync_sym_first <= first[0];
    sync_sym_last <= last[0];
    sync_desc <= desc;
    @(posedge clk);
    sync_sym_valid <= 1'b0;
    sync_sym_first <= 1'b0;
    sync_sym_last  <= 1'b0;
    repeat (2) @(posedge clk);
    if (!tight) idle_gap();
  endtask

  task automatic drive_abort();
    @(posedge clk);
    sync_sym_abort <= 1'b1;
    @(posedge clk);
    sync_sym_abort <= 1'b0;
    if (tight) begin
      at_edge = 1'b1;
      return;
    end
    repeat (2) @(posedge clk);
    idle_gap();
  endtask

  // with +demap_only the model's expected snr stream stands in for erh_snr
  task automatic drive_direct();
    int code, operation, kind, value_i, value_q, first, last, amp, scale, erase, desc_check;
    logic [ERH_DESC_WIDTH-1:0] desc;
    code = $fscanf(expect_sym_file, "%d", operation);
    if (code != 1) fatal("expect_sym.txt ends before stimulus.txt");
    @(posedge clk);
    if (operation == 1) begin
      direct_abort <= 1'b1;
    end else begin
      code = $fscanf(
          expect_sym_file,
          "%d %d %d %d %d %d %d %d %d %h",
          kind,
          value_i,
          value_q,
          first,
          last,
          amp,
          scale,
          erase,
          desc_check,
          desc
      );
      if (code != 10) fatal("cannot read expect_sym.txt");
      direct_valid <= 1'b1;
      direct_i <= value_i[11:0];
      direct_q <= value_q[11:0];
      direct_kind <= kind[1:0];
      direct_first <= first[0];
      direct_last <= last[0];
      direct_amp_ref <= amp[11:0];
      direct_llr_scale <= scale[11:0];
      direct_erase <= erase[0];
      direct_desc <= desc;
    end
    @(posedge clk);
    direct_valid <= 1'b0;
    direct_abort <= 1'b0;
    direct_first <= 1'b0;
    direct_last  <= 1'b0;
    repeat (2) @(posedge clk);
    idle_gap();
  endtask

  task automatic run_stimulus();
    int code, operation, kind, value_i, value_q, first, last, ring_ratio, fade_level, clocks;
    int snr_ref, racc, age, ready;
    logic [ERH_DESC_WIDTH-1:0] desc;
    forever begin
      code = $fscanf(stim_file, "%d", operation);
      if (code != 1) break;
      case (operation)
        0: begin
          code = $fscanf(stim_file, "%d %d %d %d %d %h", kind, value_i, value_q, first, last, desc);
          if (code != 6) fatal("cannot read a symbol from stimulus.txt");
          if (demap_only) drive_direct();
          else drive_symbol(kind, value_i, value_q, first, last, desc);
        end
        1: begin
          if (demap_only) drive_direct();
          else drive_abort();
        end
        2: begin
          code = $fscanf(stim_file, "%d %d %d", ring_ratio, fade_level, snr_ref);
          if (code != 3) fatal("cannot read a configuration from stimulus.txt");
          at_edge = 1'b0;
          repeat (CONFIG_SETTLE) @(posedge clk);
          cfg_ring_ratio <= ring_ratio[7:0];
          cfg_fade_level <= fade_level[7:0];
          cfg_fade_flag <= fade_level[29:8];
          cfg_snr_ref <= snr_ref[27:0];
          repeat (CONFIG_HOLD) @(posedge clk);
        end
        3: begin
          code = $fscanf(stim_file, "%d", clocks);
          if (code != 1) fatal("cannot read idle clocks from stimulus.txt");
          at_edge = 1'b0;
          repeat (clocks) @(posedge clk);
        end
        4: begin
          code = $fscanf(stim_file, "%d %d %d", racc, age, ready);
          if (code != 3) fatal("cannot read a noise reference from stimulus.txt");
          det_ref <= racc[25:0];
          det_ref_age <= age[11:0];
          det_ref_ready <= ready[0];
        end
        // FADE_LEVEL in mid-burst, in the gap before the next symbol
        5: begin
          code = $fscanf(stim_file, "%d", fade_level);
          if (code != 1) fatal("cannot read FADE_LEVEL from stimulus.txt");
          cfg_fade_level <= fade_level[7:0];
          cfg_fade_flag  <= fade_level[29:8];
        end
        6: begin
          code = $fscanf(stim_file, "%d", clocks);
          if (code != 1) fatal("cannot read the tight mode from stimulus.txt");
          tight = (clocks != 0);
        end
        default: fatal($sformatf("unknown operation %0d in stimulus.txt", operation));
      endcase
    end
  endtask

  task automatic open_file(input string name, input string mode, output int handle);
    handle = $fopen(name, mode);
    if (handle == 0) fatal($sformatf("cannot open %s", name));
  endtask

  initial begin
    int code, leftover;
    if (!$value$plusargs("stim=%s", stim_folder)) fatal("no +stim folder given");
    if (!$value$plusargs("gaps=%d", gap_percent)) gap_percent = 10;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 1;
    if (!$value$plusargs("snr_delay=%d", snr_delay)) snr_delay = 240;
    if (!$value$plusargs("demap_delay=%d", demap_delay)) demap_delay = 14;
    demap_only = $test$plusargs("demap_only");
    open_file({stim_folder, "/stimulus.txt"}, "r", stim_file);
    open_file({stim_folder, "/expect_sym.txt"}, "r", expect_sym_file);
    open_file({stim_folder, "/expect_llr.txt"}, "r", expect_llr_file);
    if ($value$plusargs("dump=%s", dump_folder)) begin
      open_file({dump_folder, "/dump_sym.txt"}, "w", dump_sym_file);
      open_file({dump_folder, "/dump_llr.txt"}, "w", dump_llr_file);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CONFIG_SETTLE) @(posedge clk);
    run_stimulus();
    repeat (DRAIN_CYCLES) @(posedge clk);

    // every expected event must have been seen
    code = $fscanf(expect_sym_file, "%d", leftover);
    if (code == 1 && !demap_only)
      mismatch($sformatf("snr unit gave %0d events, more were expected", sym_checked));
    code = $fscanf(expect_llr_file, "%d", leftover);
    if (code == 1) mismatch($sformatf("demapper gave %0d events, more were expected", llr_checked));
    if (llr_checked == 0 || bursts_checked == 0) mismatch("nothing was checked");

    $display(
        "checked %0d snr events (%0d payload, %0d erased, %0d descriptors, %0d aborts), %0d llr events (%0d bursts, %0d aborts)",
        sym_checked, amp_checked, erase_checked, desc_checked, aborts_checked, llr_checked, bursts_checked,
        llr_aborts_checked);
    if (dump_sym_file != 0) $fclose(dump_sym_file);
    if (dump_llr_file != 0) $fclose(dump_llr_file);
    if (errors != 0) finish_failed();
    $display("TEST PASSED");
    $finish;
  end

endmodule
