module erh_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         out_done_valid,
    input logic [  2:0] out_done_outcome,
    input logic         plan_rec_valid,
    input logic         out_rec_ready,
    input logic [  3:0] plan_rec_reason,
    input logic [  5:0] llr_bank_state,
    input logic         sync_drop_valid,
    input logic         llr_res_valid,
    input logic         llr_res_truncated,
    input logic         ing_overrun_inc,
    input logic         ing_saturation_inc,
    input logic         det_res_valid,
    input logic         det_res_detected,
    input logic         m_axis_out_tvalid,
    input logic         m_axis_out_tready,
    input logic         iter_take,
    input logic         out_hd_ready,
    input logic         llr_full_valid,
    input logic [  3:0] llr_full_modcod,
    input logic [ 15:0] llr_full_esn0,
    input logic         iter_hd_valid,
    input logic         iter_hd_last,
    input logic [  7:0] iter_hd_iterations,
    input logic [  4:0] cfg_iter_cap,
    input logic         cfg_iter_stop,
    input logic [191:0] cfg_modcod_thresh,
    input logic [ 79:0] cfg_margin_table,
    input logic         irq
);

  // every outcome leaves the block
  genvar code;
  generate
    for (code = 0; code < 6; code++) begin : g_outcome
      cover property (@(posedge clk) disable iff (!rst_n) out_done_valid && out_done_outcome == code);
    end
    for (code = 1; code < 8; code++) begin : g_reason
      cover property (@(posedge clk) disable iff (!rst_n)
          plan_rec_valid && out_rec_ready && plan_rec_reason == code);
    end
  endgenerate

  // no free bank
  cover property (@(posedge clk) disable iff (!rst_n)
      llr_bank_state[1:0] != 2'd0 && llr_bank_state[3:2] != 2'd0 && llr_bank_state[5:4] != 2'd0);

  // drops, truncation and input limits
  cover property (@(posedge clk) disable iff (!rst_n) sync_drop_valid);
  cover property (@(posedge clk) disable iff (!rst_n) llr_res_valid && llr_res_truncated);
  cover property (@(posedge clk) disable iff (!rst_n) ing_overrun_inc);
  cover property (@(posedge clk) disable iff (!rst_n) ing_saturation_inc);

  // detection results
  cover property (@(posedge clk) disable iff (!rst_n) det_res_valid && det_res_detected);
  cover property (@(posedge clk) disable iff (!rst_n) det_res_valid && !det_res_detected);

  // output backpressure and a decoder held at the hand-over
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_out_tvalid && !m_axis_out_tready);
  cover property (@(posedge clk) disable iff (!rst_n) llr_full_valid && !out_hd_ready);
  cover property (@(posedge clk) disable iff (!rst_n) iter_take);

  // cap and stop setting sampled at the take
  function automatic int table_cap(input logic [3:0] modcod_code, input logic [15:0] esn0,
                                   input logic [191:0] thresholds, input logic [79:0] table_words);
    int modcod;
    int margin;
    int index;
    modcod = int'(modcod_code);
    margin = int'($signed(esn0));
    if (modcod < 12) margin -= int'($signed(thresholds[modcod*16+:16]));
    index = (margin >= 0 ? margin / 128 : -((-margin + 127) / 128)) + 4;
    index = index < 0 ? 0 : (index > 15 ? 15 : index);
    return int'(table_words[index*5+:5]);
  endfunction

  int   block_cap;
  int   block_table_cap;
  logic block_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_cap       <= 16;
      block_table_cap <= 16;
      block_stop      <= 1'b0;
    end else if (iter_take) begin
      block_cap <= int'(cfg_iter_cap);
      block_table_cap <= table_cap(
          llr_full_modcod, llr_full_esn0, cfg_modcod_thresh, cfg_margin_table
      );
      block_stop <= cfg_iter_stop;
    end
  end

  // iteration counts at the hand-over
  logic handover;
  int   iterations;
  int   cap;
  assign handover   = iter_hd_valid && iter_hd_last;
  assign iterations = int'(iter_hd_iterations);
  assign cap        = block_table_cap < block_cap ? block_table_cap : block_cap;

  // early stop, full cap with the stop enabled, margin cap below ITER_CAP
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && block_stop && iterations[0] && iterations < 2 * cap);
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && block_stop && cap >= 2 && iterations == 2 * cap);
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && block_table_cap < block_cap && iterations == 2 * block_table_cap);

  // interrupt
  cover property (@(posedge clk) disable iff (!rst_n) irq);

endmodule

bind erh_top erh_cover u_cover (
    .clk               (clk),
    .rst_n             (top_rst_n),
    .out_done_valid    (out_done_valid),
    .out_done_outcome  (out_done_outcome),
    .plan_rec_valid    (plan_rec_valid),
    .out_rec_ready     (out_rec_ready),
    .plan_rec_reason   (plan_rec[ERH_REC_REASON_LSB+:ERH_REASON_WIDTH]),
    .llr_bank_state    (llr_bank_state),
    .sync_drop_valid   (sync_drop_valid),
    .llr_res_valid     (llr_res_valid),
    .llr_res_truncated (llr_res_truncated),
    .ing_overrun_inc   (ing_overrun_inc),
    .ing_saturation_inc(ing_saturation_inc),
    .det_res_valid     (det_res_valid),
    .det_res_detected  (det_res_detected),
    .m_axis_out_tvalid (m_axis_out_tvalid),
    .m_axis_out_tready (m_axis_out_tready),
    .iter_take         (iter_take),
    .out_hd_ready      (out_hd_ready),
    .llr_full_valid    (llr_full_valid),
    .llr_full_modcod   (llr_full_desc[ERH_DESC_MODCOD_LSB+:4]),
    .llr_full_esn0     (llr_full_desc[ERH_DESC_ESN0_LSB+:16]),
    .iter_hd_valid     (iter_hd_valid),
    .iter_hd_last      (iter_hd_last),
    .iter_hd_iterations(iter_hd_iterations),
    .cfg_iter_cap      (cfg_iter_cap),
    .cfg_iter_stop     (cfg_iter_stop),
    .cfg_modcod_thresh (cfg_modcod_thresh),
    .cfg_margin_table  (cfg_margin_table),
    .irq               (irq)
);
