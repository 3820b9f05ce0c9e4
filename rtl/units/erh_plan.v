module erh_plan #(
    parameter ENGINES = 8,
    parameter MAX_K = 6144,
    parameter LLR_WIDTH = 6
) (
    clk,
    rst_n,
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
    irq,
    cfg_agc_enable,
    cfg_agc_target,
    cfg_agc_shift,
    cfg_agc_gain_init,
    cfg_dc_shift,
    cfg_floor_init,
    cfg_det_k,
    cfg_floor_shift,
    cfg_floor_gate,
    cfg_det_energy,
    cfg_sync_timing,
    cfg_sync_phase,
    cfg_fade_level,
    cfg_fade_flag,
    cfg_snr_ref,
    cfg_freq_pilots,
    cfg_ring_ratio,
    cfg_ext_scale,
    cfg_iter_cap,
    cfg_iter_stop,
    cfg_modcod_thresh,
    cfg_margin_table,
    ing_time,
    ing_gain,
    ing_overrun_inc,
    ing_saturation_inc,
    plan_arm_valid,
    det_arm_ready,
    plan_arm_slot,
    plan_arm_start,
    plan_arm_length,
    plan_arm_modcod,
    plan_arm_size,
    plan_arm_burst_len,
    det_res_valid,
    det_res_slot,
    det_res_detected,
    det_res_uw_time,
    det_res_metric,
    det_bound,
    det_bound_valid,
    det_search_time,
    det_floor_time,
    det_floor_time_valid,
    plan_occupied,
    plan_agc_hold,
    det_floor,
    sync_drop_valid,
    sync_drop_slot,
    llr_res_valid,
    llr_res_slot,
    llr_res_truncated,
    llr_bank_state,
    iter_busy,
    plan_rec_valid,
    out_rec_ready,
    plan_rec,
    out_done_valid,
    out_done_slot,
    out_done_outcome
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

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
  output wire irq;

  output wire cfg_agc_enable;
  output wire [ERH_AGC_TARGET_WIDTH-1:0] cfg_agc_target;
  output wire [ERH_AGC_SHIFT_WIDTH-1:0] cfg_agc_shift;
  output wire [ERH_GAIN_WIDTH-1:0] cfg_agc_gain_init;
  output wire [ERH_DC_SHIFT_WIDTH-1:0] cfg_dc_shift;
  output wire [ERH_FLOOR_WIDTH-1:0] cfg_floor_init;
  output wire [ERH_DET_K_WIDTH-1:0] cfg_det_k;
  output wire [ERH_FLOOR_SHIFT_WIDTH-1:0] cfg_floor_shift;
  output wire [ERH_FLOOR_GATE_WIDTH-1:0] cfg_floor_gate;
  output wire [ERH_DET_ENERGY_WIDTH-1:0] cfg_det_energy;
  output wire [ERH_SYNC_TIMING_WIDTH-1:0] cfg_sync_timing;
  output wire [ERH_SYNC_PHASE_WIDTH-1:0] cfg_sync_phase;
  output wire [ERH_FADE_LEVEL_WIDTH-1:0] cfg_fade_level;
  output wire [ERH_FADE_FLAG_WIDTH-1:0] cfg_fade_flag;
  output wire [ERH_SNR_REF_WIDTH-1:0] cfg_snr_ref;
  output wire [ERH_FREQ_PILOTS_WIDTH-1:0] cfg_freq_pilots;
  output wire [ERH_RING_RATIO_WIDTH-1:0] cfg_ring_ratio;
  output wire [ERH_EXT_SCALE_WIDTH-1:0] cfg_ext_scale;
  output wire [ERH_ITER_CAP_WIDTH-1:0] cfg_iter_cap;
  output wire cfg_iter_stop;
  output wire [ERH_MODCOD_COUNT * ERH_THRESH_WIDTH-1:0] cfg_modcod_thresh;
  output wire [ERH_MARGIN_TABLE_ENTRIES * ERH_MARGIN_TABLE_WIDTH-1:0] cfg_margin_table;

  input wire [ERH_TIME_WIDTH-1:0] ing_time;
  input wire [ERH_GAIN_WIDTH-1:0] ing_gain;
  input wire ing_overrun_inc;
  input wire ing_saturation_inc;

  output wire plan_arm_valid;
  input wire det_arm_ready;
  output wire [ERH_SLOT_WIDTH-1:0] plan_arm_slot;
  output wire [ERH_TIME_WIDTH-1:0] plan_arm_start;
  output wire [ERH_APLEN_WIDTH-1:0] plan_arm_length;
  output wire [ERH_MODCOD_WIDTH-1:0] plan_arm_modcod;
  output wire [ERH_SIZE_WIDTH-1:0] plan_arm_size;
  output wire [ERH_BLEN_WIDTH-1:0] plan_arm_burst_len;
  input wire det_res_valid;
  input wire [ERH_SLOT_WIDTH-1:0] det_res_slot;
  input wire det_res_detected;
  input wire [ERH_TIME_WIDTH-1:0] det_res_uw_time;
  input wire [ERH_METRIC_WIDTH-1:0] det_res_metric;
  input wire [ERH_TIME_WIDTH-1:0] det_bound;
  input wire det_bound_valid;
  input wire [ERH_TIME_WIDTH-1:0] det_search_time;
  input wire [ERH_TIME_WIDTH-1:0] det_floor_time;
  input wire det_floor_time_valid;
  output wire plan_occupied;
  output wire plan_agc_hold;
  input wire [ERH_FLOOR_WIDTH-1:0] det_floor;

  input wire sync_drop_valid;
  input wire [ERH_SLOT_WIDTH-1:0] sync_drop_slot;
  input wire llr_res_valid;
  input wire [ERH_SLOT_WIDTH-1:0] llr_res_slot;
  input wire llr_res_truncated;
  input wire [ERH_BANK_STATE_WIDTH-1:0] llr_bank_state;
  input wire iter_busy;

  output wire plan_rec_valid;
  input wire out_rec_ready;
  output wire [ERH_REC_WIDTH-1:0] plan_rec;
  input wire out_done_valid;
  input wire [ERH_SLOT_WIDTH-1:0] out_done_slot;
  input wire [ERH_OUTCOME_WIDTH-1:0] out_done_outcome;

  wire                            cfg_enable;
  wire                            host_wr_en;
  wire [      ERH_SLOT_WIDTH-1:0] host_wr_slot;
  wire [ERH_ENTRY_WORD_WIDTH-1:0] host_wr_word;
  wire [ ERH_AXIL_DATA_WIDTH-1:0] host_wr_data;
  wire [ ERH_AXIL_STRB_WIDTH-1:0] host_wr_strb;
  wire                            host_wr_owned;
  wire                            host_prod_wr_en;
  wire [  ERH_RING_PTR_WIDTH-1:0] host_prod_wr_value;
  wire                            host_prod_wr_ok;
  wire                            host_rd_en;
  wire [      ERH_SLOT_WIDTH-1:0] host_rd_slot;
  wire [ERH_ENTRY_WORD_WIDTH-1:0] host_rd_word;
  wire                            host_rd_ready;
  wire [ ERH_AXIL_DATA_WIDTH-1:0] host_rd_data;
  wire [  ERH_RING_PTR_WIDTH-1:0] ring_prod;
  wire [  ERH_RING_PTR_WIDTH-1:0] ring_cons;
  wire [  ERH_RING_PTR_WIDTH-1:0] ring_pending;
  wire                            ring_armed;
  wire                            ring_empty_event;

  // the slot repeats PLAN_CONS and is only compared in simulation
  wire [                     5:0] unused_done_slot = out_done_slot;

  erh_plan_axil #(
      .ENGINES  (ENGINES),
      .MAX_K    (MAX_K),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_axil (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .irq               (irq),
      .cfg_enable        (cfg_enable),
      .cfg_agc_enable    (cfg_agc_enable),
      .cfg_agc_target    (cfg_agc_target),
      .cfg_agc_shift     (cfg_agc_shift),
      .cfg_agc_gain_init (cfg_agc_gain_init),
      .cfg_dc_shift      (cfg_dc_shift),
      .cfg_floor_init    (cfg_floor_init),
      .cfg_det_k         (cfg_det_k),
      .cfg_floor_shift   (cfg_floor_shift),
      .cfg_floor_gate    (cfg_floor_gate),
      .cfg_det_energy    (cfg_det_energy),
      .cfg_sync_timing   (cfg_sync_timing),
      .cfg_sync_phase    (cfg_sync_phase),
      .cfg_fade_level    (cfg_fade_level),
      .cfg_fade_flag     (cfg_fade_flag),
      .cfg_snr_ref       (cfg_snr_ref),
      .cfg_freq_pilots   (cfg_freq_pilots),
      .cfg_ring_ratio    (cfg_ring_ratio),
      .cfg_ext_scale     (cfg_ext_scale),
      .cfg_iter_cap      (cfg_iter_cap),
      .cfg_iter_stop     (cfg_iter_stop),
      .cfg_modcod_thresh (cfg_modcod_thresh),
      .cfg_margin_table  (cfg_margin_table),
      .ing_time          (ing_time),
      .ing_gain          (ing_gain),
      .ing_overrun_inc   (ing_overrun_inc),
      .ing_saturation_inc(ing_saturation_inc),
      .det_floor         (det_floor),
      .det_detected_inc  (det_res_valid & det_res_detected),
      .llr_bank_state    (llr_bank_state),
      .iter_busy         (iter_busy),
      .out_done_valid    (out_done_valid),
      .out_done_outcome  (out_done_outcome),
      .host_wr_en        (host_wr_en),
      .host_wr_slot      (host_wr_slot),
      .host_wr_word      (host_wr_word),
      .host_wr_data      (host_wr_data),
      .host_wr_strb      (host_wr_strb),
      .host_wr_owned     (host_wr_owned),
      .host_prod_wr_en   (host_prod_wr_en),
      .host_prod_wr_value(host_prod_wr_value),
      .host_prod_wr_ok   (host_prod_wr_ok),
      .host_rd_en        (host_rd_en),
      .host_rd_slot      (host_rd_slot),
      .host_rd_word      (host_rd_word),
      .host_rd_ready     (host_rd_ready),
      .host_rd_data      (host_rd_data),
      .ring_prod         (ring_prod),
      .ring_cons         (ring_cons),
      .ring_pending      (ring_pending),
      .ring_armed        (ring_armed),
      .ring_empty_event  (ring_empty_event)
  );

  erh_plan_ring #(
      .MAX_K(MAX_K)
  ) u_ring (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_enable          (cfg_enable),
      .host_wr_en          (host_wr_en),
      .host_wr_slot        (host_wr_slot),
      .host_wr_word        (host_wr_word),
      .host_wr_data        (host_wr_data),
      .host_wr_strb        (host_wr_strb),
      .host_wr_owned       (host_wr_owned),
      .host_prod_wr_en     (host_prod_wr_en),
      .host_prod_wr_value  (host_prod_wr_value),
      .host_prod_wr_ok     (host_prod_wr_ok),
      .host_rd_en          (host_rd_en),
      .host_rd_slot        (host_rd_slot),
      .host_rd_word        (host_rd_word),
      .host_rd_ready       (host_rd_ready),
      .host_rd_data        (host_rd_data),
      .ring_prod           (ring_prod),
      .ring_cons           (ring_cons),
      .ring_pending        (ring_pending),
      .ring_armed          (ring_armed),
      .ring_empty_event    (ring_empty_event),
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
      .sync_drop_valid     (sync_drop_valid),
      .sync_drop_slot      (sync_drop_slot),
      .llr_res_valid       (llr_res_valid),
      .llr_res_slot        (llr_res_slot),
      .llr_res_truncated   (llr_res_truncated),
      .plan_rec_valid      (plan_rec_valid),
      .out_rec_ready       (out_rec_ready),
      .plan_rec            (plan_rec),
      .out_done_valid      (out_done_valid)
  );

endmodule
