`timescale 1ns / 1ps

module tb_snr_demap;

  parameter int LLR_WIDTH = 6;

  `include "erh_defs.vh"
  `include "erh_air.vh"

  localparam real PI = 3.14159265358979;
  localparam int LLR_MAX = (1 << (LLR_WIDTH - 1)) - 1;
  localparam int RING_RATIO = 91;
  localparam int WATCHDOG_CYCLES = 200_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = ~clk;

  logic sync_sym_valid = 1'b0;
  logic [11:0] sync_sym_i = '0;
  logic [11:0] sync_sym_q = '0;
  logic [1:0] sync_sym_kind = '0;
  logic sync_sym_first = 1'b0;
  logic sync_sym_last = 1'b0;
  logic sync_sym_abort = 1'b0;
  logic [65:0] sync_desc = '0;
  logic [7:0] cfg_fade_level = 8'd64;
  logic [7:0] cfg_ring_ratio = RING_RATIO[7:0];

  logic snr_sym_valid;
  logic [11:0] snr_sym_i;
  logic [11:0] snr_sym_q;
  logic [1:0] snr_sym_kind;
  logic snr_sym_first;
  logic snr_sym_last;
  logic snr_sym_abort;
  logic [65:0] snr_desc;
  logic [11:0] snr_amp_ref;
  logic [11:0] snr_llr_scale;
  logic snr_sym_erase;

  logic demap_llr_valid;
  logic [4*LLR_WIDTH-1:0] demap_llr_data;
  logic [2:0] demap_llr_count;
  logic demap_llr_first;
  logic demap_llr_last;
  logic demap_llr_abort;
  logic [65:0] demap_desc;

  erh_snr u_snr (
      .clk(clk),
      .rst_n(rst_n),
      .sync_sym_valid(sync_sym_valid),
      .sync_sym_i(sync_sym_i),
      .sync_sym_q(sync_sym_q),
      .sync_sym_kind(sync_sym_kind),
      .sync_sym_first(sync_sym_first),
      .sync_sym_last(sync_sym_last),
      .sync_sym_abort(sync_sym_abort),
      .sync_desc(sync_desc),
      .cfg_fade_level(cfg_fade_level),
      .cfg_ring_ratio(cfg_ring_ratio),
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
      .snr_sym_erase(snr_sym_erase),
      .cfg_ring_ratio(cfg_ring_ratio),
      .demap_llr_valid(demap_llr_valid),
      .demap_llr_data(demap_llr_data),
      .demap_llr_count(demap_llr_count),
      .demap_llr_first(demap_llr_first),
      .demap_llr_last(demap_llr_last),
      .demap_llr_abort(demap_llr_abort),
      .demap_desc(demap_desc)
  );

  // error handling
  int errors = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("check failed: %s", message);
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  // constellations
  real point_i[16];
  real point_q[16];
  int point_bits[16];
  int point_count;

  function automatic int bits_of(input string text);
    int value = 0;
    for (int k = 0; k < text.len(); k++) begin
      if (text[k] == "1") value |= (1 << k);
    end
    return value;
  endfunction

  task automatic build_constellation(input int constellation);
    string gray8[8] = '{"000", "001", "011", "010", "110", "111", "101", "100"};
    string quadrant[4] = '{"00", "10", "11", "01"};
    string outer_even[3] = '{"10", "00", "01"};
    string outer_odd[3] = '{"01", "00", "10"};
    real gamma, r1, r2, angle;
    if (constellation == ERH_CONST_QPSK) begin
      point_count = 4;
      for (int n = 0; n < 4; n++) begin
        point_bits[n] = n;
        point_i[n] = ((n & 1) ? -1.0 : 1.0) / $sqrt(2.0);
        point_q[n] = ((n & 2) ? -1.0 : 1.0) / $sqrt(2.0);
      end
    end else if (constellation == ERH_CONST_8PSK) begin
      point_count = 8;
      for (int n = 0; n < 8; n++) begin
        point_bits[n] = bits_of(gray8[n]);
        point_i[n] = $cos(n * PI / 4.0);
        point_q[n] = $sin(n * PI / 4.0);
      end
    end else begin
      point_count = 16;
      gamma = RING_RATIO / 32.0;
      r1 = 2.0 / $sqrt(1.0 + 3.0 * gamma * gamma);
      r2 = gamma * r1;
      for (int k = 0; k < 4; k++) begin
        angle = PI / 4.0 + k * PI / 2.0;
        point_i[k] = r1 * $cos(angle);
        point_q[k] = r1 * $sin(angle);
        point_bits[k] = bits_of({"11", quadrant[k]});
      end
      for (int k = 0; k < 12; k++) begin
        angle = PI / 12.0 + k * PI / 6.0;
        point_i[4+k] = r2 * $cos(angle);
        point_q[4+k] = r2 * $sin(angle);
        point_bits[4+k] = bits_of({((k / 3) % 2 == 0) ? outer_even[k%3] : outer_odd[k%3], quadrant[k/3]});
      end
    end
  endtask

  function automatic real magnitude(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic int bits_per_symbol(input int constellation);
    return (constellation == ERH_CONST_QPSK) ? 2 : (constellation == ERH_CONST_8PSK) ? 3 : 4;
  endfunction

  function automatic int modcod_of(input int constellation);
    return (constellation == ERH_CONST_QPSK) ? 0 : (constellation == ERH_CONST_8PSK) ? 7 : 10;
  endfunction

  // gaussian noise by box-muller
  real spare_noise;
  bit  spare_ready = 0;

  function automatic real uniform_open();
    return ($urandom() + 1.0) / 4294967297.0;
  endfunction

  function automatic real gaussian();
    real radius, angle;
    if (spare_ready) begin
      spare_ready = 0;
      return spare_noise;
    end
    radius = $sqrt(-2.0 * $ln(uniform_open()));
    angle = 2.0 * PI * uniform_open();
    spare_noise = radius * $sin(angle);
    spare_ready = 1;
    return radius * $cos(angle);
  endfunction

  function automatic logic [11:0] quantize(input real value);
    int rounded = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    if (rounded > 2047) rounded = 2047;
    if (rounded < -2047) rounded = -2047;
    return rounded[11:0];
  endfunction

  // expected payload, in stream order
  int expect_bits[$];
  int expect_i[$];
  int expect_q[$];
  int pass_kind[$];
  int pass_i[$];
  int pass_q[$];
  int current_constellation;
  int current_esn0_x10;
  bit check_signs;
  logic [65:0] current_desc;
  int burst_done;
  int aborts_seen;
  int llr_aborts_seen;

  // one burst at one symbol per four clocks
  task automatic send_symbol(input int kind, input real value_i, input real value_q, input bit first, input bit last);
    @(posedge clk);
    sync_sym_valid <= 1'b1;
    sync_sym_i <= quantize(value_i);
    sync_sym_q <= quantize(value_q);
    sync_sym_kind <= kind[1:0];
    sync_sym_first <= first;
    sync_sym_last <= last;
    pass_kind.push_back(kind);
    pass_i.push_back($signed(quantize(value_i)));
    pass_q.push_back($signed(quantize(value_q)));
    @(posedge clk);
    sync_sym_valid <= 1'b0;
    sync_sym_first <= 1'b0;
    sync_sym_last  <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic send_burst(input int constellation, input int payload_symbols, input real esn0_db,
                            input real amplitude, input int faded_pilot, input bit sync_fade, input int abort_after);
    real sigma, gain;
    int pilots, sent, index, bits, point, total;
    bit first;
    int order_kind [$];
    int order_index[$];
    build_constellation(constellation);
    current_constellation = constellation;
    sigma = amplitude * $sqrt(0.5 * $pow(10.0, -esn0_db / 10.0));
    pilots = payload_symbols / 256;
    current_desc = {$urandom(), $urandom(), $urandom()};
    current_desc[ERH_DESC_MODCOD_LSB+:4] = modcod_of(constellation);
    current_desc[ERH_DESC_ESN0_LSB+:16] = 16'd0;
    current_desc[ERH_DESC_FADE_BIT] = sync_fade;
    sync_desc <= current_desc;

    // stream order: uw, then each pilot block and the segment before it, then the tail
    for (int n = 0; n < 64; n++) begin
      order_kind.push_back(ERH_SYM_UW);
      order_index.push_back(n);
    end
    for (int p = 0; p < pilots; p++) begin
      for (int n = 0; n < 8; n++) begin
        order_kind.push_back(ERH_SYM_PILOT);
        order_index.push_back(p * 8 + n);
      end
      for (int n = 0; n < 256; n++) begin
        order_kind.push_back(ERH_SYM_PAYLOAD);
        order_index.push_back(p * 256 + n);
      end
    end
    for (int n = pilots * 256; n < payload_symbols; n++) begin
      order_kind.push_back(ERH_SYM_PAYLOAD);
      order_index.push_back(n);
    end

    total = order_kind.size();
    sent  = 0;
    foreach (order_kind[k]) begin
      real value_i, value_q;
      first = (k == 0);
      index = order_index[k];
      gain  = amplitude;
      if (order_kind[k] == ERH_SYM_PAYLOAD) begin
        point = $urandom_range(point_count - 1);
        bits = point_bits[point];
        value_i = gain * point_i[point];
        value_q = gain * point_q[point];
      end else begin
        int bit_i, bit_q;
        if (order_kind[k] == ERH_SYM_UW) begin
          bit_i = ERH_UW_BITS[2*index];
          bit_q = ERH_UW_BITS[2*index+1];
        end else begin
          bit_i = ERH_PILOT_BITS[2*(index%8)];
          bit_q = ERH_PILOT_BITS[2*(index%8)+1];
          if (index / 8 == faded_pilot) gain = amplitude * 0.05;
        end
        value_i = gain * (bit_i ? -1.0 : 1.0) / $sqrt(2.0);
        value_q = gain * (bit_q ? -1.0 : 1.0) / $sqrt(2.0);
      end
      value_i += sigma * gaussian();
      value_q += sigma * gaussian();
      if (abort_after > 0 && sent == abort_after) begin
        @(posedge clk);
        sync_sym_abort <= 1'b1;
        @(posedge clk);
        sync_sym_abort <= 1'b0;
        repeat (2) @(posedge clk);
        return;
      end
      if (order_kind[k] == ERH_SYM_PAYLOAD) begin
        expect_bits.push_back(bits);
        expect_i.push_back($signed(quantize(value_i)));
        expect_q.push_back($signed(quantize(value_q)));
      end
      send_symbol(order_kind[k], value_i, value_q, first, k == total - 1);
      sent++;
    end
  endtask

  // stream pass-through check
  always @(posedge clk) begin
    if (rst_n && snr_sym_valid) begin
      if (pass_kind.size() == 0) begin
        fail("symbol out of the snr unit with none sent");
      end else begin
        if (snr_sym_kind != pass_kind[0] || $signed(snr_sym_i) != pass_i[0] || $signed(snr_sym_q) != pass_q[0]) begin
          fail($sformatf(
               "pass-through mismatch kind %0d/%0d i %0d/%0d", snr_sym_kind, pass_kind[0], $signed(snr_sym_i), pass_i[0]
               ));
        end
        void'(pass_kind.pop_front());
        void'(pass_i.pop_front());
        void'(pass_q.pop_front());
      end
    end
    if (rst_n && snr_sym_abort) aborts_seen++;
    if (rst_n && demap_llr_abort) llr_aborts_seen++;
  end

  // demapper inputs for the float reference
  int ref_i[$];
  int ref_q[$];
  int ref_amp[$];
  int ref_scale[$];
  bit ref_erase[$];

  always @(posedge clk) begin
    if (rst_n && snr_sym_valid && snr_sym_kind == ERH_SYM_PAYLOAD) begin
      ref_i.push_back($signed(snr_sym_i));
      ref_q.push_back($signed(snr_sym_q));
      ref_amp.push_back(snr_amp_ref);
      ref_scale.push_back(snr_llr_scale);
      ref_erase.push_back(snr_sym_erase);
    end
  end

  // float max-log reference and llr checks
  real llr_worst = 0.0;
  int  llr_checked = 0;
  int  erased_seen = 0;
  int  sign_errors = 0;
  real esn0_estimate;
  real amp_estimate;

  always @(posedge clk) begin
    if (rst_n && demap_llr_valid) begin
      int bits, count, rtl_value;
      real amp, scale, best0, best1, distance, float_llr, clipped;
      count = bits_per_symbol(current_constellation);
      if (ref_i.size() == 0 || expect_bits.size() == 0) begin
        fail("llr with no payload symbol queued");
      end else begin
        if (ref_i[0] != expect_i[0] || ref_q[0] != expect_q[0]) fail("demapper input out of order");
        if (demap_llr_count != count) fail("wrong llr count");
        amp   = ref_amp[0] / 2.0;
        scale = (128.0 + (ref_scale[0] & 127)) / 128.0 / $pow(2.0, ref_scale[0] >> 7);
        bits  = expect_bits[0];
        if (ref_erase[0]) erased_seen++;
        for (int b = 0; b < count && ref_erase[0]; b++) begin
          if (demap_llr_data[b*LLR_WIDTH+:LLR_WIDTH] != '0) fail($sformatf("llr bit %0d of an erased symbol is not zero", b));
        end
        for (int b = 0; b < count && !ref_erase[0]; b++) begin
          best0 = 1.0e30;
          best1 = 1.0e30;
          for (int n = 0; n < point_count; n++) begin
            distance = (ref_i[0] - amp * point_i[n]) ** 2 + (ref_q[0] - amp * point_q[n]) ** 2;
            if ((point_bits[n] >> b) & 1) begin
              if (distance < best1) best1 = distance;
            end else begin
              if (distance < best0) best0 = distance;
            end
          end
          float_llr = scale * (best1 - best0);
          clipped   = (float_llr > LLR_MAX) ? LLR_MAX : (float_llr < -LLR_MAX) ? -LLR_MAX : float_llr;
          rtl_value = $signed(demap_llr_data[b*LLR_WIDTH+:LLR_WIDTH]);
          if (magnitude(rtl_value - clipped) > llr_worst) llr_worst = magnitude(rtl_value - clipped);
          if (magnitude(rtl_value - clipped) > 1.0) begin
            fail($sformatf("llr bit %0d is %0d, float max-log %f", b, rtl_value, float_llr));
          end
          if (check_signs && ((rtl_value <= 0) != ((bits >> b) & 1))) sign_errors++;
          llr_checked++;
        end
        for (int b = count; b < 4; b++) begin
          if (demap_llr_data[b*LLR_WIDTH+:LLR_WIDTH] != '0) fail("unused llr field not zero");
        end
        if (demap_llr_last) begin
          esn0_estimate = $signed(demap_desc[ERH_DESC_ESN0_LSB+:16]) / 256.0;
          amp_estimate  = amp;
          if (demap_desc[ERH_DESC_SLOT_LSB+:49] != current_desc[ERH_DESC_SLOT_LSB+:49])
            fail("descriptor not forwarded");
          burst_done++;
        end
        void'(ref_i.pop_front());
        void'(ref_q.pop_front());
        void'(ref_amp.pop_front());
        void'(ref_scale.pop_front());
        void'(ref_erase.pop_front());
        void'(expect_bits.pop_front());
        void'(expect_i.pop_front());
        void'(expect_q.pop_front());
      end
    end
  end

  task automatic run_burst(input int constellation, input int payload_symbols, input real esn0_db, input real amplitude,
                           input int faded_pilot, input bit sync_fade);
    int start_count = burst_done;
    send_burst(constellation, payload_symbols, esn0_db, amplitude, faded_pilot, sync_fade, 0);
    while (burst_done == start_count) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // one point of the sweep
  task automatic sweep_point(input int constellation, input int payload_symbols, input real esn0_db, input int bursts,
                             output real bias, output real spread);
    real sum = 0.0, sum_sq = 0.0, mean, amplitude;
    for (int n = 0; n < bursts; n++) begin
      amplitude = 300.0 + $urandom_range(200);
      run_burst(constellation, payload_symbols, esn0_db, amplitude, -1, 1'b0);
      sum += esn0_estimate - esn0_db;
      sum_sq += (esn0_estimate - esn0_db) ** 2;
      if (esn0_db >= 6.0 && demap_desc[ERH_DESC_FADE_BIT]) fail("fade flag on an unfaded burst");
    end
    mean   = sum / bursts;
    bias   = mean;
    spread = $sqrt((sum_sq - bursts * mean * mean) / (bursts - 1));
  endtask

  int sweep_bursts;
  int sweep_full;
  int known_failures;

  task automatic check_point(input string name, input int constellation, input int payload_symbols, input real esn0_db);
    real bias, spread;
    sweep_point(constellation, payload_symbols, esn0_db, sweep_bursts, bias, spread);
    $display("snr %s %6.1f dB: bias %.3f dB, std %.3f dB over %0d bursts", name, esn0_db, bias, spread, sweep_bursts);
    if (magnitude(bias) > 0.3 || spread > 0.5) begin
      fail($sformatf("snr target missed for %s at %.1f dB", name, esn0_db));
    end
  endtask

  initial begin
    if (!$value$plusargs("bursts=%d", sweep_bursts)) sweep_bursts = 24;
    if (!$value$plusargs("full=%d", sweep_full)) sweep_full = 0;
    burst_done = 0;
    aborts_seen = 0;
    llr_aborts_seen = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (200) @(posedge clk);

    // llr accuracy and signs at high snr, every constellation
    check_signs = 1'b1;
    run_burst(ERH_CONST_QPSK, 600, 16.0, 420.0, -1, 1'b0);
    run_burst(ERH_CONST_8PSK, 600, 18.0, 420.0, -1, 1'b0);
    run_burst(ERH_CONST_16APSK, 600, 22.0, 420.0, -1, 1'b0);
    if (sign_errors != 0) fail($sformatf("%0d llr signs differ from the transmitted bits", sign_errors));
    check_signs = 1'b0;

    // low snr bursts exercise saturation-free and small values
    run_burst(ERH_CONST_QPSK, 300, 0.0, 500.0, -1, 1'b0);
    run_burst(ERH_CONST_8PSK, 300, 4.0, 500.0, -1, 1'b0);
    run_burst(ERH_CONST_16APSK, 300, 8.0, 500.0, -1, 1'b0);

    // fade flag from a faded pilot and from the synchronizer
    run_burst(ERH_CONST_QPSK, 800, 10.0, 400.0, 1, 1'b0);
    if (!demap_desc[ERH_DESC_FADE_BIT]) fail("faded pilot did not raise the fade flag");
    run_burst(ERH_CONST_QPSK, 300, 10.0, 400.0, -1, 1'b1);
    if (!demap_desc[ERH_DESC_FADE_BIT]) fail("synchronizer fade bit not forwarded");

    // truncated burst, then a normal one
    send_burst(ERH_CONST_QPSK, 600, 10.0, 400.0, -1, 1'b0, 200);
    repeat (200) @(posedge clk);
    expect_bits.delete();
    expect_i.delete();
    expect_q.delete();
    ref_i.delete();
    ref_q.delete();
    ref_amp.delete();
    ref_scale.delete();
    ref_erase.delete();
    if (aborts_seen != 1 || llr_aborts_seen != 1) fail("abort not forwarded exactly once");
    run_burst(ERH_CONST_16APSK, 300, 14.0, 400.0, -1, 1'b0);

    // es/n0 estimate on the qpsk 1/3 k=1024 and 16apsk 3/4 k=6144 bursts
    if (sweep_full != 0) begin
      for (int db = -2; db <= 16; db += 2) check_point("qpsk-1542", ERH_CONST_QPSK, 1542, db);
      for (int db = -2; db <= 16; db += 2) check_point("16apsk-2051", ERH_CONST_16APSK, 2051, db);
    end else begin
      check_point("qpsk-1542", ERH_CONST_QPSK, 1542, 4.0);
      check_point("qpsk-1542", ERH_CONST_QPSK, 1542, 16.0);
      check_point("16apsk-2051", ERH_CONST_16APSK, 2051, 6.0);
    end

    $display("llr checks %0d, worst difference from float max-log %.3f lsb, %0d payload symbols erased", llr_checked,
             llr_worst, erased_seen);
    repeat (200) @(posedge clk);
    if (pass_kind.size() != 0 || expect_bits.size() != 0) fail("symbols left in flight");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d checks failed", errors);
    end
    $finish;
  end

endmodule
