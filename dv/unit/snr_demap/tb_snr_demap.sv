`timescale 1ns / 1ps

module tb_snr_demap;

  parameter int LLR_WIDTH = 6;

  `include "erh_defs.vh"
  `include "erh_regmap.vh"
  `include "erh_air.vh"
  `include "erh_rrc.vh"

  localparam real PI = 3.14159265358979;
  localparam int LLR_MAX = (1 << (LLR_WIDTH - 1)) - 1;
  localparam int RING_RATIO = 91;
  localparam int WATCHDOG_CYCLES = 400_000_000;
  localparam real BIAS_LIMIT_DB = 0.3;
  localparam real SPREAD_LIMIT_DB = 0.5;
  // payload symbols of an erasure window, and the reach of a faded one beyond the fade
  localparam int ERASE_WINDOW = 24;
  localparam int ERASE_REACH = ERASE_WINDOW - 1;
  // QPSK 1/3 reaches FER 1e-2 at 0.4 dB, and faded symbols must be erased from 2 dB above it
  localparam real ERASE_FROM_DB = 2.4;
  localparam real FADED_ERASED_MIN = 0.9;
  // clean symbols erased from that point up, as a share of those clear of a fade, and none from 8 dB
  localparam real CLEAR_ERASED_MAX = 0.01;
  localparam real CLEAR_KEPT_FROM_DB = 8.0;
  localparam int QPSK_PAYLOAD = 1542;
  localparam int APSK_PAYLOAD = 2051;
  // relative standard deviation of the detector's noise reference
  localparam real REFERENCE_SPREAD = 0.011;
  localparam int SNR_REF_RESET = 'hDE3_6400;
  // FADE_LEVEL bits 29:8 at reset: PILOT 128, WINDOW_LEVEL 112, WINDOW 24
  localparam int FADE_FLAG_RESET = 'h187080;
  localparam int FADE_FLAG_MID_BURST = 'h087080;
  // the flag's figures: at most 1 % of unfaded bursts flagged and of faded bursts left unflagged
  localparam int FLAG_PERCENT = 1;
  localparam int FLAG_FADE_SYMBOLS = 56;
  localparam real FLAG_FADE_DB = 30.0;
  localparam real FLAG_QPSK_DB[4] = '{0.4, 1.4, 2.4, 4.4};
  localparam real FLAG_APSK_DB[2] = '{12.5, 14.5};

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
  logic [ERH_DESC_WIDTH-1:0] sync_desc = '0;
  logic [7:0] cfg_fade_level = 8'd64;
  logic [21:0] cfg_fade_flag = FADE_FLAG_RESET[21:0];
  logic [7:0] cfg_ring_ratio = RING_RATIO[7:0];
  logic [27:0] cfg_snr_ref = SNR_REF_RESET[27:0];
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
      .sync_sym_valid(sync_sym_valid),
      .sync_sym_i(sync_sym_i),
      .sync_sym_q(sync_sym_q),
      .sync_sym_kind(sync_sym_kind),
      .sync_sym_first(sync_sym_first),
      .sync_sym_last(sync_sym_last),
      .sync_sym_abort(sync_sym_abort),
      .sync_desc(sync_desc),
      .cfg_fade_level(cfg_fade_level),
      .cfg_fade_flag(cfg_fade_flag),
      .cfg_ring_ratio(cfg_ring_ratio),
      .cfg_snr_ref(cfg_snr_ref),
      .det_ref(det_ref),
      .det_ref_age(det_ref_age),
      .det_ref_ready(det_ref_ready),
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
    if (errors <= 40) $display("check failed: %s", message);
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

  // air position after the UW
  function automatic int payload_air(input int index);
    return index + (index / ERH_PILOT_PERIOD) * ERH_PILOT_SYMBOLS;
  endfunction

  function automatic int pilot_air(input int block, input int index);
    return (block + 1) * ERH_PILOT_PERIOD + block * ERH_PILOT_SYMBOLS + index;
  endfunction

  // Noise power of the cubic interpolant at fraction mu over the matched filter's, from the filter taps.
  // The taps are symmetric, so their order in the packed constant does not matter here.
  function automatic real interpolator_gain(input real mu);
    real taps[25];
    real rho[4];
    real weight[4];
    real total, gain;
    foreach (taps[n]) taps[n] = real'($signed(ERH_RRC_COEFF[n*ERH_RRC_COEFF_WIDTH+:ERH_RRC_COEFF_WIDTH]));
    total = 0.0;
    foreach (taps[n]) total += taps[n] * taps[n];
    for (int lag = 0; lag < 4; lag++) begin
      rho[lag] = 0.0;
      for (int n = 0; n + lag < 25; n++) rho[lag] += taps[n] * taps[n+lag];
      rho[lag] /= total;
    end
    weight[0] = -mu * (mu - 1.0) * (mu - 2.0) / 6.0;
    weight[1] = (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0;
    weight[2] = -(mu + 1.0) * mu * (mu - 2.0) / 2.0;
    weight[3] = (mu + 1.0) * mu * (mu - 1.0) / 6.0;
    gain = 0.0;
    for (int i = 0; i < 4; i++) for (int k = 0; k < 4; k++) gain += weight[i] * weight[k] * rho[(i > k) ? i - k : k - i];
    return gain;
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

  // one burst to send
  typedef struct {
    int constellation;
    int payload_symbols;
    real esn0_db;
    real amplitude;
    int faded_pilot;
    bit sync_fade;
    int abort_after;
    int fade_first;
    int fade_symbols;
    real fade_db;
    // pilot block the fade is centred on, -1 for blocks 0 to 4 in turn
    int fade_block;
    // 0 centred on the block, 1 ending with it, 2 starting with it
    int fade_align;
    // 0 a fresh reference drawn for this burst, 1 the reference held from the burst before, aged
    bit held_reference;
    // payload index before which FADE_LEVEL bits 29:8 are rewritten, -1 for none
    int rewrite_at;
    logic [21:0] rewrite_flag;
  } burst_spec_t;

  function automatic burst_spec_t plain_burst(input int constellation, input int payload_symbols, input real esn0_db,
                                              input real amplitude);
    burst_spec_t spec;
    spec.constellation = constellation;
    spec.payload_symbols = payload_symbols;
    spec.esn0_db = esn0_db;
    spec.amplitude = amplitude;
    spec.faded_pilot = -1;
    spec.sync_fade = 1'b0;
    spec.abort_after = 0;
    spec.fade_first = 0;
    spec.fade_symbols = 0;
    spec.fade_db = 0.0;
    spec.fade_block = -1;
    spec.fade_align = 0;
    spec.held_reference = 1'b0;
    spec.rewrite_at = -1;
    spec.rewrite_flag = '0;
    return spec;
  endfunction

  // what the demapper gave for one burst
  typedef struct {
    real esn0_db;
    bit fade;
    int payload;
    int erased;
    int faded;
    int faded_erased;
    int clear;
    int clear_erased;
  } burst_result_t;

  burst_result_t results[$];
  burst_result_t current;

  // expected payload, in stream order
  int expect_bits[$];
  int expect_i[$];
  int expect_q[$];
  int expect_constellation[$];
  // 0 clear of the fade and of every window that reaches into it, 1 near its edge, 2 faded
  int expect_zone[$];
  int pass_kind[$];
  int pass_i[$];
  int pass_q[$];
  bit check_signs;
  logic [ERH_DESC_WIDTH-1:0] current_desc;
  logic [ERH_DESC_WIDTH-1:0] sent_desc[$];
  bit sent_ref[$];
  int aborts_seen;
  int llr_aborts_seen;

  // one symbol every four clocks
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

  function automatic int zone_of(input burst_spec_t spec, input int index);
    int faded_low, faded_high;
    bit faded;
    if (spec.fade_symbols == 0) return 0;
    faded = payload_air(index) >= spec.fade_first && payload_air(index) < spec.fade_first + spec.fade_symbols;
    // first and last faded payload index
    faded_low = -1;
    faded_high = -1;
    for (int n = 0; n < spec.payload_symbols; n++) begin
      if (payload_air(n) >= spec.fade_first && payload_air(n) < spec.fade_first + spec.fade_symbols) begin
        if (faded_low < 0) faded_low = n;
        faded_high = n;
      end
    end
    if (faded_low < 0) return 0;
    if (faded) return 2;
    return (index + ERASE_REACH < faded_low || index - ERASE_REACH > faded_high) ? 0 : 1;
  endfunction

  // The detector's reference for a burst: 8 times the filter-output noise power that gives this
  // burst's symbol noise at its timing fraction, with the spread of a real average. Within a
  // back-to-back stream the detector cannot refresh it, so its error is held and it only ages.
  // The bench scales noise with each burst's amplitude, so the value itself follows the burst.
  real reference_error = 0.0;

  task automatic set_reference(input real sigma, input real mu, input int payload_symbols, input bit held);
    real value;
    int age;
    if (!held) begin
      reference_error = REFERENCE_SPREAD * gaussian();
      age = $urandom_range(200);
    end else begin
      // about two samples a symbol, in units of 1,024 floor steps
      age = int'(det_ref_age) + 2 * payload_symbols / 1024 + 1;
      if (age > 4095) age = 4095;
    end
    det_ref_age <= 12'(age);
    value = 8.0 * 2.0 * sigma * sigma / interpolator_gain(mu) * (1.0 + reference_error);
    det_ref <= 26'($rtoi(value + 0.5));
    det_ref_ready <= 1'b1;
    // the reference noise N is zero only for Racc below 2, because the interpolator gain lies above one half
    sent_ref.push_back(cfg_snr_ref[ERH_SNR_REF_ENABLE_BIT] && reference_weighted(age) && $rtoi(value + 0.5) >= 2);
  endtask

  function automatic bit reference_weighted(input int age);
    int age_full = cfg_snr_ref[11:0];
    int age_shift = cfg_snr_ref[15:12];
    return age <= age_full || ((age - age_full) >> age_shift) < 16;
  endfunction

  task automatic send_burst(input burst_spec_t spec);
    real sigma, gain, fade_gain, mu;
    int pilots, sent, index, bits, point, total, air;
    bit first;
    int order_kind [$];
    int order_index[$];
    int zones[];
    build_constellation(spec.constellation);
    sigma = spec.amplitude * $sqrt(0.5 * $pow(10.0, -spec.esn0_db / 10.0));
    fade_gain = $pow(10.0, -spec.fade_db / 20.0);
    pilots = spec.payload_symbols / ERH_PILOT_PERIOD;
    current_desc = {$urandom(), $urandom(), $urandom()};
    current_desc[ERH_DESC_MODCOD_LSB+:4] = modcod_of(spec.constellation);
    current_desc[ERH_DESC_ESN0_LSB+:16] = 16'd0;
    current_desc[ERH_DESC_FADE_BIT] = spec.sync_fade;
    current_desc[ERH_DESC_TIMING_LSB+:12] = 12'($urandom_range(4095));
    mu = current_desc[ERH_DESC_TIMING_LSB+:12] / 4096.0;
    zones = new[spec.payload_symbols];
    foreach (zones[n]) zones[n] = zone_of(spec, n);

    // stream order: uw, then each pilot block and the segment before it, then the tail
    for (int n = 0; n < ERH_UW_SYMBOLS; n++) begin
      order_kind.push_back(ERH_SYM_UW);
      order_index.push_back(n);
    end
    for (int p = 0; p < pilots; p++) begin
      for (int n = 0; n < ERH_PILOT_SYMBOLS; n++) begin
        order_kind.push_back(ERH_SYM_PILOT);
        order_index.push_back(p * ERH_PILOT_SYMBOLS + n);
      end
      for (int n = 0; n < ERH_PILOT_PERIOD; n++) begin
        order_kind.push_back(ERH_SYM_PAYLOAD);
        order_index.push_back(p * ERH_PILOT_PERIOD + n);
      end
    end
    for (int n = pilots * ERH_PILOT_PERIOD; n < spec.payload_symbols; n++) begin
      order_kind.push_back(ERH_SYM_PAYLOAD);
      order_index.push_back(n);
    end

    total = order_kind.size();
    sent  = 0;
    foreach (order_kind[k]) begin
      real value_i, value_q;
      first = (k == 0);
      index = order_index[k];
      gain  = spec.amplitude;
      air   = -1;
      if (order_kind[k] == ERH_SYM_PAYLOAD) begin
        point = $urandom_range(point_count - 1);
        bits = point_bits[point];
        air = payload_air(index);
        value_i = point_i[point];
        value_q = point_q[point];
      end else begin
        int bit_i, bit_q;
        if (order_kind[k] == ERH_SYM_UW) begin
          bit_i = ERH_UW_BITS[2*index];
          bit_q = ERH_UW_BITS[2*index+1];
        end else begin
          bit_i = ERH_PILOT_BITS[2*(index%ERH_PILOT_SYMBOLS)];
          bit_q = ERH_PILOT_BITS[2*(index%ERH_PILOT_SYMBOLS)+1];
          air = pilot_air(index / ERH_PILOT_SYMBOLS, index % ERH_PILOT_SYMBOLS);
          if (index / ERH_PILOT_SYMBOLS == spec.faded_pilot) gain = spec.amplitude * 0.05;
        end
        value_i = (bit_i ? -1.0 : 1.0) / $sqrt(2.0);
        value_q = (bit_q ? -1.0 : 1.0) / $sqrt(2.0);
      end
      if (air >= spec.fade_first && air < spec.fade_first + spec.fade_symbols) gain = gain * fade_gain;
      value_i = gain * value_i + sigma * gaussian();
      value_q = gain * value_q + sigma * gaussian();
      if (spec.abort_after > 0 && sent == spec.abort_after) begin
        @(posedge clk);
        sync_sym_abort <= 1'b1;
        @(posedge clk);
        sync_sym_abort <= 1'b0;
        repeat (2) @(posedge clk);
        return;
      end
      if (first) begin
        sync_desc <= current_desc;
        sent_desc.push_back(current_desc);
        set_reference(sigma, mu, spec.payload_symbols, spec.held_reference);
      end
      if (order_kind[k] == ERH_SYM_PAYLOAD) begin
        expect_bits.push_back(bits);
        expect_i.push_back($signed(quantize(value_i)));
        expect_q.push_back($signed(quantize(value_q)));
        expect_constellation.push_back(spec.constellation);
        expect_zone.push_back(zones[index]);
      end
      if (order_kind[k] == ERH_SYM_PAYLOAD && index == spec.rewrite_at) cfg_fade_flag <= spec.rewrite_flag;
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

  function automatic void clear_current();
    current = '{default: 0};
  endfunction

  // float max-log reference and llr checks
  real llr_worst = 0.0;
  int  llr_checked = 0;
  int  erased_seen = 0;
  int  sign_errors = 0;

  initial clear_current();

  always @(posedge clk) begin
    if (rst_n && demap_llr_valid) begin
      int bits, count, rtl_value, constellation, zone;
      real amp, scale, best0, best1, distance, float_llr, clipped;
      if (ref_i.size() == 0 || expect_bits.size() == 0) begin
        fail("llr with no payload symbol queued");
      end else begin
        constellation = expect_constellation[0];
        zone = expect_zone[0];
        build_constellation(constellation);
        count = bits_per_symbol(constellation);
        if (ref_i[0] != expect_i[0] || ref_q[0] != expect_q[0]) fail("demapper input out of order");
        if (demap_llr_count != count) fail("wrong llr count");
        amp   = ref_amp[0] / 2.0;
        scale = (128.0 + (ref_scale[0] & 127)) / 128.0 / $pow(2.0, ref_scale[0] >> 7);
        bits  = expect_bits[0];

        // erasures against the faded symbols
        current.payload++;
        if (ref_erase[0]) begin
          erased_seen++;
          current.erased++;
        end
        if (zone >= 2) begin
          current.faded++;
          if (ref_erase[0]) current.faded_erased++;
        end
        if (zone == 0) begin
          current.clear++;
          if (ref_erase[0]) current.clear_erased++;
        end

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
          current.esn0_db = $signed(demap_desc[ERH_DESC_ESN0_LSB+:16]) / 256.0;
          current.fade = demap_desc[ERH_DESC_FADE_BIT];
          if (sent_desc.size() == 0) fail("last llr of a burst that was not sent");
          else if (demap_desc[ERH_DESC_SLOT_LSB+:49] != sent_desc[0][ERH_DESC_SLOT_LSB+:49])
            fail("descriptor not forwarded");
          else if (demap_desc[ERH_DESC_ESN0_REF_BIT] != sent_ref[0])
            fail($sformatf("ESN0_REF %0d, expected %0d", demap_desc[ERH_DESC_ESN0_REF_BIT], sent_ref[0]));
          if (sent_desc.size() != 0) void'(sent_desc.pop_front());
          if (sent_ref.size() != 0) void'(sent_ref.pop_front());
          results.push_back(current);
          clear_current();
        end
        void'(ref_i.pop_front());
        void'(ref_q.pop_front());
        void'(ref_amp.pop_front());
        void'(ref_scale.pop_front());
        void'(ref_erase.pop_front());
        void'(expect_bits.pop_front());
        void'(expect_i.pop_front());
        void'(expect_q.pop_front());
        void'(expect_constellation.pop_front());
        void'(expect_zone.pop_front());
      end
    end
  end

  task automatic wait_results(input int count);
    while (results.size() < count) @(posedge clk);
  endtask

  // one burst, then its llrs, then a gap of idle clocks
  task automatic run_burst(input burst_spec_t spec, input int idle, output burst_result_t result);
    results.delete();
    send_burst(spec);
    wait_results(1);
    result = results.pop_front();
    repeat (idle) @(posedge clk);
  endtask

  task automatic run_plain(input int constellation, input int payload_symbols, input real esn0_db,
                           input real amplitude, input int faded_pilot, input bit sync_fade,
                           output burst_result_t result);
    burst_spec_t spec = plain_burst(constellation, payload_symbols, esn0_db, amplitude);
    spec.faded_pilot = faded_pilot;
    spec.sync_fade = sync_fade;
    run_burst(spec, 4, result);
  endtask

  // Es/N0 error statistics of one point
  typedef struct {
    int bursts;
    real sum;
    real sum_sq;
    int fades;
    int erased;
    int faded;
    int faded_erased;
    int clear;
    int clear_erased;
  } point_stats_t;

  function automatic void add_result(inout point_stats_t stats, input burst_result_t result, input real truth_db);
    stats.bursts++;
    stats.sum += result.esn0_db - truth_db;
    stats.sum_sq += (result.esn0_db - truth_db) ** 2;
    stats.fades += result.fade;
    stats.erased += result.erased;
    stats.faded += result.faded;
    stats.faded_erased += result.faded_erased;
    stats.clear += result.clear;
    stats.clear_erased += result.clear_erased;
  endfunction

  function automatic real bias_of(input point_stats_t stats);
    return stats.sum / stats.bursts;
  endfunction

  function automatic real spread_of(input point_stats_t stats);
    real mean = stats.sum / stats.bursts;
    if (stats.bursts < 2) return 0.0;
    return $sqrt((stats.sum_sq - stats.bursts * mean * mean) / (stats.bursts - 1));
  endfunction

  // Bursts of one point, each alone with idle clocks after it or all in one back-to-back
  // stream. The amplitude changes from burst to burst in both.
  task automatic measure_point(input burst_spec_t base, input int bursts, input bit stream, output point_stats_t stats);
    burst_spec_t spec;
    burst_result_t result;
    stats = '{default: 0};
    results.delete();
    for (int n = 0; n < bursts; n++) begin
      spec = base;
      spec.amplitude = 300.0 + $urandom_range(200);
      if (base.fade_symbols != 0) begin
        spec.fade_first = pilot_air(base.fade_block >= 0 ? base.fade_block : n % 5, 0) -
            ((base.fade_align == 0) ? (base.fade_symbols - ERH_PILOT_SYMBOLS) / 2 :
             (base.fade_align == 1) ? base.fade_symbols - ERH_PILOT_SYMBOLS : 0);
      end
      if (stream) begin
        spec.held_reference = (n != 0);
        send_burst(spec);
      end else begin
        run_burst(spec, 100 + $urandom_range(400), result);
        add_result(stats, result, base.esn0_db);
      end
    end
    if (stream) begin
      wait_results(bursts);
      repeat (8) @(posedge clk);
      while (results.size() != 0) add_result(stats, results.pop_front(), base.esn0_db);
    end
  endtask

  function automatic string point_text(input string name, input string mode, input real esn0_db,
                                       input point_stats_t stats);
    return $sformatf("snr %s %s %6.1f dB: bias %.3f dB, std %.3f dB over %0d bursts, %0d fade flags, %0d erased",
                     name, mode, esn0_db, bias_of(stats), spread_of(stats), stats.bursts, stats.fades, stats.erased);
  endfunction

  // target and false fade flags on unfaded bursts
  task automatic sweep_point(input string name, input int constellation, input int payload_symbols, input real esn0_db,
                             input int bursts, input bit stream);
    point_stats_t stats;
    string mode = stream ? "stream" : "alone";
    measure_point(plain_burst(constellation, payload_symbols, esn0_db, 400.0), bursts, stream, stats);
    $display("%s", point_text(name, mode, esn0_db, stats));
    if (magnitude(bias_of(stats)) > BIAS_LIMIT_DB || spread_of(stats) > SPREAD_LIMIT_DB)
      fail($sformatf("snr target missed for %s %s at %.1f dB", name, mode, esn0_db));
    // the flag's figure holds from the FER 1e-2 point of QPSK 1/3 or 16APSK 3/4, whose bursts these are
    if (esn0_db >= (constellation == ERH_CONST_QPSK ? FLAG_QPSK_DB[0] : FLAG_APSK_DB[0]) &&
        stats.fades * 100 > stats.bursts * FLAG_PERCENT)
      fail($sformatf("%0d fade flags on unfaded bursts, %s %s at %.1f dB", stats.fades, name, mode, esn0_db));
  endtask

  // signal faded by fade_db over the given air symbols, centred on a pilot block
  task automatic fade_point(input real esn0_db, input int bursts, input int symbols, input real fade_db);
    point_stats_t stats;
    real faded_share, clear_share;
    burst_spec_t spec = plain_burst(ERH_CONST_QPSK, QPSK_PAYLOAD, esn0_db, 400.0);
    bit erase_on = cfg_snr_ref[ERH_SNR_REF_ERASE_BIT];
    spec.fade_symbols = symbols;
    spec.fade_db = fade_db;
    measure_point(spec, bursts, 1'b0, stats);
    faded_share = real'(stats.faded_erased) / stats.faded;
    clear_share = real'(stats.clear_erased) / stats.clear;
    $display("%s", point_text("qpsk-1542 faded", "alone", esn0_db, stats));
    $display("fade %.0f dB over %0d symbols at %.1f dB: %0d of %0d faded payload symbols erased (%.1f %%), %0d of %0d clear of it (%.3f %%)",
             fade_db, symbols, esn0_db, stats.faded_erased, stats.faded, 100.0 * faded_share, stats.clear_erased,
             stats.clear, 100.0 * clear_share);
    if (stats.fades != stats.bursts)
      fail($sformatf("%0d of %0d faded bursts without the fade flag at %.1f dB", stats.bursts - stats.fades,
                     stats.bursts, esn0_db));
    if (!erase_on) begin
      if (stats.erased != 0) fail($sformatf("%0d payload symbols erased with the erasure off", stats.erased));
    end else if (esn0_db >= ERASE_FROM_DB) begin
      if (faded_share < FADED_ERASED_MIN)
        fail($sformatf("%0d of %0d faded payload symbols erased at %.1f dB", stats.faded_erased, stats.faded, esn0_db));
      if (clear_share > CLEAR_ERASED_MAX)
        fail($sformatf("%0d of %0d payload symbols erased away from the fade at %.1f dB", stats.clear_erased,
                       stats.clear, esn0_db));
      if (esn0_db >= CLEAR_KEPT_FROM_DB && stats.clear_erased != 0)
        fail($sformatf("%0d payload symbols erased away from the fade at %.1f dB", stats.clear_erased, esn0_db));
    end
    if (magnitude(bias_of(stats)) > BIAS_LIMIT_DB || spread_of(stats) > SPREAD_LIMIT_DB)
      fail($sformatf("snr target missed on faded bursts at %.1f dB", esn0_db));
  endtask

  // fade flag on unfaded bursts and on bursts faded across the first, middle or last pilot block, the fade
  // centred on the block or ending or starting with it
  task automatic flag_point(input string name, input int constellation, input int payload_symbols, input real esn0_db,
                            input int bursts);
    point_stats_t stats;
    burst_spec_t spec;
    int pilots = payload_symbols / ERH_PILOT_PERIOD;
    int blocks[7] = '{0, pilots / 2, pilots - 1, pilots / 2, pilots - 1, 0, pilots / 2};
    int aligns[7] = '{0, 0, 0, 1, 1, 2, 2};
    string places[7] = '{"first", "middle", "last", "middle", "last", "first", "middle"};
    string shapes[3] = '{"across", "ending with", "starting with"};
    spec = plain_burst(constellation, payload_symbols, esn0_db, 400.0);
    measure_point(spec, bursts, 1'b0, stats);
    $display("flag %s %6.1f dB: %0d of %0d unfaded bursts flagged", name, esn0_db, stats.fades, stats.bursts);
    if (stats.fades * 100 > FLAG_PERCENT * stats.bursts)
      fail($sformatf("%0d of %0d unfaded bursts flagged, %s at %.1f dB", stats.fades, stats.bursts, name, esn0_db));
    spec.fade_symbols = FLAG_FADE_SYMBOLS;
    spec.fade_db = FLAG_FADE_DB;
    foreach (blocks[b]) begin
      spec.fade_block = blocks[b];
      spec.fade_align = aligns[b];
      measure_point(spec, bursts, 1'b0, stats);
      $display("flag %s %6.1f dB: %0d of %0d bursts faded %s the %s pilot block (%0d) left unflagged", name,
               esn0_db, stats.bursts - stats.fades, stats.bursts, shapes[aligns[b]], places[b], blocks[b]);
      if ((stats.bursts - stats.fades) * 100 > FLAG_PERCENT * stats.bursts)
        fail($sformatf("%0d of %0d bursts faded %s the %s pilot block left unflagged, %s at %.1f dB",
                       stats.bursts - stats.fades, stats.bursts, shapes[aligns[b]], places[b], name, esn0_db));
    end
  endtask

  // unfaded 16apsk high up: inner-ring runs must not read as a fade
  task automatic clean_point(input real esn0_db, input int bursts);
    point_stats_t stats;
    measure_point(plain_burst(ERH_CONST_16APSK, APSK_PAYLOAD, esn0_db, 400.0), bursts, 1'b0, stats);
    $display("%s, ring ratio %.3f", point_text("16apsk-2051", "alone", esn0_db, stats), RING_RATIO / 32.0);
    if (stats.erased != 0) fail($sformatf("%0d payload symbols erased without a fade", stats.erased));
    if (stats.fades != 0) fail($sformatf("%0d fade flags without a fade", stats.fades));
  endtask

  // llr accuracy, flags and abort on short bursts
  task automatic basic_checks();
    burst_result_t result;
    burst_spec_t spec;

    check_signs = 1'b1;
    run_plain(ERH_CONST_QPSK, 600, 16.0, 420.0, -1, 1'b0, result);
    run_plain(ERH_CONST_8PSK, 600, 18.0, 420.0, -1, 1'b0, result);
    run_plain(ERH_CONST_16APSK, 600, 22.0, 420.0, -1, 1'b0, result);
    if (sign_errors != 0) fail($sformatf("%0d llr signs differ from the transmitted bits", sign_errors));
    check_signs = 1'b0;

    run_plain(ERH_CONST_QPSK, 300, 0.0, 500.0, -1, 1'b0, result);
    run_plain(ERH_CONST_8PSK, 300, 4.0, 500.0, -1, 1'b0, result);
    run_plain(ERH_CONST_16APSK, 300, 8.0, 500.0, -1, 1'b0, result);

    // A faded pilot block raises the flag alone where the uw's noise lies below the fade level (6 dB for
    // QPSK at 0.25). Below that only a fade that takes its neighbouring payload too does. The
    // synchronizer's fade bit never reaches the descriptor.
    run_plain(ERH_CONST_QPSK, 800, 10.0, 400.0, 1, 1'b0, result);
    if (!result.fade) fail("a faded pilot block at 10 dB did not raise the fade flag");
    run_plain(ERH_CONST_QPSK, 800, 4.0, 400.0, 1, 1'b0, result);
    if (result.fade) fail("a faded pilot block between clean payload at 4 dB raised the fade flag");
    spec = plain_burst(ERH_CONST_QPSK, 800, 4.0, 400.0);
    spec.fade_symbols = FLAG_FADE_SYMBOLS;
    spec.fade_db = FLAG_FADE_DB;
    spec.fade_first = pilot_air(1, 0) - (FLAG_FADE_SYMBOLS - ERH_PILOT_SYMBOLS) / 2;
    run_burst(spec, 4, result);
    if (!result.fade) fail("a fade across pilot block 1 at 4 dB did not raise the fade flag");
    run_plain(ERH_CONST_QPSK, 300, 10.0, 400.0, -1, 1'b1, result);
    if (result.fade) fail("the synchronizer's fade bit reached the descriptor");

    // WINDOW 8 rewritten to 24 at payload 240 of segment 2, where the window of 24 would already be open. The
    // burst keeps its own 8, whose 16 symbols lie inside the fade across pilot block 2.
    cfg_fade_flag <= FADE_FLAG_MID_BURST[21:0];
    repeat (4) @(posedge clk);
    spec = plain_burst(ERH_CONST_QPSK, QPSK_PAYLOAD, 4.0, 400.0);
    spec.fade_symbols = FLAG_FADE_SYMBOLS;
    spec.fade_db = FLAG_FADE_DB;
    spec.fade_first = pilot_air(2, 0) - (FLAG_FADE_SYMBOLS - ERH_PILOT_SYMBOLS) / 2;
    spec.rewrite_at = 2 * ERH_PILOT_PERIOD + 240;
    spec.rewrite_flag = FADE_FLAG_RESET[21:0];
    run_burst(spec, 4, result);
    if (!result.fade) fail("WINDOW 8 rewritten in mid-burst: a fade across pilot block 2 at 4 dB raised no fade flag");
    cfg_fade_flag <= FADE_FLAG_RESET[21:0];

    // truncated burst, then a normal one
    spec = plain_burst(ERH_CONST_QPSK, 600, 10.0, 400.0);
    spec.abort_after = 200;
    send_burst(spec);
    // the aborted symbols leave the snr unit 240 clocks after they entered
    repeat (400) @(posedge clk);
    expect_bits.delete();
    expect_i.delete();
    expect_q.delete();
    expect_constellation.delete();
    expect_zone.delete();
    ref_i.delete();
    ref_q.delete();
    ref_amp.delete();
    ref_scale.delete();
    ref_erase.delete();
    sent_desc.delete();
    sent_ref.delete();
    clear_current();
    if (aborts_seen != 1 || llr_aborts_seen != 1) fail("abort not forwarded exactly once");
    run_plain(ERH_CONST_16APSK, 300, 14.0, 400.0, -1, 1'b0, result);
  endtask

  string plan;
  int bursts;
  int snr_ref;

  initial begin
    if (!$value$plusargs("plan=%s", plan)) plan = "unit";
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 24;
    if ($value$plusargs("snr_ref=%h", snr_ref)) cfg_snr_ref = snr_ref[27:0];
    aborts_seen = 0;
    llr_aborts_seen = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (200) @(posedge clk);

    case (plan)
      "unit": begin
        basic_checks();
        sweep_point("qpsk-1542", ERH_CONST_QPSK, QPSK_PAYLOAD, 4.0, bursts, 1'b0);
        sweep_point("qpsk-1542", ERH_CONST_QPSK, QPSK_PAYLOAD, 16.0, bursts, 1'b1);
        sweep_point("16apsk-2051", ERH_CONST_16APSK, APSK_PAYLOAD, 6.0, bursts, 1'b1);
      end
      "sweep": begin
        for (int db = -2; db <= 16; db += 2) begin
          sweep_point("qpsk-1542", ERH_CONST_QPSK, QPSK_PAYLOAD, db, bursts, 1'b0);
          sweep_point("qpsk-1542", ERH_CONST_QPSK, QPSK_PAYLOAD, db, bursts, 1'b1);
        end
        for (int db = -2; db <= 16; db += 2) begin
          sweep_point("16apsk-2051", ERH_CONST_16APSK, APSK_PAYLOAD, db, bursts, 1'b0);
          sweep_point("16apsk-2051", ERH_CONST_16APSK, APSK_PAYLOAD, db, bursts, 1'b1);
        end
      end
      "fade": begin
        fade_point(-1.0, bursts, 56, 30.0);
        fade_point(ERASE_FROM_DB, bursts, 56, 30.0);
        fade_point(8.0, bursts, 56, 30.0);
      end
      "clean16": clean_point(16.0, bursts);
      // FER 1e-2 points of QPSK 1/3 and 16APSK 3/4 from the traffic thresholds, then higher
      "flag": begin
        foreach (FLAG_QPSK_DB[n]) flag_point("qpsk-1542", ERH_CONST_QPSK, QPSK_PAYLOAD, FLAG_QPSK_DB[n], bursts);
        foreach (FLAG_APSK_DB[n]) flag_point("16apsk-2051", ERH_CONST_16APSK, APSK_PAYLOAD, FLAG_APSK_DB[n], bursts);
      end
      default: fail({"unknown plan ", plan});
    endcase

    $display("llr checks %0d, worst difference from float max-log %.3f lsb, %0d payload symbols erased", llr_checked,
             llr_worst, erased_seen);
    repeat (400) @(posedge clk);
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
