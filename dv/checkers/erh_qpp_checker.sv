module erh_qpp_checker #(
    parameter int ENGINES = 8,
    parameter int MAX_K = 6144,
    parameter int QPP_LATENCY = 12,
    parameter int ADDR_WIDTH = $clog2(MAX_K / ENGINES),
    parameter int BANK_WIDTH = $clog2(ENGINES),
    parameter int LEN_WIDTH = $clog2(MAX_K / ENGINES + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          qpp_start,
    input logic                          qpp_load,
    input logic                          qpp_valid,
    input logic [        ADDR_WIDTH-1:0] qpp_addr,
    input logic [ENGINES*BANK_WIDTH-1:0] qpp_lane_bank,
    input logic [         LEN_WIDTH-1:0] qpp_len_run
);

  localparam int L_MAX = MAX_K / ENGINES;

  `include "erh_lane_banks.svh"

  // address coverage over one lane length after each start
  logic [L_MAX-1:0] seen_addr;
  logic [LEN_WIDTH:0] seen_count;
  logic first_word;
  logic addr_repeated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_word <= 1'b0;
      seen_addr  <= '0;
      seen_count <= '0;
    end else begin
      first_word <= qpp_load;
      if (qpp_valid) begin
        if (first_word || seen_count == {1'b0, qpp_len_run}) begin
          seen_addr <= '0;
          seen_addr[qpp_addr] <= 1'b1;
          seen_count <= 1;
        end else begin
          seen_addr[qpp_addr] <= 1'b1;
          seen_count <= seen_count + 1'b1;
        end
      end
    end
  end

  assign addr_repeated = !first_word && seen_count != {1'b0, qpp_len_run} && seen_addr[qpp_addr];

  qpp_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> qpp_valid !== 1'b1)
  else $error("qpp: address in reset");

  qpp_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) qpp_valid |-> banks_distinct(qpp_lane_bank))
  else $error("qpp: two lanes in one bank");

  qpp_address_in_lane :
  assert property (@(posedge clk) disable iff (!rst_n) qpp_valid |-> int'(qpp_addr) < int'(qpp_len_run))
  else $error("qpp: address beyond the lane length");

  qpp_address_once :
  assert property (@(posedge clk) disable iff (!rst_n) qpp_valid |-> !addr_repeated)
  else $error("qpp: address repeated within one lane length");

  qpp_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) qpp_start |=> !qpp_start [* QPP_LATENCY - 1])
  else $error("qpp: start within the start-up sequence of the previous one");

endmodule

bind erh_qpp erh_qpp_checker #(
    .ENGINES(ENGINES),
    .MAX_K  (MAX_K)
) u_qpp_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .qpp_start    (qpp_start),
    .qpp_load     (qpp_load),
    .qpp_valid    (qpp_valid),
    .qpp_addr     (qpp_addr),
    .qpp_lane_bank(qpp_lane_bank),
    .qpp_len_run  (qpp_len_run)
);
