module erh_llr_probe #(
    parameter int LLR_WIDTH = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_axis_sample_tvalid,
    input logic                     s_axis_sample_tready,
    input logic [             23:0] s_axis_sample_tdata,
    input logic                     ing_overrun_inc,
    input logic                     det_agc_step,
    input logic                     cfg_agc_enable,
    input logic [             11:0] cfg_agc_gain_init,
    input logic [              3:0] cfg_dc_shift,
    input logic                     ing_valid,
    input logic [             11:0] ing_i,
    input logic [             11:0] ing_q,
    input logic [             31:0] ing_time,
    input logic                     ing_last,
    input logic [             11:0] ing_gain,
    input logic [             31:0] det_floor_time,
    input logic                     det_floor_time_valid,
    input logic                     plan_occupied,
    input logic                     det_mf_valid,
    input logic [             11:0] det_mf_i,
    input logic [             11:0] det_mf_q,
    input logic [             31:0] det_mf_time,
    input logic                     det_burst_valid,
    input logic [              5:0] det_burst_slot,
    input logic [             31:0] det_burst_uw_time,
    input logic [             11:0] det_burst_phase,
    input logic [              3:0] det_burst_modcod,
    input logic [              4:0] det_burst_size,
    input logic [             15:0] det_burst_len,
    input logic                     llr_bank_ack,
    input logic                     llr_bank_ok,
    input logic [              1:0] llr_bank_id,
    input logic                     sync_drop_valid,
    input logic [              5:0] sync_drop_slot,
    input logic                     sync_sym_valid,
    input logic [             11:0] sync_sym_i,
    input logic [             11:0] sync_sym_q,
    input logic [              1:0] sync_sym_kind,
    input logic                     sync_sym_first,
    input logic                     sync_sym_last,
    input logic                     sync_sym_abort,
    input logic [             66:0] sync_desc,
    input logic                     demap_llr_valid,
    input logic [4*LLR_WIDTH - 1:0] demap_llr_data,
    input logic [              2:0] demap_llr_count,
    input logic                     demap_llr_first,
    input logic                     demap_llr_last,
    input logic                     demap_llr_abort,
    input logic [             66:0] demap_desc,
    input logic [             15:0] cfg_sync_timing,
    input logic [             15:0] cfg_sync_phase,
    input logic [              7:0] cfg_fade_level,
    input logic [             21:0] cfg_fade_flag,
    input logic [              7:0] cfg_ring_ratio,
    input logic [             47:0] cfg_freq_pilots,
    input logic [             23:0] cfg_floor_init,
    input logic [             15:0] cfg_det_k,
    input logic [              3:0] cfg_floor_shift,
    input logic [              7:0] cfg_floor_gate,
    input logic [              7:0] cfg_det_energy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "erh_sync_dump.svh"

  // +llr_probe=FOLDER dumps the unit interfaces there and runs the model chain on them at the end
  string folder;
  int dump = 0;

  initial begin
    if ($value$plusargs("llr_probe=%s", folder)) begin
      dump = $fopen({folder, "/probe.txt"}, "w");
      if (dump == 0) $display("TEST FAILED: cannot open %s/probe.txt", folder);
      else $fdisplay(dump, "width %0d", LLR_WIDTH);
    end
  end

  // the rails are sign-extended by hand, because the coverage build printed a signed part-select of
  // the port with the bits above it
  function automatic int rail(logic [11:0] value);
    return value[11] ? int'({20'hfffff, value}) : int'({20'h00000, value});
  endfunction

  // port transfers and conditioned samples so far, and the front-end settings last written out
  longint raw_count = 0;
  longint ing_count = 0;
  logic [16:0] front_seen = '0;
  logic front_written = 0;
  logic was_reset = 0;

  // the plan's occupancy answer of each floor step, two clocks after its query, and the detector
  // registers of that clock, each written where it changes
  // The gain is read three clocks later, in the clock in which the step's block reaches the noise
  // reference. At one sample per four clocks the AGC step of the floor step before lands in
  // between, and the reference judges its gain move before that block.
  logic [31:0] query_time[2];
  logic query_valid[2];
  logic [31:0] answer_time[3];
  logic answer_valid[3];
  logic answer_occupied[3];
  logic [31:0] step_time;
  longint clocks = 0;
  longint step_clock = -1;
  string step_line = "";
  string config_line = "";

  always @(posedge clk) begin
    string line;
    if (!rst_n) begin
      query_valid[0] <= 0;
      query_valid[1] <= 0;
      answer_valid <= '{default: 0};
    end else begin
      query_valid[0] <= det_floor_time_valid;
      query_time[0] <= det_floor_time;
      query_valid[1] <= query_valid[0];
      query_time[1] <= query_time[0];
      answer_valid[0] <= query_valid[1];
      answer_time[0] <= query_time[1];
      answer_occupied[0] <= plan_occupied;
      for (int stage = 1; stage < 3; stage++) begin
        answer_valid[stage] <= answer_valid[stage-1];
        answer_time[stage] <= answer_time[stage-1];
        answer_occupied[stage] <= answer_occupied[stage-1];
      end
    end
    if (dump != 0 && rst_n) begin
      clocks++;
      if (answer_valid[2]) begin
        line = $sformatf("%0d %0d", answer_occupied[2], ing_gain);
        if (line != step_line) $fdisplay(dump, "floor %0d %s", answer_time[2], line);
        step_line = line;
      end
      if (query_valid[1]) begin
        step_time = query_time[1];
        step_clock = clocks;
        line = $sformatf("%0d %0d %0d %0d %0d", cfg_floor_init, cfg_det_k, cfg_floor_shift, cfg_floor_gate,
                         cfg_det_energy);
        if (line != config_line) $fdisplay(dump, "floor_cfg %0d %s", step_time, line);
        config_line = line;
      end
      // the step the SNR unit's reference has reached when it takes it with the first symbol
      if (sync_sym_valid && sync_sym_first) begin
        if (step_clock < 0) $fdisplay(dump, "ref_at -1 0");
        else $fdisplay(dump, "ref_at %0d %0d", step_time, clocks - step_clock);
      end
    end
  end

  function automatic int llr_at(int index);
    return int'($signed(demap_llr_data[index*LLR_WIDTH+:LLR_WIDTH]));
  endfunction

  always @(posedge clk) begin
    if (dump != 0 && !rst_n && !was_reset && raw_count != 0) $fdisplay(dump, "reset");
    was_reset <= !rst_n;
    if (dump != 0 && rst_n) begin
      if (!front_written || {cfg_agc_enable, cfg_agc_gain_init, cfg_dc_shift} != front_seen) begin
        $fdisplay(dump, "front %0d %0d %0d %0d %0d", raw_count, ing_count, cfg_dc_shift, cfg_agc_gain_init,
                  cfg_agc_enable);
        front_seen <= {cfg_agc_enable, cfg_agc_gain_init, cfg_dc_shift};
        front_written <= 1;
      end
      if (s_axis_sample_tvalid && s_axis_sample_tready) begin
        $fdisplay(dump, "raw %0d %0d", rail(s_axis_sample_tdata[11:0]), rail(s_axis_sample_tdata[23:12]));
        raw_count <= raw_count + 1;
      end
      if (ing_valid) ing_count <= ing_count + 1;
      if (ing_overrun_inc) $fdisplay(dump, "overrun %0d", raw_count);
      if (det_agc_step) $fdisplay(dump, "agc_step %0d", ing_count);
      if (ing_valid) $fdisplay(dump, "ing %0d %0d %0d %0d", ing_time, $signed(ing_i), $signed(ing_q), ing_last);
      if (det_mf_valid) $fdisplay(dump, "mf %0d %0d %0d", det_mf_time, $signed(det_mf_i), $signed(det_mf_q));
      if (det_burst_valid) begin
        // the whole FADE_LEVEL register: the level and the settings of the fade flag
        $fdisplay(dump, "cfg %0d %0d %0d %0d %0d", cfg_sync_timing, cfg_sync_phase, {cfg_fade_flag, cfg_fade_level},
                  cfg_ring_ratio, cfg_freq_pilots);
        $fdisplay(dump, "det %0d %0d %0d %0d %0d %0d", det_burst_slot, det_burst_uw_time, det_burst_phase,
                  det_burst_modcod, det_burst_size, det_burst_len);
      end
      if (llr_bank_ack) $fdisplay(dump, "bank %0d %0d", llr_bank_ok, llr_bank_id);
      erh_sync_dump_write(dump, sync_drop_valid, sync_drop_slot, sync_sym_valid, sync_sym_kind, sync_sym_i,
                          sync_sym_q, sync_sym_first, sync_sym_last, sync_sym_abort, sync_desc);
      if (demap_llr_valid)
        $fdisplay(
            dump,
            "llr %0d %0d %0d %0d %0d %0d %0d %017h",
            demap_llr_count,
            demap_llr_first,
            demap_llr_last,
            llr_at(
                0
            ),
            llr_at(
                1
            ),
            llr_at(
                2
            ),
            llr_at(
                3
            ),
            demap_desc
        );
      if (demap_llr_abort) $fdisplay(dump, "llr_abort %017h", demap_desc);
    end
  end

  // the comparison runs when the simulation ends, so that the test's own verdict line is followed by this one
  final begin
    int status;
    if (dump != 0) begin
      $fclose(dump);
      status = $system({"python3 dv/top/llr_chain.py --probe ", folder, "/probe.txt"});
      if (status != 0) $display("TEST FAILED: the model chain differs from the probe, see %s", folder);
    end
  end

