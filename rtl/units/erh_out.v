module erh_out #(
    parameter ENGINES = 8,
    parameter MAX_K = 6144,
    parameter LANE_ADDR_WIDTH = $clog2(MAX_K / ENGINES)
) (
    clk,
    rst_n,
    out_hd_ready,
    iter_hd_valid,
    iter_hd_addr,
    iter_hd_bits,
    iter_hd_last,
    iter_hd_desc,
    iter_hd_iterations,
    plan_rec_valid,
    out_rec_ready,
    plan_rec,
    out_done_valid,
    out_done_slot,
    out_done_outcome,
    m_axis_out_tvalid,
    m_axis_out_tready,
    m_axis_out_tdata,
    m_axis_out_tkeep,
    m_axis_out_tlast,
    m_axis_out_tuser
);

  // the shared include files define more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_air.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  output wire out_hd_ready;
  input wire iter_hd_valid;
  input wire [LANE_ADDR_WIDTH-1:0] iter_hd_addr;
  input wire [ENGINES-1:0] iter_hd_bits;
  input wire iter_hd_last;
  input wire [ERH_DESC_WIDTH-1:0] iter_hd_desc;
  input wire [ERH_ITER_WIDTH-1:0] iter_hd_iterations;

  input wire plan_rec_valid;
  output wire out_rec_ready;
  input wire [ERH_REC_WIDTH-1:0] plan_rec;
  output reg out_done_valid;
  output reg [ERH_SLOT_WIDTH-1:0] out_done_slot;
  output reg [ERH_OUTCOME_WIDTH-1:0] out_done_outcome;

  output wire m_axis_out_tvalid;
  input wire m_axis_out_tready;
  output wire [ERH_AXIS_DATA_WIDTH-1:0] m_axis_out_tdata;
  output wire [ERH_AXIS_KEEP_WIDTH-1:0] m_axis_out_tkeep;
  output wire m_axis_out_tlast;
  output wire [ERH_AXIS_USER_WIDTH-1:0] m_axis_out_tuser;

  localparam WORD_BITS = ERH_AXIS_DATA_WIDTH;
  localparam WORD_ADDR_WIDTH = LANE_ADDR_WIDTH - 6;
  localparam LANE_WIDTH = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam BUFFER_ADDR_WIDTH = 1 + LANE_WIDTH + WORD_ADDR_WIDTH;
  localparam BUFFER_DEPTH = 1 << BUFFER_ADDR_WIDTH;
  localparam LOG2_ENGINES = $clog2(ENGINES);
  localparam BEAT_WIDTH = WORD_BITS + 8 + 2;
  localparam FIFO_DEPTH = 4;
  localparam [2:0] FIFO_ISSUE_LEVEL = 3'd2;
  localparam [7:0] KEEP_ALL = 8'hff;
  localparam [7:0] KEEP_LAST = 8'h1f;
  localparam [63:0] LAST_MASK = {24'd0, 40'hff_ffff_ffff};
  localparam integer LAST_LANE = ENGINES - 1;
  localparam [LANE_WIDTH-1:0] FIRST_DRAIN_LANE = 1;

  function [23:0] crc_update;
    input [23:0] crc;
    input [63:0] data;
    integer b;
    reg feedback;
    begin
      crc_update = crc;
      for (b = 0; b < WORD_BITS; b = b + 1) begin
        feedback   = data[b] ^ crc_update[23];
        crc_update = {crc_update[22:0], 1'b0} ^ (feedback ? ERH_CRC_POLY : 24'd0);
      end
    end
  endfunction

  localparam CRC_PARTS = WORD_BITS / 8;
  localparam [WORD_BITS-1:0] CRC_BYTE = 'hff;

  // Register bit j after a word of zeros is the parity of the register masked by row j, so each
  // bit is a balanced xor tree and not the serial chain of the update.
  function [24*24-1:0] crc_advance_rows;
    input [WORD_BITS-1:0] word;
    integer column;
    integer row;
    reg [23:0] moved;
    begin
      crc_advance_rows = {24 * 24{1'b0}};
      for (column = 0; column < 24; column = column + 1) begin
        moved = crc_update(24'd1 << column, word);
        for (row = 0; row < 24; row = row + 1) begin
          crc_advance_rows[row*24+column] = moved[row];
        end
      end
    end
  endfunction

  localparam [24*24-1:0] CRC_ADVANCE = crc_advance_rows({WORD_BITS{1'b0}});

  function [23:0] crc_advance;
    input [23:0] crc;
    integer row;
    begin
      for (row = 0; row < 24; row = row + 1) begin
        crc_advance[row] = ^(crc & CRC_ADVANCE[row*24+:24]);
      end
    end
  endfunction

  integer i;
  reg [WORD_BITS-1:0] fill_lane_word;

  // payload halves in one buffer, addressed {half, lane, word}
  reg [1:0] half_full;
  reg [ERH_DESC_WIDTH-1:0] half_desc[0:1];
  reg [ERH_ITER_WIDTH-1:0] half_iterations[0:1];
  reg fill_half;
  reg filling;
  reg [WORD_BITS*ENGINES-1:0] gather;
  reg read_half;

  wire [5:0] fill_bit = iter_hd_addr[5:0];
  wire fill_write = iter_hd_valid & ((fill_bit == 6'd63) | iter_hd_last);
  wire [WORD_ADDR_WIDTH-1:0] fill_word = iter_hd_addr[LANE_ADDR_WIDTH-1:6];
  reg [WORD_BITS*ENGINES-1:0] fill_data;

  assign out_hd_ready = ~half_full[fill_half] & ~filling;

  always @(*) begin
    fill_data = gather;
    for (i = 0; i < ENGINES; i = i + 1) begin
      fill_lane_word = gather[i*WORD_BITS+:WORD_BITS];
      fill_lane_word[fill_bit] = iter_hd_bits[i];
      fill_data[i*WORD_BITS+:WORD_BITS] = fill_lane_word;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather <= {(WORD_BITS * ENGINES) {1'b0}};
      filling <= 1'b0;
      fill_half <= 1'b0;
    end else if (iter_hd_valid) begin
      gather  <= fill_data;
      filling <= ~iter_hd_last;
      if (iter_hd_last) begin
        fill_half <= ~fill_half;
      end
    end
  end

  always @(posedge clk) begin
    if (iter_hd_valid & iter_hd_last) begin
      half_desc[fill_half] <= iter_hd_desc;
      half_iterations[fill_half] <= iter_hd_iterations;
    end
  end

  // lane words into the buffer
  // Lane n of a completed word is written n clocks after completion while the next word fills the
  // gather register from bit 0, so the low ENGINES bits of every lane are kept aside. Words complete
  // at least ENGINES clocks apart because the shortest lane (K = 256) holds 32 bits.
  reg drain_active;
  reg drain_block_end;
  reg drain_half;
  reg [LANE_WIDTH-1:0] drain_lane;
  reg [WORD_ADDR_WIDTH-1:0] drain_word;
  reg [(ENGINES-1)*ENGINES-1:0] drain_low;
  reg [WORD_BITS-1:0] drain_data;
  reg buffer_wr_en;
  reg [BUFFER_ADDR_WIDTH-1:0] buffer_wr_addr;
  reg [WORD_BITS-1:0] buffer_wr_data;
  wire drain_done = drain_active & (drain_lane == LAST_LANE[LANE_WIDTH-1:0]);

  always @(*) begin
    drain_data = gather[0+:WORD_BITS];
    for (i = 1; i < ENGINES; i = i + 1) begin
      if (drain_lane == i[LANE_WIDTH-1:0]) begin
        drain_data = gather[i*WORD_BITS+:WORD_BITS];
        drain_data[ENGINES-1:0] = drain_low[(i-1)*ENGINES+:ENGINES];
      end
    end
  end

  always @(*) begin
    buffer_wr_en = fill_write | drain_active;
    if (fill_write) begin
      buffer_wr_addr = {fill_half, {LANE_WIDTH{1'b0}}, fill_word};
      buffer_wr_data = fill_data[0+:WORD_BITS];
    end else begin
      buffer_wr_addr = {drain_half, drain_lane, drain_word};
      buffer_wr_data = drain_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active <= 1'b0;
      drain_block_end <= 1'b0;
      drain_half <= 1'b0;
      drain_lane <= {LANE_WIDTH{1'b0}};
      drain_word <= {WORD_ADDR_WIDTH{1'b0}};
      drain_low <= {((ENGINES - 1) * ENGINES) {1'b0}};
    end else if (fill_write) begin
      drain_active <= 1'b1;
      drain_block_end <= iter_hd_last;
      drain_half <= fill_half;
      drain_lane <= FIRST_DRAIN_LANE;
      drain_word <= fill_word;
      for (i = 1; i < ENGINES; i = i + 1) begin
        drain_low[(i-1)*ENGINES+:ENGINES] <= fill_data[i*WORD_BITS+:ENGINES];
      end
    end else if (drain_active) begin
      drain_lane <= drain_lane + 1'b1;
      if (drain_done) begin
        drain_active <= 1'b0;
      end
    end
  end

  // read port, one lane word per clock
  reg read_active;
  reg read_for_crc;
  reg [LANE_WIDTH-1:0] read_lane;
  reg [WORD_ADDR_WIDTH-1:0] read_word;
  reg data_valid;
  reg data_last_word;
  reg [WORD_ADDR_WIDTH-1:0] lane_last_word;
  reg [6:0] lane_tail_bits;
  wire [WORD_BITS-1:0] word_raw;
  wire fifo_full;
  wire fifo_empty;
  wire [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  wire read_room = read_for_crc | (fifo_count <= FIFO_ISSUE_LEVEL);
  wire read_issue = read_active & read_room;
  wire read_lane_end = read_word == lane_last_word;
  wire read_pass_end = read_lane_end & (read_lane == LAST_LANE[LANE_WIDTH-1:0]);

  erh_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(WORD_BITS)
  ) u_payload_ram (
      .clk        (clk),
      .ram_rd_en  (read_issue),
      .ram_rd_addr({read_half, read_lane, read_word}),
      .ram_rd_data(word_raw),
      .ram_wr_en  (buffer_wr_en),
      .ram_wr_addr(buffer_wr_addr),
      .ram_wr_data(buffer_wr_data)
  );

  // funnel into natural order
  reg [WORD_BITS-1:0] funnel_bits;
  reg [5:0] funnel_count;
  reg [15:0] beat_count;
  reg [15:0] beat_total;
  reg [WORD_BITS-1:0] word_mask;
  wire [6:0] word_size = data_last_word ? lane_tail_bits : 7'd64;
  wire [WORD_BITS-1:0] tail_mask = (lane_tail_bits == 7'd64) ? {WORD_BITS{1'b1}} :
      ~({WORD_BITS{1'b1}} << lane_tail_bits[5:0]);
  wire [2*WORD_BITS-1:0] funnel_joined = {{WORD_BITS{1'b0}}, funnel_bits} |
      ({{WORD_BITS{1'b0}}, word_raw & word_mask} << funnel_count);
  wire [6:0] funnel_fill = {1'b0, funnel_count} + word_size;
  wire beat_out = data_valid & funnel_fill[6];
  wire [WORD_BITS-1:0] beat_data = funnel_joined[WORD_BITS-1:0];
  wire beat_last = beat_count == beat_total - 16'd1;

  // packet control
  localparam [2:0] OUT_IDLE = 3'd0;
  localparam [2:0] OUT_WAIT_BLOCK = 3'd1;
  localparam [2:0] OUT_CHECK = 3'd2;
  localparam [2:0] OUT_REPORT = 3'd3;
  localparam [2:0] OUT_PAYLOAD = 3'd4;
  localparam [2:0] OUT_DONE = 3'd5;

  reg                          crc_valid_s1;
  reg  [        WORD_BITS-1:0] crc_data_s1;
  reg                          crc_valid_s2;
  reg  [     24*CRC_PARTS-1:0] crc_part_s2;
  reg                          crc_valid_s3;
  reg  [                 23:0] crc_fold_s3;
  reg  [                 23:0] crc;
  reg  [                  2:0] out_state;
  reg  [    ERH_REC_WIDTH-1:0] record;
  reg  [                  2:0] outcome;
  reg                          banked;
  reg                          out_idle;
  reg                          crc_ok;
  reg  [                  1:0] report_beat;
  reg  [                  1:0] check_drain;
  reg  [       BEAT_WIDTH-1:0] report_entry;

  wire [  ERH_KBITS_WIDTH-1:0] rec_kbits = plan_rec[ERH_REC_KBITS_LSB+:ERH_KBITS_WIDTH];
  wire [  ERH_KBITS_WIDTH-1:0] rec_lane_len = rec_kbits >> LOG2_ENGINES;
  wire [  ERH_KBITS_WIDTH-1:0] rec_lane_end = rec_lane_len - 16'd1;
  wire [ERH_OUTCOME_WIDTH-1:0] rec_outcome = plan_rec[ERH_REC_OUTCOME_LSB+:ERH_OUTCOME_WIDTH];
  wire                         take_record = out_idle & plan_rec_valid;
  wire [   ERH_DESC_WIDTH-1:0] desc = half_desc[read_half];
  wire                         with_payload = banked;

  // ready from a register of its own, not from plan_rec_valid, so no path crosses the unit
  assign out_rec_ready = out_idle;

  wire fifo_pop = m_axis_out_tvalid & m_axis_out_tready;
  wire report_push = (out_state == OUT_REPORT) & ~fifo_full;
  wire payload_push = beat_out & ~read_for_crc;
  wire fifo_push = report_push | payload_push;
  wire [BEAT_WIDTH-1:0] payload_entry = {
    1'b0,
    beat_last,
    beat_last ? KEEP_LAST : KEEP_ALL,
    beat_last ? (beat_data & LAST_MASK) : beat_data
  };
  wire [BEAT_WIDTH-1:0] fifo_rdata;
  wire popped_last = fifo_pop & m_axis_out_tlast;

  always @(*) begin
    report_entry = {BEAT_WIDTH{1'b0}};
    report_entry[BEAT_WIDTH-1] = 1'b1;
    report_entry[WORD_BITS+:8] = KEEP_ALL;
    report_entry[BEAT_WIDTH-2] = (report_beat == 2'd3) & ~with_payload;
    case (report_beat)
      2'd0: begin
        report_entry[ERH_RPT0_START_LSB+:ERH_TIME_WIDTH] = record[ERH_REC_START_LSB+:ERH_TIME_WIDTH];
        report_entry[ERH_RPT0_APLEN_LSB+:ERH_APLEN_WIDTH] =
            record[ERH_REC_APLEN_LSB+:ERH_APLEN_WIDTH];
        report_entry[ERH_RPT0_TERMINAL_LSB+:ERH_TERMINAL_WIDTH] =
            record[ERH_REC_TERMINAL_LSB+:ERH_TERMINAL_WIDTH];
      end
      2'd1: begin
        report_entry[ERH_RPT1_KBITS_LSB+:ERH_KBITS_WIDTH] =
            record[ERH_REC_KBITS_LSB+:ERH_KBITS_WIDTH];
        report_entry[ERH_RPT1_MODCOD_LSB+:ERH_MODCOD_WIDTH] =
            record[ERH_REC_MODCOD_LSB+:ERH_MODCOD_WIDTH];
        report_entry[ERH_RPT1_SLOT_LSB+:ERH_SLOT_WIDTH] = record[ERH_REC_SLOT_LSB+:ERH_SLOT_WIDTH];
        report_entry[ERH_RPT1_OUTCOME_LSB+:ERH_OUTCOME_WIDTH] = outcome;
        report_entry[ERH_RPT1_REASON_LSB+:ERH_REASON_WIDTH] =
            record[ERH_REC_REASON_LSB+:ERH_REASON_WIDTH];
        report_entry[ERH_RPT1_CRC_OK_BIT] = banked & crc_ok;
        if (banked) begin
          report_entry[ERH_RPT1_FADE_BIT] = desc[ERH_DESC_FADE_BIT];
          report_entry[ERH_RPT1_ESN0_REF_BIT] = desc[ERH_DESC_ESN0_REF_BIT];
          report_entry[ERH_RPT1_ITER_LSB+:ERH_ITER_WIDTH] = half_iterations[read_half];
          report_entry[ERH_RPT1_ESN0_LSB+:ERH_ESN0_WIDTH] = desc[ERH_DESC_ESN0_LSB+:ERH_ESN0_WIDTH];
        end
      end
      2'd2: begin
        report_entry[ERH_RPT2_UW_TIME_LSB+:ERH_TIME_WIDTH] =
            record[ERH_REC_UW_TIME_LSB+:ERH_TIME_WIDTH];
        report_entry[ERH_RPT2_METRIC_LSB+:ERH_METRIC_WIDTH] =
            record[ERH_REC_METRIC_LSB+:ERH_METRIC_WIDTH];
      end
      default: begin
        if (banked) begin
          report_entry[ERH_RPT3_FREQ_LSB+:ERH_FREQ_WIDTH] = desc[ERH_DESC_FREQ_LSB+:ERH_FREQ_WIDTH];
          report_entry[ERH_RPT3_TIMING_LSB+:ERH_TIMING_WIDTH] =
              desc[ERH_DESC_TIMING_LSB+:ERH_TIMING_WIDTH];
        end
      end
    endcase
  end

  erh_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(BEAT_WIDTH)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (fifo_push),
      .fifo_wdata(report_push ? report_entry : payload_entry),
      .fifo_full (fifo_full),
      .fifo_pop  (fifo_pop),
      .fifo_rdata(fifo_rdata),
      .fifo_empty(fifo_empty),
      .fifo_count(fifo_count)
  );

  assign m_axis_out_tvalid = ~fifo_empty;
  assign m_axis_out_tdata  = fifo_rdata[WORD_BITS-1:0];
  assign m_axis_out_tkeep  = fifo_rdata[WORD_BITS+:8];
  // the beat storage has no reset, so the flags are gated to stay known while no beat is offered
  assign m_axis_out_tlast  = m_axis_out_tvalid & fifo_rdata[BEAT_WIDTH-2];
  assign m_axis_out_tuser  = m_axis_out_tvalid & fifo_rdata[BEAT_WIDTH-1];

  wire start_pass = ((out_state == OUT_WAIT_BLOCK) & half_full[read_half]) |
      ((out_state == OUT_REPORT) & report_push & (report_beat == 2'd3) & with_payload);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state <= OUT_IDLE;
      out_idle <= 1'b1;
      record <= {ERH_REC_WIDTH{1'b0}};
      outcome <= 3'd0;
      banked <= 1'b0;
      crc_ok <= 1'b0;
      report_beat <= 2'd0;
      check_drain <= 2'd0;
      lane_last_word <= {WORD_ADDR_WIDTH{1'b0}};
      lane_tail_bits <= 7'd0;
      beat_total <= 16'd0;
      half_full <= 2'b00;
      read_half <= 1'b0;
      out_done_valid <= 1'b0;
      out_done_slot <= 6'd0;
      out_done_outcome <= 3'd0;
    end else begin
      out_done_valid <= 1'b0;
      if (drain_done & drain_block_end) begin
        half_full[drain_half] <= 1'b1;
      end

      case (out_state)
        OUT_IDLE: begin
          if (take_record) begin
            record <= plan_rec;
            outcome <= rec_outcome;
            banked <= rec_outcome == ERH_OUTCOME_BANKED;
            lane_last_word <= rec_lane_end[WORD_ADDR_WIDTH+5:6];
            lane_tail_bits <= {1'b0, rec_lane_end[5:0]} + 7'd1;
            beat_total <= rec_kbits >> 6;
            report_beat <= 2'd0;
            out_state <= (rec_outcome == ERH_OUTCOME_BANKED) ? OUT_WAIT_BLOCK : OUT_REPORT;
            out_idle <= 1'b0;
          end
        end
        OUT_WAIT_BLOCK: begin
          if (half_full[read_half]) begin
            out_state   <= OUT_CHECK;
            check_drain <= 2'd3;
          end
        end
        OUT_CHECK: begin
          // The last beat reaches the crc register in the fourth clock after the pass, which is
          // the clock the count below ends in.
          if (~read_active & ~data_valid) begin
            if (check_drain != 2'd0) begin
              check_drain <= check_drain - 2'd1;
            end else begin
              crc_ok <= crc == 24'd0;
              outcome <= (crc == 24'd0) ? ERH_OUTCOME_DECODED : ERH_OUTCOME_CRC_FAILED;
              out_state <= OUT_REPORT;
            end
          end
        end
        OUT_REPORT: begin
          if (report_push) begin
            report_beat <= report_beat + 2'd1;
            if (report_beat == 2'd3) begin
              out_state <= with_payload ? OUT_PAYLOAD : OUT_DONE;
            end
          end
        end
        default: begin
          // the last payload beat can leave before the read pass has wound down
          if (popped_last) begin
            out_done_valid <= 1'b1;
            out_done_slot <= record[ERH_REC_SLOT_LSB+:ERH_SLOT_WIDTH];
            out_done_outcome <= outcome;
            out_state <= OUT_IDLE;
            out_idle <= 1'b1;
            if (banked) begin
              half_full[read_half] <= 1'b0;
              read_half <= ~read_half;
            end
          end else if ((out_state == OUT_PAYLOAD) & ~read_active & ~data_valid) begin
            out_state <= OUT_DONE;
          end
        end
      endcase
    end
  end

  // crc over the whole block
  // The fold is linear, so each byte of a word is folded on its own, the parts are joined a
  // clock later, and the loop only folds the register itself.
  reg [23:0] crc_fold_join;

  always @(*) begin
    crc_fold_join = 24'd0;
    for (i = 0; i < CRC_PARTS; i = i + 1) begin
      crc_fold_join = crc_fold_join ^ crc_part_s2[i*24+:24];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_valid_s1 <= 1'b0;
      crc_data_s1 <= {WORD_BITS{1'b0}};
      crc_valid_s2 <= 1'b0;
      crc_part_s2 <= {(24 * CRC_PARTS) {1'b0}};
      crc_valid_s3 <= 1'b0;
      crc_fold_s3 <= 24'd0;
      crc <= ERH_CRC_INIT;
    end else begin
      crc_valid_s1 <= beat_out & read_for_crc;
      if (beat_out & read_for_crc) begin
        crc_data_s1 <= beat_data;
      end
      crc_valid_s2 <= crc_valid_s1;
      if (crc_valid_s1) begin
        for (i = 0; i < CRC_PARTS; i = i + 1) begin
          crc_part_s2[i*24+:24] <= crc_update(24'd0, crc_data_s1 & (CRC_BYTE << (8 * i)));
        end
      end
      crc_valid_s3 <= crc_valid_s2;
      if (crc_valid_s2) begin
        crc_fold_s3 <= crc_fold_join;
      end
      if (start_pass & (out_state == OUT_WAIT_BLOCK)) begin
        crc <= ERH_CRC_INIT;
      end else if (crc_valid_s3) begin
        crc <= crc_advance(crc) ^ crc_fold_s3;
      end
    end
  end

  // the outcome is replaced above, and lane ends stay below MAX_K / ENGINES
  wire unused_bits = ^{record[ERH_REC_OUTCOME_LSB+:ERH_OUTCOME_WIDTH],
      rec_lane_end[ERH_KBITS_WIDTH-1:WORD_ADDR_WIDTH+6]};

  // read sequencing and funnel state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_for_crc <= 1'b0;
      read_lane <= {LANE_WIDTH{1'b0}};
      read_word <= {WORD_ADDR_WIDTH{1'b0}};
      data_valid <= 1'b0;
      data_last_word <= 1'b0;
      word_mask <= {WORD_BITS{1'b1}};
      funnel_bits <= {WORD_BITS{1'b0}};
      funnel_count <= 6'd0;
      beat_count <= 16'd0;
    end else begin
      data_valid <= read_issue;
      if (read_issue) begin
        data_last_word <= read_lane_end;
        word_mask <= read_lane_end ? tail_mask : {WORD_BITS{1'b1}};
        if (read_lane_end) begin
          read_word <= {WORD_ADDR_WIDTH{1'b0}};
          read_lane <= read_lane + 1'b1;
        end else begin
          read_word <= read_word + 1'b1;
        end
        if (read_pass_end) begin
          read_active <= 1'b0;
        end
      end

      if (start_pass) begin
        read_active <= 1'b1;
        read_for_crc <= out_state == OUT_WAIT_BLOCK;
        read_lane <= {LANE_WIDTH{1'b0}};
        read_word <= {WORD_ADDR_WIDTH{1'b0}};
        funnel_bits <= {WORD_BITS{1'b0}};
        funnel_count <= 6'd0;
        beat_count <= 16'd0;
      end else if (data_valid) begin
        funnel_count <= funnel_fill[5:0];
        funnel_bits  <= beat_out ? funnel_joined[2*WORD_BITS-1:WORD_BITS] : beat_data;
        if (beat_out) begin
          beat_count <= beat_last ? 16'd0 : beat_count + 16'd1;
        end
      end
    end
  end

endmodule
