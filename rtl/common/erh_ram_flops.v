module erh_ram_flops #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                  clk,
    input  wire                  ram_rd_en,
    input  wire [ADDR_WIDTH-1:0] ram_rd_addr,
    output reg  [     WIDTH-1:0] ram_rd_data,
    input  wire                  ram_wr_en,
    input  wire [ADDR_WIDTH-1:0] ram_wr_addr,
    input  wire [     WIDTH-1:0] ram_wr_data
);

  localparam SLOTS = 1 << ADDR_WIDTH;

  reg  [WIDTH-1:0] ram_mem      [0:DEPTH-1];
  wire [WIDTH-1:0] ram_read_view[0:SLOTS-1];

  // read view padded with zero words up to the full address range
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_view
      if (slot < DEPTH) begin : g_word
        assign ram_read_view[slot] = ram_mem[slot];
      end else begin : g_pad
        assign ram_read_view[slot] = {WIDTH{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (ram_wr_en) begin
      ram_mem[ram_wr_addr] <= ram_wr_data;
    end
    if (ram_rd_en) begin
      ram_rd_data <= ram_read_view[ram_rd_addr];
    end
  end

endmodule
