module erh_llrbuf_checker #(
    parameter int ENGINES = 8,
    parameter int DESC_WIDTH = 67
) (
    input logic        clk,
    input logic        rst_n,
    input logic        llr_bank_ack,
    input logic        llr_bank_ok,
    input logic [ 1:0] llr_bank_id,
    input logic        llr_res_valid,
    input logic        llr_res_truncated,
    input logic        sync_bank_req,
    input logic        llr_full_valid,
    input logic [ 1:0] llr_full_bank,
    input logic [DESC_WIDTH-1:0] llr_full_desc,
    input logic        iter_take,
    input logic        iter_release,
    input logic [ 1:0] iter_release_bank,
    input logic [ 5:0] llr_bank_state,
    input logic        dep_wr_valid,
    input logic [ 1:0] dep_wr_bank,
    input logic [ 2:0] dep_wr_bank_hit,
    input logic [$clog2(ENGINES)-1:0] dep_wr_lane,
    input logic [3*ENGINES-1:0] dep_wr_lane_hit,
    input logic        dep_tail_valid,
    input logic [ 1:0] dep_tail_bank,
    input logic        dep_done_valid,
    input logic [ 1:0] dep_done_bank,
    input logic        dep_done_complete
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FILLING = 2'd1;
  localparam logic [1:0] FULL = 2'd2;
  localparam logic [1:0] DECODING = 2'd3;

  function automatic logic [1:0] state_of(input logic [5:0] states, input logic [1:0] bank);
    return (bank == 2'd3) ? 2'bxx : states[bank*2+:2];
  endfunction

  // previous clock
  logic [5:0] state_before;
  logic take_before;
  logic full_valid_before;
  logic [1:0] full_bank_before;
  logic release_before;
  logic [1:0] release_bank_before;
  logic primed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_before <= '0;
      take_before <= 1'b0;
      full_valid_before <= 1'b0;
      full_bank_before <= '0;
      release_before <= 1'b0;
      release_bank_before <= '0;
      primed <= 1'b0;
    end else begin
      state_before <= llr_bank_state;
      take_before <= iter_take;
      full_valid_before <= llr_full_valid;
      full_bank_before <= llr_full_bank;
      release_before <= iter_release;
      release_bank_before <= iter_release_bank;
      primed <= 1'b1;
    end
  end

  // every state change has its cause, and every cause its change
  logic [2:0] transition_ok;
  logic [2:0] filled_now;
  logic [2:0] aborted_now;

  always_comb begin
    for (int bank = 0; bank < 3; bank++) begin
      logic [1:0] was;
      logic [1:0] now;
      logic granted;
      logic taken;
      logic released;
      was = state_before[bank*2+:2];
      now = llr_bank_state[bank*2+:2];
      granted = llr_bank_ack && llr_bank_ok && llr_bank_id == bank[1:0];
      taken = take_before && full_valid_before && full_bank_before == bank[1:0];
      released = release_before && release_bank_before == bank[1:0] && was == DECODING;
      filled_now[bank] = (was == FILLING) && (now == FULL);
      aborted_now[bank] = (was == FILLING) && (now == FREE);
      case (was)
        FREE: transition_ok[bank] = granted ? (now == FILLING) : (now == FREE);
        FILLING: transition_ok[bank] = !granted && (now != DECODING);
        FULL: transition_ok[bank] = !granted && (taken ? (now == DECODING) : (now == FULL));
        default: transition_ok[bank] = !granted && (released ? (now == FREE) : (now == DECODING));
      endcase
    end
  end

  llrbuf_state_transition :
  assert property (@(posedge clk) disable iff (!rst_n) primed |-> &transition_ok)
  else $error("llrbuf: bank state changed without its handshake");

  // results
  int aborts_seen;
  int truncations_reported;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborts_seen <= 0;
      truncations_reported <= 0;
    end else begin
      aborts_seen <= aborts_seen + (primed ? $countones(aborted_now) : 0);
      truncations_reported <= truncations_reported + ((llr_res_valid && llr_res_truncated) ? 1 : 0);
    end
  end

  llrbuf_full_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      primed |-> ((llr_res_valid && !llr_res_truncated) == (|filled_now)))
  else $error("llrbuf: FULL transition and banked result disagree");

  llrbuf_one_fill :
  assert property (@(posedge clk) disable iff (!rst_n) primed |-> $countones(filled_now) <= 1)
  else $error("llrbuf: two banks filled in one clock");

  llrbuf_truncated_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aborts_seen - truncations_reported) inside {0, 1})
  else $error("llrbuf: truncated results do not match aborted banks");

  // the write side touches only the bank it fills
  llrbuf_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n) dep_wr_valid |-> state_of(
      llr_bank_state, dep_wr_bank
  ) == FILLING)
  else $error("llrbuf: position written to a bank that is not FILLING");

  // the decoded write bank that steers the memory addresses
  llrbuf_write_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      dep_wr_bank_hit == ({3{dep_wr_valid}} & (3'd1 << dep_wr_bank)))
  else $error("llrbuf: the decoded write bank differs from the write bank");

  llrbuf_write_lane_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      dep_wr_lane_hit == ({3 * ENGINES{dep_wr_valid}} & ((3 * ENGINES)'(1) << (dep_wr_bank * ENGINES + dep_wr_lane))))
  else $error("llrbuf: the decoded write lane differs from the write bank and lane");

  llrbuf_tail_owner :
  assert property (@(posedge clk) disable iff (!rst_n) dep_tail_valid |-> state_of(
      llr_bank_state, dep_tail_bank
  ) == FILLING)
  else $error("llrbuf: tail written to a bank that is not FILLING");

  llrbuf_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      dep_done_valid |-> dep_done_complete && state_of(
      llr_bank_state, dep_done_bank
  ) == FILLING)
  else $error("llrbuf: burst ended before its tail, or in a bank that is not FILLING");

  // decoder handshakes
  llrbuf_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) iter_take |-> llr_full_valid)
  else $error("llrbuf: take with no FULL bank");

  llrbuf_release_owner :
  assert property (@(posedge clk) disable iff (!rst_n) iter_release |-> state_of(
      llr_bank_state, iter_release_bank
  ) == DECODING)
  else $error("llrbuf: release of a bank that is not DECODING");

  // fill order
  logic [1:0] fill_order[$];
  int fill_size;
  logic [1:0] fill_front;
  logic [1:0] presented_front;
  logic presented_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_order.delete();
    end else begin
      if (take_before && full_valid_before && primed && fill_order.size() != 0) begin
        void'(fill_order.pop_front());
      end
      for (int bank = 0; bank < 3; bank++) begin
        if (primed && filled_now[bank]) fill_order.push_back(bank[1:0]);
      end
    end
  end

  // oldest FULL bank, with this clock's fill appended to an empty queue
  always_comb begin
    fill_size = fill_order.size();
    fill_front = (fill_size != 0) ? fill_order[0] : 2'd0;
    presented_front = fill_front;
    presented_known = fill_size != 0;
    for (int bank = 0; bank < 3; bank++) begin
      if (!presented_known && primed && filled_now[bank]) begin
        presented_front = bank[1:0];
        presented_known = 1'b1;
      end
    end
  end

  llrbuf_take_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_before && full_valid_before && primed |-> fill_size != 0)
  else $error("llrbuf: take with no bank filled");

  llrbuf_take_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_before && full_valid_before && primed && fill_size != 0 |-> full_bank_before == fill_front)
  else
    $error(
        "llrbuf: bank %0d taken ahead of bank %0d", $sampled(full_bank_before), $sampled(fill_front)
    );

  llrbuf_present_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_full_valid && !take_before && presented_known |-> llr_full_bank == presented_front)
  else
    $error(
        "llrbuf: bank %0d presented ahead of bank %0d",
        $sampled(
            llr_full_bank
        ),
        $sampled(
            presented_front
        )
    );

  // handshakes
  llrbuf_valid_in_reset :
  assert property (@(posedge clk) !rst_n |->
      llr_full_valid !== 1'b1 && llr_res_valid !== 1'b1 && llr_bank_ack !== 1'b1)
  else $error("llrbuf: FULL bank, result or grant in reset");

  llrbuf_full_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_full_valid && !iter_take |=> llr_full_valid && $stable(
      llr_full_bank
  ) && $stable(
      llr_full_desc
  ))
  else $error("llrbuf: FULL bank withdrawn or changed before the take");

  llrbuf_ack_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n) sync_bank_req |=> llr_bank_ack)
  else $error("llrbuf: no ack one clock after a bank request");

  llrbuf_ack_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) llr_bank_ack |-> $past(sync_bank_req))
  else $error("llrbuf: ack without a request");

  llrbuf_ok_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) llr_bank_ok |-> llr_bank_ack)
  else $error("llrbuf: bank given without an ack");

  // every bank taken is returned by the end of the run
  int taken_count;
  int released_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count <= 0;
      released_count <= 0;
    end else begin
      if (iter_take && llr_full_valid) taken_count <= taken_count + 1;
      if (iter_release && state_of(llr_bank_state, iter_release_bank) == DECODING) begin
        released_count <= released_count + 1;
      end
    end
  end

  final begin
    if (taken_count != released_count) begin
      $error("llrbuf: %0d banks taken, %0d returned", taken_count, released_count);
    end
  end

