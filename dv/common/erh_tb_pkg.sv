package erh_tb_pkg;

  `include "erh_defs.vh"
  `include "erh_air.vh"
  `include "erh_modcod.vh"
  `include "erh_regmap.vh"
  `include "erh_blocksize.vh"
  `include "erh_burstlen.vh"

  localparam real PI = 3.14159265358979323846;
  localparam real RRC_ROLLOFF = 0.2;
  localparam int RRC_HALF = (ERH_RRC_TAPS - 1) / 2;
  localparam int SAMPLE_MAX = (1 << (ERH_SAMPLE_WIDTH - 1)) - 1;
  localparam int HOST_ABORTED = -1;
  localparam int HOST_TIMED_OUT = -2;
  localparam real SAMPLE_RATE_HZ = 90.0e6;
  localparam int MARGIN_ENTRIES = 16;
  localparam int ITER_CAP_RESET = 8;
  localparam int MARGIN_RESET = 8;
  localparam int ITER_STOP_BIT = 8;

  typedef enum int {
    SPACING_REGULAR,
    SPACING_JITTER,
    SPACING_GROUPED,
    SPACING_OVER_RATE
  } erh_spacing_e;

  // block-size table access

  function automatic int block_bits(int size_index);
    return int'(erh_size_k(size_index[ERH_SIZE_WIDTH-1:0]));
  endfunction

  function automatic int block_f1(int size_index);
    return int'(erh_size_f1(size_index[ERH_SIZE_WIDTH-1:0]));
  endfunction

  function automatic int block_f2(int size_index);
    return int'(erh_size_f2(size_index[ERH_SIZE_WIDTH-1:0]));
  endfunction

  function automatic int modcod_bits(int modcod);
    return int'(erh_modcod_bits(modcod[3:0]));
  endfunction

  function automatic int punct_period(int modcod);
    return int'(erh_punct_period(erh_modcod_rate(modcod[3:0])));
  endfunction

  function automatic int payload_symbols(int modcod, int size_index);
    int k;
    int period;
    int coded;
    k = block_bits(size_index);
    period = punct_period(modcod);
    coded = k + ERH_TAIL_BITS;
    for (int pos = 0; pos < k; pos++) begin
      if (pos % period == 0) coded++;
      if (pos % period == period / 2) coded++;
    end
    return (coded + modcod_bits(modcod) - 1) / modcod_bits(modcod);
  endfunction

  function automatic int burst_samples(int modcod, int size_index);
    int data;
    data = payload_symbols(modcod, size_index);
    return ERH_SAMPLES_PER_SYMBOL *
        (ERH_UW_SYMBOLS + data + ERH_PILOT_SYMBOLS * (data / ERH_PILOT_PERIOD));
  endfunction

  // stored form of ITER_CAP and MARGIN_TABLE caps
  function automatic int clamp_cap(int value);
    if (value < 1) return 1;
    if (value > 16) return 16;
    return value;
  endfunction

  // cap N of a block from its Es/N0 estimate, both in 1/256 dB
  function automatic int iteration_cap(int esn0, int threshold, int cap,
                                       int margins[MARGIN_ENTRIES]);
    int margin;
    int index;
    margin = esn0 - threshold;
    index  = (margin >>> 7) + 4;
    if (index < 0) index = 0;
    if (index > MARGIN_ENTRIES - 1) index = MARGIN_ENTRIES - 1;
    return (margins[index] < cap) ? margins[index] : cap;
  endfunction

  // random source

  // A private xorshift generator keeps stimulus identical in every simulator,
  // because $urandom streams differ between them.
  class erh_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 64'd1;
      void'(next());
      void'(next());
    endfunction

    function bit [63:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      bit [63:0] value;
      value = next();
      return int'(value % 64'(limit));
    endfunction

    function bit coin();
      bit [63:0] value;
      value = next();
      return value[40];
    endfunction

    function real uniform();
      bit [63:0] value;
      value = next() >> 11;
      return (real'(value) + 0.5) / 9007199254740992.0;
    endfunction

    function real gauss();
      real radius;
      real angle;
      radius = $sqrt(-2.0 * $ln(uniform()));
      angle  = 2.0 * PI * uniform();
      return radius * $cos(angle);
    endfunction
  endclass

  // burst and its truth

  class erh_burst;
    int modcod;
    int size_index;
    int k;
    bit payload[];
    bit info[];
    bit coded[];
    real sym_i[];
    real sym_q[];
    int data_symbols;
    int length;
    longint uw_time;
    real esn0_db;
    real freq;
    real delay;
    real ring_ratio;
    bit wrong_crc;
    bit esn0_known;
    real power_db;
    bit faded;

    function new(int modcod, int size_index);
      this.modcod = modcod;
      this.size_index = size_index;
      k = block_bits(size_index);
      esn0_db = 10.0;
      freq = 0.0;
      delay = 0.0;
      wrong_crc = 0;
      esn0_known = 1;
      power_db = 0.0;
      faded = 0;
      // RING_RATIO reset value, 5 fraction bits
      ring_ratio = 91.0 / 32.0;
    endfunction

    function void fill_random(erh_rng rng);
      payload = new[k - ERH_CRC_WIDTH];
      foreach (payload[i]) payload[i] = rng.coin();
    endfunction

    // sample time of the centre of the first UW symbol
    function real centre();
      return real'(uw_time) + delay;
    endfunction

    // burst symbol index of the first symbol of pilot block n, counted from 0
    static function int pilot_symbol(int block);
      return ERH_UW_SYMBOLS + ERH_PILOT_PERIOD * (block + 1) + ERH_PILOT_SYMBOLS * block;
    endfunction
  endclass

  // transmitter

  class erh_transmitter;
    real taps[ERH_RRC_TAPS];
    real energy;

    function new();
      energy = 0.0;
      for (int n = 0; n < ERH_RRC_TAPS; n++) begin
        taps[n] = rrc(real'(n - RRC_HALF) / ERH_SAMPLES_PER_SYMBOL);
        energy += taps[n] * taps[n];
      end
      for (int n = 0; n < ERH_RRC_TAPS; n++) taps[n] = taps[n] / $sqrt(energy);
    endfunction

    // pulse whose peak lies delay samples after the centre tap
    function void delayed_taps(real delay, output real shape[ERH_RRC_TAPS]);
      for (int n = 0; n < ERH_RRC_TAPS; n++)
      shape[n] = rrc((real'(n - RRC_HALF) - delay) / ERH_SAMPLES_PER_SYMBOL) / $sqrt(energy);
    endfunction

    static function real rrc(real t);
      real b;
      real denom;
      b = RRC_ROLLOFF;
      if (t == 0.0) return 1.0 - b + 4.0 * b / PI;
      if ((4.0 * b * t) ** 2 > 0.999999 && (4.0 * b * t) ** 2 < 1.000001)
        return b / $sqrt(
            2.0
        ) * ((1.0 + 2.0 / PI) * $sin(
            PI / (4.0 * b)
        ) + (1.0 - 2.0 / PI) * $cos(
            PI / (4.0 * b)
        ));
      denom = PI * t * (1.0 - (4.0 * b * t) ** 2);
      return ($sin(PI * t * (1.0 - b)) + 4.0 * b * t * $cos(PI * t * (1.0 + b))) / denom;
    endfunction

    static function void crc24(input bit data[], output bit [23:0] crc);
      bit feedback;
      crc = ERH_CRC_INIT;
      foreach (data[i]) begin
        feedback = data[i] ^ crc[23];
        crc = {crc[22:0], 1'b0} ^ (feedback ? ERH_CRC_POLY : 24'd0);
      end
    endfunction

    static function int qpp(int index, int k, int f1, int f2);
      longint x;
      x = longint'(index);
      return int'((longint'(f1) * x + (longint'(f2) * ((x * x) % longint'(k))) % longint'(k))
                  % longint'(k));
    endfunction

    // one constituent encoder, parity per position and the six tail bits
    static function void rsc(input bit u[], output bit parity[], output bit tail[6]);
      bit r1;
      bit r2;
      bit r3;
      bit a;
      r1 = 0;
      r2 = 0;
      r3 = 0;
      parity = new[u.size()];
      foreach (u[i]) begin
        a = u[i] ^ r2 ^ r3;
        parity[i] = a ^ r1 ^ r3;
        r3 = r2;
        r2 = r1;
        r1 = a;
      end
      for (int step = 0; step < 3; step++) begin
        tail[2*step] = r2 ^ r3;
        tail[2*step+1] = r1 ^ r3;
        r3 = r2;
        r2 = r1;
        r1 = 0;
      end
    endfunction

    function void encode(erh_burst burst);
      bit [23:0] crc;
      bit interleaved[];
      bit parity1[];
      bit parity2[];
      bit tail1[6];
      bit tail2[6];
      bit stream[$];
      int period;
      int bits;
      int f1;
      int f2;

      crc24(burst.payload, crc);
      if (burst.wrong_crc) crc[0] = ~crc[0];
      burst.info = new[burst.k];
      foreach (burst.payload[i]) burst.info[i] = burst.payload[i];
      for (int i = 0; i < ERH_CRC_WIDTH; i++) burst.info[burst.k-ERH_CRC_WIDTH+i] = crc[23-i];

      f1 = block_f1(burst.size_index);
      f2 = block_f2(burst.size_index);
      interleaved = new[burst.k];
      foreach (interleaved[i]) interleaved[i] = burst.info[qpp(i, burst.k, f1, f2)];
      rsc(burst.info, parity1, tail1);
      rsc(interleaved, parity2, tail2);

      period = punct_period(burst.modcod);
      for (int pos = 0; pos < burst.k; pos++) begin
        stream.push_back(burst.info[pos]);
        if (pos % period == 0) stream.push_back(parity1[pos]);
        if (pos % period == period / 2) stream.push_back(parity2[pos]);
      end
      for (int i = 0; i < 6; i++) stream.push_back(tail1[i]);
      for (int i = 0; i < 6; i++) stream.push_back(tail2[i]);

      bits = modcod_bits(burst.modcod);
      while (stream.size() % bits != 0) stream.push_back(1'b0);
      burst.coded = new[stream.size()];
      foreach (stream[i]) burst.coded[i] = stream[i];
    endfunction

    static function void qpsk(bit b0, bit b1, output real si, output real sq);
      si = (b0 ? -1.0 : 1.0) / $sqrt(2.0);
      sq = (b1 ? -1.0 : 1.0) / $sqrt(2.0);
    endfunction

    static function void psk8(bit [2:0] bits, output real si, output real sq);
      int n;
      case (bits)
        3'b000:  n = 0;
        3'b001:  n = 1;
        3'b011:  n = 2;
        3'b010:  n = 3;
        3'b110:  n = 4;
        3'b111:  n = 5;
        3'b101:  n = 6;
        default: n = 7;
      endcase
      si = $cos(n * PI / 4.0);
      sq = $sin(n * PI / 4.0);
    endfunction

    // bits is {b0, b1, b2, b3}
    static function void apsk16(bit [3:0] bits, real ratio, output real si, output real sq);
      real inner;
      real radius;
      real angle;
      int  quadrant;
      int  outer;
      inner = $sqrt(16.0 / (4.0 + 12.0 * ratio * ratio));
      case (bits[1:0])
        2'b00:   quadrant = 0;
        2'b10:   quadrant = 1;
        2'b11:   quadrant = 2;
        default: quadrant = 3;
      endcase
      if (bits[3:2] == 2'b11) begin
        radius = inner;
        angle  = PI / 4.0 + quadrant * PI / 2.0;
      end else begin
        // even quadrants run 10, 00, 01 and odd ones 01, 00, 10 in angle
        if (bits[3:2] == 2'b00) outer = 1;
        else if ((bits[3:2] == 2'b10) == (quadrant % 2 == 0)) outer = 0;
        else outer = 2;
        radius = inner * ratio;
        angle  = PI / 12.0 + (3 * quadrant + outer) * PI / 6.0;
      end
      si = radius * $cos(angle);
      sq = radius * $sin(angle);
    endfunction

    function void map_and_frame(erh_burst burst);
      int  bits;
      int  total;
      int  sym;
      real data_i[];
      real data_q[];

      bits = modcod_bits(burst.modcod);
      burst.data_symbols = burst.coded.size() / bits;
      data_i = new[burst.data_symbols];
      data_q = new[burst.data_symbols];
      for (int n = 0; n < burst.data_symbols; n++) begin
        case (bits)
          2: qpsk(burst.coded[2*n], burst.coded[2*n+1], data_i[n], data_q[n]);
          3: psk8({burst.coded[3*n], burst.coded[3*n+1], burst.coded[3*n+2]}, data_i[n], data_q[n]);
          default:
          apsk16({burst.coded[4*n], burst.coded[4*n+1], burst.coded[4*n+2], burst.coded[4*n+3]},
                 burst.ring_ratio, data_i[n], data_q[n]);
        endcase
      end

      total = ERH_UW_SYMBOLS + burst.data_symbols
          + ERH_PILOT_SYMBOLS * (burst.data_symbols / ERH_PILOT_PERIOD);
      burst.sym_i = new[total];
      burst.sym_q = new[total];
      sym = 0;
      for (int n = 0; n < ERH_UW_SYMBOLS; n++) begin
        qpsk(ERH_UW_BITS[2*n], ERH_UW_BITS[2*n+1], burst.sym_i[sym], burst.sym_q[sym]);
        sym++;
      end
      for (int n = 0; n < burst.data_symbols; n++) begin
        burst.sym_i[sym] = data_i[n];
        burst.sym_q[sym] = data_q[n];
        sym++;
        if ((n + 1) % ERH_PILOT_PERIOD == 0) begin
          for (int p = 0; p < ERH_PILOT_SYMBOLS; p++) begin
            qpsk(ERH_PILOT_BITS[2*p], ERH_PILOT_BITS[2*p+1], burst.sym_i[sym], burst.sym_q[sym]);
            sym++;
          end
        end
      end
      burst.length = ERH_SAMPLES_PER_SYMBOL * total;
    endfunction

    // the length cross-checks the generated burst-length table
    function void build(erh_burst burst);
      encode(burst);
      map_and_frame(burst);
      if (burst.length != int'(erh_burst_len(burst.modcod[3:0], burst.size_index[4:0])))
        $error(
            "burst of %0d samples, the table gives %0d",
            burst.length,
            erh_burst_len(
                burst.modcod[3:0], burst.size_index[4:0]
            )
        );
    endfunction
  endclass

  // channel impairments, off until configured

  class erh_impairment;
    bit enabled;

    function new();
      enabled = 0;
    endfunction

    // acts on one burst before noise, first is its first sample
    virtual function void apply(ref real si[], ref real sq[], input int first, input int count,
                                erh_rng rng);
    endfunction

    function void clear();
      enabled = 0;
    endfunction

    // mean power change over count samples, in dB
    virtual function real power_db(int count);
      return 0.0;
    endfunction
  endclass

  class erh_freq_drift extends erh_impairment;
    real rate;

    // rate in cycles per sample per sample
    virtual function void apply(ref real si[], ref real sq[], input int first, input int count,
                                erh_rng rng);
      real phase;
      real re;
      if (!enabled) return;
      for (int n = 0; n < count; n++) begin
        phase = PI * rate * real'(n) * real'(n);
        re = si[first+n] * $cos(phase) - sq[first+n] * $sin(phase);
        sq[first+n] = si[first+n] * $sin(phase) + sq[first+n] * $cos(phase);
        si[first+n] = re;
      end
    endfunction
  endclass

  // Wiener phase, each sample adds a Gaussian step of step_rad deviation
  class erh_phase_noise extends erh_impairment;
    real step_rad;

    // a Lorentzian linewidth gives a step variance of 2 pi linewidth / sample rate
    function void set_linewidth(real linewidth_hz);
      step_rad = $sqrt(2.0 * PI * linewidth_hz / SAMPLE_RATE_HZ);
    endfunction

    virtual function void apply(ref real si[], ref real sq[], input int first, input int count,
                                erh_rng rng);
      real phase;
      real re;
      if (!enabled) return;
      phase = 0.0;
      for (int n = 0; n < count; n++) begin
        phase += step_rad * rng.gauss();
        re = si[first+n] * $cos(phase) - sq[first+n] * $sin(phase);
        sq[first+n] = si[first+n] * $sin(phase) + sq[first+n] * $cos(phase);
        si[first+n] = re;
      end
    endfunction
  endclass

  class erh_scintillation extends erh_impairment;
    real depth;
    real phase_rad;
    real period;

    virtual function void apply(ref real si[], ref real sq[], input int first, input int count,
                                erh_rng rng);
      real gain;
      real phase;
      real re;
      if (!enabled) return;
      for (int n = 0; n < count; n++) begin
        gain = 1.0 - depth * (0.5 - 0.5 * $cos(2.0 * PI * n / period));
        phase = phase_rad * $sin(2.0 * PI * n / period);
        re = gain * (si[first+n] * $cos(phase) - sq[first+n] * $sin(phase));
        sq[first+n] = gain * (si[first+n] * $sin(phase) + sq[first+n] * $cos(phase));
        si[first+n] = re;
      end
    endfunction

    virtual function real power_db(int count);
      real gain;
      real total;
      total = 0.0;
      for (int n = 0; n < count; n++) begin
        gain = 1.0 - depth * (0.5 - 0.5 * $cos(2.0 * PI * n / period));
        total += gain * gain;
      end
      return 10.0 * $log10(total / count);
    endfunction
  endclass

  // deep fade of the signal over a run of symbols, the noise is left as it is
  class erh_fade extends erh_impairment;
    int first_symbol;
    int symbols;
    real depth_db;

    // burst samples covered, from the sample before the first symbol centre
    function int low_sample();
      return ERH_SAMPLES_PER_SYMBOL * first_symbol - 1;
    endfunction

    function int high_sample();
      return ERH_SAMPLES_PER_SYMBOL * (first_symbol + symbols) - 1;
    endfunction

    virtual function void apply(ref real si[], ref real sq[], input int first, input int count,
                                erh_rng rng);
      real gain;
      int index;
      if (!enabled) return;
      gain = 10.0 ** (-depth_db / 20.0);
      for (int n = low_sample(); n < high_sample(); n++) begin
        index = first + RRC_HALF + n;
        if (index < first || index >= first + count) continue;
        si[index] = gain * si[index];
        sq[index] = gain * sq[index];
      end
    endfunction

    virtual function real power_db(int count);
      real gain;
      real total;
      gain  = 10.0 ** (-depth_db / 20.0);
      total = 0.0;
      for (int n = 0; n < count; n++)
        total += (n >= low_sample() && n < high_sample()) ? gain * gain : 1.0;
      return 10.0 * $log10(total / count);
    endfunction
  endclass

  // timing drift stretches the burst by ppm with linear interpolation
  class erh_timing_drift extends erh_impairment;
    real ppm;

    virtual function void apply(ref real si[], ref real sq[], input int first, input int count,
                                erh_rng rng);
      real old_i[];
      real old_q[];
      real position;
      real frac;
      int base;
      if (!enabled) return;
      old_i = new[count];
      old_q = new[count];
      for (int n = 0; n < count; n++) begin
        old_i[n] = si[first+n];
        old_q[n] = sq[first+n];
      end
      for (int n = 0; n < count; n++) begin
        position = real'(n) * (1.0 + ppm * 1.0e-6);
        base = int'($floor(position));
        frac = position - base;
        if (base + 1 < count) begin
          si[first+n] = (1.0 - frac) * old_i[base] + frac * old_i[base+1];
          sq[first+n] = (1.0 - frac) * old_q[base] + frac * old_q[base+1];
        end else begin
          si[first+n] = 0.0;
          sq[first+n] = 0.0;
        end
      end
    endfunction
  endclass

  // a stretch of input: noise with bursts added, then quantized

  class erh_capture;
    real si[];
    real sq[];
    bit [23:0] words[];
    bit last[];
    longint base_time;
    real noise_rms;
    real clip_level;
    int quant_step;
    erh_burst bursts[$];
    erh_impairment impairments[$];
    erh_rng rng;

    function new(int samples, longint base_time, erh_rng rng);
      si = new[samples];
      sq = new[samples];
      last = new[samples];
      this.base_time = base_time;
      this.rng = rng;
      noise_rms = 64.0;
      clip_level = 0.0;
      quant_step = 1;
      foreach (si[n]) begin
        si[n]   = 0.0;
        sq[n]   = 0.0;
        last[n] = 0;
      end
    endfunction

    function int size();
      return si.size();
    endfunction

    // place a built burst with its UW start at sample time uw_time
    function void add_burst(erh_transmitter tx, erh_burst burst, longint uw_time);
      real amplitude;
      real step;
      real re;
      real im;
      int centre;
      int index;
      int first;
      int count;
      real burst_i[];
      real burst_q[];
      real shape[ERH_RRC_TAPS];

      burst.uw_time = uw_time;
      bursts.push_back(burst);
      first   = int'(uw_time - base_time) - RRC_HALF;
      count   = burst.length + 2 * RRC_HALF;
      burst_i = new[count];
      burst_q = new[count];
      foreach (burst_i[n]) begin
        burst_i[n] = 0.0;
        burst_q[n] = 0.0;
      end
      amplitude = noise_rms * $sqrt(10.0 ** (burst.esn0_db / 10.0));
      if (burst.delay != 0.0) tx.delayed_taps(burst.delay, shape);
      else shape = tx.taps;
      foreach (burst.sym_i[s]) begin
        centre = ERH_SAMPLES_PER_SYMBOL * s + RRC_HALF;
        for (int t = 0; t < ERH_RRC_TAPS; t++) begin
          index = centre + t - RRC_HALF;
          burst_i[index] += amplitude * shape[t] * burst.sym_i[s];
          burst_q[index] += amplitude * shape[t] * burst.sym_q[s];
        end
      end

      foreach (impairments[m]) impairments[m].apply(burst_i, burst_q, 0, count, rng);

      step = 2.0 * PI * burst.freq / ERH_SAMPLES_PER_SYMBOL;
      for (int n = 0; n < count; n++) begin
        index = first + n;
        if (index < 0 || index >= si.size()) continue;
        re = burst_i[n] * $cos(step * (n - RRC_HALF)) - burst_q[n] * $sin(step * (n - RRC_HALF));
        im = burst_i[n] * $sin(step * (n - RRC_HALF)) + burst_q[n] * $cos(step * (n - RRC_HALF));
        si[index] += re;
        sq[index] += im;
      end
    endfunction

    // noise is complex with noise_rms per sample, so Es/N0 holds after a unit-energy filter
    function void finish();
      real scale;
      real value_i;
      real value_q;
      words = new[si.size()];
      scale = noise_rms / $sqrt(2.0);
      foreach (si[n]) begin
        value_i = si[n] + scale * rng.gauss();
        value_q = sq[n] + scale * rng.gauss();
        if (clip_level > 0.0) begin
          if (value_i > clip_level) value_i = clip_level;
          if (value_i < -clip_level) value_i = -clip_level;
          if (value_q > clip_level) value_q = clip_level;
          if (value_q < -clip_level) value_q = -clip_level;
        end
        if (quant_step > 1) begin
          value_i = quant_step * $floor(value_i / quant_step + 0.5);
          value_q = quant_step * $floor(value_q / quant_step + 0.5);
        end
        words[n] = {quantize(value_q), quantize(value_i)};
      end
    endfunction

    static function bit [11:0] quantize(real value);
      int level;
      level = int'(value);
      if (level > SAMPLE_MAX) level = SAMPLE_MAX;
      if (level < -SAMPLE_MAX - 1) level = -SAMPLE_MAX - 1;
      return level[11:0];
    endfunction
  endclass

  // output packets

  class erh_packet;
    bit [63:0] data[$];
    bit [7:0] keep[$];
    bit user[$];
    longint end_cycle;
  endclass

  class erh_report;
    bit [31:0] start;
    bit [15:0] aplen;
    bit [15:0] terminal;
    bit [15:0] kbits;
    bit [3:0] modcod;
    bit [5:0] slot;
    bit [2:0] outcome;
    bit [3:0] reason;
    bit crc_ok;
    bit fade;
    bit esn0_ref;
    bit [7:0] iterations;
    bit [15:0] esn0;
    bit [31:0] uw_time;
    bit [31:0] metric;
    bit [15:0] freq;
    bit [15:0] timing;
    bit payload[];
    string error;

    // returns 0 and sets error when the packet shape is wrong
    function bit parse(erh_packet packet);
      int payload_bits;
      int beats;
      error = "";
      if (packet.data.size() < ERH_REPORT_BEATS) begin
        error = $sformatf("packet of %0d beats", packet.data.size());
        return 0;
      end
      for (int b = 0; b < ERH_REPORT_BEATS; b++) begin
        if (!packet.user[b]) error = $sformatf("report beat %0d without tuser", b);
        if (packet.keep[b] != 8'hff)
          error = $sformatf("report beat %0d tkeep %h", b, packet.keep[b]);
      end
      start = packet.data[0][ERH_RPT0_START_LSB+:32];
      aplen = packet.data[0][ERH_RPT0_APLEN_LSB+:16];
      terminal = packet.data[0][ERH_RPT0_TERMINAL_LSB+:16];
      kbits = packet.data[1][ERH_RPT1_KBITS_LSB+:16];
      modcod = packet.data[1][ERH_RPT1_MODCOD_LSB+:4];
      slot = packet.data[1][ERH_RPT1_SLOT_LSB+:6];
      outcome = packet.data[1][ERH_RPT1_OUTCOME_LSB+:3];
      reason = packet.data[1][ERH_RPT1_REASON_LSB+:4];
      crc_ok = packet.data[1][ERH_RPT1_CRC_OK_BIT];
      fade = packet.data[1][ERH_RPT1_FADE_BIT];
      esn0_ref = packet.data[1][ERH_RPT1_ESN0_REF_BIT];
      iterations = packet.data[1][ERH_RPT1_ITER_LSB+:8];
      esn0 = packet.data[1][ERH_RPT1_ESN0_LSB+:16];
      uw_time = packet.data[2][ERH_RPT2_UW_TIME_LSB+:32];
      metric = packet.data[2][ERH_RPT2_METRIC_LSB+:32];
      freq = packet.data[3][ERH_RPT3_FREQ_LSB+:16];
      timing = packet.data[3][ERH_RPT3_TIMING_LSB+:16];

      if (packet.data[1][39:36] != 0 || packet.data[3][63:32] != 0)
        error = "unused report bits set";

      beats = packet.data.size() - ERH_REPORT_BEATS;
      payload_bits = 0;
      if (outcome == ERH_OUTCOME_DECODED || outcome == ERH_OUTCOME_CRC_FAILED) begin
        if (kbits > ERH_CRC_WIDTH) payload_bits = int'(kbits) - ERH_CRC_WIDTH;
      end
      if (beats != (payload_bits + 63) / 64) begin
        error = $sformatf("%0d payload beats for %0d bits", beats, payload_bits);
        return 0;
      end
      payload = new[payload_bits];
      for (int n = 0; n < payload_bits; n++) begin
        payload[n] = packet.data[ERH_REPORT_BEATS+n/64][n%64];
      end
      for (int b = ERH_REPORT_BEATS; b < packet.data.size(); b++) begin
        bit [7:0] want;
        int bytes;
        if (packet.user[b]) error = $sformatf("payload beat %0d with tuser", b);
        bytes = (b == packet.data.size() - 1) ? ((payload_bits - 1) % 64) / 8 + 1 : 8;
        want  = 8'((32'd1 << bytes) - 1);
        if (packet.keep[b] != want)
          error = $sformatf("beat %0d tkeep %h, %h expected", b, packet.keep[b], want);
        if (bytes < 8 && (packet.data[b] >> (8 * bytes)) != 0)
          error = $sformatf("beat %0d has bits set past its last byte", b);
      end
      return error == "";
    endfunction

    function string text();
      return $sformatf(
          "slot %0d outcome %0d reason %0d start %0d aplen %0d modcod %0d kbits %0d term %0d crc %0d iter %0d uw %0d metric %0d esn0 %0d freq %0d timing %0d fade %0d esn0_ref %0d",
          slot,
          outcome,
          reason,
          start,
          aplen,
          modcod,
          kbits,
          terminal,
          crc_ok,
          iterations,
          uw_time,
          metric,
          esn0,
          freq,
          timing,
          fade,
          esn0_ref
      );
    endfunction
  endclass

  // plan entry as written by the host

  class erh_entry;
    bit [31:0] start;
    bit [15:0] aplen;
    bit [3:0] modcod;
    bit [15:0] kbits;
    bit [15:0] terminal;
    int slot;
    longint commit_time;

    function new(longint start, int aplen, int modcod, int kbits, int terminal);
      this.start = start[31:0];
      this.aplen = aplen[15:0];
      this.modcod = modcod[3:0];
      this.kbits = kbits[15:0];
      this.terminal = terminal[15:0];
      slot = -1;
      commit_time = -1;
    endfunction
  endclass

  // expected report with the truth it came from

  // iterations is 0 where the stopping rule decides, or the exact count a test demands, and
  // esn0_ref is -1 where the rules of the report decide it, or the value a test demands
  class erh_expect;
    erh_entry entry;
    erh_burst burst;
    bit [2:0] outcome;
    bit [3:0] reason;
    bit measured;
    bit [7:0] iterations;
    int esn0_ref = -1;
    bit any_outcome;
    bit decode_or_fail;
    bit decode_failed;
    bit overdue;
    int iter_cap;
    bit iter_stop;
    int threshold;
    int margins[MARGIN_ENTRIES];

    function int cap_for(int esn0);
      return iteration_cap(esn0, threshold, iter_cap, margins);
    endfunction
  endclass


  // outcome prediction from the plan rules and the transmitted truth

  class erh_plan_model;
    int max_k;
    int iter_cap;
    bit iter_stop;
    int modcod_thresh[ERH_MODCOD_COUNT];
    int margin_table[MARGIN_ENTRIES];
    bit previous_valid;
    bit [31:0] previous_start;
    bit bound_valid;
    bit [31:0] bound;
    longint late_margin;
    longint capture_end;
    string problem;

    function new(int max_k);
      this.max_k = max_k;
      late_margin = 1024;
      reset();
    endfunction

    // a bound past the last sample moves back to the first sample of the next capture
    function void end_capture(longint last_time);
      bit [31:0] next_first;
      capture_end = last_time;
      next_first  = last_time[31:0] + 32'd1;
      if (bound_valid && after(bound, next_first)) bound = next_first;
    endfunction

    function void raise_bound(bit [31:0] value);
      if (!bound_valid || after(value, bound)) bound = value;
      bound_valid = 1;
    endfunction

    // registers of the iteration cap at their reset values
    function void reset();
      iter_cap = ITER_CAP_RESET;
      iter_stop = 1;
      foreach (modcod_thresh[m]) modcod_thresh[m] = 0;
      foreach (margin_table[i]) margin_table[i] = MARGIN_RESET;
      previous_valid = 0;
      previous_start = '0;
      bound_valid = 0;
      bound = '0;
      capture_end = -1;
      problem = "";
    endfunction

    static function bit after(bit [31:0] a, bit [31:0] b);
      bit [31:0] difference;
      difference = a - b;
      return difference != 0 && !difference[31];
    endfunction

    static function bit [5:0] size_lookup(bit [15:0] kbits);
      return erh_size_lookup_valid_index(kbits);
    endfunction

    // an entry committed well after its start is late, one committed before it is in time
    function erh_expect predict(erh_entry entry, erh_burst bursts[$], longint commit_time);
      erh_expect result;
      bit [5:0] size;
      bit [31:0] aperture_end;
      bit [31:0] effective;
      longint age;

      result = new();
      result.entry = entry;
      result.outcome = ERH_OUTCOME_REJECTED;
      result.reason = ERH_REASON_NONE;
      result.iterations = 0;
      result.measured = 0;
      size = size_lookup(entry.kbits);

      if (entry.modcod >= ERH_MODCOD_COUNT) result.reason = ERH_REASON_MODCOD;
      else if (!size[5]) result.reason = ERH_REASON_SIZE_UNLISTED;
      else if (int'(entry.kbits) > max_k) result.reason = ERH_REASON_SIZE_ABOVE_MAX;
      else if (entry.aplen == 0) result.reason = ERH_REASON_APLEN_ZERO;
      else if (entry.aplen > ERH_APERTURE_MAX) result.reason = ERH_REASON_APLEN_LONG;
      else if (previous_valid && !after(entry.start, previous_start))
        result.reason = ERH_REASON_ORDER;
      if (result.reason != ERH_REASON_NONE) return result;

      // late is judged against the later of the start and the bound
      previous_valid = 1;
      previous_start = entry.start;
      effective = entry.start;
      if (bound_valid && after(bound, effective)) effective = bound;
      age = longint'(32'(32'(commit_time) - effective));
      if (age >= 64'h8000_0000) age = age - 64'h1_0000_0000;
      if (age > late_margin) begin
        result.reason = ERH_REASON_LATE;
        return result;
      end
      if (age > 0) begin
        problem = $sformatf(
            "entry at %0d is neither clearly late nor clearly in time at %0d",
            entry.start,
            commit_time
        );
      end

      aperture_end   = entry.start + 32'(entry.aplen);
      result.outcome = ERH_OUTCOME_NOT_DETECTED;
      foreach (bursts[b]) begin
        bit [31:0] uw;
        uw = bursts[b].uw_time[31:0];
        if (after(entry.start, uw) || !after(aperture_end, uw)) continue;
        if (bound_valid && after(bound, uw)) continue;
        result.burst = bursts[b];
        break;
      end

      if (result.burst == null) begin
        raise_bound(aperture_end);
        return result;
      end

      result.measured = 1;
      raise_bound(result.burst.uw_time[31:0] + 32'(result.burst.length));
      if (result.burst.modcod != int'(entry.modcod)
          || result.burst.size_index != int'(size[4:0])) begin
        problem = "burst format differs from its entry";
      end
      if (capture_end >= 0 && capture_end < result.burst.uw_time + longint'(result.burst.length)
          + ERH_FILTER_TAIL - 1) begin
        result.outcome = ERH_OUTCOME_TRUNCATED;
      end else begin
        result.outcome = result.burst.wrong_crc ? ERH_OUTCOME_CRC_FAILED : ERH_OUTCOME_DECODED;
        result.iter_cap = iter_cap;
        result.iter_stop = iter_stop;
        result.threshold = modcod_thresh[entry.modcod];
        result.margins = margin_table;
      end
      return result;
    endfunction
  endclass

endpackage
