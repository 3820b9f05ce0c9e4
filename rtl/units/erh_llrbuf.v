module erh_llrbuf #(
    parameter ENGINES = 8,
    parameter MAX_K = 6144,
    parameter LLR_WIDTH = 6,
    parameter ADDR_WIDTH = $clog2(MAX_K / ENGINES)
) (
    clk,
    rst_n,
    sync_bank_req,
    llr_bank_ack,
    llr_bank_ok,
    llr_bank_id,
    demap_llr_valid,
    demap_llr_data,
    demap_llr_count,
    demap_llr_first,
    demap_llr_last,
    demap_llr_abort,
    demap_desc,
    llr_res_valid,
    llr_res_slot,
    llr_res_truncated,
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
    llr_bank_state
);

  /* verilator lint_off UNUSEDPARAM */
  // shared include file, most of its constants are for other units
  `include "erh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire sync_bank_req;
  output reg llr_bank_ack;
  output reg llr_bank_ok;
  output reg [ERH_BANK_WIDTH-1:0] llr_bank_id;
  input wire demap_llr_valid;
  input wire [ERH_SYMBOL_BITS_MAX * LLR_WIDTH-1:0] demap_llr_data;
  input wire [ERH_LLR_COUNT_WIDTH-1:0] demap_llr_count;
  input wire demap_llr_first;
  input wire demap_llr_last;
  input wire demap_llr_abort;
  input wire [ERH_DESC_WIDTH-1:0] demap_desc;
  output reg llr_res_valid;
  output reg [ERH_SLOT_WIDTH-1:0] llr_res_slot;
  output reg llr_res_truncated;
  output wire llr_full_valid;
  output wire [ERH_BANK_WIDTH-1:0] llr_full_bank;
  output wire [ERH_DESC_WIDTH-1:0] llr_full_desc;
  input wire iter_take;
  input wire [ERH_BANK_WIDTH-1:0] iter_rd_bank;
  input wire [ADDR_WIDTH-1:0] iter_rd_sys_addr;
  input wire [ADDR_WIDTH-1:0] iter_rd_par_addr;
  output wire [ENGINES*LLR_WIDTH-1:0] llr_rd_sys;
  output wire [ENGINES*LLR_WIDTH-1:0] llr_rd_par1;
  output wire [ENGINES*LLR_WIDTH-1:0] llr_rd_par2;
  output reg [ERH_TAIL_BITS * LLR_WIDTH-1:0] llr_tail;
  input wire iter_release;
  input wire [ERH_BANK_WIDTH-1:0] iter_release_bank;
  output wire [ERH_BANK_STATE_WIDTH-1:0] llr_bank_state;

  localparam W = LLR_WIDTH;
  localparam L_MAX = MAX_K / ENGINES;
  localparam LANE_WIDTH = $clog2(ENGINES);

  // depuncturer
  /* verilator lint_off UNUSEDSIGNAL */
  // observed by the bound checker only, the memories take the decoded bank and lane
  wire                            dep_wr_valid;
  wire [      ERH_BANK_WIDTH-1:0] dep_wr_bank;
  wire [          LANE_WIDTH-1:0] dep_wr_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           ERH_BANKS-1:0] dep_wr_bank_hit;
  wire [   ERH_BANKS*ENGINES-1:0] dep_wr_lane_hit;
  wire [          ADDR_WIDTH-1:0] dep_wr_addr;
  wire [                   W-1:0] dep_wr_sys;
  wire [                 2*W-1:0] dep_wr_par;
  wire                            dep_tail_valid;
  wire [      ERH_BANK_WIDTH-1:0] dep_tail_bank;
  wire [ERH_TAIL_INDEX_WIDTH-1:0] dep_tail_index;
  wire [                   W-1:0] dep_tail_llr;
  wire                            dep_done_valid;
  wire [      ERH_BANK_WIDTH-1:0] dep_done_bank;
  wire [      ERH_SLOT_WIDTH-1:0] dep_done_slot;
  wire [      ERH_DESC_WIDTH-1:0] dep_done_desc;
  /* verilator lint_off UNUSEDSIGNAL */
  // observed by the bound checker only
  wire                            dep_done_complete;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                            dep_abort_valid;
  wire [      ERH_BANK_WIDTH-1:0] dep_abort_bank;
  wire [      ERH_SLOT_WIDTH-1:0] dep_abort_slot;

  erh_llrbuf_depunct #(
      .ENGINES  (ENGINES),
      .MAX_K    (MAX_K),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_depunct (
      .clk              (clk),
      .rst_n            (rst_n),
      .demap_llr_valid  (demap_llr_valid),
      .demap_llr_data   (demap_llr_data),
      .demap_llr_count  (demap_llr_count),
      .demap_llr_first  (demap_llr_first),
      .demap_llr_last   (demap_llr_last),
      .demap_llr_abort  (demap_llr_abort),
      .demap_desc       (demap_desc),
      .dep_wr_valid     (dep_wr_valid),
      .dep_wr_bank      (dep_wr_bank),
      .dep_wr_bank_hit  (dep_wr_bank_hit),
      .dep_wr_lane      (dep_wr_lane),
      .dep_wr_lane_hit  (dep_wr_lane_hit),
      .dep_wr_addr      (dep_wr_addr),
      .dep_wr_sys       (dep_wr_sys),
      .dep_wr_par       (dep_wr_par),
      .dep_tail_valid   (dep_tail_valid),
      .dep_tail_bank    (dep_tail_bank),
      .dep_tail_index   (dep_tail_index),
      .dep_tail_llr     (dep_tail_llr),
      .dep_done_valid   (dep_done_valid),
      .dep_done_bank    (dep_done_bank),
      .dep_done_slot    (dep_done_slot),
      .dep_done_desc    (dep_done_desc),
      .dep_done_complete(dep_done_complete),
      .dep_abort_valid  (dep_abort_valid),
      .dep_abort_bank   (dep_abort_bank),
      .dep_abort_slot   (dep_abort_slot)
  );

  // bank states
  reg [  1:0] llr_state   [0:ERH_BANKS-1];
  reg [ERH_DESC_WIDTH-1:0] llr_desc    [0:ERH_BANKS-1];
  reg [W-1:0] llr_tail_mem[0:ERH_BANKS-1] [0:ERH_TAIL_BITS-1];

  // Bank code 3 names no bank. Reads by a bank code go through views with a constant entry for it,
  // so that no read passes the end of an array, and every such read is masked or never happens.
  localparam BANK_CODES = 4;
  wire [ 1:0] llr_state_view  [0:BANK_CODES-1];
  wire [ERH_DESC_WIDTH-1:0] llr_desc_view   [0:BANK_CODES-1];

  // fill-order queue of FULL banks
  reg  [ 1:0] llr_queue       [ 0:ERH_BANKS-1];
  reg  [ 1:0] llr_queue_count;
  wire        llr_queue_pop;

  assign llr_full_valid = (llr_queue_count != 2'd0);
  assign llr_full_bank  = llr_queue[0];
  assign llr_full_desc  = llr_desc_view[llr_queue[0]];
  assign llr_queue_pop  = iter_take & llr_full_valid;

  // grant, lowest-numbered FREE bank
  wire [ERH_BANKS-1:0] llr_free;
  wire                 llr_grant_ok;
  wire [          1:0] llr_grant_bank;

  genvar bank;
  genvar lane;
  generate
    for (bank = 0; bank < ERH_BANKS; bank = bank + 1) begin : g_free
      assign llr_free[bank] = (llr_state[bank] == ERH_BANK_FREE);
      assign llr_bank_state[bank*ERH_BANK_WIDTH+:ERH_BANK_WIDTH] = llr_state[bank];
    end

    for (bank = 0; bank < BANK_CODES; bank = bank + 1) begin : g_view
      if (bank < ERH_BANKS) begin : g_bank_view
        assign llr_state_view[bank] = llr_state[bank];
        assign llr_desc_view[bank]  = llr_desc[bank];
      end else begin : g_no_bank
        assign llr_state_view[bank] = ERH_BANK_FREE;
        assign llr_desc_view[bank]  = {ERH_DESC_WIDTH{1'b0}};
      end
    end
  endgenerate

  assign llr_grant_ok   = |llr_free;
  assign llr_grant_bank = llr_free[0] ? 2'd0 : llr_free[1] ? 2'd1 : 2'd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_bank_ack <= 1'b0;
      llr_bank_ok  <= 1'b0;
      llr_bank_id  <= 2'd0;
    end else begin
      llr_bank_ack <= sync_bank_req;
      llr_bank_ok  <= sync_bank_req & llr_grant_ok;
      if (sync_bank_req) begin
        llr_bank_id <= llr_grant_bank;
      end
    end
  end

  // state transitions, each guarded by the state it leaves
  generate
    for (bank = 0; bank < ERH_BANKS; bank = bank + 1) begin : g_state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          llr_state[bank] <= ERH_BANK_FREE;
        end else begin
          case (llr_state[bank])
            ERH_BANK_FREE: begin
              if (sync_bank_req && llr_grant_bank == bank) begin
                llr_state[bank] <= ERH_BANK_FILLING;
              end
            end
            ERH_BANK_FILLING: begin
              if (dep_abort_valid && dep_abort_bank == bank) begin
                llr_state[bank] <= ERH_BANK_FREE;
              end else if (dep_done_valid && dep_done_bank == bank) begin
                llr_state[bank] <= ERH_BANK_FULL;
              end
            end
            ERH_BANK_FULL: begin
              if (llr_queue_pop && llr_queue[0] == bank) begin
                llr_state[bank] <= ERH_BANK_DECODING;
              end
            end
            default: begin
              if (iter_release && iter_release_bank == bank) begin
                llr_state[bank] <= ERH_BANK_FREE;
              end
            end
          endcase
        end
      end
    end
  endgenerate

  // queue update, a push behind a pop in the same clock
  wire llr_queue_push;
  assign llr_queue_push = dep_done_valid & (dep_done_bank != 2'd3) &
                          (llr_state_view[dep_done_bank] == ERH_BANK_FILLING) &
                          ~(dep_abort_valid & (dep_abort_bank == dep_done_bank));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_queue[0] <= 2'd0;
      llr_queue[1] <= 2'd0;
      llr_queue[2] <= 2'd0;
      llr_queue_count <= 2'd0;
    end else begin
      if (llr_queue_pop) begin
        llr_queue[0] <= llr_queue[1];
        llr_queue[1] <= llr_queue[2];
      end
      if (llr_queue_push) begin
        llr_queue[llr_queue_count-{1'b0, llr_queue_pop}] <= dep_done_bank;
      end
      llr_queue_count <= llr_queue_count + {1'b0, llr_queue_push} - {1'b0, llr_queue_pop};
    end
  end

  // descriptors and results
  // A FULL result and an abort of the next burst can meet in one clock, so the abort result waits one clock.
  reg        llr_abort_held;
  reg  [5:0] llr_abort_held_slot;
  wire       llr_abort_result;

  assign llr_abort_result = dep_abort_valid & (dep_abort_bank != 2'd3) &
                            (llr_state_view[dep_abort_bank] == ERH_BANK_FILLING);

  always @(posedge clk) begin
    if (llr_queue_push) begin
      llr_desc[dep_done_bank] <= dep_done_desc;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_res_valid <= 1'b0;
      llr_res_slot <= 6'd0;
      llr_res_truncated <= 1'b0;
      llr_abort_held <= 1'b0;
      llr_abort_held_slot <= 6'd0;
    end else begin
      llr_res_valid <= llr_queue_push | llr_abort_result | llr_abort_held;
      if (llr_queue_push) begin
        llr_res_slot <= dep_done_slot;
        llr_res_truncated <= 1'b0;
      end else if (llr_abort_held) begin
        llr_res_slot <= llr_abort_held_slot;
        llr_res_truncated <= 1'b1;
      end else if (llr_abort_result) begin
        llr_res_slot <= dep_abort_slot;
        llr_res_truncated <= 1'b1;
      end
      llr_abort_held <= llr_abort_result & (llr_queue_push | llr_abort_held);
      if (llr_abort_result) begin
        llr_abort_held_slot <= dep_abort_slot;
      end
    end
  end

  // tail registers
  generate
    for (bank = 0; bank < ERH_BANKS; bank = bank + 1) begin : g_tail
      always @(posedge clk) begin
        if (dep_tail_valid && dep_tail_bank == bank && dep_tail_index < ERH_TAIL_BITS) begin
          llr_tail_mem[bank][dep_tail_index] <= dep_tail_llr;
        end
      end
    end
  endgenerate

  integer index;
  always @(posedge clk) begin
    for (index = 0; index < ERH_TAIL_BITS; index = index + 1) begin
      case (iter_rd_bank)
        2'd0: llr_tail[index*W+:W] <= llr_tail_mem[0][index];
        2'd1: llr_tail[index*W+:W] <= llr_tail_mem[1][index];
        default: llr_tail[index*W+:W] <= llr_tail_mem[2][index];
      endcase
    end
  end

  // lane memories, one column per lane and bank
  // Writes go to FILLING banks and reads to DECODING banks, so the one port of a memory is never
  // asked for both. A read is enabled only for a DECODING bank to avoid touching a bank being written.
  reg [1:0] llr_rd_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_rd_bank_q <= 2'd0;
    end else begin
      llr_rd_bank_q <= iter_rd_bank;
    end
  end

  wire [  ENGINES*W-1:0] llr_sys_rdata[0:ERH_BANKS-1];
  wire [2*ENGINES*W-1:0] llr_par_rdata[0:ERH_BANKS-1];

  generate
    for (bank = 0; bank < ERH_BANKS; bank = bank + 1) begin : g_bank
      wire                  llr_bank_read;
      wire                  llr_bank_write;

      assign llr_bank_read  = (iter_rd_bank == bank) & (llr_state[bank] == ERH_BANK_DECODING);
      assign llr_bank_write = dep_wr_bank_hit[bank];

      // A memory that is not written while its bank is takes no enable, so its address may follow
      // the write of another lane.
      for (lane = 0; lane < ENGINES; lane = lane + 1) begin : g_lane
        wire llr_lane_write;
        wire [ADDR_WIDTH-1:0] llr_sys_addr;
        wire [ADDR_WIDTH-1:0] llr_par_addr;
        assign llr_lane_write = dep_wr_lane_hit[bank*ENGINES+lane];
        assign llr_sys_addr   = llr_lane_write ? dep_wr_addr : iter_rd_sys_addr;
        assign llr_par_addr   = llr_lane_write ? dep_wr_addr : iter_rd_par_addr;

        erh_ram_1rw #(
            .DEPTH(L_MAX),
            .WIDTH(W)
        ) u_sys (
            .clk      (clk),
            .ram_en   (llr_lane_write | (llr_bank_read & ~llr_bank_write)),
            .ram_we   (llr_lane_write),
            .ram_addr (llr_sys_addr),
            .ram_wdata(dep_wr_sys),
            .ram_rdata(llr_sys_rdata[bank][lane*W+:W])
        );

        erh_ram_1rw #(
            .DEPTH(L_MAX),
            .WIDTH(2 * W)
        ) u_par (
            .clk      (clk),
            .ram_en   (llr_lane_write | (llr_bank_read & ~llr_bank_write)),
            .ram_we   (llr_lane_write),
            .ram_addr (llr_par_addr),
            .ram_wdata(dep_wr_par),
            .ram_rdata(llr_par_rdata[bank][lane*2*W+:2*W])
        );
      end
    end
  endgenerate

  // read data of the bank addressed one clock before
  wire [  ENGINES*W-1:0] llr_sys_selected;
  wire [2*ENGINES*W-1:0] llr_par_selected;

  assign llr_sys_selected = (llr_rd_bank_q == 2'd0) ? llr_sys_rdata[0] :
                            (llr_rd_bank_q == 2'd1) ? llr_sys_rdata[1] : llr_sys_rdata[2];
  assign llr_par_selected = (llr_rd_bank_q == 2'd0) ? llr_par_rdata[0] :
                            (llr_rd_bank_q == 2'd1) ? llr_par_rdata[1] : llr_par_rdata[2];
  assign llr_rd_sys = llr_sys_selected;

  generate
    for (lane = 0; lane < ENGINES; lane = lane + 1) begin : g_split
      assign llr_rd_par1[lane*W+:W] = llr_par_selected[lane*2*W+:W];
      assign llr_rd_par2[lane*W+:W] = llr_par_selected[lane*2*W+W+:W];
    end
  endgenerate

endmodule
