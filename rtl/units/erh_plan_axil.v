module erh_plan_axil #(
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
    cfg_enable,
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
    det_floor,
    det_detected_inc,
    llr_bank_state,
    iter_busy,
    out_done_valid,
    out_done_outcome,
    host_wr_en,
    host_wr_slot,
    host_wr_word,
    host_wr_data,
    host_wr_strb,
    host_wr_owned,
    host_prod_wr_en,
    host_prod_wr_value,
    host_prod_wr_ok,
    host_rd_en,
    host_rd_slot,
    host_rd_word,
    host_rd_ready,
    host_rd_data,
    ring_prod,
    ring_cons,
    ring_pending,
    ring_armed,
    ring_empty_event
);

  // the shared include files define more than this module uses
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
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  output reg [ERH_AXIL_RESP_WIDTH-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [ERH_AXIL_ADDR_WIDTH-1:0] s_axil_araddr;
  input wire [ERH_AXIL_PROT_WIDTH-1:0] s_axil_arprot;
  output reg s_axil_rvalid;
  input wire s_axil_rready;
  output reg [ERH_AXIL_DATA_WIDTH-1:0] s_axil_rdata;
  output reg [ERH_AXIL_RESP_WIDTH-1:0] s_axil_rresp;
  output wire irq;

  output reg cfg_enable;
  output reg cfg_agc_enable;
  output reg [ERH_AGC_TARGET_WIDTH-1:0] cfg_agc_target;
  output reg [ERH_AGC_SHIFT_WIDTH-1:0] cfg_agc_shift;
  output reg [ERH_GAIN_WIDTH-1:0] cfg_agc_gain_init;
  output reg [ERH_DC_SHIFT_WIDTH-1:0] cfg_dc_shift;
  output reg [ERH_FLOOR_WIDTH-1:0] cfg_floor_init;
  output reg [ERH_DET_K_WIDTH-1:0] cfg_det_k;
  output reg [ERH_FLOOR_SHIFT_WIDTH-1:0] cfg_floor_shift;
  output reg [ERH_FLOOR_GATE_WIDTH-1:0] cfg_floor_gate;
  output reg [ERH_DET_ENERGY_WIDTH-1:0] cfg_det_energy;
  output wire [ERH_SYNC_TIMING_WIDTH-1:0] cfg_sync_timing;
  output wire [ERH_SYNC_PHASE_WIDTH-1:0] cfg_sync_phase;
  output reg [ERH_FADE_LEVEL_WIDTH-1:0] cfg_fade_level;
  output reg [ERH_FADE_FLAG_WIDTH-1:0] cfg_fade_flag;
  output reg [ERH_SNR_REF_WIDTH-1:0] cfg_snr_ref;
  output reg [ERH_FREQ_PILOTS_WIDTH-1:0] cfg_freq_pilots;
  output reg [ERH_RING_RATIO_WIDTH-1:0] cfg_ring_ratio;
  output reg [ERH_EXT_SCALE_WIDTH-1:0] cfg_ext_scale;
  output reg [ERH_ITER_CAP_WIDTH-1:0] cfg_iter_cap;
  output reg cfg_iter_stop;
  output wire [ERH_MODCOD_COUNT * ERH_THRESH_WIDTH-1:0] cfg_modcod_thresh;
  output wire [ERH_MARGIN_TABLE_ENTRIES * ERH_MARGIN_TABLE_WIDTH-1:0] cfg_margin_table;

  input wire [ERH_TIME_WIDTH-1:0] ing_time;
  input wire [ERH_GAIN_WIDTH-1:0] ing_gain;
  input wire ing_overrun_inc;
  input wire ing_saturation_inc;
  input wire [ERH_FLOOR_WIDTH-1:0] det_floor;
  input wire det_detected_inc;
  input wire [ERH_BANK_STATE_WIDTH-1:0] llr_bank_state;
  input wire iter_busy;
  input wire out_done_valid;
  input wire [ERH_OUTCOME_WIDTH-1:0] out_done_outcome;

  output reg host_wr_en;
  output wire [ERH_SLOT_WIDTH-1:0] host_wr_slot;
  output wire [ERH_ENTRY_WORD_WIDTH-1:0] host_wr_word;
  output wire [ERH_AXIL_DATA_WIDTH-1:0] host_wr_data;
  output wire [ERH_AXIL_STRB_WIDTH-1:0] host_wr_strb;
  input wire host_wr_owned;
  output reg host_prod_wr_en;
  output wire [ERH_RING_PTR_WIDTH-1:0] host_prod_wr_value;
  input wire host_prod_wr_ok;
  output wire host_rd_en;
  output wire [ERH_SLOT_WIDTH-1:0] host_rd_slot;
  output wire [ERH_ENTRY_WORD_WIDTH-1:0] host_rd_word;
  input wire host_rd_ready;
  input wire [ERH_AXIL_DATA_WIDTH-1:0] host_rd_data;

  input wire [ERH_RING_PTR_WIDTH-1:0] ring_prod;
  input wire [ERH_RING_PTR_WIDTH-1:0] ring_cons;
  input wire [ERH_RING_PTR_WIDTH-1:0] ring_pending;
  input wire ring_armed;
  input wire ring_empty_event;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [31:0] ID_VALUE = 32'h45524844;
  localparam integer BUILD_BLOCKS = MAX_K / 64;
  localparam [7:0] BUILD_ENGINES = ENGINES[7:0];
  localparam [7:0] BUILD_MAX_K = BUILD_BLOCKS[7:0];
  localparam [3:0] BUILD_LLR_WIDTH = LLR_WIDTH[3:0];
  localparam [31:0] BUILD_VALUE = {12'd0, BUILD_LLR_WIDTH, BUILD_MAX_K, BUILD_ENGINES};
  localparam THRESH_WORDS = ERH_MODCOD_COUNT;
  localparam MARGIN_WORDS = ERH_MARGIN_TABLE_ENTRIES;
  localparam COUNTERS = 9;
  localparam [9:0] THRESH_INDEX = ERH_REG_MODCOD_THRESH[11:2];
  localparam [9:0] MARGIN_INDEX = ERH_REG_MARGIN_TABLE[11:2];
  localparam [9:0] COUNTER_INDEX = ERH_REG_CNT_OVERRUN[11:2];

  // reset values
  localparam [15:0] AGC_TARGET_RESET = 16'h0200;
  localparam [3:0] AGC_SHIFT_RESET = 4'd8;
  localparam [23:0] FLOOR_INIT_RESET = 24'h010000;
  localparam [15:0] DET_K_RESET = 16'h1F80;
  localparam [3:0] FLOOR_SHIFT_RESET = 4'd11;
  localparam [7:0] FLOOR_GATE_RESET = 8'h20;
  localparam [7:0] DET_ENERGY_RESET = 8'h0c;
  localparam [7:0] FADE_LEVEL_RESET = 8'h40;
  localparam [ERH_FADE_FLAG_WIDTH-1:0] FADE_FLAG_RESET = 22'h18_7080;
  localparam [ERH_SNR_REF_WIDTH-1:0] SNR_REF_RESET = 28'hDE3_6400;
  localparam [7:0] RING_RATIO_RESET = 8'h5b;
  localparam [4:0] EXT_SCALE_RESET = 5'd16;
  localparam [4:0] ITER_CAP_RESET = 5'd8;
  localparam ITER_STOP_RESET = 1'b1;
  localparam [4:0] TIMING_KP_SHIFT_RESET = 5'd10;
  localparam [4:0] TIMING_KI_SHIFT_RESET = 5'd18;
  localparam [4:0] PHASE_KP_SHIFT_RESET = 5'd6;
  localparam [4:0] PHASE_KI_SHIFT_RESET = 5'd12;
  localparam [4:0] MARGIN_RESET = 5'd8;

  function [31:0] merge_bytes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobes;
    integer b;
    begin
      for (b = 0; b < 4; b = b + 1) begin
        merge_bytes[b*8+:8] = strobes[b] ? new_value[b*8+:8] : old_value[b*8+:8];
      end
    end
  endfunction

  function [4:0] limit_sixteen;
    input [7:0] value;
    input zero_to_one;
    begin
      if (value > 8'd16) limit_sixteen = 5'd16;
      else if (zero_to_one & (value == 8'd0)) limit_sixteen = 5'd1;
      else limit_sixteen = value[4:0];
    end
  endfunction

  integer        i;

  // bus state
  reg            bus_open;
  reg            aw_full;
  reg     [11:2] aw_addr;
  reg            w_full;
  reg     [31:0] w_data;
  reg     [ 3:0] w_strb;
  reg            ar_full;
  reg     [11:2] ar_addr;

  assign s_axil_awready = bus_open & ~aw_full & ~s_axil_bvalid;
  assign s_axil_wready  = bus_open & ~w_full & ~s_axil_bvalid;
  assign s_axil_arready = bus_open & ~ar_full & ~s_axil_rvalid;

  wire write_go = aw_full & w_full & ~s_axil_bvalid;
  wire read_waiting = ar_full & ~s_axil_rvalid;
  wire [9:0] write_index = aw_addr[11:2];
  wire [9:0] read_index = ar_addr[11:2];
  wire write_entry = aw_addr[11:10] == 2'b01;
  wire read_entry = ar_addr[11:10] == 2'b01;

  // entry words come from a RAM and arrive at least one clock later than the registers
  wire read_go = read_waiting & (~read_entry | host_rd_ready);

  assign host_rd_en = read_waiting & read_entry;

  assign host_wr_slot = aw_addr[9:4];
  assign host_wr_word = aw_addr[3:2];
  assign host_wr_data = w_data;
  assign host_wr_strb = w_strb;
  assign host_prod_wr_value = w_data[6:0];
  assign host_rd_slot = ar_addr[9:4];
  assign host_rd_word = ar_addr[3:2];

  // registers
  reg [ERH_IRQ_WIDTH-1:0] irq_status;
  reg [ERH_IRQ_WIDTH-1:0] irq_enable;
  reg [15:0] modcod_thresh[0:THRESH_WORDS-1];
  reg [4:0] margin_table[0:MARGIN_WORDS-1];
  reg [15:0] counter_low[0:COUNTERS-1];
  reg [15:0] counter_high[0:COUNTERS-1];

  // Word reads go through views with all 16 words of a 4-bit index, so that no read passes the end
  // of a table. The padding words are never selected.
  localparam INDEX_WORDS = 16;
  wire [15:0] modcod_thresh_view[0:INDEX_WORDS-1];
  wire [31:0] counter_view[0:INDEX_WORDS-1];

  genvar word;
  generate
    for (word = 0; word < INDEX_WORDS; word = word + 1) begin : g_view
      if (word < THRESH_WORDS) begin : g_thresh
        assign modcod_thresh_view[word] = modcod_thresh[word];
      end else begin : g_thresh_pad
        assign modcod_thresh_view[word] = 16'd0;
      end
      if (word < COUNTERS) begin : g_counter
        assign counter_view[word] = {counter_high[word], counter_low[word]};
      end else begin : g_counter_pad
        assign counter_view[word] = 32'd0;
      end
    end
  endgenerate

  // tables to the decoder
  generate
    for (word = 0; word < THRESH_WORDS; word = word + 1) begin : g_thresh_bus
      assign cfg_modcod_thresh[word*16+:16] = modcod_thresh[word];
    end
    for (word = 0; word < MARGIN_WORDS; word = word + 1) begin : g_margin_bus
      assign cfg_margin_table[word*5+:5] = margin_table[word];
    end
  endgenerate

  reg [4:0] timing_kp_shift;
  reg [4:0] timing_ki_shift;
  reg [4:0] phase_kp_shift;
  reg [4:0] phase_ki_shift;

  assign irq = |(irq_status & irq_enable);
  assign cfg_sync_timing = {3'd0, timing_ki_shift, 3'd0, timing_kp_shift};
  assign cfg_sync_phase = {3'd0, phase_ki_shift, 3'd0, phase_kp_shift};

  // write decode
  reg write_mapped;
  reg write_refused;
  reg [31:0] write_old;

  wire write_thresh = (write_index >= THRESH_INDEX) & (write_index < THRESH_INDEX + THRESH_WORDS);
  wire write_margin = (write_index >= MARGIN_INDEX) & (write_index < MARGIN_INDEX + MARGIN_WORDS);
  wire write_counter = (write_index >= COUNTER_INDEX) & (write_index < COUNTER_INDEX + COUNTERS);
  wire [3:0] write_thresh_word = write_index[3:0] - THRESH_INDEX[3:0];
  wire [3:0] write_margin_word = write_index[3:0] - MARGIN_INDEX[3:0];
  wire [3:0] write_counter_word = write_index[3:0] - COUNTER_INDEX[3:0];

  always @(*) begin
    write_mapped = 1'b1;
    write_refused = 1'b0;
    write_old = 32'd0;
    if (write_entry) begin
      write_refused = host_wr_owned;
    end else if (write_thresh) begin
      write_old = {16'd0, modcod_thresh_view[write_thresh_word]};
    end else if (write_margin) begin
      write_old = {27'd0, margin_table[write_margin_word]};
    end else if (write_counter) begin
      write_old = 32'd0;
    end else begin
      case (write_index)
        ERH_REG_ID[11:2], ERH_REG_BUILD[11:2], ERH_REG_STATUS[11:2], ERH_REG_PLAN_CONS[11:2],
        ERH_REG_SAMPLE_TIME[11:2], ERH_REG_FLOOR[11:2], ERH_REG_AGC_GAIN[11:2]:
        write_old = 32'd0;
        ERH_REG_CTRL[11:2]: write_old = {30'd0, cfg_agc_enable, cfg_enable};
        ERH_REG_IRQ_STATUS[11:2]: write_old = 32'd0;
        ERH_REG_IRQ_ENABLE[11:2]: write_old = {26'd0, irq_enable};
        ERH_REG_PLAN_PROD[11:2]: write_refused = w_strb[0] & ~host_prod_wr_ok;
        ERH_REG_AGC_TARGET[11:2]: write_old = {16'd0, cfg_agc_target};
        ERH_REG_AGC_CTRL[11:2]: write_old = {4'd0, cfg_agc_gain_init, 12'd0, cfg_agc_shift};
        ERH_REG_DC_CTRL[11:2]: write_old = {28'd0, cfg_dc_shift};
        ERH_REG_FLOOR_INIT[11:2]: write_old = {8'd0, cfg_floor_init};
        ERH_REG_DET_K[11:2]: write_old = {16'd0, cfg_det_k};
        ERH_REG_FLOOR_CTRL[11:2]: write_old = {28'd0, cfg_floor_shift};
        ERH_REG_FLOOR_GATE[11:2]: write_old = {24'd0, cfg_floor_gate};
        ERH_REG_DET_ENERGY[11:2]: write_old = {24'd0, cfg_det_energy};
        ERH_REG_FADE_LEVEL[11:2]: write_old = {2'd0, cfg_fade_flag, cfg_fade_level};
        ERH_REG_SNR_REF[11:2]: write_old = {{(32 - ERH_SNR_REF_WIDTH) {1'b0}}, cfg_snr_ref};
        ERH_REG_RING_RATIO[11:2]: write_old = {24'd0, cfg_ring_ratio};
        ERH_REG_EXT_SCALE[11:2]: write_old = {27'd0, cfg_ext_scale};
        ERH_REG_ITER_CAP[11:2]:
        write_old = {{(31 - ERH_ITER_CAP_STOP_BIT) {1'b0}}, cfg_iter_stop, 3'd0, cfg_iter_cap};
        ERH_REG_SYNC_TIMING[11:2]: write_old = {16'd0, cfg_sync_timing};
        ERH_REG_SYNC_PHASE[11:2]: write_old = {16'd0, cfg_sync_phase};
        ERH_REG_FREQ_PILOTS0[11:2]: write_old = cfg_freq_pilots[31:0];
        ERH_REG_FREQ_PILOTS1[11:2]: write_old = {16'd0, cfg_freq_pilots[47:32]};
        default: write_mapped = 1'b0;
      endcase
    end
  end

  wire [31:0] write_value = merge_bytes(write_old, w_data, w_strb);
  wire write_reg = write_go & ~write_entry;

  // bus channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_open <= 1'b0;
      aw_full <= 1'b0;
      aw_addr <= 10'd0;
      w_full <= 1'b0;
      w_data <= 32'd0;
      w_strb <= 4'd0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp <= RESP_OKAY;
    end else begin
      bus_open <= 1'b1;
      if (s_axil_awvalid & s_axil_awready) begin
        aw_full <= 1'b1;
        aw_addr <= s_axil_awaddr[11:2];
      end
      if (s_axil_wvalid & s_axil_wready) begin
        w_full <= 1'b1;
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end
      if (write_go) begin
        aw_full <= 1'b0;
        w_full <= 1'b0;
        s_axil_bvalid <= 1'b1;
        s_axil_bresp <= (write_mapped & ~write_refused) ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  // entry and producer writes go to the ring in the perform clock
  always @(*) begin
    host_wr_en = write_go & write_entry;
    host_prod_wr_en = write_reg & (write_index == ERH_REG_PLAN_PROD[11:2]) & w_strb[0];
  end

  // configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_enable <= 1'b0;
      cfg_agc_enable <= 1'b0;
      irq_enable <= {ERH_IRQ_WIDTH{1'b0}};
      cfg_agc_target <= AGC_TARGET_RESET;
      cfg_agc_shift <= AGC_SHIFT_RESET;
      cfg_agc_gain_init <= ERH_AGC_GAIN_RESET;
      cfg_dc_shift <= 4'd0;
      cfg_floor_init <= FLOOR_INIT_RESET;
      cfg_det_k <= DET_K_RESET;
      cfg_floor_shift <= FLOOR_SHIFT_RESET;
      cfg_floor_gate <= FLOOR_GATE_RESET;
      cfg_det_energy <= DET_ENERGY_RESET;
      cfg_fade_level <= FADE_LEVEL_RESET;
      cfg_fade_flag <= FADE_FLAG_RESET;
      cfg_snr_ref <= SNR_REF_RESET;
      cfg_freq_pilots <= {ERH_FREQ_PILOTS1_RESET, ERH_FREQ_PILOTS0_RESET};
      cfg_ring_ratio <= RING_RATIO_RESET;
      cfg_ext_scale <= EXT_SCALE_RESET;
      cfg_iter_cap <= ITER_CAP_RESET;
      cfg_iter_stop <= ITER_STOP_RESET;
      timing_kp_shift <= TIMING_KP_SHIFT_RESET;
      timing_ki_shift <= TIMING_KI_SHIFT_RESET;
      phase_kp_shift <= PHASE_KP_SHIFT_RESET;
      phase_ki_shift <= PHASE_KI_SHIFT_RESET;
      for (i = 0; i < THRESH_WORDS; i = i + 1) begin
        modcod_thresh[i] <= 16'd0;
      end
      for (i = 0; i < MARGIN_WORDS; i = i + 1) begin
        margin_table[i] <= MARGIN_RESET;
      end
    end else begin
      if (write_reg) begin
        if (write_thresh) begin
          modcod_thresh[write_thresh_word] <= write_value[15:0];
        end
        if (write_margin) begin
          margin_table[write_margin_word] <= limit_sixteen(write_value[7:0], 1'b1);
        end
        case (write_index)
          ERH_REG_CTRL[11:2]: begin
            cfg_enable <= write_value[0];
            cfg_agc_enable <= write_value[1];
          end
          ERH_REG_IRQ_ENABLE[11:2]: irq_enable <= write_value[ERH_IRQ_WIDTH-1:0];
          ERH_REG_AGC_TARGET[11:2]: cfg_agc_target <= write_value[15:0];
          ERH_REG_AGC_CTRL[11:2]: begin
            cfg_agc_shift <= write_value[3:0];
            cfg_agc_gain_init <= write_value[27:16];
          end
          ERH_REG_DC_CTRL[11:2]: cfg_dc_shift <= write_value[3:0];
          ERH_REG_FLOOR_INIT[11:2]: cfg_floor_init <= write_value[23:0];
          ERH_REG_DET_K[11:2]: cfg_det_k <= write_value[15:0];
          ERH_REG_FLOOR_CTRL[11:2]: cfg_floor_shift <= write_value[3:0];
          ERH_REG_FLOOR_GATE[11:2]: cfg_floor_gate <= write_value[7:0];
          ERH_REG_DET_ENERGY[11:2]: cfg_det_energy <= write_value[7:0];
          ERH_REG_FADE_LEVEL[11:2]: begin
            cfg_fade_level <= write_value[7:0];
            cfg_fade_flag <= write_value[ERH_FADE_FLAG_LSB+:ERH_FADE_FLAG_WIDTH];
          end
          ERH_REG_SNR_REF[11:2]: cfg_snr_ref <= write_value[ERH_SNR_REF_WIDTH-1:0];
          ERH_REG_RING_RATIO[11:2]: cfg_ring_ratio <= write_value[7:0];
          ERH_REG_EXT_SCALE[11:2]: cfg_ext_scale <= limit_sixteen(write_value[7:0], 1'b0);
          ERH_REG_ITER_CAP[11:2]: begin
            cfg_iter_cap  <= limit_sixteen(write_value[7:0], 1'b1);
            cfg_iter_stop <= write_value[ERH_ITER_CAP_STOP_BIT];
          end
          ERH_REG_SYNC_TIMING[11:2]: begin
            timing_kp_shift <= write_value[4:0];
            timing_ki_shift <= write_value[12:8];
          end
          ERH_REG_SYNC_PHASE[11:2]: begin
            phase_kp_shift <= write_value[4:0];
            phase_ki_shift <= write_value[12:8];
          end
          ERH_REG_FREQ_PILOTS0[11:2]: cfg_freq_pilots[31:0] <= write_value;
          ERH_REG_FREQ_PILOTS1[11:2]: cfg_freq_pilots[47:32] <= write_value[15:0];
          default: ;
        endcase
      end
    end
  end

  // interrupts, a cause wins over a clear in the same clock
  reg [ERH_IRQ_WIDTH-1:0] irq_set;
  wire [ERH_IRQ_WIDTH-1:0] irq_clear = (write_reg & (write_index == ERH_REG_IRQ_STATUS[11:2])) ?
      write_value[ERH_IRQ_WIDTH-1:0] : {ERH_IRQ_WIDTH{1'b0}};

  always @(*) begin
    irq_set = {ERH_IRQ_WIDTH{1'b0}};
    irq_set[ERH_IRQ_REPORT] = out_done_valid;
    irq_set[ERH_IRQ_OVERRUN] = ing_overrun_inc;
    irq_set[ERH_IRQ_DROPPED] = out_done_valid & (out_done_outcome == ERH_OUTCOME_DROPPED);
    irq_set[ERH_IRQ_REJECTED] = out_done_valid & (out_done_outcome == ERH_OUTCOME_REJECTED);
    irq_set[ERH_IRQ_CRC_FAILED] = out_done_valid & (out_done_outcome == ERH_OUTCOME_CRC_FAILED);
    irq_set[ERH_IRQ_RING_EMPTY] = ring_empty_event;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {ERH_IRQ_WIDTH{1'b0}};
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  // counters, in register order from CNT_OVERRUN
  // Events are registered before they count, so that the outcome decode does not sit in
  // front of the increments. A count shows one clock after its event.
  reg [COUNTERS-1:0] counter_event;
  reg [COUNTERS-1:0] counter_inc;

  always @(*) begin
    counter_event = {COUNTERS{1'b0}};
    counter_event[0] = ing_overrun_inc;
    counter_event[1] = ing_saturation_inc;
    counter_event[2] = det_detected_inc;
    counter_event[3] = out_done_valid & (out_done_outcome == ERH_OUTCOME_NOT_DETECTED);
    counter_event[4] = out_done_valid & (out_done_outcome == ERH_OUTCOME_DECODED);
    counter_event[5] = out_done_valid & (out_done_outcome == ERH_OUTCOME_CRC_FAILED);
    counter_event[6] = out_done_valid & (out_done_outcome == ERH_OUTCOME_TRUNCATED);
    counter_event[7] = out_done_valid & (out_done_outcome == ERH_OUTCOME_DROPPED);
    counter_event[8] = out_done_valid & (out_done_outcome == ERH_OUTCOME_REJECTED);
  end

  // The count is kept in two 16-bit halves. The upper half steps when the lower half wraps,
  // known from a flag registered a clock ahead, so that no carry runs across all 32 bits.
  reg [COUNTERS-1:0] counter_low_full;
  wire [COUNTERS-1:0] counter_clear;

  generate
    for (word = 0; word < COUNTERS; word = word + 1) begin : g_counter_clear
      localparam [3:0] CLEAR_WORD = word;
      assign counter_clear[word] = write_reg & write_counter & (write_counter_word == CLEAR_WORD);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_inc <= {COUNTERS{1'b0}};
      counter_low_full <= {COUNTERS{1'b0}};
      for (i = 0; i < COUNTERS; i = i + 1) begin
        counter_low[i]  <= 16'd0;
        counter_high[i] <= 16'd0;
      end
    end else begin
      counter_inc <= counter_event;
      for (i = 0; i < COUNTERS; i = i + 1) begin
        if (counter_clear[i]) begin
          counter_low[i] <= {15'd0, counter_inc[i]};
          counter_high[i] <= 16'd0;
          counter_low_full[i] <= 1'b0;
        end else begin
          counter_low[i] <= counter_low[i] + {15'd0, counter_inc[i]};
          counter_high[i] <= counter_high[i] + {15'd0, counter_inc[i] & counter_low_full[i]};
          counter_low_full[i] <= counter_inc[i] ? (counter_low[i] == 16'hfffe) : (counter_low[i] == 16'hffff);
        end
      end
    end
  end

  // read
  reg [31:0] read_value;
  reg read_mapped;

  wire read_thresh = (read_index >= THRESH_INDEX) & (read_index < THRESH_INDEX + THRESH_WORDS);
  wire read_margin = (read_index >= MARGIN_INDEX) & (read_index < MARGIN_INDEX + MARGIN_WORDS);
  wire read_counter = (read_index >= COUNTER_INDEX) & (read_index < COUNTER_INDEX + COUNTERS);
  wire [3:0] read_thresh_word = read_index[3:0] - THRESH_INDEX[3:0];
  wire [3:0] read_margin_word = read_index[3:0] - MARGIN_INDEX[3:0];
  wire [3:0] read_counter_word = read_index[3:0] - COUNTER_INDEX[3:0];

  always @(*) begin
    read_mapped = 1'b1;
    read_value  = 32'd0;
    if (read_entry) begin
      read_value = host_rd_data;
    end else if (read_thresh) begin
      read_value = {16'd0, modcod_thresh_view[read_thresh_word]};
    end else if (read_margin) begin
      read_value = {27'd0, margin_table[read_margin_word]};
    end else if (read_counter) begin
      read_value = counter_view[read_counter_word];
    end else begin
      case (read_index)
        ERH_REG_ID[11:2]: read_value = ID_VALUE;
        ERH_REG_BUILD[11:2]: read_value = BUILD_VALUE;
        ERH_REG_CTRL[11:2]: read_value = {30'd0, cfg_agc_enable, cfg_enable};
        ERH_REG_STATUS[11:2]:
        read_value = {
          9'd0,
          ring_pending,
          5'd0,
          ring_pending == 7'd0,
          iter_busy,
          ring_armed,
          2'd0,
          llr_bank_state
        };
        ERH_REG_IRQ_STATUS[11:2]: read_value = {26'd0, irq_status};
        ERH_REG_IRQ_ENABLE[11:2]: read_value = {26'd0, irq_enable};
        ERH_REG_PLAN_PROD[11:2]: read_value = {25'd0, ring_prod};
        ERH_REG_PLAN_CONS[11:2]: read_value = {25'd0, ring_cons};
        ERH_REG_AGC_TARGET[11:2]: read_value = {16'd0, cfg_agc_target};
        ERH_REG_AGC_CTRL[11:2]: read_value = {4'd0, cfg_agc_gain_init, 12'd0, cfg_agc_shift};
        ERH_REG_DC_CTRL[11:2]: read_value = {28'd0, cfg_dc_shift};
        ERH_REG_FLOOR_INIT[11:2]: read_value = {8'd0, cfg_floor_init};
        ERH_REG_DET_K[11:2]: read_value = {16'd0, cfg_det_k};
        ERH_REG_FLOOR_CTRL[11:2]: read_value = {28'd0, cfg_floor_shift};
        ERH_REG_FLOOR_GATE[11:2]: read_value = {24'd0, cfg_floor_gate};
        ERH_REG_DET_ENERGY[11:2]: read_value = {24'd0, cfg_det_energy};
        ERH_REG_FADE_LEVEL[11:2]: read_value = {2'd0, cfg_fade_flag, cfg_fade_level};
        ERH_REG_SNR_REF[11:2]: read_value = {{(32 - ERH_SNR_REF_WIDTH) {1'b0}}, cfg_snr_ref};
        ERH_REG_RING_RATIO[11:2]: read_value = {24'd0, cfg_ring_ratio};
        ERH_REG_EXT_SCALE[11:2]: read_value = {27'd0, cfg_ext_scale};
        ERH_REG_ITER_CAP[11:2]:
        read_value = {{(31 - ERH_ITER_CAP_STOP_BIT) {1'b0}}, cfg_iter_stop, 3'd0, cfg_iter_cap};
        ERH_REG_SYNC_TIMING[11:2]: read_value = {16'd0, cfg_sync_timing};
        ERH_REG_SYNC_PHASE[11:2]: read_value = {16'd0, cfg_sync_phase};
        ERH_REG_FREQ_PILOTS0[11:2]: read_value = cfg_freq_pilots[31:0];
        ERH_REG_FREQ_PILOTS1[11:2]: read_value = {16'd0, cfg_freq_pilots[47:32]};
        ERH_REG_SAMPLE_TIME[11:2]: read_value = ing_time;
        ERH_REG_FLOOR[11:2]: read_value = {8'd0, det_floor};
        ERH_REG_AGC_GAIN[11:2]: read_value = {20'd0, ing_gain};
        default: read_mapped = 1'b0;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full <= 1'b0;
      ar_addr <= 10'd0;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata <= 32'd0;
      s_axil_rresp <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid & s_axil_arready) begin
        ar_full <= 1'b1;
        ar_addr <= s_axil_araddr[11:2];
      end
      if (read_go) begin
        ar_full <= 1'b0;
        s_axil_rvalid <= 1'b1;
        s_axil_rdata <= read_value;
        s_axil_rresp <= read_mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  // protection and byte-offset bits carry no meaning here
  wire unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0],
      write_value[31:28]};

endmodule
