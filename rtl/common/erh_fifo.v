module erh_fifo #(
    parameter DEPTH = 8,
    parameter WIDTH = 8
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       fifo_push,
    input  wire [          WIDTH-1:0] fifo_wdata,
    output wire                       fifo_full,
    input  wire                       fifo_pop,
    output wire [          WIDTH-1:0] fifo_rdata,
    output wire                       fifo_empty,
    output wire [$clog2(DEPTH+1)-1:0] fifo_count
);

  localparam PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_WIDTH-1:0] LAST_PTR = LAST_INDEX[PTR_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] FULL_LEVEL = DEPTH[COUNT_WIDTH-1:0];

  reg  [      WIDTH-1:0] fifo_mem    [0:DEPTH-1];
  reg  [  PTR_WIDTH-1:0] fifo_rd_ptr;
  reg  [  PTR_WIDTH-1:0] fifo_wr_ptr;
  reg  [COUNT_WIDTH-1:0] fifo_level;

  wire                   fifo_do_push;
  wire                   fifo_do_pop;

  assign fifo_full = (fifo_level == FULL_LEVEL);
  assign fifo_empty = (fifo_level == {COUNT_WIDTH{1'b0}});
  assign fifo_count = fifo_level;
  assign fifo_rdata = fifo_mem[fifo_rd_ptr];

  // a push into a full fifo is dropped, a pop from an empty one ignored
  assign fifo_do_push = fifo_push & ~fifo_full;
  assign fifo_do_pop = fifo_pop & ~fifo_empty;

  always @(posedge clk) begin
    if (fifo_do_push) begin
      fifo_mem[fifo_wr_ptr] <= fifo_wdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_ptr <= {PTR_WIDTH{1'b0}};
      fifo_wr_ptr <= {PTR_WIDTH{1'b0}};
      fifo_level  <= {COUNT_WIDTH{1'b0}};
    end else begin
      if (fifo_do_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == LAST_PTR) ? {PTR_WIDTH{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_do_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == LAST_PTR) ? {PTR_WIDTH{1'b0}} : fifo_rd_ptr + 1'b1;
      end
      fifo_level <= fifo_level + {{(COUNT_WIDTH - 1) {1'b0}}, fifo_do_push} - {{(COUNT_WIDTH - 1) {1'b0}}, fifo_do_pop};
    end
  end

endmodule
