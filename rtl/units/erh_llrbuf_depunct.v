module erh_llrbuf_depunct #(
    parameter ENGINES = 8,
    parameter MAX_K = 6144,
    parameter LLR_WIDTH = 6,
    parameter ADDR_WIDTH = $clog2(MAX_K / ENGINES),
    parameter LANE_WIDTH = (ENGINES > 1) ? $clog2(ENGINES) : 1
) (
    clk,
    rst_n,
    demap_llr_valid,
    demap_llr_data,
    demap_llr_count,
    demap_llr_first,
    demap_llr_last,
    demap_llr_abort,
    demap_desc,
    dep_wr_valid,
    dep_wr_bank,
    dep_wr_bank_hit,
    dep_wr_lane,
    dep_wr_lane_hit,
    dep_wr_addr,
    dep_wr_sys,
    dep_wr_par,
    dep_tail_valid,
    dep_tail_bank,
    dep_tail_index,
    dep_tail_llr,
    dep_done_valid,
    dep_done_bank,
    dep_done_slot,
    dep_done_desc,
    dep_done_complete,
    dep_abort_valid,
    dep_abort_bank,
    dep_abort_slot
);

  /* verilator lint_off UNUSEDPARAM */
  // shared include files, most of their constants are for other units
  `include "erh_defs.vh"
  `include "erh_air.vh"
  `include "erh_modcod.vh"
  `include "erh_blocksize.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire demap_llr_valid;
  input wire [ERH_SYMBOL_BITS_MAX * LLR_WIDTH-1:0] demap_llr_data;
  input wire [ERH_LLR_COUNT_WIDTH-1:0] demap_llr_count;
  input wire demap_llr_first;
  input wire demap_llr_last;
  input wire demap_llr_abort;
  input wire [ERH_DESC_WIDTH-1:0] demap_desc;
  output reg dep_wr_valid;
  output reg [ERH_BANK_WIDTH-1:0] dep_wr_bank;
  output reg [ERH_BANKS-1:0] dep_wr_bank_hit;
  output reg [LANE_WIDTH-1:0] dep_wr_lane;
  output reg [ERH_BANKS*ENGINES-1:0] dep_wr_lane_hit;
  output reg [ADDR_WIDTH-1:0] dep_wr_addr;
  output reg [LLR_WIDTH-1:0] dep_wr_sys;
  output reg [ERH_PARITY_STREAMS * LLR_WIDTH-1:0] dep_wr_par;
  output reg dep_tail_valid;
  output reg [ERH_BANK_WIDTH-1:0] dep_tail_bank;
  output reg [ERH_TAIL_INDEX_WIDTH-1:0] dep_tail_index;
  output reg [LLR_WIDTH-1:0] dep_tail_llr;
  output reg dep_done_valid;
  output reg [ERH_BANK_WIDTH-1:0] dep_done_bank;
  output reg [ERH_SLOT_WIDTH-1:0] dep_done_slot;
  output reg [ERH_DESC_WIDTH-1:0] dep_done_desc;
  output reg dep_done_complete;
  output reg dep_abort_valid;
  output reg [ERH_BANK_WIDTH-1:0] dep_abort_bank;
  output reg [ERH_SLOT_WIDTH-1:0] dep_abort_slot;

  localparam W = LLR_WIDTH;
  localparam LEN_WIDTH = $clog2(MAX_K / ENGINES + 1);
  localparam integer LAST_LANE_INDEX = ENGINES - 1;
  localparam [LANE_WIDTH-1:0] LAST_LANE = LAST_LANE_INDEX[LANE_WIDTH-1:0];
  localparam [3:0] TAIL_LAST = ERH_TAIL_BITS - 1;

  localparam [1:0] REGION_POSITIONS = 2'd0;
  localparam [1:0] REGION_TAIL = 2'd1;
  localparam [1:0] REGION_PAD = 2'd2;

  localparam [1:0] KIND_SYS = 2'd0;
  localparam [1:0] KIND_PARITY1 = 2'd1;
  localparam [1:0] KIND_PARITY2 = 2'd2;

  // burst parameters from the descriptor of the first symbol
  wire [          1:0] dep_desc_bank;
  wire [          5:0] dep_desc_slot;
  wire [          3:0] dep_desc_modcod;
  wire [          4:0] dep_desc_size;
  /* verilator lint_off UNUSEDSIGNAL */
  // sizes are multiples of 64 up to MAX_K, so only the lane length bits are used
  wire [         15:0] dep_k_lookup;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          3:0] dep_period_lookup;
  wire [LEN_WIDTH-1:0] dep_len_lookup;

  assign dep_desc_bank = demap_desc[ERH_DESC_BANK_LSB+:ERH_BANK_WIDTH];
  assign dep_desc_slot = demap_desc[ERH_DESC_SLOT_LSB+:ERH_SLOT_WIDTH];
  assign dep_desc_modcod = demap_desc[ERH_DESC_MODCOD_LSB+:ERH_MODCOD_WIDTH];
  assign dep_desc_size = demap_desc[ERH_DESC_SIZE_LSB+:ERH_SIZE_WIDTH];
  assign dep_k_lookup = erh_size_k(dep_desc_size);
  assign dep_period_lookup = erh_punct_period(erh_modcod_rate(dep_desc_modcod));
  assign dep_len_lookup = dep_k_lookup[LANE_WIDTH+LEN_WIDTH-1:LANE_WIDTH];

  // symbol serializer, one LLR per clock
  reg  [4*W-1:0] dep_ser_data;
  reg  [    2:0] dep_ser_count;
  reg            dep_ser_last;
  reg            dep_active;
  wire           dep_take;
  wire [  W-1:0] dep_llr;
  wire           dep_final_llr;

  assign dep_take = (dep_ser_count != 3'd0) & ~(demap_llr_abort & dep_active);
  assign dep_llr = dep_ser_data[W-1:0];
  assign dep_final_llr = dep_take & dep_ser_last & (dep_ser_count == 3'd1);

  // position state
  reg  [           1:0] dep_bank;
  reg  [           5:0] dep_slot;
  reg  [ERH_DESC_WIDTH-1:0] dep_desc_held;
  reg  [ LEN_WIDTH-1:0] dep_len;
  reg  [           3:0] dep_period_last;
  reg  [           3:0] dep_half;
  reg  [           3:0] dep_phase;
  reg  [LANE_WIDTH-1:0] dep_lane;
  reg  [ADDR_WIDTH-1:0] dep_addr;
  reg  [           1:0] dep_region;
  reg  [           1:0] dep_kind;
  reg  [           3:0] dep_tail_count;
  reg  [         W-1:0] dep_pos_sys;
  reg  [         W-1:0] dep_pos_par1;

  wire                  dep_keep1;
  wire                  dep_keep2;
  wire                  dep_position_done;
  wire [           1:0] dep_kind_next;
  wire [ LEN_WIDTH-1:0] dep_addr_next;
  wire                  dep_lane_end;
  wire                  dep_block_end;
  wire [         W-1:0] dep_out_sys;
  wire [         W-1:0] dep_out_par1;
  wire [         W-1:0] dep_out_par2;

  // parity 1 is kept at phase 0 and parity 2 at phase P/2, both at phase 0 when P = 1
  assign dep_keep1 = (dep_phase == 4'd0);
  assign dep_keep2 = (dep_phase == dep_half);

  assign dep_position_done = (dep_kind == KIND_PARITY2) |
                             ((dep_kind == KIND_PARITY1) & ~dep_keep2) |
                             ((dep_kind == KIND_SYS) & ~dep_keep1 & ~dep_keep2);

  assign dep_kind_next = ((dep_kind == KIND_SYS) & dep_keep1) ? KIND_PARITY1 :
                         ((dep_kind != KIND_PARITY2) & dep_keep2) ? KIND_PARITY2 : KIND_SYS;

  assign dep_addr_next = {{(LEN_WIDTH - ADDR_WIDTH) {1'b0}}, dep_addr} + 1'b1;
  assign dep_lane_end = (dep_addr_next == dep_len);
  assign dep_block_end = dep_lane_end & (dep_lane == LAST_LANE);

  assign dep_out_sys = (dep_kind == KIND_SYS) ? dep_llr : dep_pos_sys;
  assign dep_out_par1 = (dep_kind == KIND_PARITY1) ? dep_llr :
                        (dep_kind == KIND_PARITY2) ? dep_pos_par1 : {W{1'b0}};
  assign dep_out_par2 = (dep_kind == KIND_PARITY2) ? dep_llr : {W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dep_ser_data <= {4 * W{1'b0}};
      dep_ser_count <= 3'd0;
      dep_ser_last <= 1'b0;
      dep_active <= 1'b0;
      dep_bank <= 2'd0;
      dep_slot <= 6'd0;
      dep_desc_held <= {ERH_DESC_WIDTH{1'b0}};
      dep_len <= {LEN_WIDTH{1'b0}};
      dep_period_last <= 4'd0;
      dep_half <= 4'd0;
      dep_phase <= 4'd0;
      dep_lane <= {LANE_WIDTH{1'b0}};
      dep_addr <= {ADDR_WIDTH{1'b0}};
      dep_region <= REGION_PAD;
      dep_kind <= KIND_SYS;
      dep_tail_count <= 4'd0;
      dep_pos_sys <= {W{1'b0}};
      dep_pos_par1 <= {W{1'b0}};
    end else begin

      // one coded bit
      if (dep_take) begin
        dep_ser_data  <= {{W{1'b0}}, dep_ser_data[4*W-1:W]};
        dep_ser_count <= dep_ser_count - 1'b1;
        case (dep_region)
          REGION_POSITIONS: begin
            if (dep_kind == KIND_SYS) begin
              dep_pos_sys  <= dep_llr;
              dep_pos_par1 <= {W{1'b0}};
            end
            if (dep_kind == KIND_PARITY1) begin
              dep_pos_par1 <= dep_llr;
            end
            dep_kind <= dep_kind_next;
            if (dep_position_done) begin
              dep_phase <= (dep_phase == dep_period_last) ? 4'd0 : dep_phase + 1'b1;
              if (dep_lane_end) begin
                dep_addr <= {ADDR_WIDTH{1'b0}};
                dep_lane <= dep_lane + 1'b1;
              end else begin
                dep_addr <= dep_addr_next[ADDR_WIDTH-1:0];
              end
              if (dep_block_end) begin
                dep_region <= REGION_TAIL;
              end
            end
          end
          REGION_TAIL: begin
            dep_tail_count <= dep_tail_count + 1'b1;
            if (dep_tail_count == TAIL_LAST) begin
              dep_region <= REGION_PAD;
            end
          end
          default: begin
          end
        endcase
      end

      // new symbol, loaded as the previous one drains
      if (demap_llr_abort) begin
        if (dep_active) begin
          dep_ser_count <= 3'd0;
          dep_ser_last  <= 1'b0;
          dep_active    <= 1'b0;
        end
      end else if (demap_llr_valid) begin
        dep_ser_data  <= demap_llr_data;
        dep_ser_count <= demap_llr_count;
        dep_ser_last  <= demap_llr_last;
        dep_active    <= ~demap_llr_last;
        if (demap_llr_last) begin
          dep_desc_held <= demap_desc;
        end
        if (demap_llr_first) begin
          dep_bank <= dep_desc_bank;
          dep_slot <= dep_desc_slot;
          dep_len <= dep_len_lookup;
          dep_period_last <= dep_period_lookup - 1'b1;
          dep_half <= {1'b0, dep_period_lookup[3:1]};
          dep_phase <= 4'd0;
          dep_lane <= {LANE_WIDTH{1'b0}};
          dep_addr <= {ADDR_WIDTH{1'b0}};
          dep_region <= REGION_POSITIONS;
          dep_kind <= KIND_SYS;
          dep_tail_count <= 4'd0;
        end
      end
    end
  end

  // position and tail writes
  // The write bank is also given decoded, and so is each memory of it. Every memory then takes
  // its address from a select of its own, which keeps the address nets short.
  wire [ERH_BANKS-1:0] dep_wr_bank_next;
  wire [ERH_BANKS*ENGINES-1:0] dep_wr_lane_next;

  genvar bank;
  genvar lane;
  generate
    for (bank = 0; bank < ERH_BANKS; bank = bank + 1) begin : g_bank_hit
      localparam [ERH_BANK_WIDTH-1:0] HIT_BANK = bank;
      assign dep_wr_bank_next[bank] = dep_take & (dep_region == REGION_POSITIONS) & dep_position_done
                                    & (dep_bank == HIT_BANK);
      for (lane = 0; lane < ENGINES; lane = lane + 1) begin : g_lane_hit
        localparam [LANE_WIDTH-1:0] HIT_LANE = lane;
        assign dep_wr_lane_next[bank*ENGINES+lane] = dep_wr_bank_next[bank] & (dep_lane == HIT_LANE);
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dep_wr_valid <= 1'b0;
      dep_wr_bank <= 2'd0;
      dep_wr_bank_hit <= {ERH_BANKS{1'b0}};
      dep_wr_lane_hit <= {ERH_BANKS * ENGINES{1'b0}};
      dep_wr_lane <= {LANE_WIDTH{1'b0}};
      dep_wr_addr <= {ADDR_WIDTH{1'b0}};
      dep_wr_sys <= {W{1'b0}};
      dep_wr_par <= {2 * W{1'b0}};
      dep_tail_valid <= 1'b0;
      dep_tail_bank <= 2'd0;
      dep_tail_index <= 4'd0;
      dep_tail_llr <= {W{1'b0}};
    end else begin
      dep_wr_valid   <= dep_take & (dep_region == REGION_POSITIONS) & dep_position_done;
      dep_wr_bank_hit <= dep_wr_bank_next;
      dep_wr_lane_hit <= dep_wr_lane_next;
      dep_tail_valid <= dep_take & (dep_region == REGION_TAIL);
      if (dep_take) begin
        dep_wr_bank <= dep_bank;
        dep_wr_lane <= dep_lane;
        dep_wr_addr <= dep_addr;
        dep_wr_sys <= dep_out_sys;
        dep_wr_par <= {dep_out_par2, dep_out_par1};
        dep_tail_bank <= dep_bank;
        dep_tail_index <= dep_tail_count;
        dep_tail_llr <= dep_llr;
      end
    end
  end

  // end of burst, in step with its final write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dep_done_valid <= 1'b0;
      dep_done_bank <= 2'd0;
      dep_done_slot <= 6'd0;
      dep_done_desc <= {ERH_DESC_WIDTH{1'b0}};
      dep_done_complete <= 1'b0;
      dep_abort_valid <= 1'b0;
      dep_abort_bank <= 2'd0;
      dep_abort_slot <= 6'd0;
    end else begin
      dep_done_valid <= dep_final_llr;
      if (dep_final_llr) begin
        dep_done_bank <= dep_bank;
        dep_done_slot <= dep_slot;
        dep_done_desc <= dep_desc_held;
        dep_done_complete <= (dep_region == REGION_PAD) |
                             ((dep_region == REGION_TAIL) & (dep_tail_count == TAIL_LAST));
      end

      // An abort before the first payload symbol names its bank only in the descriptor.
      dep_abort_valid <= demap_llr_abort;
      if (demap_llr_abort) begin
        dep_abort_bank <= dep_active ? dep_bank : dep_desc_bank;
        dep_abort_slot <= dep_active ? dep_slot : dep_desc_slot;
      end
    end
  end

endmodule
