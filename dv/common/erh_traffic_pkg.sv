package erh_traffic_pkg;

  import erh_tb_pkg::*;

  `include "erh_traffic_thresholds.svh"
  `include "erh_traffic_thresholds_llr5.svh"
  `include "erh_traffic_thresholds_llr7.svh"

  localparam real TRAFFIC_TOP_ESN0_DB = 16.0;
  localparam real TRAFFIC_FREQ_SPAN = 0.03;
  localparam int TRAFFIC_GUARD = 8 * ERH_SAMPLES_PER_SYMBOL;
  localparam int TRAFFIC_CAP_LOW = 4;
  localparam int TRAFFIC_SCALE_LOW = 12;
  localparam int TRAFFIC_SCALE_RESET = 16;
  localparam real TRAFFIC_LOUD_LOW_DB = 20.0;
  localparam real TRAFFIC_LOUD_SPAN_DB = 6.0;
  localparam int TRAFFIC_DC_MAX = 200;
  localparam int TRAFFIC_DC_SHIFT_LOW = 10;
  localparam int TRAFFIC_DC_SHIFT_HIGH = 12;
  localparam int TRAFFIC_DC_SHIFT_FAST = 8;
  localparam int TRAFFIC_DC_LEAD = 6000;
  localparam int TRAFFIC_OVERRUN_LOW = 12;
  localparam int TRAFFIC_OVERRUN_HIGH = 48;

  // payload-buffer halves, banks and the burst that finds them all busy
  localparam int TRAFFIC_DROP_DEPTH = 2 + ERH_BANKS + 1;

  typedef enum int {
    TRAFFIC_BURST,
    TRAFFIC_EMPTY,
    TRAFFIC_INVALID,
    TRAFFIC_LATE
  } erh_traffic_kind_e;

  // iteration and extrinsic registers as written, with the clock and sample time of the write

  class erh_decoder_setting;
    int cap;
    bit stop;
    int ext_scale;
    int thresholds[ERH_MODCOD_COUNT];
    int margins[MARGIN_ENTRIES];
    longint write_cycle;
    longint done_cycle;
    longint write_sample;

    function new();
      cap = ITER_CAP_RESET;
      stop = 1;
      ext_scale = TRAFFIC_SCALE_RESET;
      foreach (thresholds[m]) thresholds[m] = 0;
      foreach (margins[i]) margins[i] = MARGIN_RESET;
      write_cycle = 0;
      done_cycle = 0;
      write_sample = 0;
    endfunction

    function erh_decoder_setting copy();
      erh_decoder_setting result;
      result = new();
      result.cap = cap;
      result.stop = stop;
      result.ext_scale = ext_scale;
      result.thresholds = thresholds;
      result.margins = margins;
      return result;
    endfunction

    // the half-iteration counts that the stopping rule allows under this setting
    function bit allows(int modcod, int esn0, int count, bit crc_failed);
      int block_cap;
      block_cap = iteration_cap(esn0, thresholds[modcod], cap, margins);
      if (count == 2 * block_cap) return 1;
      if (crc_failed || !stop) return 0;
      return count % 2 == 1 && count >= 3 && count <= 2 * block_cap - 1;
    endfunction

    function string text();
      return $sformatf("CAP %0d STOP %0d EXT_SCALE %0d written at sample %0d", cap, stop, ext_scale,
                       write_sample);
    endfunction

    // the line that the model decode reads for the block's MODCOD
    function string line(int modcod);
      string result;
      result = $sformatf("setting %0d %0d %0d %0d", cap, stop, ext_scale, thresholds[modcod]);
      foreach (margins[i]) result = {result, $sformatf(" %0d", margins[i])};
      return result;
    endfunction
  endclass

  // one planned ring entry and the burst on air in its aperture

  class erh_traffic_entry;
    erh_traffic_kind_e kind;
    erh_entry entry;
    erh_burst burst;
    int segment;
    longint earliest_commit;
    bit may_fail;
    bit [2:0] predicted;
    bit [2:0] seen;
    bit reported;
    bit loud;
    int gain_reads;
    bit [31:0] gain_first;
    bit [31:0] gain_last;
    longint first_cycle;
    longint end_cycle;
    string note;

    function new(erh_traffic_kind_e kind, erh_entry entry, int segment);
      this.kind = kind;
      this.entry = entry;
      this.segment = segment;
      burst = null;
      earliest_commit = -1;
      may_fail = 0;
      loud = 0;
      gain_reads = 0;
      note = "";
    endfunction
  endclass

  // a register rewrite at a sample time

  class erh_traffic_rewrite;
    longint at_sample;
    erh_decoder_setting setting;
    bit [ERH_MODCOD_COUNT-1:0] threshold_written;
    bit cap_written;
    bit scale_written;
  endclass

  // output readiness from a sample time on, 0 for a full stall

  class erh_traffic_sink_step;
    longint at_sample;
    int ready_percent;
  endclass

  // contiguous samples played as one capture, with tlast on the last one when cut is set

  class erh_traffic_segment;
    longint first;
    longint last;
    bit cut;
    erh_burst bursts[$];
    longint uw_times[$];
    erh_capture capture;
  endclass

  // front-end settings of a run, drawn with +ERH_FRONT

  class erh_front_end;
    bit agc;
    int agc_target;
    int agc_shift;
    bit dc;
    int dc_shift;
    int dc_i;
    int dc_q;
    int loud_percent;
    int overrun_samples;

    function new();
      agc = 0;
      agc_target = 0;
      agc_shift = 0;
      dc = 0;
      dc_shift = 0;
      dc_i = 0;
      dc_q = 0;
      loud_percent = 0;
      overrun_samples = 0;
    endfunction

    function bit [31:0] ctrl(bit enable);
      return {30'd0, agc, enable};
    endfunction

    function string text();
      return $sformatf("AGC %0d (target %0d, shift %0d), DC removal %0d (shift %0d, offset %0d, %0d), %0d%% loud bursts, overrun run of %0d samples",
                       agc, agc_target, agc_shift, dc, dc_shift, dc_i, dc_q, loud_percent, overrun_samples);
    endfunction
  endclass

  // a planned stream from one reset to the next

  class erh_traffic_stream;
    erh_traffic_entry entries[$];
    erh_traffic_segment segments[$];
    erh_traffic_rewrite rewrites[$];
    erh_traffic_sink_step sink_steps[$];
    longint stall_first[$];
    longint stall_last[$];
    longint disable_at[$];
    longint enable_at[$];
    longint overrun_at[$];
    int overrun_samples[$];
    longint reset_sample;

    function new();
      reset_sample = -1;
    endfunction
  endclass

endpackage
