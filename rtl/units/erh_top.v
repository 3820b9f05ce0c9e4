module erh_top #(
    parameter ENGINES = 8,
    parameter MAX_K = 6144,
    parameter LLR_WIDTH = 6
) (
    clk,
    rst_n,
    test_mode,
    s_axis_sample_tvalid,
    s_axis_sample_tready,
    s_axis_sample_tdata,
    s_axis_sample_tlast,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    m_axis_out_tvalid,
    m_axis_out_tready,
    m_axis_out_tdata,
    m_axis_out_tkeep,
    m_axis_out_tlast,
    m_axis_out_tuser,
    irq
);

  // shared constants, only the widths are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire test_mode;

  input wire s_axis_sample_tvalid;
  output wire s_axis_sample_tready;
  input wire [ERH_SAMPLE_BUS_WIDTH-1:0] s_axis_sample_tdata;
  input wire s_axis_sample_tlast;

  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [ERH_AXIL_ADDR_WIDTH-1:0] s_axil_awaddr;
  input wire [ERH_AXIL_PROT_WIDTH-1:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [ERH_AXIL_DATA_WIDTH-1:0] s_axil_wdata;
  input wire [ERH_AXIL_STRB_WIDTH-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [ERH_AXIL_RESP_WIDTH-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [ERH_AXIL_ADDR_WIDTH-1:0] s_axil_araddr;
  input wire [ERH_AXIL_PROT_WIDTH-1:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [ERH_AXIL_DATA_WIDTH-1:0] s_axil_rdata;
  output wire [ERH_AXIL_RESP_WIDTH-1:0] s_axil_rresp;

  output wire m_axis_out_tvalid;
  input wire m_axis_out_tready;
  output wire [ERH_AXIS_DATA_WIDTH-1:0] m_axis_out_tdata;
  output wire [ERH_AXIS_KEEP_WIDTH-1:0] m_axis_out_tkeep;
  output wire m_axis_out_tlast;
  output wire [ERH_AXIS_USER_WIDTH-1:0] m_axis_out_tuser;

  output wire irq;

  localparam L_MAX = MAX_K / ENGINES;
  localparam LANE_ADDR_WIDTH = $clog2(L_MAX);

  wire                                  top_rst_n;

  // configuration
  wire                                  cfg_agc_enable;
  wire [      ERH_AGC_TARGET_WIDTH-1:0] cfg_agc_target;
  wire [       ERH_AGC_SHIFT_WIDTH-1:0] cfg_agc_shift;
  wire [            ERH_GAIN_WIDTH-1:0] cfg_agc_gain_init;
  wire [        ERH_DC_SHIFT_WIDTH-1:0] cfg_dc_shift;
  wire [           ERH_FLOOR_WIDTH-1:0] cfg_floor_init;
  wire [           ERH_DET_K_WIDTH-1:0] cfg_det_k;
  wire [     ERH_FLOOR_SHIFT_WIDTH-1:0] cfg_floor_shift;
  wire [      ERH_FLOOR_GATE_WIDTH-1:0] cfg_floor_gate;
  wire [      ERH_DET_ENERGY_WIDTH-1:0] cfg_det_energy;
  wire [     ERH_SYNC_TIMING_WIDTH-1:0] cfg_sync_timing;
  wire [      ERH_SYNC_PHASE_WIDTH-1:0] cfg_sync_phase;
  wire [      ERH_FADE_LEVEL_WIDTH-1:0] cfg_fade_level;
  wire [       ERH_FADE_FLAG_WIDTH-1:0] cfg_fade_flag;
  wire [         ERH_SNR_REF_WIDTH-1:0] cfg_snr_ref;
  wire [     ERH_FREQ_PILOTS_WIDTH-1:0] cfg_freq_pilots;
  wire [      ERH_RING_RATIO_WIDTH-1:0] cfg_ring_ratio;
  wire [       ERH_EXT_SCALE_WIDTH-1:0] cfg_ext_scale;
  wire [        ERH_ITER_CAP_WIDTH-1:0] cfg_iter_cap;
  wire                                  cfg_iter_stop;
  wire [ERH_MODCOD_COUNT * ERH_THRESH_WIDTH-1:0] cfg_modcod_thresh;
  wire [ERH_MARGIN_TABLE_ENTRIES * ERH_MARGIN_TABLE_WIDTH-1:0] cfg_margin_table;

  // ingest
  wire                                  ing_valid;
  wire [              ERH_SAMPLE_WIDTH-1:0] ing_i;
  wire [              ERH_SAMPLE_WIDTH-1:0] ing_q;
  wire [                ERH_TIME_WIDTH-1:0] ing_time;
  wire                                  ing_last;
  wire                                  ing_overrun_inc;
  wire                                  ing_saturation_inc;
  wire [            ERH_GAIN_WIDTH-1:0] ing_gain;

  // plan to detector
  wire                                  plan_arm_valid;
  wire                                  det_arm_ready;
  wire [                ERH_SLOT_WIDTH-1:0] plan_arm_slot;
  wire [                ERH_TIME_WIDTH-1:0] plan_arm_start;
  wire [               ERH_APLEN_WIDTH-1:0] plan_arm_length;
  wire [              ERH_MODCOD_WIDTH-1:0] plan_arm_modcod;
  wire [                ERH_SIZE_WIDTH-1:0] plan_arm_size;
  wire [                ERH_BLEN_WIDTH-1:0] plan_arm_burst_len;
  wire                                  det_res_valid;
  wire [                ERH_SLOT_WIDTH-1:0] det_res_slot;
  wire                                  det_res_detected;
  wire [                ERH_TIME_WIDTH-1:0] det_res_uw_time;
  wire [              ERH_METRIC_WIDTH-1:0] det_res_metric;
  wire [                ERH_TIME_WIDTH-1:0] det_bound;
  wire                                  det_bound_valid;
  wire [                ERH_TIME_WIDTH-1:0] det_search_time;
  wire [                ERH_TIME_WIDTH-1:0] det_floor_time;
  wire                                  det_floor_time_valid;
  wire                                  plan_occupied;
  wire                                  plan_agc_hold;
  wire [           ERH_FLOOR_WIDTH-1:0] det_floor;
  wire [             ERH_REF_WIDTH-1:0] det_ref;
  wire [         ERH_REF_AGE_WIDTH-1:0] det_ref_age;
  wire                                  det_ref_ready;
  wire                                  det_agc_step;

  // detector to synchronizer
  wire                                  det_mf_valid;
  wire [                  ERH_MF_WIDTH-1:0] det_mf_i;
  wire [                  ERH_MF_WIDTH-1:0] det_mf_q;
  wire [                ERH_TIME_WIDTH-1:0] det_mf_time;
  wire                                  det_mf_last;
  wire                                  det_burst_valid;
  wire [                ERH_SLOT_WIDTH-1:0] det_burst_slot;
  wire [                ERH_TIME_WIDTH-1:0] det_burst_uw_time;
  wire [              ERH_METRIC_WIDTH-1:0] det_burst_stat_early;
  wire [              ERH_METRIC_WIDTH-1:0] det_burst_stat_peak;
  wire [              ERH_METRIC_WIDTH-1:0] det_burst_stat_late;
  wire [               ERH_PHASE_WIDTH-1:0] det_burst_phase;
  wire [              ERH_MODCOD_WIDTH-1:0] det_burst_modcod;
  wire [                ERH_SIZE_WIDTH-1:0] det_burst_size;
  wire [                ERH_BLEN_WIDTH-1:0] det_burst_len;

  // synchronizer
  wire                                  sync_bank_req;
  wire                                  llr_bank_ack;
  wire                                  llr_bank_ok;
  wire [                ERH_BANK_WIDTH-1:0] llr_bank_id;
  wire                                  sync_drop_valid;
  wire [                ERH_SLOT_WIDTH-1:0] sync_drop_slot;
  wire                                  sync_sym_valid;
  wire [                 ERH_SYM_WIDTH-1:0] sync_sym_i;
  wire [                 ERH_SYM_WIDTH-1:0] sync_sym_q;
  wire [                           1:0] sync_sym_kind;
  wire                                  sync_sym_first;
  wire                                  sync_sym_last;
  wire                                  sync_sym_abort;
  wire [                ERH_DESC_WIDTH-1:0] sync_desc;

  // snr to demapper
  wire                                  snr_sym_valid;
  wire [                 ERH_SYM_WIDTH-1:0] snr_sym_i;
  wire [                 ERH_SYM_WIDTH-1:0] snr_sym_q;
  wire [                           1:0] snr_sym_kind;
  wire                                  snr_sym_first;
  wire                                  snr_sym_last;
  wire                                  snr_sym_abort;
  wire                                  snr_sym_erase;
  wire [                ERH_DESC_WIDTH-1:0] snr_desc;
  wire [                          11:0] snr_amp_ref;
  wire [                          11:0] snr_llr_scale;

  // demapper to llr buffer
  wire                                  demap_llr_valid;
  wire [ERH_SYMBOL_BITS_MAX * LLR_WIDTH-1:0] demap_llr_data;
  wire [       ERH_LLR_COUNT_WIDTH-1:0] demap_llr_count;
  wire                                  demap_llr_first;
  wire                                  demap_llr_last;
  wire                                  demap_llr_abort;
  wire [                ERH_DESC_WIDTH-1:0] demap_desc;
  wire                                  llr_res_valid;
  wire [                ERH_SLOT_WIDTH-1:0] llr_res_slot;
  wire                                  llr_res_truncated;

  // llr buffer to decoder
  wire                                  llr_full_valid;
  wire [                ERH_BANK_WIDTH-1:0] llr_full_bank;
  wire [                ERH_DESC_WIDTH-1:0] llr_full_desc;
  wire                                  iter_take;
  wire [                ERH_BANK_WIDTH-1:0] iter_rd_bank;
  wire [               LANE_ADDR_WIDTH-1:0] iter_rd_sys_addr;
  wire [               LANE_ADDR_WIDTH-1:0] iter_rd_par_addr;
  wire [             ENGINES*LLR_WIDTH-1:0] llr_rd_sys;
  wire [             ENGINES*LLR_WIDTH-1:0] llr_rd_par1;
  wire [             ENGINES*LLR_WIDTH-1:0] llr_rd_par2;
  wire [      ERH_TAIL_BITS*LLR_WIDTH-1:0] llr_tail;
  wire                                  iter_release;
  wire [                ERH_BANK_WIDTH-1:0] iter_release_bank;
  wire [        ERH_BANKS*ERH_BANK_WIDTH-1:0] llr_bank_state;
  wire                                  iter_busy;

  // decoder to output
  wire                                  out_hd_ready;
  wire                                  iter_hd_valid;
  wire [               LANE_ADDR_WIDTH-1:0] iter_hd_addr;
  wire [                       ENGINES-1:0] iter_hd_bits;
  wire                                  iter_hd_last;
  wire [                ERH_DESC_WIDTH-1:0] iter_hd_desc;
  wire [                ERH_ITER_WIDTH-1:0] iter_hd_iterations;

  // plan to output
  wire                                  plan_rec_valid;
  wire                                  out_rec_ready;
  wire [                 ERH_REC_WIDTH-1:0] plan_rec;
  wire                                  out_done_valid;
  wire [                ERH_SLOT_WIDTH-1:0] out_done_slot;
  wire [             ERH_OUTCOME_WIDTH-1:0] out_done_outcome;

  erh_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(top_rst_n)
  );

  erh_ingest u_ingest (
      .clk                 (clk),
      .rst_n               (top_rst_n),
      .s_axis_sample_tvalid(s_axis_sample_tvalid),
      .s_axis_sample_tready(s_axis_sample_tready),
      .s_axis_sample_tdata (s_axis_sample_tdata),
      .s_axis_sample_tlast (s_axis_sample_tlast),
      .cfg_agc_enable      (cfg_agc_enable),
      .cfg_agc_target      (cfg_agc_target),
      .cfg_agc_shift       (cfg_agc_shift),
      .cfg_agc_gain_init   (cfg_agc_gain_init),
      .cfg_dc_shift        (cfg_dc_shift),
      .det_agc_step        (det_agc_step),
      .ing_valid           (ing_valid),
      .ing_i               (ing_i),
      .ing_q               (ing_q),
      .ing_time            (ing_time),
      .ing_last            (ing_last),
      .ing_overrun_inc     (ing_overrun_inc),
      .ing_saturation_inc  (ing_saturation_inc),
      .ing_gain            (ing_gain)
  );

  erh_plan #(
      .ENGINES  (ENGINES),
      .MAX_K    (MAX_K),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_plan (
      .clk                 (clk),
      .rst_n               (top_rst_n),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq),
      .cfg_agc_enable      (cfg_agc_enable),
      .cfg_agc_target      (cfg_agc_target),
      .cfg_agc_shift       (cfg_agc_shift),
      .cfg_agc_gain_init   (cfg_agc_gain_init),
      .cfg_dc_shift        (cfg_dc_shift),
      .cfg_floor_init      (cfg_floor_init),
      .cfg_det_k           (cfg_det_k),
      .cfg_floor_shift     (cfg_floor_shift),
      .cfg_floor_gate      (cfg_floor_gate),
      .cfg_det_energy      (cfg_det_energy),
      .cfg_sync_timing     (cfg_sync_timing),
      .cfg_sync_phase      (cfg_sync_phase),
      .cfg_fade_level      (cfg_fade_level),
      .cfg_fade_flag       (cfg_fade_flag),
      .cfg_snr_ref         (cfg_snr_ref),
      .cfg_freq_pilots     (cfg_freq_pilots),
      .cfg_ring_ratio      (cfg_ring_ratio),
      .cfg_ext_scale       (cfg_ext_scale),
      .cfg_iter_cap        (cfg_iter_cap),
      .cfg_iter_stop       (cfg_iter_stop),
      .cfg_modcod_thresh   (cfg_modcod_thresh),
      .cfg_margin_table    (cfg_margin_table),
      .ing_time            (ing_time),
      .ing_gain            (ing_gain),
      .ing_overrun_inc     (ing_overrun_inc),
      .ing_saturation_inc  (ing_saturation_inc),
      .plan_arm_valid      (plan_arm_valid),
      .det_arm_ready       (det_arm_ready),
      .plan_arm_slot       (plan_arm_slot),
      .plan_arm_start      (plan_arm_start),
      .plan_arm_length     (plan_arm_length),
      .plan_arm_modcod     (plan_arm_modcod),
      .plan_arm_size       (plan_arm_size),
      .plan_arm_burst_len  (plan_arm_burst_len),
      .det_res_valid       (det_res_valid),
      .det_res_slot        (det_res_slot),
      .det_res_detected    (det_res_detected),
      .det_res_uw_time     (det_res_uw_time),
      .det_res_metric      (det_res_metric),
      .det_bound           (det_bound),
      .det_bound_valid     (det_bound_valid),
      .det_search_time     (det_search_time),
      .det_floor_time      (det_floor_time),
      .det_floor_time_valid(det_floor_time_valid),
      .plan_occupied       (plan_occupied),
      .plan_agc_hold       (plan_agc_hold),
      .det_floor           (det_floor),
      .sync_drop_valid     (sync_drop_valid),
      .sync_drop_slot      (sync_drop_slot),
      .llr_res_valid       (llr_res_valid),
      .llr_res_slot        (llr_res_slot),
      .llr_res_truncated   (llr_res_truncated),
      .llr_bank_state      (llr_bank_state),
      .iter_busy           (iter_busy),
      .plan_rec_valid      (plan_rec_valid),
      .out_rec_ready       (out_rec_ready),
      .plan_rec            (plan_rec),
      .out_done_valid      (out_done_valid),
      .out_done_slot       (out_done_slot),
      .out_done_outcome    (out_done_outcome)
  );

  erh_detect u_detect (
      .clk                 (clk),
      .rst_n               (top_rst_n),
      .cfg_floor_init      (cfg_floor_init),
      .cfg_det_k           (cfg_det_k),
      .cfg_floor_shift     (cfg_floor_shift),
      .cfg_floor_gate      (cfg_floor_gate),
      .cfg_det_energy      (cfg_det_energy),
      .ing_valid           (ing_valid),
      .ing_i               (ing_i),
      .ing_q               (ing_q),
      .ing_time            (ing_time),
      .ing_last            (ing_last),
      .det_agc_step        (det_agc_step),
      .plan_arm_valid      (plan_arm_valid),
      .det_arm_ready       (det_arm_ready),
      .plan_arm_slot       (plan_arm_slot),
      .plan_arm_start      (plan_arm_start),
      .plan_arm_length     (plan_arm_length),
      .plan_arm_modcod     (plan_arm_modcod),
      .plan_arm_size       (plan_arm_size),
      .plan_arm_burst_len  (plan_arm_burst_len),
      .det_res_valid       (det_res_valid),
      .det_res_slot        (det_res_slot),
      .det_res_detected    (det_res_detected),
      .det_res_uw_time     (det_res_uw_time),
      .det_res_metric      (det_res_metric),
      .det_bound           (det_bound),
      .det_bound_valid     (det_bound_valid),
      .det_search_time     (det_search_time),
      .det_floor_time      (det_floor_time),
      .det_floor_time_valid(det_floor_time_valid),
      .plan_occupied       (plan_occupied),
      .plan_agc_hold       (plan_agc_hold),
      .ing_gain            (ing_gain),
      .det_floor           (det_floor),
      .det_ref             (det_ref),
      .det_ref_age         (det_ref_age),
      .det_ref_ready       (det_ref_ready),
      .det_mf_valid        (det_mf_valid),
      .det_mf_i            (det_mf_i),
      .det_mf_q            (det_mf_q),
      .det_mf_time         (det_mf_time),
      .det_mf_last         (det_mf_last),
      .det_burst_valid     (det_burst_valid),
      .det_burst_slot      (det_burst_slot),
      .det_burst_uw_time   (det_burst_uw_time),
      .det_burst_stat_early(det_burst_stat_early),
      .det_burst_stat_peak (det_burst_stat_peak),
      .det_burst_stat_late (det_burst_stat_late),
      .det_burst_phase     (det_burst_phase),
      .det_burst_modcod    (det_burst_modcod),
      .det_burst_size      (det_burst_size),
      .det_burst_len       (det_burst_len)
  );

  erh_sync u_sync (
      .clk                 (clk),
      .rst_n               (top_rst_n),
      .cfg_sync_timing     (cfg_sync_timing),
      .cfg_sync_phase      (cfg_sync_phase),
      .cfg_fade_level      (cfg_fade_level),
      .cfg_freq_pilots     (cfg_freq_pilots),
      .ing_valid           (ing_valid),
      .ing_last            (ing_last),
      .ing_time            (ing_time),
      .det_mf_valid        (det_mf_valid),
      .det_mf_i            (det_mf_i),
      .det_mf_q            (det_mf_q),
      .det_mf_time         (det_mf_time),
      .det_mf_last         (det_mf_last),
      .det_burst_valid     (det_burst_valid),
      .det_burst_slot      (det_burst_slot),
      .det_burst_uw_time   (det_burst_uw_time),
      .det_burst_stat_early(det_burst_stat_early),
      .det_burst_stat_peak (det_burst_stat_peak),
      .det_burst_stat_late (det_burst_stat_late),
      .det_burst_phase     (det_burst_phase),
      .det_burst_modcod    (det_burst_modcod),
      .det_burst_size      (det_burst_size),
      .det_burst_len       (det_burst_len),
      .sync_bank_req       (sync_bank_req),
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
      .sync_desc           (sync_desc)
  );

  erh_snr u_snr (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .cfg_fade_level(cfg_fade_level),
      .cfg_fade_flag (cfg_fade_flag),
      .cfg_ring_ratio(cfg_ring_ratio),
      .cfg_snr_ref   (cfg_snr_ref),
      .det_ref       (det_ref),
      .det_ref_age   (det_ref_age),
      .det_ref_ready (det_ref_ready),
      .sync_sym_valid(sync_sym_valid),
      .sync_sym_i    (sync_sym_i),
      .sync_sym_q    (sync_sym_q),
      .sync_sym_kind (sync_sym_kind),
      .sync_sym_first(sync_sym_first),
      .sync_sym_last (sync_sym_last),
      .sync_sym_abort(sync_sym_abort),
      .sync_desc     (sync_desc),
      .snr_sym_valid (snr_sym_valid),
      .snr_sym_i     (snr_sym_i),
      .snr_sym_q     (snr_sym_q),
      .snr_sym_kind  (snr_sym_kind),
      .snr_sym_first (snr_sym_first),
      .snr_sym_last  (snr_sym_last),
      .snr_sym_abort (snr_sym_abort),
      .snr_sym_erase (snr_sym_erase),
      .snr_desc      (snr_desc),
      .snr_amp_ref   (snr_amp_ref),
      .snr_llr_scale (snr_llr_scale)
  );

  erh_demap #(
      .LLR_WIDTH(LLR_WIDTH)
  ) u_demap (
      .clk            (clk),
      .rst_n          (top_rst_n),
      .cfg_ring_ratio (cfg_ring_ratio),
      .snr_sym_valid  (snr_sym_valid),
      .snr_sym_i      (snr_sym_i),
      .snr_sym_q      (snr_sym_q),
      .snr_sym_kind   (snr_sym_kind),
      .snr_sym_first  (snr_sym_first),
      .snr_sym_last   (snr_sym_last),
      .snr_sym_abort  (snr_sym_abort),
      .snr_sym_erase  (snr_sym_erase),
      .snr_desc       (snr_desc),
      .snr_amp_ref    (snr_amp_ref),
      .snr_llr_scale  (snr_llr_scale),
      .demap_llr_valid(demap_llr_valid),
      .demap_llr_data (demap_llr_data),
      .demap_llr_count(demap_llr_count),
      .demap_llr_first(demap_llr_first),
      .demap_llr_last (demap_llr_last),
      .demap_llr_abort(demap_llr_abort),
      .demap_desc     (demap_desc)
  );

  erh_llrbuf #(
      .ENGINES  (ENGINES),
      .MAX_K    (MAX_K),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_llrbuf (
      .clk              (clk),
      .rst_n            (top_rst_n),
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
      .rst_n             (top_rst_n),
      .test_mode         (test_mode),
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

  erh_out #(
      .ENGINES(ENGINES),
      .MAX_K  (MAX_K)
  ) u_out (
      .clk               (clk),
      .rst_n             (top_rst_n),
      .out_hd_ready      (out_hd_ready),
      .iter_hd_valid     (iter_hd_valid),
      .iter_hd_addr      (iter_hd_addr),
      .iter_hd_bits      (iter_hd_bits),
      .iter_hd_last      (iter_hd_last),
      .iter_hd_desc      (iter_hd_desc),
      .iter_hd_iterations(iter_hd_iterations),
      .plan_rec_valid    (plan_rec_valid),
      .out_rec_ready     (out_rec_ready),
      .plan_rec          (plan_rec),
      .out_done_valid    (out_done_valid),
      .out_done_slot     (out_done_slot),
      .out_done_outcome  (out_done_outcome),
      .m_axis_out_tvalid (m_axis_out_tvalid),
      .m_axis_out_tready (m_axis_out_tready),
      .m_axis_out_tdata  (m_axis_out_tdata),
      .m_axis_out_tkeep  (m_axis_out_tkeep),
      .m_axis_out_tlast  (m_axis_out_tlast),
      .m_axis_out_tuser  (m_axis_out_tuser)
  );

endmodule