endmodule

bind erh_llrbuf erh_llrbuf_checker #(
    .ENGINES(ENGINES),
    .DESC_WIDTH(ERH_DESC_WIDTH)
) u_llrbuf_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .llr_bank_ack     (llr_bank_ack),
    .llr_bank_ok      (llr_bank_ok),
    .llr_bank_id      (llr_bank_id),
    .llr_res_valid    (llr_res_valid),
    .llr_res_truncated(llr_res_truncated),
    .sync_bank_req    (sync_bank_req),
    .llr_full_valid   (llr_full_valid),
    .llr_full_bank    (llr_full_bank),
    .llr_full_desc    (llr_full_desc),
    .iter_take        (iter_take),
    .iter_release     (iter_release),
    .iter_release_bank(iter_release_bank),
    .llr_bank_state   (llr_bank_state),
    .dep_wr_valid     (dep_wr_valid),
    .dep_wr_bank      (dep_wr_bank),
    .dep_wr_bank_hit  (dep_wr_bank_hit),
    .dep_wr_lane      (dep_wr_lane),
    .dep_wr_lane_hit  (dep_wr_lane_hit),
    .dep_tail_valid   (dep_tail_valid),
    .dep_tail_bank    (dep_tail_bank),
    .dep_done_valid   (dep_done_valid),
    .dep_done_bank    (dep_done_bank),
    .dep_done_complete(dep_done_complete)
);
