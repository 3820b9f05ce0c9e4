module erh_demap_checker #(
    parameter int DESC_WIDTH   = 67,
    parameter int FIXED_WIDTH  = 49,
    parameter int DESC_ENTRIES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic snr_sym_valid,
    input logic [1:0] snr_sym_kind,
    input logic snr_sym_last,
    input logic snr_sym_abort,
    input logic [DESC_WIDTH-1:0] snr_desc,
    input logic demap_llr_valid,
    input logic [2:0] demap_llr_count,
    input logic demap_llr_first,
    input logic demap_llr_last,
    input logic demap_llr_abort,
    input logic [DESC_WIDTH-1:0] demap_desc
);

  // input rate
  property input_spacing;
    @(posedge clk) disable iff (!rst_n) snr_sym_valid |=> !snr_sym_valid [* 3];
  endproperty
  assert property (input_spacing)
  else $error("demapper input faster than one symbol per four clocks");

  // output rate and shape
  property output_spacing;
    @(posedge clk) disable iff (!rst_n) demap_llr_valid |=> !demap_llr_valid [* 3];
  endproperty
  assert property (output_spacing)
  else $error("llr output faster than one symbol per four clocks");

  assert property (@(posedge clk) disable iff (!rst_n) demap_llr_valid |-> demap_llr_count inside {3'd2, 3'd3, 3'd4})
  else $error("llr count out of range");

  assert property (@(posedge clk) disable iff (!rst_n) (demap_llr_first || demap_llr_last) |-> demap_llr_valid)
  else $error("first or last without valid");

  assert property (@(posedge clk) disable iff (!rst_n) demap_llr_abort |-> !demap_llr_valid)
  else $error("abort together with valid");

  assert property (@(posedge clk) disable iff (!rst_n) snr_sym_abort |-> !snr_sym_valid)
  else $error("snr abort together with valid");

  // reset
  demap_valid_in_reset :
  assert property (@(posedge clk) !rst_n |->
      snr_sym_valid !== 1'b1 && demap_llr_valid !== 1'b1 && demap_llr_abort !== 1'b1)
  else $error("symbol, llr or abort in reset");

  // burst framing on the llr side
  int llr_out;
  bit burst_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_out <= 0;
      burst_open <= 1'b0;
    end else begin
      if (demap_llr_valid) begin
        llr_out <= demap_llr_first ? 1 : llr_out + 1;
        burst_open <= !demap_llr_last;
      end
      if (demap_llr_abort) burst_open <= 1'b0;
    end
  end

  demap_first_in_open_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      demap_llr_valid && demap_llr_first |-> llr_out == 0 || !burst_open)
  else $error("llr first inside an open burst");

  // descriptors of the bursts inside the demapper, oldest first
  // The fields from ESN0 up are written by the SNR unit while the burst passes, so only the fields
  // below them are held from the first payload symbol, and the whole descriptor from the latest.
  typedef struct packed {
    logic has_payload;
    logic [DESC_WIDTH-1:0] first;
    logic [DESC_WIDTH-1:0] latest;
  } burst_desc_t;

  burst_desc_t bursts_inside[$];
  bit payload_seen;
  logic payload_in;
  logic burst_out;
  logic expect_known;
  logic [DESC_WIDTH-1:0] expect_first;
  logic [DESC_WIDTH-1:0] expect_latest;

  assign payload_in = snr_sym_valid && snr_sym_kind == 2'd2;
  assign burst_out  = (demap_llr_valid && demap_llr_last) || demap_llr_abort;

  always_comb begin
    expect_known  = 1'b0;
    expect_first  = '0;
    expect_latest = '0;
    if (bursts_inside.size() != 0) begin
      expect_known  = bursts_inside[0].has_payload;
      expect_first  = bursts_inside[0].first;
      expect_latest = bursts_inside[0].latest;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_inside.delete();
      payload_seen <= 1'b0;
    end else begin
      if (burst_out && bursts_inside.size() != 0) void'(bursts_inside.pop_front());

      // an abort of a burst that sent no payload symbol keeps its place without a descriptor
      if (payload_in && !payload_seen) bursts_inside.push_back('{1'b1, snr_desc, snr_desc});
      else if (payload_in) bursts_inside[$].latest = snr_desc;
      else if (snr_sym_abort && !payload_seen) bursts_inside.push_back('{1'b0, '0, '0});

      if (snr_sym_abort || (snr_sym_valid && snr_sym_last)) payload_seen <= 1'b0;
      else if (payload_in) payload_seen <= 1'b1;
    end
  end

  // a burst leaving in this clock has had its last read, so its entry may be written again
  demap_desc_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      payload_in && !payload_seen |-> bursts_inside.size() - int'(burst_out) < DESC_ENTRIES)
  else $error("a new burst takes the descriptor entry of a burst still inside the demapper");

  demap_burst_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) burst_out |-> bursts_inside.size() != 0)
  else $error("last llr or abort of a burst that did not enter");

  demap_desc_fields_of_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_out && expect_known |-> demap_desc[FIXED_WIDTH-1:0] == expect_first[FIXED_WIDTH-1:0])
  else $error("demap_desc %h leaves with its burst, the burst's first payload symbol brought %h",
              $sampled(demap_desc), $sampled(expect_first));

  demap_desc_of_burst :
  assert property (@(posedge clk) disable iff (!rst_n) burst_out && expect_known |-> demap_desc == expect_latest)
  else $error("demap_desc %h leaves with its burst, the burst's last payload symbol brought %h",
              $sampled(demap_desc), $sampled(expect_latest));