endmodule

bind erh_top erh_llr_probe #(
    .LLR_WIDTH(LLR_WIDTH)
) u_llr_probe (
    .clk                 (clk),
    .rst_n               (top_rst_n),
    .s_axis_sample_tvalid(s_axis_sample_tvalid),
    .s_axis_sample_tready(s_axis_sample_tready),
    .s_axis_sample_tdata (s_axis_sample_tdata),
    .ing_overrun_inc     (ing_overrun_inc),
    .det_agc_step        (det_agc_step),
    .cfg_agc_enable      (cfg_agc_enable),
    .cfg_agc_gain_init   (cfg_agc_gain_init),
    .cfg_dc_shift        (cfg_dc_shift),
    .ing_valid           (ing_valid),
    .ing_i               (ing_i),
    .ing_q               (ing_q),
    .ing_time            (ing_time),
    .ing_last            (ing_last),
    .det_mf_valid        (det_mf_valid),
    .det_mf_i            (det_mf_i),
    .det_mf_q            (det_mf_q),
    .det_mf_time         (det_mf_time),
    .det_burst_valid     (det_burst_valid),
    .det_burst_slot      (det_burst_slot),
    .det_burst_uw_time   (det_burst_uw_time),
    .det_burst_phase     (det_burst_phase),
    .det_burst_modcod    (det_burst_modcod),
    .det_burst_size      (det_burst_size),
    .det_burst_len       (det_burst_len),
    .llr_bank_ack        (llr_bank_ack),
    .llr_bank_ok         (llr_bank_ok),
    .llr_bank_id         (llr_bank_id),
    .sync_drop_valid     (sync_drop_valid),
    .sync_drop_slot      (sync_drop_slot),
    .sync_sym_valid      (sync_sym_valid),
    .sync_sym_i          (sync_sym_i),
    .sync_sym_q          (sync_sym_q),
    .sync_sym_kind       (sync_sym_kind),
    .sync_sym_first      (sync_sym_first),
    .sync_sym_last       (sync_sym_last),
    .sync_sym_abort      (sync_sym_abort),
    .sync_desc           (sync_desc),
    .demap_llr_valid     (demap_llr_valid),
    .demap_llr_data      (demap_llr_data),
    .demap_llr_count     (demap_llr_count),
    .demap_llr_first     (demap_llr_first),
    .demap_llr_last      (demap_llr_last),
    .demap_llr_abort     (demap_llr_abort),
    .demap_desc          (demap_desc),
    .cfg_sync_timing     (cfg_sync_timing),
    .cfg_sync_phase      (cfg_sync_phase),
    .cfg_fade_level      (cfg_fade_level),
    .cfg_fade_flag       (cfg_fade_flag),
    .cfg_ring_ratio      (cfg_ring_ratio),
    .cfg_freq_pilots     (cfg_freq_pilots),
    .ing_gain            (ing_gain),
    .det_floor_time      (det_floor_time),
    .det_floor_time_valid(det_floor_time_valid),
    .plan_occupied       (plan_occupied),
    .cfg_floor_init      (cfg_floor_init),
    .cfg_det_k           (cfg_det_k),
    .cfg_floor_shift     (cfg_floor_shift),
    .cfg_floor_gate      (cfg_floor_gate),
    .cfg_det_energy      (cfg_det_energy)
);
