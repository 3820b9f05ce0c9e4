module erh_iter_checker #(
    parameter int ENGINES = 8,
    parameter int MAX_K = 6144,
    parameter int LLR_WIDTH = 6,
    parameter int STOP_WAIT = 6,
    parameter int HALF_OVERHEAD = 150,
    parameter int ADDR_WIDTH = $clog2(MAX_K / ENGINES),
    parameter int LEN_WIDTH = $clog2(MAX_K / ENGINES + 1),
    parameter int BANK_WIDTH = $clog2(ENGINES),
    parameter int DESC_WIDTH = 67
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             iter_half_go,
    input logic                             iter_interleaved,
    input logic [            LEN_WIDTH-1:0] iter_length,
    input logic                             iss_valid,
    input logic [           ADDR_WIDTH-1:0] iss_addr,
    input logic [   ENGINES*BANK_WIDTH-1:0] iss_sel,
    input logic                             ext_wr_en,
    input logic [           ADDR_WIDTH-1:0] ext_wr_addr,
    input logic                             iter_wb_done,
    input logic                             iter_take,
    input logic                             iter_release,
    input logic                             iter_hd_valid,
    input logic                             iter_hd_last,
    input logic                             iter_busy,
    input logic                             siso_clk,
    input logic                             test_mode,
    input logic                             llr_full_valid,
    input logic [           DESC_WIDTH-1:0] llr_full_desc,
    input logic [                      4:0] cfg_iter_cap,
    input logic                             cfg_iter_stop,
    input logic [                12*16-1:0] cfg_modcod_thresh,
    input logic [                 16*5-1:0] cfg_margin_table,
    input logic [                      5:0] iter_half,
    input logic [                      5:0] iter_half_total,
    input logic                             iter_stop_enable,
    input logic                             iter_checking,
    input logic                             stop_done,
    input logic                             stop_pass,
    input logic [ENGINES*(LLR_WIDTH+3)-1:0] ext_wr_data,
    input logic [                      7:0] iter_hd_iterations
);

  localparam int L_MAX = MAX_K / ENGINES;

  `include "erh_lane_banks.svh"

  // reads and write-backs of the running half-iteration
  logic [L_MAX-1:0] read_seen;
  logic [L_MAX-1:0] write_seen;
  int               read_count;
  int               write_count;
  int               half_cycles;
  logic             half_running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen    <= '0;
      write_seen   <= '0;
      read_count   <= 0;
      write_count  <= 0;
      half_cycles  <= 0;
      half_running <= 1'b0;
    end else begin
      if (iter_half_go) begin
        read_seen    <= '0;
        write_seen   <= '0;
        read_count   <= 0;
        write_count  <= 0;
        half_cycles  <= 1;
        half_running <= 1'b1;
      end else begin
        if (half_running) half_cycles <= half_cycles + 1;
        if (iss_valid) begin
          read_seen[iss_addr] <= 1'b1;
          read_count <= read_count + 1;
        end
        if (ext_wr_en) begin
          write_seen[ext_wr_addr] <= 1'b1;
          write_count <= write_count + 1;
        end
        if (iter_wb_done) half_running <= 1'b0;
      end
    end
  end

  // every interleaved step hits distinct banks
  always_ff @(posedge clk) begin
    if (rst_n && iss_valid && iter_interleaved) begin
      assert (banks_distinct(iss_sel))
      else $error("interleaved step with a repeated bank: %h", iss_sel);
    end
  end

  // every lane address is read and written once per half-iteration
  always_ff @(posedge clk) begin
    if (rst_n && iss_valid) begin
      assert (!iter_half_go && half_running && iss_addr < iter_length && !read_seen[iss_addr])
      else $error("read of address %0d repeated or outside the half-iteration", iss_addr);
    end
    if (rst_n && ext_wr_en) begin
      assert (half_running && ext_wr_addr < iter_length && !write_seen[ext_wr_addr])
      else $error("write-back of address %0d repeated or outside the half-iteration", ext_wr_addr);
    end
    if (rst_n && iter_wb_done) begin
      assert (read_count == int'(iter_length) && write_count + 1 == int'(iter_length))
      else
        $error(
            "half-iteration covered %0d reads and %0d writes for L = %0d",
            read_count,
            write_count + 1,
            iter_length
        );
    end
  end

  // a half-iteration takes at most L plus the pipeline overhead
  always_ff @(posedge clk) begin
    if (rst_n && half_running) begin
      assert (half_cycles <= int'(iter_length) + HALF_OVERHEAD)
      else $error("half-iteration has run %0d cycles for L = %0d", half_cycles, iter_length);
    end
  end

  // one hand-over and one release per take
  int takes;
  int releases;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      takes    <= 0;
      releases <= 0;
    end else begin
      takes    <= takes + int'(iter_take);
      releases <= releases + int'(iter_release);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && iter_release) begin
      assert (takes == releases + 1)
      else $error("release without a matching take");
    end
    if (rst_n && iter_take) begin
      assert (takes == releases)
      else $error("take while a block is still held");
    end
    if (rst_n && iter_hd_last) begin
      assert (iter_hd_valid)
      else $error("last hand-over word without valid");
    end
    if (rst_n && iter_half_go) begin
      assert (iter_busy)
      else $error("half-iteration started while idle");
    end
  end

  // engine clocks are gated outside half-iterations
  always @(posedge siso_clk) begin
    if (rst_n && !test_mode) begin
      assert (half_running)
      else $error("engine clock running outside a half-iteration");
    end
  end

  // reference for the cap and the stopping rule
  localparam int WORD_WIDTH = LLR_WIDTH + 3;
  localparam int HD_BIT = LLR_WIDTH + 2;
  localparam logic [23:0] CRC_POLY = 24'h864cfb;
  localparam logic [23:0] CRC_INIT = 24'hffffff;

  function automatic int clamp_cap(input int value);
    return value == 0 ? 1 : (value > 16 ? 16 : value);
  endfunction

  function automatic int margin_cap(input logic [DESC_WIDTH-1:0] desc, input logic [4:0] cap,
                                    input logic [12*16-1:0] thresholds,
                                    input logic [16*5-1:0] table_words);
    int modcod;
    int margin;
    int index;
    int entry;
    modcod = int'(desc[9:6]);
    margin = int'($signed(desc[64:49])) -
        (modcod < 12 ? int'($signed(thresholds[modcod*16+:16])) : 0);
    index = (margin >= 0 ? margin / 128 : -((-margin + 127) / 128)) + 4;
    index = index < 0 ? 0 : (index > 15 ? 15 : index);
    entry = clamp_cap(int'(table_words[index*5+:5]));
    return entry < clamp_cap(int'(cap)) ? entry : clamp_cap(int'(cap));
  endfunction

  int block_cap;
  logic block_stop;
  logic stopped;
  logic shadow_hd[MAX_K];
  logic half_hd[MAX_K];
  logic half_differs;
  logic crc_pending;
  logic reference_valid;
  logic reference_pass;

  // the core registers its inputs, so the reference takes the ports one clock late as well
  logic             full_valid_late;
  logic [     65:0] full_desc_late;
  logic [      4:0] iter_cap_late;
  logic             iter_stop_late;
  logic [12*16-1:0] modcod_thresh_late;
  logic [ 16*5-1:0] margin_table_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) full_valid_late <= 1'b0;
    else full_valid_late <= llr_full_valid;
  end

  always_ff @(posedge clk) begin
    full_desc_late     <= llr_full_desc;
    iter_cap_late      <= cfg_iter_cap;
    iter_stop_late     <= cfg_iter_stop;
    modcod_thresh_late <= cfg_modcod_thresh;
    margin_table_late  <= cfg_margin_table;
  end

  function automatic logic crc_passes(input int k);
    logic [23:0] register;
    logic feedback;
    register = CRC_INIT;
    for (int n = 0; n < k; n++) begin
      feedback = half_hd[n] ^ register[23];
      register = {register[22:0], 1'b0} ^ (feedback ? CRC_POLY : 24'd0);
    end
    return register == 24'd0;
  endfunction

  // every natural write-back against the decision stored before it, the crc after the half's last word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_cap       <= 1;
      block_stop      <= 1'b0;
      stopped         <= 1'b0;
      half_differs    <= 1'b0;
      crc_pending     <= 1'b0;
      reference_valid <= 1'b0;
      reference_pass  <= 1'b0;
    end else begin
      if (full_valid_late && !iter_busy) begin
        block_cap  <= margin_cap(full_desc_late, iter_cap_late, modcod_thresh_late, margin_table_late);
        block_stop <= iter_stop_late;
        stopped    <= 1'b0;
      end
      if (iter_checking && stop_done && stop_pass) stopped <= 1'b1;

      if (iter_half_go) begin
        half_differs <= 1'b0;
      end else if (ext_wr_en && !iter_interleaved) begin
        for (int lane = 0; lane < ENGINES; lane++) begin
          if (ext_wr_data[lane*WORD_WIDTH+HD_BIT] != shadow_hd[lane*int'(iter_length)+int'(ext_wr_addr)])
            half_differs <= 1'b1;
        end
      end

      crc_pending <= iter_wb_done && !iter_interleaved && iter_half >= 6'd2;
      if (crc_pending) begin
        reference_valid <= 1'b1;
        reference_pass  <= crc_passes(ENGINES * int'(iter_length)) && !half_differs;
      end else if (stop_done) begin
        reference_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ext_wr_en) begin
      for (int lane = 0; lane < ENGINES; lane++) begin
        shadow_hd[lane*int'(iter_length)+int'(ext_wr_addr)] <= ext_wr_data[lane*WORD_WIDTH+HD_BIT];
        if (!iter_interleaved)
          half_hd[lane*int'(iter_length)+int'(ext_wr_addr)] <= ext_wr_data[lane*WORD_WIDTH+HD_BIT];
      end
    end
  end

  // the stop result matches the reference on every natural half from the third on
  always_ff @(posedge clk) begin
    if (rst_n && stop_done && reference_valid) begin
      assert (stop_pass == reference_pass)
      else $error("stop result %0b, reference %0b", stop_pass, reference_pass);
    end
  end

  // cap from the margin table, sampled at the take
  always_ff @(posedge clk) begin
    if (rst_n && iter_wb_done) begin
      assert (int'(iter_half_total) == 2 * block_cap && iter_stop_enable == block_stop)
      else $error("cap of %0d half-iterations, reference %0d", iter_half_total, 2 * block_cap);
    end
  end

  p_check_natural :
  assert property (@(posedge clk) disable iff (!rst_n)
    iter_checking |-> (!iter_interleaved && iter_half >= 6'd2 && iter_stop_enable));

  p_check_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      iter_checking
  ) |-> ##[0:STOP_WAIT] stop_done);

  p_odd_only_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    (iter_hd_valid && iter_hd_iterations[0]) |-> stopped);

  p_stopped_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (iter_hd_valid && stopped) |-> (iter_hd_iterations[0] && iter_hd_iterations >= 8'd3
                                     && iter_hd_iterations < {2'b00, iter_half_total}));

  p_full_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (iter_hd_valid && !stopped) |-> (iter_hd_iterations == {2'b00, iter_half_total}));

endmodule

bind erh_iter erh_iter_checker #(
    .ENGINES  (ENGINES),
    .MAX_K    (MAX_K),
    .LLR_WIDTH(LLR_WIDTH),
    .DESC_WIDTH(ERH_DESC_WIDTH)
) u_iter_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .iter_half_go      (iter_half_go),
    .iter_interleaved  (iter_interleaved),
    .iter_length       (iter_length),
    .iss_valid         (iss_valid),
    .iss_addr          (iss_addr),
    .iss_sel           (iss_sel),
    .ext_wr_en         (ext_wr_en),
    .ext_wr_addr       (ext_wr_addr),
    .iter_wb_done      (iter_wb_done),
    .iter_take         (iter_take),
    .iter_release      (iter_release),
    .iter_hd_valid     (iter_hd_valid),
    .iter_hd_last      (iter_hd_last),
    .iter_busy         (iter_busy),
    .siso_clk          (siso_clk),
    .test_mode         (test_mode),
    .llr_full_valid    (llr_full_valid),
    .llr_full_desc     (llr_full_desc),
    .cfg_iter_cap      (cfg_iter_cap),
    .cfg_iter_stop     (cfg_iter_stop),
    .cfg_modcod_thresh (cfg_modcod_thresh),
    .cfg_margin_table  (cfg_margin_table),
    .iter_half         (iter_half),
    .iter_half_total   (iter_half_total),
    .iter_stop_enable  (iter_stop_enable),
    .iter_checking     (iter_state == STATE_CHECK),
    .stop_done         (stop_done),
    .stop_pass         (stop_pass),
    .ext_wr_data       (ext_wr_data),
    .iter_hd_iterations(iter_hd_iterations)
);