endmodule

bind erh_demap erh_demap_checker #(
    .DESC_WIDTH(ERH_DESC_WIDTH),
    .FIXED_WIDTH(ERH_DESC_ESN0_LSB),
    .DESC_ENTRIES(DESC_ENTRIES)
) u_demap_checker (
    .clk(clk),
    .rst_n(rst_n),
    .snr_sym_valid(snr_sym_valid),
    .snr_sym_kind(snr_sym_kind),
    .snr_sym_last(snr_sym_last),
    .snr_sym_abort(snr_sym_abort),
    .snr_desc(snr_desc),
    .demap_llr_valid(demap_llr_valid),
    .demap_llr_count(demap_llr_count),
    .demap_llr_first(demap_llr_first),
    .demap_llr_last(demap_llr_last),
    .demap_llr_abort(demap_llr_abort),
    .demap_desc(demap_desc)
);

module erh_snr_erase_checker (
    input logic clk,
    input logic rst_n,
    input logic snr_erase_late,
    input logic ers_dec_valid,
    input logic [7:0] ers_dec_ptr,
    input logic [7:0] snr_tap_ptr,
    input logic snr_tap_pop,
    input logic snr_sym_valid,
    input logic [1:0] snr_sym_kind,
    input logic snr_sym_erase
);

  // erase decisions in time
  snr_erase_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !snr_erase_late)
  else $error("erase decision made after the symbol passed the tap");

  // the tap reads the erase bit in the clock it takes the entry, so a decision in that clock is late as well
  snr_erase_before_tap :
  assert property (@(posedge clk) disable iff (!rst_n) !(ers_dec_valid && snr_tap_pop && ers_dec_ptr == snr_tap_ptr))
  else $error("erase decision made in the clock the tap took its symbol");

  snr_erase_on_payload :
  assert property (@(posedge clk) disable iff (!rst_n) snr_sym_erase |-> snr_sym_valid && snr_sym_kind == 2'd2)
  else $error("erase flag without a payload symbol");

endmodule

bind erh_snr erh_snr_erase_checker u_snr_erase_checker (
    .clk(clk),
    .rst_n(rst_n),
    .snr_erase_late(snr_erase_late),
    .ers_dec_valid(ers_dec_valid),
    .ers_dec_ptr(ers_dec_ptr),
    .snr_tap_ptr(snr_tap_ptr),
    .snr_tap_pop(snr_tap_pop),
    .snr_sym_valid(snr_sym_valid),
    .snr_sym_kind(snr_sym_kind),
    .snr_sym_erase(snr_sym_erase)
);

module erh_snr_erase_ring_checker (
    input logic clk,
    input logic rst_n,
    input logic snr_m4_done,
    input logic [5:0] ers_wr_pos,
    input logic [5:0] ers_allowed_pos,
    input logic [5:0] ers_dec_pos
);

  logic [5:0] ring_waiting;
  logic [5:0] ring_held;
  assign ring_waiting = ers_allowed_pos - ers_dec_pos;
  assign ring_held = ers_wr_pos - ers_dec_pos;

  // the ring holds every symbol not yet decided and the window behind the newest
  snr_erase_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n) snr_m4_done |-> ring_held < 6'd32)
  else $error("erasure ring overwrites a symbol that is not yet decided");

  snr_erase_release_order :
  assert property (@(posedge clk) disable iff (!rst_n) ring_waiting <= ring_held)
  else $error("erasure decisions released past the newest symbol");

