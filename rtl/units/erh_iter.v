module erh_iter #(
    parameter ENGINES = 8,
    parameter MAX_K = 6144,
    parameter LLR_WIDTH = 6
) (
    clk,
    rst_n,
    test_mode,
    cfg_ext_scale,
    cfg_iter_cap,
    cfg_iter_stop,
    cfg_modcod_thresh,
    cfg_margin_table,
    llr_full_valid,
    llr_full_bank,
    llr_full_desc,
    iter_take,
    iter_rd_bank,
    iter_rd_sys_addr,
    iter_rd_par_addr,
    llr_rd_sys,
    llr_rd_par1,
    llr_rd_par2,
    llr_tail,
    iter_release,
    iter_release_bank,
    out_hd_ready,
    iter_hd_valid,
    iter_hd_addr,
    iter_hd_bits,
    iter_hd_last,
    iter_hd_desc,
    iter_hd_iterations,
    iter_busy
);

  // the shared include files hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_blocksize.vh"
  `include "erh_stopcrc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire test_mode;
  input wire [ERH_EXT_SCALE_WIDTH-1:0] cfg_ext_scale;
  input wire [ERH_ITER_CAP_WIDTH-1:0] cfg_iter_cap;
  input wire cfg_iter_stop;
  input wire [ERH_MODCOD_COUNT * ERH_THRESH_WIDTH-1:0] cfg_modcod_thresh;
  input wire [ERH_MARGIN_TABLE_ENTRIES * ERH_MARGIN_TABLE_WIDTH-1:0] cfg_margin_table;
  input wire llr_full_valid;
  input wire [ERH_BANK_WIDTH-1:0] llr_full_bank;
  input wire [ERH_DESC_WIDTH-1:0] llr_full_desc;
  output reg iter_take;
  output reg [ERH_BANK_WIDTH-1:0] iter_rd_bank;
  output wire [$clog2(MAX_K/ENGINES)-1:0] iter_rd_sys_addr;
  output wire [$clog2(MAX_K/ENGINES)-1:0] iter_rd_par_addr;
  input wire [ENGINES*LLR_WIDTH-1:0] llr_rd_sys;
  input wire [ENGINES*LLR_WIDTH-1:0] llr_rd_par1;
  input wire [ENGINES*LLR_WIDTH-1:0] llr_rd_par2;
  input wire [ERH_TAIL_BITS * LLR_WIDTH-1:0] llr_tail;
  output reg iter_release;
  output reg [ERH_BANK_WIDTH-1:0] iter_release_bank;
  input wire out_hd_ready;
  output reg iter_hd_valid;
  output reg [$clog2(MAX_K/ENGINES)-1:0] iter_hd_addr;
  output reg [ENGINES-1:0] iter_hd_bits;
  output reg iter_hd_last;
  output wire [ERH_DESC_WIDTH-1:0] iter_hd_desc;
  output wire [ERH_ITER_WIDTH-1:0] iter_hd_iterations;
  output reg iter_busy;

  localparam E = ENGINES;
  localparam W = LLR_WIDTH;
  localparam SCALE_WIDTH = ERH_EXT_SCALE_WIDTH;
  localparam OFFSET_WIDTH = $clog2(ERH_CRC_FOLD_BITS);
  localparam THRESH_WORDS_WIDTH = ERH_MODCOD_COUNT * ERH_THRESH_WIDTH;
  localparam TABLE_WIDTH = ERH_MARGIN_TABLE_ENTRIES * ERH_MARGIN_TABLE_WIDTH;
  localparam EXT_WIDTH = W + 2;
  localparam WORD_WIDTH = W + 3;
  localparam LANE_MAX = MAX_K / ENGINES;
  localparam ADDR_WIDTH = $clog2(LANE_MAX);
  localparam LEN_WIDTH = $clog2(LANE_MAX + 1);
  localparam BANK_WIDTH = $clog2(ENGINES);
  localparam ENGINE_SHIFT = $clog2(ENGINES);
  localparam SEL_WIDTH = E * BANK_WIDTH;
  localparam TAG_DEPTH = 256;
  localparam TAG_ADDR_WIDTH = $clog2(TAG_DEPTH);
  localparam TAG_WIDTH = ADDR_WIDTH + SEL_WIDTH + E;
  localparam HALF_WIDTH = ERH_HALF_ITER_WIDTH;

  // input registers, so that every input pin lands in a flip-flop
  reg                          llr_full_valid_q;
  reg                          out_hd_ready_q;
  reg [    ERH_BANK_WIDTH-1:0] llr_full_bank_q;
  reg [    ERH_DESC_WIDTH-1:0] llr_full_desc_q;
  reg [       SCALE_WIDTH-1:0] cfg_ext_scale_q;
  reg [ERH_ITER_CAP_WIDTH-1:0] cfg_iter_cap_q;
  reg                          cfg_iter_stop_q;
  reg [THRESH_WORDS_WIDTH-1:0] cfg_modcod_thresh_q;
  reg [       TABLE_WIDTH-1:0] cfg_margin_table_q;
  reg [               E*W-1:0] llr_rd_sys_q;
  reg [               E*W-1:0] llr_rd_par1_q;
  reg [               E*W-1:0] llr_rd_par2_q;
  reg [   ERH_TAIL_BITS*W-1:0] llr_tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_full_valid_q <= 1'b0;
      out_hd_ready_q   <= 1'b0;
    end else begin
      llr_full_valid_q <= llr_full_valid;
      out_hd_ready_q   <= out_hd_ready;
    end
  end

  always @(posedge clk) begin
    llr_full_bank_q     <= llr_full_bank;
    llr_full_desc_q     <= llr_full_desc;
    cfg_ext_scale_q     <= cfg_ext_scale;
    cfg_iter_cap_q      <= cfg_iter_cap;
    cfg_iter_stop_q     <= cfg_iter_stop;
    cfg_modcod_thresh_q <= cfg_modcod_thresh;
    cfg_margin_table_q  <= cfg_margin_table;
    llr_rd_sys_q        <= llr_rd_sys;
    llr_rd_par1_q       <= llr_rd_par1;
    llr_rd_par2_q       <= llr_rd_par2;
    llr_tail_q          <= llr_tail;
  end

  // block states
  localparam STATE_WIDTH = 3;
  localparam [STATE_WIDTH-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_WIDTH-1:0] STATE_SETUP = 3'd1;
  localparam [STATE_WIDTH-1:0] STATE_HALF = 3'd2;
  localparam [STATE_WIDTH-1:0] STATE_COPY_WAIT = 3'd3;
  localparam [STATE_WIDTH-1:0] STATE_COPY = 3'd4;
  localparam [STATE_WIDTH-1:0] STATE_RELEASE = 3'd5;
  localparam [STATE_WIDTH-1:0] STATE_CHECK = 3'd6;

  // lane identity for natural order
  wire [SEL_WIDTH-1:0] iter_identity_sel;
  genvar lane;
  generate
    for (lane = 0; lane < E; lane = lane + 1) begin : g_identity
      assign iter_identity_sel[lane*BANK_WIDTH+:BANK_WIDTH] = lane[BANK_WIDTH-1:0];
    end
  endgenerate

  reg  [    STATE_WIDTH-1:0] iter_state;
  reg  [     HALF_WIDTH-1:0] iter_half;
  reg  [     HALF_WIDTH-1:0] iter_half_run;
  reg  [    SCALE_WIDTH-1:0] iter_scale;
  reg  [ ERH_DESC_WIDTH-1:0] iter_desc;
  reg  [ ERH_SIZE_WIDTH-1:0] iter_size;
  reg  [      LEN_WIDTH-1:0] iter_length;
  reg  [     ADDR_WIDTH-1:0] iter_last_addr;
  reg                        iter_half_go;
  reg                        iter_engine_run;
  reg  [     ADDR_WIDTH-1:0] iter_copy_addr;

  wire                       iter_interleaved;
  wire                       iter_wb_done;
  wire                       iter_stop_now;
  wire                       iter_check_now;
  wire                       iter_take_now;
  wire [     HALF_WIDTH-1:0] iter_half_total;
  wire                       iter_stop_enable;
  wire                       stop_done;
  wire                       stop_pass;
  wire [ERH_KBITS_WIDTH-1:0] iter_k_lookup;

  assign iter_interleaved = iter_half[0];
  assign iter_take_now = (iter_state == STATE_IDLE) & llr_full_valid_q;
  assign iter_k_lookup = erh_size_k(iter_size);

  erh_iter_cap u_cap (
      .clk              (clk),
      .rst_n            (rst_n),
      .cap_take         (iter_take_now),
      .cap_modcod       (llr_full_desc_q[ERH_DESC_MODCOD_LSB+:ERH_MODCOD_WIDTH]),
      .cap_desc_esn0    (llr_full_desc_q[ERH_DESC_ESN0_LSB+:ERH_ESN0_WIDTH]),
      .cfg_iter_cap     (cfg_iter_cap_q),
      .cfg_iter_stop    (cfg_iter_stop_q),
      .cfg_modcod_thresh(cfg_modcod_thresh_q),
      .cfg_margin_table (cfg_margin_table_q),
      .cap_half_total   (iter_half_total),
      .cap_stop_enable  (iter_stop_enable)
  );

  // end of block after the last half-iteration, stop check after a natural one from the third on
  assign iter_stop_now  = iter_half == iter_half_total - 1'b1;
  assign iter_check_now = iter_stop_enable & ~iter_interleaved & (iter_half != {HALF_WIDTH{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iter_state        <= STATE_IDLE;
      iter_half         <= {HALF_WIDTH{1'b0}};
      iter_half_run     <= {HALF_WIDTH{1'b0}};
      iter_scale        <= {SCALE_WIDTH{1'b0}};
      iter_desc         <= {ERH_DESC_WIDTH{1'b0}};
      iter_size         <= {ERH_SIZE_WIDTH{1'b0}};
      iter_length       <= {LEN_WIDTH{1'b0}};
      iter_last_addr    <= {ADDR_WIDTH{1'b0}};
      iter_rd_bank      <= {ERH_BANK_WIDTH{1'b0}};
      iter_take         <= 1'b0;
      iter_half_go      <= 1'b0;
      iter_release      <= 1'b0;
      iter_release_bank <= {ERH_BANK_WIDTH{1'b0}};
      iter_copy_addr    <= {ADDR_WIDTH{1'b0}};
      iter_busy         <= 1'b0;
    end else begin
      iter_take    <= 1'b0;
      iter_half_go <= 1'b0;
      iter_release <= 1'b0;
      case (iter_state)
        STATE_IDLE: begin
          if (llr_full_valid_q) begin
            iter_take    <= 1'b1;
            iter_busy    <= 1'b1;
            iter_rd_bank <= llr_full_bank_q;
            iter_desc    <= llr_full_desc_q;
            iter_size    <= llr_full_desc_q[ERH_DESC_SIZE_LSB+:ERH_SIZE_WIDTH];
            iter_scale   <= cfg_ext_scale_q;
            iter_state   <= STATE_SETUP;
          end
        end
        STATE_SETUP: begin
          /* verilator lint_off WIDTHTRUNC */
          // a listed block size divided by the engine count always fits the lane length
          iter_length  <= iter_k_lookup >> ENGINE_SHIFT;
          iter_last_addr <= (iter_k_lookup >> ENGINE_SHIFT) - 1'b1;
          /* verilator lint_on WIDTHTRUNC */
          iter_half    <= {HALF_WIDTH{1'b0}};
          iter_half_go <= 1'b1;
          iter_state   <= STATE_HALF;
        end
        STATE_HALF: begin
          if (iter_wb_done) begin
            if (iter_stop_now) begin
              iter_half_run <= iter_half + 1'b1;
              iter_state    <= STATE_COPY_WAIT;
            end else if (iter_check_now) begin
              iter_state <= STATE_CHECK;
            end else begin
              iter_half    <= iter_half + 1'b1;
              iter_half_go <= 1'b1;
            end
          end
        end
        STATE_CHECK: begin
          if (stop_done) begin
            if (stop_pass) begin
              iter_half_run <= iter_half + 1'b1;
              iter_state    <= STATE_COPY_WAIT;
            end else begin
              iter_half    <= iter_half + 1'b1;
              iter_half_go <= 1'b1;
              iter_state   <= STATE_HALF;
            end
          end
        end
        STATE_COPY_WAIT: begin
          if (out_hd_ready_q) begin
            iter_copy_addr <= {ADDR_WIDTH{1'b0}};
            iter_state     <= STATE_COPY;
          end
        end
        STATE_COPY: begin
          iter_copy_addr <= iter_copy_addr + 1'b1;
          if (iter_copy_addr == iter_last_addr) begin
            iter_state <= STATE_RELEASE;
          end
        end
        STATE_RELEASE: begin
          if (iter_hd_last) begin
            iter_release      <= 1'b1;
            iter_busy         <= 1'b0;
            iter_release_bank <= iter_rd_bank;
            iter_state        <= STATE_IDLE;
          end
        end
        // Only the seven named states are ever assigned, so code 7 cannot occur and the arm is
        // left out of coverage.
        /* verilator coverage_off */
        default: iter_state <= STATE_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  // issue source: a counter in natural order, the interleaver otherwise
  reg                   nat_active;
  reg  [ADDR_WIDTH-1:0] nat_t;
  reg                   qpp_stepping;
  reg  [ADDR_WIDTH-1:0] qpp_step_count;
  reg  [ADDR_WIDTH-1:0] qpp_beat;
  wire                  qpp_start;
  wire                  qpp_step;
  wire                  qpp_valid;
  wire [ADDR_WIDTH-1:0] qpp_addr;
  wire [ SEL_WIDTH-1:0] qpp_lane_bank;

  assign qpp_start = iter_half_go & iter_interleaved;
  assign qpp_step  = qpp_stepping;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nat_active     <= 1'b0;
      nat_t          <= {ADDR_WIDTH{1'b0}};
      qpp_stepping   <= 1'b0;
      qpp_step_count <= {ADDR_WIDTH{1'b0}};
      qpp_beat       <= {ADDR_WIDTH{1'b0}};
    end else begin
      if (iter_half_go & ~iter_interleaved) begin
        nat_active <= 1'b1;
        nat_t      <= {ADDR_WIDTH{1'b0}};
      end else if (nat_active) begin
        nat_t <= nat_t + 1'b1;
        if (nat_t == iter_last_addr) begin
          nat_active <= 1'b0;
        end
      end

      if (qpp_start) begin
        qpp_stepping   <= iter_length != {{(LEN_WIDTH - 1) {1'b0}}, 1'b1};
        qpp_step_count <= {{(ADDR_WIDTH - 1) {1'b0}}, 1'b1};
        qpp_beat       <= {ADDR_WIDTH{1'b0}};
      end else begin
        if (qpp_stepping) begin
          qpp_step_count <= qpp_step_count + 1'b1;
          if (qpp_step_count == iter_last_addr) begin
            qpp_stepping <= 1'b0;
          end
        end
        if (qpp_valid) begin
          qpp_beat <= qpp_beat + 1'b1;
        end
      end
    end
  end

  erh_qpp #(
      .ENGINES(E),
      .MAX_K  (MAX_K)
  ) u_qpp (
      .clk          (clk),
      .rst_n        (rst_n),
      .qpp_start    (qpp_start),
      .qpp_size     (iter_size),
      .qpp_step     (qpp_step),
      .qpp_valid    (qpp_valid),
      .qpp_addr     (qpp_addr),
      .qpp_lane_bank(qpp_lane_bank)
  );

  // issue stage: bank, extrinsic and tag addresses
  reg                  iss_valid;
  reg [ADDR_WIDTH-1:0] iss_t;
  reg [ADDR_WIDTH-1:0] iss_addr;
  reg [ SEL_WIDTH-1:0] iss_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid <= 1'b0;
      iss_t     <= {ADDR_WIDTH{1'b0}};
      iss_addr  <= {ADDR_WIDTH{1'b0}};
      iss_sel   <= {SEL_WIDTH{1'b0}};
    end else begin
      iss_valid <= nat_active | (qpp_valid & iter_interleaved & (iter_state == STATE_HALF));
      if (iter_interleaved) begin
        iss_t    <= qpp_beat;
        iss_addr <= qpp_addr;
        iss_sel  <= qpp_lane_bank;
      end else begin
        iss_t    <= nat_t;
        iss_addr <= nat_t;
        iss_sel  <= iter_identity_sel;
      end
    end
  end

  assign iter_rd_sys_addr = iss_addr;
  assign iter_rd_par_addr = iss_t;

  // read stage: the bank words are in flight, the extrinsic read is issued
  reg                  rd_valid;
  reg [ADDR_WIDTH-1:0] rd_t;
  reg [ SEL_WIDTH-1:0] rd_sel;
  reg [ADDR_WIDTH-1:0] rd_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
    end else begin
      rd_valid <= iss_valid;
    end
  end

  always @(posedge clk) begin
    rd_t    <= iss_t;
    rd_sel  <= iss_sel;
    rd_addr <= iss_addr;
  end

  // extrinsic memory, one lane of extrinsic and hard decision per engine
  wire                    ext_rd_en;
  wire [  ADDR_WIDTH-1:0] ext_rd_addr;
  wire [E*WORD_WIDTH-1:0] ext_rd_data;
  wire                    ext_wr_en;
  wire [  ADDR_WIDTH-1:0] ext_wr_addr;
  wire [E*WORD_WIDTH-1:0] ext_wr_data;
  wire                    iter_zero_apriori;

  assign iter_zero_apriori = iter_half == {HALF_WIDTH{1'b0}};
  assign ext_rd_en = (rd_valid & ~iter_zero_apriori) | (iter_state == STATE_COPY);
  assign ext_rd_addr = (iter_state == STATE_COPY) ? iter_copy_addr : rd_addr;

  erh_ram_1r1w #(
      .DEPTH(LANE_MAX),
      .WIDTH(E * WORD_WIDTH)
  ) u_ext_ram (
      .clk        (clk),
      .ram_rd_en  (ext_rd_en),
      .ram_rd_addr(ext_rd_addr),
      .ram_rd_data(ext_rd_data),
      .ram_wr_en  (ext_wr_en),
      .ram_wr_addr(ext_wr_addr),
      .ram_wr_data(ext_wr_data)
  );

  // receive stage: bank words in the input registers, extrinsic words from the memory
  reg                    rx_valid;
  reg  [ ADDR_WIDTH-1:0] rx_t;
  reg  [  SEL_WIDTH-1:0] rx_sel;
  reg  [ ADDR_WIDTH-1:0] rx_addr;
  wire [          E-1:0] rx_hd_prior;
  wire [E*EXT_WIDTH-1:0] rx_ext;
  wire                   rx_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid <= 1'b0;
    end else begin
      rx_valid <= rd_valid;
    end
  end

  always @(posedge clk) begin
    rx_t    <= rd_t;
    rx_sel  <= rd_sel;
    rx_addr <= rd_addr;
  end

  assign rx_start = rx_valid & (rx_t == {ADDR_WIDTH{1'b0}});

  // half-iteration 0 feeds a zero a priori value, the memory is not read then
  generate
    for (lane = 0; lane < E; lane = lane + 1) begin : g_rx_ext
      assign rx_ext[lane*EXT_WIDTH+:EXT_WIDTH] = iter_zero_apriori ? {EXT_WIDTH{1'b0}}
                                               : ext_rd_data[lane*WORD_WIDTH+:EXT_WIDTH];
    end
  endgenerate

  // the stored decisions of the previous half-iteration travel with the step
  generate
    for (lane = 0; lane < E; lane = lane + 1) begin : g_rx_hd
      assign rx_hd_prior[lane] = ext_rd_data[lane*WORD_WIDTH+EXT_WIDTH];
    end
  endgenerate

  // step tags, kept from the receive stage to write-back
  wire [   TAG_WIDTH-1:0] tag_rd_data;
  wire                    ret_valid;
  wire                    ret_last;
  wire [E*WORD_WIDTH-1:0] ret_word;
  /* verilator lint_off UNUSEDSIGNAL */
  // the tag ring is indexed by the step modulo its depth
  wire [  ADDR_WIDTH-1:0] ret_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  erh_ram_1r1w #(
      .DEPTH(TAG_DEPTH),
      .WIDTH(TAG_WIDTH)
  ) u_tag_ram (
      .clk        (clk),
      .ram_rd_en  (ret_valid),
      .ram_rd_addr(ret_addr[TAG_ADDR_WIDTH-1:0]),
      .ram_rd_data(tag_rd_data),
      .ram_wr_en  (rx_valid),
      .ram_wr_addr(rx_t[TAG_ADDR_WIDTH-1:0]),
      .ram_wr_data({rx_addr, rx_sel, rx_hd_prior})
  );

  // engine clocks run from the start of a half-iteration to its last write-back
  wire siso_clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iter_engine_run <= 1'b0;
    end else if (iter_half_go) begin
      iter_engine_run <= 1'b1;
    end else if (iter_wb_done) begin
      iter_engine_run <= 1'b0;
    end
  end

  erh_clkgate u_siso_clkgate (
      .clk_in        (clk),
      .clkgate_enable(iter_engine_run),
      .test_mode     (test_mode),
      .clk_out       (siso_clk)
  );

  // engines with their input and return stages
  wire iter_setup;

  assign iter_setup = iter_state == STATE_SETUP;

  erh_iter_engines #(
      .ENGINES  (E),
      .MAX_K    (MAX_K),
      .LLR_WIDTH(W)
  ) u_engines (
      .clk             (clk),
      .siso_clk        (siso_clk),
      .rst_n           (rst_n),
      .iter_setup      (iter_setup),
      .iter_half_go    (iter_half_go),
      .iter_interleaved(iter_interleaved),
      .iter_length     (iter_length),
      .iter_scale      (iter_scale),
      .rx_valid        (rx_valid),
      .rx_start        (rx_start),
      .rx_sel          (rx_sel),
      .rx_ext          (rx_ext),
      .llr_rd_sys_q    (llr_rd_sys_q),
      .llr_rd_par1_q   (llr_rd_par1_q),
      .llr_rd_par2_q   (llr_rd_par2_q),
      .llr_tail_q      (llr_tail_q),
      .ret_valid       (ret_valid),
      .ret_last        (ret_last),
      .ret_addr        (ret_addr),
      .ret_word        (ret_word)
  );

  // write-back through the inverse network
  reg                     wb_valid;
  reg                     wb_last;
  reg  [E*WORD_WIDTH-1:0] wb_word;
  reg                     wb_net_valid;
  reg                     wb_net_last;
  reg  [  ADDR_WIDTH-1:0] wb_net_addr;
  wire [   SEL_WIDTH-1:0] wb_sel;
  wire [  ADDR_WIDTH-1:0] wb_addr;
  wire [           E-1:0] wb_hd_prior;
  wire [           E-1:0] wb_hd;
  reg  [OFFSET_WIDTH-1:0] wb_offset;

  always @(posedge clk) begin
    wb_word   <= ret_word;
    wb_offset <= ret_addr[OFFSET_WIDTH-1:0];
  end

  generate
    for (lane = 0; lane < E; lane = lane + 1) begin : g_wb_hd
      assign wb_hd[lane] = wb_word[lane*WORD_WIDTH+EXT_WIDTH];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid     <= 1'b0;
      wb_last      <= 1'b0;
      wb_net_valid <= 1'b0;
      wb_net_last  <= 1'b0;
    end else begin
      wb_valid     <= ret_valid & (iter_state == STATE_HALF);
      wb_last      <= ret_valid & ret_last & (iter_state == STATE_HALF);
      wb_net_valid <= wb_valid;
      wb_net_last  <= wb_last;
    end
  end

  assign {wb_addr, wb_sel, wb_hd_prior} = tag_rd_data;

  always @(posedge clk) begin
    wb_net_addr <= wb_addr;
  end

  erh_qpp_net #(
      .ENGINES(E),
      .WIDTH  (WORD_WIDTH),
      .INVERSE(1)
  ) u_wb_net (
      .clk    (clk),
      .rst_n  (rst_n),
      .net_in (wb_word),
      .net_sel(wb_sel),
      .net_out(ext_wr_data)
  );

  assign ext_wr_en = wb_net_valid;
  assign ext_wr_addr = wb_net_addr;
  assign iter_wb_done = wb_net_valid & wb_net_last;

  // crc and agreement of every natural half-iteration
  erh_iter_stop #(
      .ENGINES(E)
  ) u_stop (
      .clk          (clk),
      .rst_n        (rst_n),
      .stop_start   (iter_half_go & ~iter_interleaved),
      .stop_size    (iter_size),
      .stop_valid   (wb_valid & ~iter_interleaved),
      .stop_last    (wb_last),
      .stop_offset  (wb_offset),
      .stop_hd      (wb_hd),
      .stop_hd_prior(wb_hd_prior),
      .stop_done    (stop_done),
      .stop_pass    (stop_pass)
  );

  // hand-over of the final hard decisions, the memory word registered before it leaves
  reg                   copy_valid;
  reg                   copy_last;
  reg  [ADDR_WIDTH-1:0] copy_addr;
  wire [         E-1:0] copy_hd;

  generate
    for (lane = 0; lane < E; lane = lane + 1) begin : g_hd
      assign copy_hd[lane] = ext_rd_data[lane*WORD_WIDTH+EXT_WIDTH];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid    <= 1'b0;
      copy_last     <= 1'b0;
      copy_addr     <= {ADDR_WIDTH{1'b0}};
      iter_hd_valid <= 1'b0;
      iter_hd_last  <= 1'b0;
      iter_hd_addr  <= {ADDR_WIDTH{1'b0}};
    end else begin
      copy_valid    <= iter_state == STATE_COPY;
      copy_last     <= (iter_state == STATE_COPY) & (iter_copy_addr == iter_last_addr);
      copy_addr     <= iter_copy_addr;
      iter_hd_valid <= copy_valid;
      iter_hd_last  <= copy_last;
      iter_hd_addr  <= copy_addr;
    end
  end

  always @(posedge clk) begin
    iter_hd_bits <= copy_hd;
  end

  assign iter_hd_desc = iter_desc;
  assign iter_hd_iterations = {{(ERH_ITER_WIDTH - HALF_WIDTH) {1'b0}}, iter_half_run};

endmodule
