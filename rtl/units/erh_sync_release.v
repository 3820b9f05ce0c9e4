module erh_sync_release (
    clk,
    rst_n,
    rel_wr_valid,
    rel_wr_addr,
    rel_wr_data,
    rel_job_valid,
    rel_job_data,
    rel_desc_store,
    rel_credit_valid,
    rel_credit_count,
    rel_job_full,
    sync_sym_valid,
    sync_sym_i,
    sync_sym_q,
    sync_sym_kind,
    sync_sym_first,
    sync_sym_last,
    sync_sym_abort,
    sync_desc
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_sync.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire rel_wr_valid;
  input wire [ERH_SYNC_BUFFER_ADDR_WIDTH-1:0] rel_wr_addr;
  input wire [2*ERH_SYM_WIDTH-1:0] rel_wr_data;
  input wire rel_job_valid;
  input wire [ERH_SYNC_JOB_WIDTH-1:0] rel_job_data;
  input wire [ERH_SYNC_DESC_SLOTS*ERH_DESC_WIDTH-1:0] rel_desc_store;
  output reg rel_credit_valid;
  output reg [ERH_SYNC_BUFFER_ADDR_WIDTH-1:0] rel_credit_count;
  output wire rel_job_full;
  output reg sync_sym_valid;
  output reg [ERH_SYM_WIDTH-1:0] sync_sym_i;
  output reg [ERH_SYM_WIDTH-1:0] sync_sym_q;
  output reg [ERH_SYNC_KIND_WIDTH-1:0] sync_sym_kind;
  output reg sync_sym_first;
  output reg sync_sym_last;
  output reg sync_sym_abort;
  output reg [ERH_DESC_WIDTH-1:0] sync_desc;

  localparam SW = ERH_SYM_WIDTH;
  localparam AW = ERH_SYNC_BUFFER_ADDR_WIDTH;
  localparam BUFFER_DEPTH = 2048;
  localparam JOB_DEPTH = 16;
  localparam JOB_WIDTH = 76;
  localparam [1:0] JOB_ABORT = 2'd3;
  localparam [15:0] INV_K = 16'd19898;
  localparam SYMBOL_GAP = 3;
  localparam PIPE_DEPTH = 18;

  // job queue
  wire                 rel_job_empty;
  wire [JOB_WIDTH-1:0] rel_job_head;
  wire [          4:0] rel_job_count_unused;
  reg                  rel_job_pop;

  erh_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH(JOB_WIDTH)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (rel_job_valid),
      .fifo_wdata(rel_job_data),
      .fifo_full (rel_job_full),
      .fifo_pop  (rel_job_pop),
      .fifo_rdata(rel_job_head),
      .fifo_empty(rel_job_empty),
      .fifo_count(rel_job_count_unused)
  );

  wire [   1:0] rel_head_kind;
  wire [AW-1:0] rel_head_addr;
  wire [AW-1:0] rel_head_count;
  wire [  23:0] rel_head_start;
  wire [  23:0] rel_head_slope;
  wire          rel_head_first;
  wire          rel_head_last;
  wire [   1:0] rel_head_tag;

  assign {rel_head_kind, rel_head_addr, rel_head_count, rel_head_start, rel_head_slope, rel_head_first,
          rel_head_last, rel_head_tag} = rel_job_head;

  // symbol buffer
  reg           rel_ram_read;
  reg  [AW-1:0] rel_addr;
  wire          rel_ram_en;
  wire          rel_ram_we;
  wire [AW-1:0] rel_ram_addr;
  wire [  23:0] rel_ram_rdata;

  assign rel_ram_en   = rel_wr_valid | rel_ram_read;
  assign rel_ram_we   = rel_wr_valid;
  assign rel_ram_addr = rel_wr_valid ? rel_wr_addr : rel_addr;

  erh_ram_1rw #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(24)
  ) u_symbol_buffer (
      .clk      (clk),
      .ram_en   (rel_ram_en),
      .ram_we   (rel_ram_we),
      .ram_addr (rel_ram_addr),
      .ram_wdata(rel_wr_data),
      .ram_rdata(rel_ram_rdata)
  );

  // job walk
  localparam STATE_WIDTH = 2;
  localparam [STATE_WIDTH-1:0] REL_IDLE = 2'd0;
  localparam [STATE_WIDTH-1:0] REL_RUN = 2'd1;
  localparam [STATE_WIDTH-1:0] REL_ABORT = 2'd2;
  localparam [STATE_WIDTH-1:0] REL_MARK = 2'd3;

  reg  [STATE_WIDTH-1:0] rel_state;
  reg  [            1:0] rel_kind;
  reg  [         AW-1:0] rel_left;
  reg  [           23:0] rel_phase;
  reg  [           23:0] rel_slope;
  reg                    rel_first;
  reg                    rel_last;
  reg  [            1:0] rel_tag;
  reg  [            1:0] rel_gap;
  reg  [         AW-1:0] rel_abort_count;
  reg  [ PIPE_DEPTH-1:0] rel_pipe;
  reg                    rel_open;
  reg                    rel_payload_sent;
  reg  [            1:0] rel_quiet;
  wire                   rel_drained;
  wire                   rel_mark_now;
  wire                   rel_abort_now;

  wire                   rel_issue;
  wire                   rel_issue_last;

  assign rel_issue = (rel_state == REL_RUN) && (rel_gap == 2'd0) && !rel_wr_valid;
  assign rel_issue_last = (rel_left == {{(AW - 1) {1'b0}}, 1'b1});

  // read stage
  reg         rel_valid_r1;
  reg  [ 1:0] rel_kind_r1;
  reg         rel_first_r1;
  reg         rel_last_r1;
  reg  [ 1:0] rel_tag_r1;
  reg  [15:0] rel_angle_r1;
  wire [23:0] rel_data_r1;

  assign rel_data_r1 = rel_ram_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_r1 <= 1'b0;
      rel_kind_r1 <= 2'd0;
      rel_first_r1 <= 1'b0;
      rel_last_r1 <= 1'b0;
      rel_tag_r1 <= 2'd0;
      rel_angle_r1 <= 16'd0;
      rel_credit_valid <= 1'b0;
      rel_credit_count <= {AW{1'b0}};
    end else begin
      rel_valid_r1 <= rel_issue;
      rel_kind_r1 <= rel_kind;
      rel_first_r1 <= rel_first;
      rel_last_r1 <= rel_last & rel_issue_last;
      rel_tag_r1 <= rel_tag;
      rel_angle_r1 <= -rel_phase[23:8];
      // an entry is free once its read data has been taken
      rel_credit_valid <= rel_valid_r1 || (rel_abort_now && (rel_abort_count != {AW{1'b0}}));
      rel_credit_count <= rel_valid_r1 ? {{(AW - 1) {1'b0}}, 1'b1} : rel_abort_count;
    end
  end

  wire        rel_rot_valid;
  wire [ 5:0] rel_rot_tag;
  wire [13:0] rel_rot_x;
  wire [13:0] rel_rot_y;
  wire [15:0] rel_rot_angle_unused;

  erh_sync_cordic #(
      .VECTORING (0),
      .WIDTH     (SW),
      .ITERATIONS(14),
      .STEPS     (1),
      .TAG_WIDTH (6)
  ) u_release_rotate (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid_in (rel_valid_r1),
      .cordic_tag_in   ({rel_kind_r1, rel_first_r1, rel_last_r1, rel_tag_r1}),
      .cordic_x_in     (rel_data_r1[SW-1:0]),
      .cordic_y_in     (rel_data_r1[2*SW-1:SW]),
      .cordic_angle_in (rel_angle_r1),
      .cordic_valid_out(rel_rot_valid),
      .cordic_tag_out  (rel_rot_tag),
      .cordic_x_out    (rel_rot_x),
      .cordic_y_out    (rel_rot_y),
      .cordic_angle_out(rel_rot_angle_unused)
  );

  reg               rel_gain_valid;
  reg        [ 5:0] rel_gain_tag;
  // the low product bits fall below the output rounding
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [30:0] rel_gain_i;
  reg signed [30:0] rel_gain_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_gain_valid <= 1'b0;
      rel_gain_tag   <= 6'd0;
    end else begin
      rel_gain_valid <= rel_rot_valid;
      rel_gain_tag   <= rel_rot_tag;
    end
  end

  always @(posedge clk) begin
    rel_gain_i <= $signed(rel_rot_x) * $signed({1'b0, INV_K});
    rel_gain_q <= $signed(rel_rot_y) * $signed({1'b0, INV_K});
  end

  function [SW-1:0] rel_sat;
    input [15:0] value;
    begin
      if (!value[15] && (value[14:SW-1] != {(16 - SW) {1'b0}})) begin
        rel_sat = {1'b0, {(SW - 1) {1'b1}}};
      end else if (value[15] && (value[14:SW-1] != {(16 - SW) {1'b1}})) begin
        rel_sat = {1'b1, {(SW - 1) {1'b0}}};
      end else begin
        rel_sat = value[SW-1:0];
      end
    end
  endfunction

  // descriptor of the burst on the output
  wire [ERH_DESC_WIDTH-1:0] rel_desc_of_gain;
  wire [ERH_DESC_WIDTH-1:0] rel_desc_of_job;

  assign rel_drained = (rel_pipe == {PIPE_DEPTH{1'b0}}) && !rel_valid_r1 && !rel_rot_valid && !rel_gain_valid;
  assign rel_mark_now = (rel_state == REL_MARK) && rel_drained && (rel_quiet == 2'd3);
  assign rel_abort_now = (rel_state == REL_ABORT) && rel_drained && (rel_gap == 2'd0);

  assign rel_desc_of_gain = rel_desc_store[rel_gain_tag[1:0]*ERH_DESC_WIDTH+:ERH_DESC_WIDTH];
  assign rel_desc_of_job = rel_desc_store[rel_tag*ERH_DESC_WIDTH+:ERH_DESC_WIDTH];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_sym_valid <= 1'b0;
      sync_sym_i <= {SW{1'b0}};
      sync_sym_q <= {SW{1'b0}};
      sync_sym_kind <= 2'd0;
      sync_sym_first <= 1'b0;
      sync_sym_last <= 1'b0;
      sync_sym_abort <= 1'b0;
      sync_desc <= {ERH_DESC_WIDTH{1'b0}};
    end else begin
      sync_sym_valid <= rel_gain_valid | rel_mark_now;
      sync_sym_abort <= 1'b0;
      if (rel_gain_valid) begin
        sync_sym_i <= rel_sat(rel_gain_i[30:15]);
        sync_sym_q <= rel_sat(rel_gain_q[30:15]);
        sync_sym_kind <= rel_gain_tag[5:4];
        sync_sym_first <= rel_gain_tag[3];
        sync_sym_last <= rel_gain_tag[2];
        if (rel_gain_tag[3]) begin
          sync_desc <= rel_desc_of_gain;
        end
      end
      // the demapper and the bank writer take the descriptor from payload symbols only, so an abort before
      // any payload of its burst is led by one zero payload symbol
      if (rel_mark_now) begin
        sync_sym_i <= {SW{1'b0}};
        sync_sym_q <= {SW{1'b0}};
        sync_sym_kind <= ERH_SYM_PAYLOAD;
        sync_sym_first <= !rel_open;
        sync_sym_last <= 1'b0;
        if (!rel_open) begin
          sync_desc <= rel_desc_of_job;
        end
      end
      if (rel_abort_now) begin
        sync_sym_abort <= 1'b1;
        sync_desc <= rel_desc_of_job;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_quiet <= 2'd0;
    end else if (sync_sym_valid) begin
      rel_quiet <= 2'd0;
    end else if (rel_quiet != 2'd3) begin
      rel_quiet <= rel_quiet + 2'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_state <= REL_IDLE;
      rel_kind <= 2'd0;
      rel_left <= {AW{1'b0}};
      rel_addr <= {AW{1'b0}};
      rel_phase <= 24'd0;
      rel_slope <= 24'd0;
      rel_first <= 1'b0;
      rel_last <= 1'b0;
      rel_tag <= 2'd0;
      rel_gap <= 2'd0;
      rel_abort_count <= {AW{1'b0}};
      rel_job_pop <= 1'b0;
      rel_pipe <= {PIPE_DEPTH{1'b0}};
      rel_open <= 1'b0;
      rel_payload_sent <= 1'b0;
    end else begin
      rel_job_pop <= 1'b0;
      rel_pipe <= {rel_pipe[PIPE_DEPTH-2:0], rel_valid_r1};
      if (rel_gap != 2'd0) begin
        rel_gap <= rel_gap - 2'd1;
      end
      case (rel_state)
        REL_IDLE: begin
          if (!rel_job_empty && !rel_job_pop) begin
            rel_job_pop <= 1'b1;
            rel_kind <= rel_head_kind;
            rel_left <= rel_head_count;
            rel_addr <= rel_head_addr;
            rel_phase <= rel_head_start;
            rel_slope <= rel_head_slope;
            rel_first <= rel_head_first;
            rel_last <= rel_head_last;
            rel_tag <= rel_head_tag;
            rel_abort_count <= rel_head_count;
            if (rel_head_first) begin
              rel_open <= 1'b1;
              rel_payload_sent <= 1'b0;
            end
            if ((rel_head_kind == ERH_SYM_PAYLOAD) && (rel_head_count != {AW{1'b0}})) begin
              rel_payload_sent <= 1'b1;
            end
            if (rel_head_last) begin
              rel_open <= 1'b0;
              rel_payload_sent <= 1'b0;
            end
            if (rel_head_kind == JOB_ABORT) begin
              rel_state <= rel_payload_sent ? REL_ABORT : REL_MARK;
            end else if (rel_head_count != {AW{1'b0}}) begin
              rel_state <= REL_RUN;
            end
          end
        end
        REL_RUN: begin
          if (rel_issue) begin
            rel_gap   <= SYMBOL_GAP;
            rel_left  <= rel_left - 1'b1;
            rel_addr  <= rel_addr + 1'b1;
            rel_phase <= rel_phase + rel_slope;
            rel_first <= 1'b0;
            if (rel_issue_last) begin
              rel_state <= REL_IDLE;
            end
          end
        end
        REL_MARK: begin
          if (rel_mark_now) begin
            rel_open  <= 1'b1;
            rel_gap   <= SYMBOL_GAP;
            rel_state <= REL_ABORT;
          end
        end
        default: begin
          // the abort leaves after every symbol already on its way
          if (rel_abort_now) begin
            rel_open <= 1'b0;
            rel_payload_sent <= 1'b0;
            rel_state <= REL_IDLE;
          end
        end
      endcase
    end
  end

  always @(*) begin
    rel_ram_read = rel_issue;
  end

endmodule