endmodule

bind erh_snr_erase erh_snr_erase_ring_checker u_ring_checker (
    .clk(clk),
    .rst_n(rst_n),
    .snr_m4_done(ers_m4_done_s0),
    .ers_wr_pos(ers_wr_pos),
    .ers_allowed_pos(ers_allowed_pos),
    .ers_dec_pos(ers_dec_pos)
);

module erh_snr_slot_checker #(
    parameter int BANKS = 3,
    parameter int BANK_WIDTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic snr_slot_write,
    input logic [BANK_WIDTH-1:0] snr_first_bank,
    input logic snr_sym_valid,
    input logic snr_sym_last,
    input logic snr_sym_abort
);

  // bursts inside the unit per bank, and their banks in burst order
  int occupied[1<<BANK_WIDTH];
  logic [BANK_WIDTH-1:0] order[$];
  logic burst_leaves;
  logic bank_taken;

  assign burst_leaves = snr_sym_abort || (snr_sym_valid && snr_sym_last);

  // the clock in which the last entry of the old burst appears on the output may start the next one
  always_comb begin
    bank_taken = occupied[snr_first_bank] != 0;
    if (burst_leaves && order.size() != 0 && order[0] == snr_first_bank) bank_taken = occupied[snr_first_bank] > 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (occupied[bank]) occupied[bank] <= 0;
      order.delete();
    end else begin
      foreach (occupied[bank]) begin
        occupied[bank] <= occupied[bank]
            + int'(snr_slot_write && snr_first_bank == bank)
            - int'(burst_leaves && order.size() != 0 && order[0] == bank);
      end
      if (burst_leaves && order.size() != 0) void'(order.pop_front());
      if (snr_slot_write) order.push_back(snr_first_bank);
    end
  end

  snr_slot_bank :
  assert property (@(posedge clk) disable iff (!rst_n) snr_slot_write |-> snr_first_bank < BANKS)
  else $error("first symbol names bank %0d of %0d", snr_first_bank, BANKS);

  snr_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) snr_slot_write |-> !bank_taken)
  else $error("first symbol of bank %0d while a burst of that bank is still inside the unit", snr_first_bank);

  snr_slot_framing :
  assert property (@(posedge clk) disable iff (!rst_n) burst_leaves |-> order.size() != 0)
  else $error("burst left the unit without a slot");

endmodule

bind erh_snr erh_snr_slot_checker #(
    .BANKS(ERH_BANKS),
    .BANK_WIDTH(ERH_BANK_WIDTH)
) u_snr_slot_checker (
    .clk(clk),
    .rst_n(rst_n),
    .snr_slot_write(snr_slot_write),
    .snr_first_bank(snr_first_bank),
    .snr_sym_valid(snr_sym_valid),
    .snr_sym_last(snr_sym_last),
    .snr_sym_abort(snr_sym_abort)
);
