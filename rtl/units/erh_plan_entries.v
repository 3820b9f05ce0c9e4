module erh_plan_entries (
    clk,
    rst_n,
    host_wr_en,
    host_wr_slot,
    host_wr_word,
    host_wr_data,
    host_wr_strb,
    host_rd_en,
    host_rd_slot,
    host_rd_word,
    host_rd_ready,
    host_rd_data,
    release_rd_req,
    release_rd_slot,
    release_rd_grant,
    val_rd_req,
    val_rd_slot,
    val_rd_grant,
    scan_rd_req,
    scan_rd_slot,
    scan_rd_grant,
    entry_start,
    entry_aplen,
    entry_kbits,
    entry_modcod,
    entry_terminal
);

  // the shared include files define more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "erh_defs.vh"
  `include "erh_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire host_wr_en;
  input wire [ERH_SLOT_WIDTH-1:0] host_wr_slot;
  input wire [ERH_ENTRY_WORD_WIDTH-1:0] host_wr_word;
  input wire [ERH_AXIL_DATA_WIDTH-1:0] host_wr_data;
  input wire [ERH_AXIL_STRB_WIDTH-1:0] host_wr_strb;

  input wire host_rd_en;
  input wire [ERH_SLOT_WIDTH-1:0] host_rd_slot;
  input wire [ERH_ENTRY_WORD_WIDTH-1:0] host_rd_word;
  output reg host_rd_ready;
  output reg [ERH_AXIL_DATA_WIDTH-1:0] host_rd_data;

  input wire release_rd_req;
  input wire [ERH_SLOT_WIDTH-1:0] release_rd_slot;
  output wire release_rd_grant;
  input wire val_rd_req;
  input wire [ERH_SLOT_WIDTH-1:0] val_rd_slot;
  output wire val_rd_grant;
  input wire scan_rd_req;
  input wire [ERH_SLOT_WIDTH-1:0] scan_rd_slot;
  output wire scan_rd_grant;

  output wire [ERH_TIME_WIDTH-1:0] entry_start;
  output wire [ERH_APLEN_WIDTH-1:0] entry_aplen;
  output wire [ERH_KBITS_WIDTH-1:0] entry_kbits;
  output wire [ERH_MODCOD_WIDTH-1:0] entry_modcod;
  output wire [ERH_TERMINAL_WIDTH-1:0] entry_terminal;

  localparam START_LSB = 0;
  localparam APLEN_LSB = START_LSB + ERH_TIME_WIDTH;
  localparam KBITS_LSB = APLEN_LSB + ERH_APLEN_WIDTH;
  localparam MODCOD_LSB = KBITS_LSB + ERH_KBITS_WIDTH;
  localparam TERMINAL_LSB = MODCOD_LSB + ERH_MODCOD_WIDTH;
  localparam ENTRY_WIDTH = TERMINAL_LSB + ERH_TERMINAL_WIDTH;

  // A host write reads the row of its slot, merges the strobed bytes and writes the row back in the
  // next clock, because the RAM has no byte enables. A slot reads as zero until its first write
  // after reset, since RAM contents are not reset.
  reg [ERH_RING_DEPTH-1:0] entry_written;

  reg merge_pending;
  reg [5:0] merge_slot;
  reg [1:0] merge_word;
  reg [31:0] merge_data;
  reg [3:0] merge_strb;
  reg [ENTRY_WIDTH-1:0] merge_mask;
  reg [ENTRY_WIDTH-1:0] merge_value;

  wire [ENTRY_WIDTH-1:0] ram_rd_data;
  wire [ENTRY_WIDTH-1:0] ram_wr_data;
  reg [5:0] ram_rd_addr;
  reg rd_written;

  // read port arbitration
  // No read is granted in the write-back clock, to avoid reading a row while it is written.
  // Validation goes ahead of the host read and the report release, which have no deadline,
  // because the detector may be waiting for the next entry.
  wire read_open = ~merge_pending;
  wire host_rd_req = host_rd_en & ~host_rd_ready;
  wire merge_rd_grant = host_wr_en;
  assign val_rd_grant = read_open & val_rd_req & ~host_wr_en;
  wire host_rd_grant = read_open & host_rd_req & ~host_wr_en & ~val_rd_req;
  assign release_rd_grant = read_open & release_rd_req & ~host_wr_en & ~val_rd_req & ~host_rd_req;
  assign scan_rd_grant = read_open & scan_rd_req & ~host_wr_en & ~val_rd_req & ~host_rd_req &
      ~release_rd_req;
  wire ram_rd_en = merge_rd_grant | host_rd_grant | release_rd_grant | val_rd_grant | scan_rd_grant;

  always @(*) begin
    if (host_wr_en) ram_rd_addr = host_wr_slot;
    else if (val_rd_req) ram_rd_addr = val_rd_slot;
    else if (host_rd_req) ram_rd_addr = host_rd_slot;
    else if (release_rd_req) ram_rd_addr = release_rd_slot;
    else ram_rd_addr = scan_rd_slot;
  end

  erh_ram_1r1w #(
      .DEPTH(ERH_RING_DEPTH),
      .WIDTH(ENTRY_WIDTH)
  ) u_entry_ram (
      .clk        (clk),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data(ram_rd_data),
      .ram_wr_en  (merge_pending),
      .ram_wr_addr(merge_slot),
      .ram_wr_data(ram_wr_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_written <= 1'b0;
      host_rd_ready <= 1'b0;
    end else begin
      if (ram_rd_en) begin
        rd_written <= entry_written[ram_rd_addr];
      end
      host_rd_ready <= host_rd_grant;
    end
  end

  // read data, zero for a slot not written since reset
  wire [ENTRY_WIDTH-1:0] entry_row = rd_written ? ram_rd_data : {ENTRY_WIDTH{1'b0}};

  assign entry_start = entry_row[START_LSB+:ERH_TIME_WIDTH];
  assign entry_aplen = entry_row[APLEN_LSB+:ERH_APLEN_WIDTH];
  assign entry_kbits = entry_row[KBITS_LSB+:ERH_KBITS_WIDTH];
  assign entry_modcod = entry_row[MODCOD_LSB+:ERH_MODCOD_WIDTH];
  assign entry_terminal = entry_row[TERMINAL_LSB+:ERH_TERMINAL_WIDTH];

  reg [1:0] host_rd_word_s1;

  always @(posedge clk) begin
    if (host_rd_grant) begin
      host_rd_word_s1 <= host_rd_word;
    end
  end

  always @(*) begin
    case (host_rd_word_s1)
      2'd0: host_rd_data = entry_start;
      2'd1: host_rd_data = {16'd0, entry_aplen};
      2'd2: host_rd_data = {12'd0, entry_modcod, entry_kbits};
      default: host_rd_data = {16'd0, entry_terminal};
    endcase
  end

  // host write, merged in the clock after the read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_pending <= 1'b0;
      entry_written <= {ERH_RING_DEPTH{1'b0}};
    end else begin
      merge_pending <= host_wr_en;
      if (merge_pending) begin
        entry_written[merge_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (host_wr_en) begin
      merge_slot <= host_wr_slot;
      merge_word <= host_wr_word;
      merge_data <= host_wr_data;
      merge_strb <= host_wr_strb;
    end
  end

  wire [31:0] merge_byte_mask = {
    {8{merge_strb[3]}}, {8{merge_strb[2]}}, {8{merge_strb[1]}}, {8{merge_strb[0]}}
  };

  always @(*) begin
    merge_mask  = {ENTRY_WIDTH{1'b0}};
    merge_value = {ENTRY_WIDTH{1'b0}};
    case (merge_word)
      2'd0: begin
        merge_mask[START_LSB+:ERH_TIME_WIDTH]  = merge_byte_mask;
        merge_value[START_LSB+:ERH_TIME_WIDTH] = merge_data;
      end
      2'd1: begin
        merge_mask[APLEN_LSB+:ERH_APLEN_WIDTH]  = merge_byte_mask[15:0];
        merge_value[APLEN_LSB+:ERH_APLEN_WIDTH] = merge_data[15:0];
      end
      2'd2: begin
        merge_mask[KBITS_LSB+:ERH_KBITS_WIDTH+ERH_MODCOD_WIDTH]  = merge_byte_mask[19:0];
        merge_value[KBITS_LSB+:ERH_KBITS_WIDTH+ERH_MODCOD_WIDTH] = merge_data[19:0];
      end
      default: begin
        merge_mask[TERMINAL_LSB+:ERH_TERMINAL_WIDTH]  = merge_byte_mask[15:0];
        merge_value[TERMINAL_LSB+:ERH_TERMINAL_WIDTH] = merge_data[15:0];
      end
    endcase
  end

  assign ram_wr_data = (entry_row & ~merge_mask) | (merge_value & merge_mask);

endmodule
