module erh_sync (
    clk,
    rst_n,
    cfg_sync_timing,
    cfg_sync_phase,
    cfg_fade_level,
    cfg_freq_pilots,
    ing_valid,
    ing_last,
    ing_time,
    det_mf_valid,
    det_mf_i,
    det_mf_q,
    det_mf_time,
    det_mf_last,
    det_burst_valid,
    det_burst_slot,
    det_burst_uw_time,
    det_burst_stat_early,
    det_burst_stat_peak,
    det_burst_stat_late,
    det_burst_phase,
    det_burst_modcod,
    det_burst_size,
    det_burst_len,
    sync_bank_req,
    llr_bank_ack,
    llr_bank_ok,
    llr_bank_id,
    sync_drop_valid,
    sync_drop_slot,
    sync_sym_valid,
    sync_sym_i,
    sync_sym_q,
    sync_sym_kind,
    sync_sym_first,
    sync_sym_last,
    sync_sym_abort,
    sync_desc
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_air.vh"
  `include "erh_modcod.vh"
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [ERH_SYNC_TIMING_WIDTH-1:0] cfg_sync_timing;
  input wire [ERH_SYNC_PHASE_WIDTH-1:0] cfg_sync_phase;
  input wire [ERH_FADE_LEVEL_WIDTH-1:0] cfg_fade_level;
  input wire [ERH_FREQ_PILOTS_WIDTH-1:0] cfg_freq_pilots;
  input wire ing_valid;
  input wire ing_last;
  input wire [ERH_TIME_WIDTH-1:0] ing_time;
  input wire det_mf_valid;
  input wire [ERH_MF_WIDTH-1:0] det_mf_i;
  input wire [ERH_MF_WIDTH-1:0] det_mf_q;
  input wire [ERH_TIME_WIDTH-1:0] det_mf_time;
  // capture ends come from the ingest side, the filtered flag lags the last sample by the filter half-span
  /* verilator lint_off UNUSEDSIGNAL */
  input wire det_mf_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire det_burst_valid;
  input wire [ERH_SLOT_WIDTH-1:0] det_burst_slot;
  input wire [ERH_TIME_WIDTH-1:0] det_burst_uw_time;
  input wire [ERH_METRIC_WIDTH-1:0] det_burst_stat_early;
  input wire [ERH_METRIC_WIDTH-1:0] det_burst_stat_peak;
  input wire [ERH_METRIC_WIDTH-1:0] det_burst_stat_late;
  input wire [ERH_PHASE_WIDTH-1:0] det_burst_phase;
  input wire [ERH_MODCOD_WIDTH-1:0] det_burst_modcod;
  input wire [ERH_SIZE_WIDTH-1:0] det_burst_size;
  input wire [ERH_BLEN_WIDTH-1:0] det_burst_len;
  output reg sync_bank_req;
  input wire llr_bank_ack;
  input wire llr_bank_ok;
  input wire [ERH_BANK_WIDTH-1:0] llr_bank_id;
  output reg sync_drop_valid;
  output reg [ERH_SLOT_WIDTH-1:0] sync_drop_slot;
  output wire sync_sym_valid;
  output wire [ERH_SYM_WIDTH-1:0] sync_sym_i;
  output wire [ERH_SYM_WIDTH-1:0] sync_sym_q;
  output wire [ERH_SYNC_KIND_WIDTH-1:0] sync_sym_kind;
  output wire sync_sym_first;
  output wire sync_sym_last;
  output wire sync_sym_abort;
  output wire [ERH_DESC_WIDTH-1:0] sync_desc;

  localparam SAMPLE_DEPTH = 4096;
  localparam WORD_WIDTH = 2 * ERH_MF_WIDTH;
  localparam FIFO_COUNT_WIDTH = 3;
  localparam TW = ERH_TIME_WIDTH;
  localparam PW = ERH_SYNC_ACC_WIDTH;
  // arg D spans four symbols, eight samples: 2^24 / (4096 * 8) per unit
  localparam NCO_SHIFT = 9;
  localparam FREQ_SHIFT = 2;
  // the hold field of every possible MODCOD, the register holds those of MODCODs 0 to 11
  localparam HOLD_FIELDS_WIDTH = (1 << ERH_MODCOD_WIDTH) * ERH_SYNC_HOLD_FIELD_WIDTH;
  // more than four blocks do not fit the symbol buffer
  localparam [ERH_SYNC_HOLD_FIELD_WIDTH-1:0] HOLD_MAX = 4;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_WIDTH = ERH_SLOT_WIDTH + ERH_TIME_WIDTH + ERH_PHASE_WIDTH + ERH_MODCOD_WIDTH + ERH_SIZE_WIDTH +
                           ERH_BLEN_WIDTH;
  localparam CAPTURE_DEPTH = 4;
  localparam [ERH_TIME_WIDTH-1:0] PRE_SPAN = 2 * ERH_UW_SYMBOLS + (ERH_RRC_TAPS - 1) / 2;

  // the detector statistics are part of the contract, timing comes from the pre-pass energies instead
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3*ERH_METRIC_WIDTH-1:0] sync_stats_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign sync_stats_unused = {det_burst_stat_early, det_burst_stat_peak, det_burst_stat_late};

  // input registers and sample buffer writes
  reg                                  sync_mf_valid_s1;
  reg [                WORD_WIDTH-1:0] sync_mf_data_s1;
  reg [ERH_SYNC_SAMPLE_ADDR_WIDTH-1:0] sync_mf_time_s1;
  reg [            ERH_TIME_WIDTH-1:0] sync_mf_next_s1;
  reg                                  sync_mf_valid_s2;
  reg [                WORD_WIDTH-1:0] sync_mf_data_s2;
  reg [ERH_SYNC_SAMPLE_ADDR_WIDTH-1:0] sync_mf_time_s2;
  reg [            ERH_TIME_WIDTH-1:0] sync_mf_next_s2;
  reg [            ERH_TIME_WIDTH-1:0] sync_write_end;

  // a sample is written two clocks after it arrives, so the main pass learns of the write a clock ahead
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_mf_valid_s1 <= 1'b0;
      sync_mf_time_s1  <= {ERH_SYNC_SAMPLE_ADDR_WIDTH{1'b0}};
      sync_mf_next_s1  <= {ERH_TIME_WIDTH{1'b0}};
      sync_mf_valid_s2 <= 1'b0;
      sync_mf_time_s2  <= {ERH_SYNC_SAMPLE_ADDR_WIDTH{1'b0}};
      sync_mf_next_s2  <= {ERH_TIME_WIDTH{1'b0}};
      sync_write_end   <= {ERH_TIME_WIDTH{1'b0}};
    end else begin
      sync_mf_valid_s1 <= det_mf_valid;
      sync_mf_valid_s2 <= sync_mf_valid_s1;
      // the end one past the sample is formed with the input register
      if (det_mf_valid) begin
        sync_mf_time_s1 <= det_mf_time[ERH_SYNC_SAMPLE_ADDR_WIDTH-1:0];
        sync_mf_next_s1 <= det_mf_time + 1'b1;
      end
      if (sync_mf_valid_s1) begin
        sync_mf_time_s2 <= sync_mf_time_s1;
        sync_mf_next_s2 <= sync_mf_next_s1;
      end
      if (sync_mf_valid_s2) begin
        sync_write_end <= sync_mf_next_s2;
      end
    end
  end

  always @(posedge clk) begin
    if (det_mf_valid) begin
      sync_mf_data_s1 <= {det_mf_q, det_mf_i};
    end
    if (sync_mf_valid_s1) begin
      sync_mf_data_s2 <= sync_mf_data_s1;
    end
  end

  // input side: arrival of samples and capture ends
  reg                      sync_ing_valid_s1;
  reg                      sync_ing_last_s1;
  reg [ERH_TIME_WIDTH-1:0] sync_ing_time_s1;
  reg [ERH_TIME_WIDTH-1:0] sync_ing_next_s1;
  reg [ERH_TIME_WIDTH-1:0] sync_ing_end;

  // the input end and the capture-end queue change on the same clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_ing_valid_s1 <= 1'b0;
      sync_ing_last_s1  <= 1'b0;
      sync_ing_time_s1  <= {ERH_TIME_WIDTH{1'b0}};
      sync_ing_next_s1  <= {ERH_TIME_WIDTH{1'b0}};
      sync_ing_end      <= {ERH_TIME_WIDTH{1'b0}};
    end else begin
      sync_ing_valid_s1 <= ing_valid;
      sync_ing_last_s1  <= ing_valid & ing_last;
      if (ing_valid) begin
        sync_ing_time_s1 <= ing_time;
        sync_ing_next_s1 <= ing_time + 1'b1;
      end
      if (sync_ing_valid_s1) begin
        sync_ing_end <= sync_ing_next_s1;
      end
    end
  end

  // one port: the write wins, then the pre-pass, then the main pass
  wire                                  sync_pre_read;
  wire [ERH_SYNC_SAMPLE_ADDR_WIDTH-1:0] sync_pre_addr;
  wire                                  sync_tim_read;
  wire [ERH_SYNC_SAMPLE_ADDR_WIDTH-1:0] sync_tim_addr;
  wire                                  sync_pre_grant;
  wire                                  sync_tim_grant;
  wire                                  sync_ram_en;
  wire [ERH_SYNC_SAMPLE_ADDR_WIDTH-1:0] sync_ram_addr;
  wire [                WORD_WIDTH-1:0] sync_ram_rdata;

  // The main pass is granted the port of the clock after next, when no sample arrives now, and
  // leaves the pre-pass out. Both never run together, which the bound checker asserts.
  assign sync_pre_grant = !sync_mf_valid_s2;
  assign sync_tim_grant = !det_mf_valid;
  assign sync_ram_en = sync_mf_valid_s2 | sync_pre_read | sync_tim_read;
  assign sync_ram_addr = sync_mf_valid_s2 ? sync_mf_time_s2 : sync_pre_read ? sync_pre_addr : sync_tim_addr;

  erh_ram_1rw #(
      .DEPTH(SAMPLE_DEPTH),
      .WIDTH(WORD_WIDTH)
  ) u_sample_buffer (
      .clk      (clk),
      .ram_en   (sync_ram_en),
      .ram_we   (sync_mf_valid_s2),
      .ram_addr (sync_ram_addr),
      .ram_wdata(sync_mf_data_s2),
      .ram_rdata(sync_ram_rdata)
  );

  // capture ends
  wire                        sync_cap_full_unused;
  wire                        sync_cap_empty;
  wire [  ERH_TIME_WIDTH-1:0] sync_cap_head;
  wire [FIFO_COUNT_WIDTH-1:0] sync_cap_count_unused;
  reg                         sync_cap_pop;

  erh_fifo #(
      .DEPTH(CAPTURE_DEPTH),
      .WIDTH(ERH_TIME_WIDTH)
  ) u_capture_ends (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (sync_ing_last_s1),
      .fifo_wdata(sync_ing_time_s1),
      .fifo_full (sync_cap_full_unused),
      .fifo_pop  (sync_cap_pop),
      .fifo_rdata(sync_cap_head),
      .fifo_empty(sync_cap_empty),
      .fifo_count(sync_cap_count_unused)
  );

  // descriptor queue
  wire                        sync_queue_full;
  wire                        sync_queue_empty;
  wire [     QUEUE_WIDTH-1:0] sync_queue_head;
  wire [FIFO_COUNT_WIDTH-1:0] sync_queue_count_unused;
  reg                         sync_queue_pop;
  reg                         sync_overflow_pending;
  reg  [  ERH_SLOT_WIDTH-1:0] sync_overflow_slot;

  erh_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(QUEUE_WIDTH)
  ) u_descriptors (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(det_burst_valid),
      .fifo_wdata({
        det_burst_slot, det_burst_uw_time, det_burst_phase, det_burst_modcod, det_burst_size, det_burst_len
      }),
      .fifo_full(sync_queue_full),
      .fifo_pop(sync_queue_pop),
      .fifo_rdata(sync_queue_head),
      .fifo_empty(sync_queue_empty),
      .fifo_count(sync_queue_count_unused)
  );

  wire [  ERH_SLOT_WIDTH-1:0] sync_head_slot;
  wire [  ERH_TIME_WIDTH-1:0] sync_head_uw_time;
  wire [ ERH_PHASE_WIDTH-1:0] sync_head_phase;
  wire [ERH_MODCOD_WIDTH-1:0] sync_head_modcod;
  wire [  ERH_SIZE_WIDTH-1:0] sync_head_size;
  wire [  ERH_BLEN_WIDTH-1:0] sync_head_len;

  assign {sync_head_slot, sync_head_uw_time, sync_head_phase, sync_head_modcod, sync_head_size, sync_head_len} =
      sync_queue_head;

  // pre-pass
  wire                             sync_pre_done;
  wire [ERH_SYNC_OFFSET_WIDTH-1:0] sync_pre_offset;
  wire [   ERH_SYNC_LOG_WIDTH-1:0] sync_pre_log;
  reg                              sync_pre_start;
  wire                             sync_pre_cancel;

  erh_sync_prepass u_prepass (
      .clk           (clk),
      .rst_n         (rst_n),
      .pre_start     (sync_pre_start),
      .pre_cancel    (sync_pre_cancel),
      .pre_uw_time   (sync_head_uw_time),
      .pre_write_end (sync_write_end),
      .pre_grant     (sync_pre_grant),
      .pre_read      (sync_pre_read),
      .pre_read_addr (sync_pre_addr),
      .pre_read_data (sync_ram_rdata),
      .pre_done      (sync_pre_done),
      .pre_offset    (sync_pre_offset),
      .pre_energy_log(sync_pre_log)
  );

  // main pass
  reg                                   sync_main_start;
  reg  [     ERH_SYNC_OFFSET_WIDTH-1:0] sync_offset;
  reg  [        ERH_SYNC_LOG_WIDTH-1:0] sync_log;
  wire                                  sync_loop_release;
  wire                                  sync_credit_valid;
  wire [ERH_SYNC_BUFFER_ADDR_WIDTH-1:0] sync_credit_count;
  wire [ERH_SYNC_BUFFER_USED_WIDTH-1:0] sync_buffer_used;
  wire                                  sync_tsym_valid;
  wire [     ERH_SYNC_INTERP_WIDTH-1:0] sync_tsym_i;
  wire [     ERH_SYNC_INTERP_WIDTH-1:0] sync_tsym_q;
  wire [      ERH_SYNC_INDEX_WIDTH-1:0] sync_tsym_index;
  wire                                  sync_end_valid;
  wire                                  sync_end_abort;
  wire                                  sync_tim_busy;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                        TW-1:0] sync_fetch_time;
  wire                                  sync_job_full;
  wire                                  sync_truncated;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                        PW-1:0] sync_nco_step;

  assign sync_nco_step = {
    {(PW - ERH_PHASE_WIDTH - NCO_SHIFT) {sync_head_phase[ERH_PHASE_WIDTH-1]}}, sync_head_phase, {NCO_SHIFT{1'b0}}
  };

  erh_sync_timing u_timing (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_sync_timing (cfg_sync_timing),
      .tim_start       (sync_main_start),
      .tim_uw_time     (sync_head_uw_time),
      .tim_burst_len   (sync_head_len),
      .tim_offset      (sync_offset),
      .tim_nco_step    (sync_nco_step),
      .tim_energy_log  (sync_log),
      .tim_write_end   (sync_write_end),
      .tim_ing_end     (sync_ing_end),
      .tim_cap_valid   (!sync_cap_empty),
      .tim_cap_time    (sync_cap_head),
      .tim_grant       (sync_tim_grant),
      .tim_read        (sync_tim_read),
      .tim_read_addr   (sync_tim_addr),
      .tim_read_data   (sync_ram_rdata),
      .tim_loop_release(sync_loop_release),
      .tim_credit_valid(sync_credit_valid),
      .tim_credit_count(sync_credit_count),
      .tim_buffer_used (sync_buffer_used),
      .tim_sym_valid   (sync_tsym_valid),
      .tim_sym_i       (sync_tsym_i),
      .tim_sym_q       (sync_tsym_q),
      .tim_sym_index   (sync_tsym_index),
      .tim_end_valid   (sync_end_valid),
      .tim_end_abort   (sync_end_abort),
      .tim_busy        (sync_tim_busy),
      .tim_truncated   (sync_truncated),
      .tim_fetch_time  (sync_fetch_time)
  );

  // phase recovery
  reg  [        ERH_SYNC_TAG_WIDTH-1:0] sync_tag;
  reg  [        ERH_SYNC_TAG_WIDTH-1:0] sync_phase_tag;
  wire                                  sync_ph_idle;
  wire                                  sync_wr_valid;
  wire [ERH_SYNC_BUFFER_ADDR_WIDTH-1:0] sync_wr_addr;
  wire [           2*ERH_SYM_WIDTH-1:0] sync_wr_data;
  wire                                  sync_job_valid;
  wire [        ERH_SYNC_JOB_WIDTH-1:0] sync_job_data;
  wire                                  sync_delta_valid;
  // the report keeps 16 fraction bits of the frequency
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                        PW-1:0] sync_delta;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         HOLD_FIELDS_WIDTH-1:0] sync_hold_fields;
  wire [ ERH_SYNC_HOLD_FIELD_WIDTH-1:0] sync_hold_field;
  wire [       ERH_SYNC_HOLD_WIDTH-1:0] sync_hold_blocks;

  assign sync_hold_fields = {{(HOLD_FIELDS_WIDTH - ERH_FREQ_PILOTS_WIDTH) {1'b0}}, cfg_freq_pilots};
  assign sync_hold_field = sync_hold_fields[sync_head_modcod*ERH_SYNC_HOLD_FIELD_WIDTH+:ERH_SYNC_HOLD_FIELD_WIDTH];
  assign sync_hold_blocks = (sync_hold_field > HOLD_MAX) ? HOLD_MAX[ERH_SYNC_HOLD_WIDTH-1:0] :
                            sync_hold_field[ERH_SYNC_HOLD_WIDTH-1:0];

  erh_sync_phase u_phase (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_sync_phase (cfg_sync_phase),
      .cfg_fade_level (cfg_fade_level),
      .ph_start       (sync_main_start),
      .ph_symbols     ({1'b0, sync_head_len[ERH_BLEN_WIDTH-1:1]}),
      .ph_hold_blocks (sync_hold_blocks),
      .ph_buffer_used (sync_buffer_used),
      .ph_const       (erh_modcod_const(sync_head_modcod)),
      .ph_tag         (sync_tag),
      .ph_sym_valid   (sync_tsym_valid),
      .ph_sym_i       (sync_tsym_i),
      .ph_sym_q       (sync_tsym_q),
      .ph_sym_index   (sync_tsym_index),
      .ph_end_valid   (sync_end_valid),
      .ph_end_abort   (sync_end_abort),
      .ph_loop_release(sync_loop_release),
      .ph_idle        (sync_ph_idle),
      .ph_wr_valid    (sync_wr_valid),
      .ph_wr_addr     (sync_wr_addr),
      .ph_wr_data     (sync_wr_data),
      .ph_job_valid   (sync_job_valid),
      .ph_job_data    (sync_job_data),
      .ph_delta_valid (sync_delta_valid),
      .ph_delta       (sync_delta)
  );

  // descriptors of the bursts on their way out
  reg [ERH_SYNC_DESC_SLOTS*ERH_DESC_WIDTH-1:0] sync_desc_store;
  reg [ERH_PHASE_WIDTH-1:0] sync_coarse_phase;
  wire [ERH_FREQ_WIDTH-1:0] sync_coarse_freq;
  wire [ERH_FREQ_WIDTH-1:0] sync_fine_freq;

  assign sync_coarse_freq = {
    {(ERH_FREQ_WIDTH - ERH_PHASE_WIDTH - FREQ_SHIFT) {sync_coarse_phase[ERH_PHASE_WIDTH-1]}},
    sync_coarse_phase,
    {FREQ_SHIFT{1'b0}}
  };
  assign sync_fine_freq = sync_coarse_freq + sync_delta[PW-1:PW-ERH_FREQ_WIDTH];

  erh_sync_release u_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .rel_wr_valid    (sync_wr_valid),
      .rel_wr_addr     (sync_wr_addr),
      .rel_wr_data     (sync_wr_data),
      .rel_job_valid   (sync_job_valid),
      .rel_job_data    (sync_job_data),
      .rel_desc_store  (sync_desc_store),
      .rel_credit_valid(sync_credit_valid),
      .rel_credit_count(sync_credit_count),
      .rel_job_full    (sync_job_full),
      .sync_sym_valid  (sync_sym_valid),
      .sync_sym_i      (sync_sym_i),
      .sync_sym_q      (sync_sym_q),
      .sync_sym_kind   (sync_sym_kind),
      .sync_sym_first  (sync_sym_first),
      .sync_sym_last   (sync_sym_last),
      .sync_sym_abort  (sync_sym_abort),
      .sync_desc       (sync_desc)
  );

  // burst control
  localparam STATE_WIDTH = 3;
  localparam [STATE_WIDTH-1:0] SYNC_IDLE = 3'd0;
  localparam [STATE_WIDTH-1:0] SYNC_CLEAN = 3'd1;
  localparam [STATE_WIDTH-1:0] SYNC_REQ = 3'd2;
  localparam [STATE_WIDTH-1:0] SYNC_ACK = 3'd3;
  localparam [STATE_WIDTH-1:0] SYNC_PRE = 3'd4;
  localparam [STATE_WIDTH-1:0] SYNC_MAIN = 3'd5;

  reg  [          STATE_WIDTH-1:0] sync_state;
  reg  [       ERH_BANK_WIDTH-1:0] sync_bank;
  reg                              sync_cap_pop_last;
  wire [       ERH_TIME_WIDTH-1:0] sync_cap_age;
  wire                             sync_cap_stale;
  reg                              sync_bank_drop;
  reg  [       ERH_SLOT_WIDTH-1:0] sync_desc_drop_slot;
  wire [       ERH_TIME_WIDTH-1:0] sync_cap_span;
  wire                             sync_pre_starved;
  wire                             sync_pre_finish;
  wire [ERH_SYNC_OFFSET_WIDTH-1:0] sync_pre_timing;

  assign sync_cap_age = sync_head_uw_time - sync_cap_head;
  assign sync_cap_stale = !sync_cap_empty && !sync_cap_age[TW-1] && (sync_cap_age != {TW{1'b0}});

  // the last pre-pass sample, t0 + 128, needs input up to t0 + 140, which a capture ending earlier never brings
  assign sync_cap_span = sync_cap_head - sync_head_uw_time;
  assign sync_pre_starved = !sync_cap_empty && (sync_cap_span < PRE_SPAN);
  assign sync_pre_cancel = (sync_state == SYNC_PRE) && sync_pre_starved && !sync_pre_done;
  assign sync_pre_finish = (sync_state == SYNC_PRE) && (sync_pre_done || sync_pre_starved);
  assign sync_pre_timing = sync_pre_done ? sync_pre_offset : {ERH_SYNC_OFFSET_WIDTH{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_state <= SYNC_IDLE;
      sync_bank <= {ERH_BANK_WIDTH{1'b0}};
      sync_bank_req <= 1'b0;
      sync_bank_drop <= 1'b0;
      sync_queue_pop <= 1'b0;
      sync_cap_pop <= 1'b0;
      sync_cap_pop_last <= 1'b0;
      sync_pre_start <= 1'b0;
      sync_main_start <= 1'b0;
      sync_offset <= {ERH_SYNC_OFFSET_WIDTH{1'b0}};
      sync_log <= {ERH_SYNC_LOG_WIDTH{1'b0}};
      sync_tag <= {ERH_SYNC_TAG_WIDTH{1'b0}};
      sync_phase_tag <= {ERH_SYNC_TAG_WIDTH{1'b0}};
      sync_coarse_phase <= {ERH_PHASE_WIDTH{1'b0}};
    end else begin
      sync_bank_req <= 1'b0;
      sync_bank_drop <= 1'b0;
      sync_queue_pop <= 1'b0;
      sync_cap_pop <= 1'b0;
      sync_pre_start <= 1'b0;
      sync_main_start <= 1'b0;
      sync_cap_pop_last <= sync_cap_pop;
      case (sync_state)
        SYNC_IDLE: begin
          if (!sync_queue_empty && !sync_queue_pop && sync_ph_idle && !sync_tim_busy && !sync_end_valid) begin
            sync_state <= SYNC_CLEAN;
          end
        end
        SYNC_CLEAN: begin
          // capture ends older than this burst belong to earlier ones
          if (sync_cap_stale && !sync_cap_pop && !sync_cap_pop_last) begin
            sync_cap_pop <= 1'b1;
          end else if (!sync_cap_pop && !sync_cap_pop_last) begin
            sync_bank_req <= 1'b1;
            sync_state <= SYNC_REQ;
          end
        end
        SYNC_REQ: begin
          sync_state <= SYNC_ACK;
        end
        SYNC_ACK: begin
          if (llr_bank_ack && llr_bank_ok) begin
            sync_bank <= llr_bank_id;
            sync_pre_start <= 1'b1;
            sync_state <= SYNC_PRE;
          end else begin
            sync_bank_drop <= 1'b1;
            sync_queue_pop <= 1'b1;
            sync_state <= SYNC_IDLE;
          end
        end
        SYNC_PRE: begin
          // a capture that ends inside the pre-pass span skips the rest, it would wait on the next capture
          if (sync_pre_finish) begin
            sync_offset <= sync_pre_timing;
            sync_log <= sync_pre_log;
            sync_main_start <= 1'b1;
            sync_phase_tag <= sync_tag;
            sync_coarse_phase <= sync_head_phase;
            sync_state <= SYNC_MAIN;
          end
        end
        default: begin
          if (sync_end_valid) begin
            sync_queue_pop <= 1'b1;
            sync_tag <= sync_tag + 1'b1;
            sync_state <= SYNC_IDLE;
          end
        end
      endcase
    end
  end

  // descriptor store writes
  wire [ERH_DESC_WIDTH-1:0] sync_desc_new;
  wire [ERH_FREQ_WIDTH-1:0] sync_coarse_freq_new;

  assign sync_desc_new = {
    {(ERH_DESC_WIDTH - ERH_DESC_ESN0_LSB) {1'b0}},
    sync_pre_timing,
    sync_coarse_freq_new,
    sync_bank,
    sync_head_size,
    sync_head_modcod,
    sync_head_slot
  };

  assign sync_coarse_freq_new = {
    {(ERH_FREQ_WIDTH - ERH_PHASE_WIDTH - FREQ_SHIFT) {sync_head_phase[ERH_PHASE_WIDTH-1]}},
    sync_head_phase,
    {FREQ_SHIFT{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_desc_store <= {(ERH_SYNC_DESC_SLOTS * ERH_DESC_WIDTH) {1'b0}};
    end else begin
      if (sync_pre_finish) begin
        sync_desc_store[sync_tag*ERH_DESC_WIDTH+:ERH_DESC_WIDTH] <= sync_desc_new;
      end
      // the phase stage can finish the uw and a pilot after the main pass has ended and the tag has moved on
      if (sync_delta_valid) begin
        sync_desc_store[sync_phase_tag*ERH_DESC_WIDTH+ERH_DESC_FREQ_LSB+:ERH_FREQ_WIDTH] <= sync_fine_freq;
      end
    end
  end

  // drops: no bank, or a fifth descriptor while four are queued
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_drop_valid <= 1'b0;
      sync_drop_slot <= {ERH_SLOT_WIDTH{1'b0}};
      sync_overflow_pending <= 1'b0;
      sync_overflow_slot <= {ERH_SLOT_WIDTH{1'b0}};
    end else begin
      sync_drop_valid <= 1'b0;
      if (det_burst_valid && sync_queue_full) begin
        sync_overflow_pending <= 1'b1;
        sync_overflow_slot <= det_burst_slot;
      end
      if (sync_bank_drop) begin
        sync_drop_valid <= 1'b1;
        sync_drop_slot  <= sync_desc_drop_slot;
      end else if (sync_overflow_pending) begin
        sync_drop_valid <= 1'b1;
        sync_drop_slot <= sync_overflow_slot;
        sync_overflow_pending <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (sync_state == SYNC_ACK) begin
      sync_desc_drop_slot <= sync_head_slot;
    end
  end

endmodule
