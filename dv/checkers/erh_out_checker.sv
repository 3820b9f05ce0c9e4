module erh_out_checker #(
    parameter ENGINES = 8,
    parameter MAX_K = 6144,
    parameter DESC_WIDTH = 67,
    parameter LANE_ADDR_WIDTH = $clog2(MAX_K / ENGINES)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       out_hd_ready,
    input logic                       iter_hd_valid,
    input logic [LANE_ADDR_WIDTH-1:0] iter_hd_addr,
    input logic                       iter_hd_last,
    input logic [     DESC_WIDTH-1:0] iter_hd_desc,
    input logic                       plan_rec_valid,
    input logic                       out_rec_ready,
    input logic [              160:0] plan_rec,
    input logic                       out_done_valid,
    input logic                       m_axis_out_tvalid,
    input logic                       m_axis_out_tready,
    input logic [               63:0] m_axis_out_tdata,
    input logic [                7:0] m_axis_out_tkeep,
    input logic                       m_axis_out_tlast,
    input logic [                0:0] m_axis_out_tuser,
    input logic                       fifo_push,
    input logic                       fifo_full,
    input logic                       fifo_pop,
    input logic                       fifo_empty,
    input logic                       crc_busy,
    input logic                       crc_taken
);

  `include "erh_defs.vh"

  logic copying;
  logic [LANE_ADDR_WIDTH-1:0] next_addr;
  logic [15:0] beat_index;
  logic [5:0] block_slots[0:3];
  logic [5:0] record_slots[0:3];
  logic [2:0] blocks_in;
  logic [2:0] records_in;
  logic [2:0] pairs_out;

  wire beat_taken = m_axis_out_tvalid && m_axis_out_tready;
  wire record_banked = plan_rec[ERH_REC_OUTCOME_LSB+:ERH_OUTCOME_WIDTH] == ERH_OUTCOME_BANKED;
  wire block_in = iter_hd_valid && iter_hd_last;
  wire record_in = plan_rec_valid && out_rec_ready && record_banked;
  wire pair_ready = blocks_in != pairs_out && records_in != pairs_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copying <= 1'b0;
      next_addr <= '0;
      beat_index <= 16'd0;
      blocks_in <= 3'd0;
      records_in <= 3'd0;
      pairs_out <= 3'd0;
    end else begin
      if (iter_hd_valid) begin
        copying   <= !iter_hd_last;
        next_addr <= iter_hd_last ? '0 : iter_hd_addr + 1'b1;
      end
      if (beat_taken) beat_index <= m_axis_out_tlast ? 16'd0 : beat_index + 16'd1;
      if (block_in) begin
        block_slots[blocks_in[1:0]] <= iter_hd_desc[ERH_DESC_SLOT_LSB+:ERH_SLOT_WIDTH];
        blocks_in <= blocks_in + 3'd1;
      end
      if (record_in) begin
        record_slots[records_in[1:0]] <= plan_rec[ERH_REC_SLOT_LSB+:ERH_SLOT_WIDTH];
        records_in <= records_in + 3'd1;
      end
      if (pair_ready) pairs_out <= pairs_out + 3'd1;
    end
  end

  // decoded blocks and their banked records meet in ring order
  out_block_meets_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_ready |-> block_slots[pairs_out[1:0]] == record_slots[pairs_out[1:0]])
  else
    $error(
        "decoded block for slot %0d met the record of slot %0d",
        $sampled(
            block_slots[pairs_out[1:0]]
        ),
        $sampled(
            record_slots[pairs_out[1:0]]
        )
    );

  // reset
  out_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> m_axis_out_tvalid !== 1'b1 && out_done_valid !== 1'b1)
  else $error("output beat or done pulse in reset");

  out_valid_after_release :
  assert property (@(posedge clk) $rose(rst_n) |-> !m_axis_out_tvalid)
  else $error("output beat in the first clock after reset");

  out_sources_in_reset :
  assert property (@(posedge clk) !rst_n |-> plan_rec_valid !== 1'b1 && iter_hd_valid !== 1'b1)
  else $error("record or hard decisions offered in reset");

  // records from the plan
  out_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_rec_valid && !out_rec_ready |=> plan_rec_valid && $stable(
      plan_rec
  ))
  else $error("record withdrawn or changed before it was taken");

  // output stream
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid && !m_axis_out_tready |=> m_axis_out_tvalid && $stable(
      m_axis_out_tdata
  ) && $stable(
      m_axis_out_tkeep
  ) && $stable(
      m_axis_out_tlast
  ) && $stable(
      m_axis_out_tuser
  ))
  else $error("output beat changed before tready");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid |-> m_axis_out_tuser[0] == (beat_index < 16'd4))
  else $error("tuser does not mark exactly the four report beats");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid && m_axis_out_tuser[0] |-> m_axis_out_tkeep == 8'hff)
  else $error("report beat with partial tkeep");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid && m_axis_out_tkeep != 8'hff |-> m_axis_out_tkeep == 8'h1f && m_axis_out_tlast)
  else $error("partial tkeep other than on the last payload beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid && m_axis_out_tlast |-> beat_index >= 16'd3)
  else $error("packet shorter than a report");

  assert property (@(posedge clk) disable iff (!rst_n)
      beat_taken && m_axis_out_tlast |=> out_done_valid)
  else $error("no out_done after a last beat");

  assert property (@(posedge clk) disable iff (!rst_n) out_done_valid |-> $past(
      beat_taken && m_axis_out_tlast
  ))
  else $error("out_done without a last beat");

  // beat fifo
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_push && fifo_full))
  else $error("beat fifo overflow");

  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_pop && fifo_empty))
  else $error("beat fifo underflow");

  // the outcome is taken from the crc register only once every beat of the pass has reached it
  assert property (@(posedge clk) disable iff (!rst_n) crc_taken |-> !crc_busy)
  else $error("crc outcome taken with beats still in the crc pipeline");

  // hard-decision copy
  assert property (@(posedge clk) disable iff (!rst_n)
      iter_hd_valid && !copying |-> out_hd_ready && iter_hd_addr == '0)
  else $error("copy started without a free half or away from address 0");

  assert property (@(posedge clk) disable iff (!rst_n)
      iter_hd_valid && copying |-> iter_hd_addr == next_addr)
  else $error("copy address out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
      iter_hd_valid && !iter_hd_last |=> iter_hd_valid)
  else $error("copy stalled");

endmodule

bind erh_out erh_out_checker #(
    .ENGINES   (ENGINES),
    .MAX_K     (MAX_K),
    .DESC_WIDTH(ERH_DESC_WIDTH)
) u_out_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .out_hd_ready     (out_hd_ready),
    .iter_hd_valid    (iter_hd_valid),
    .iter_hd_addr     (iter_hd_addr),
    .iter_hd_last     (iter_hd_last),
    .iter_hd_desc     (iter_hd_desc),
    .plan_rec_valid   (plan_rec_valid),
    .out_rec_ready    (out_rec_ready),
    .plan_rec         (plan_rec),
    .out_done_valid   (out_done_valid),
    .m_axis_out_tvalid(m_axis_out_tvalid),
    .m_axis_out_tready(m_axis_out_tready),
    .m_axis_out_tdata (m_axis_out_tdata),
    .m_axis_out_tkeep (m_axis_out_tkeep),
    .m_axis_out_tlast (m_axis_out_tlast),
    .m_axis_out_tuser (m_axis_out_tuser),
    .fifo_push        (fifo_push),
    .fifo_full        (fifo_full),
    .fifo_pop         (fifo_pop),
    .fifo_empty       (fifo_empty),
    .crc_busy         (crc_valid_s1 | crc_valid_s2 | crc_valid_s3),
    .crc_taken        ((out_state == OUT_CHECK) & ~read_active & ~data_valid & (check_drain == 2'd0))
);
