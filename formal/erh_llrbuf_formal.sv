module erh_llrbuf_formal #(
    parameter int ENGINES = 2,
    parameter int MAX_K = 256,
    parameter int LLR_WIDTH = 5,
    parameter bit FAIR = 0,
    parameter int TAKE_WAIT = 2,
    parameter int HOLD_MAX = 4,
    parameter int RETURN_BOUND = 18
) (
    input logic                   clk,
    input logic                   sync_bank_req,
    input logic                   demap_llr_valid,
    input logic [4*LLR_WIDTH-1:0] demap_llr_data,
    input logic [            2:0] demap_llr_count,
    input logic                   demap_llr_first,
    input logic                   demap_llr_last,
    input logic                   demap_llr_abort,
    input logic [           65:0] demap_desc,
    input logic                   iter_take,
    input logic [            1:0] iter_rd_bank,
    input logic [            6:0] iter_rd_sys_addr,
    input logic [            6:0] iter_rd_par_addr,
    input logic                   iter_release,
    input logic [            1:0] iter_release_bank
);

  `include "erh_defs.vh"

  localparam logic [1:0] FREE = ERH_BANK_FREE;
  localparam logic [1:0] FILLING = ERH_BANK_FILLING;
  localparam logic [1:0] FULL = ERH_BANK_FULL;
  localparam logic [1:0] DECODING = ERH_BANK_DECODING;

  // reset in the first clock only
  logic in_reset = 1'b1;
  always_ff @(posedge clk) in_reset <= 1'b0;
  wire                          rst_n = ~in_reset;

  logic                         llr_bank_ack;
  logic                         llr_bank_ok;
  logic [                  1:0] llr_bank_id;
  logic                         llr_res_valid;
  logic [                  5:0] llr_res_slot;
  logic                         llr_res_truncated;
  logic                         llr_full_valid;
  logic [                  1:0] llr_full_bank;
  logic [                 65:0] llr_full_desc;
  logic [ENGINES*LLR_WIDTH-1:0] llr_rd_sys;
  logic [ENGINES*LLR_WIDTH-1:0] llr_rd_par1;
  logic [ENGINES*LLR_WIDTH-1:0] llr_rd_par2;
  logic [     12*LLR_WIDTH-1:0] llr_tail;
  logic [                  5:0] llr_bank_state;

  erh_llrbuf #(
      .ENGINES  (ENGINES),
      .MAX_K    (MAX_K),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .sync_bank_req    (sync_bank_req),
      .llr_bank_ack     (llr_bank_ack),
      .llr_bank_ok      (llr_bank_ok),
      .llr_bank_id      (llr_bank_id),
      .demap_llr_valid  (demap_llr_valid),
      .demap_llr_data   (demap_llr_data),
      .demap_llr_count  (demap_llr_count),
      .demap_llr_first  (demap_llr_first),
      .demap_llr_last   (demap_llr_last),
      .demap_llr_abort  (demap_llr_abort),
      .demap_desc       (demap_desc),
      .llr_res_valid    (llr_res_valid),
      .llr_res_slot     (llr_res_slot),
      .llr_res_truncated(llr_res_truncated),
      .llr_full_valid   (llr_full_valid),
      .llr_full_bank    (llr_full_bank),
      .llr_full_desc    (llr_full_desc),
      .iter_take        (iter_take),
      .iter_rd_bank     (iter_rd_bank),
      .iter_rd_sys_addr (iter_rd_sys_addr),
      .iter_rd_par_addr (iter_rd_par_addr),
      .llr_rd_sys       (llr_rd_sys),
      .llr_rd_par1      (llr_rd_par1),
      .llr_rd_par2      (llr_rd_par2),
      .llr_tail         (llr_tail),
      .iter_release     (iter_release),
      .iter_release_bank(iter_release_bank),
      .llr_bank_state   (llr_bank_state)
  );

  // observed inside the buffer
  wire dep_wr_valid = u_dut.dep_wr_valid;
  wire [1:0] dep_wr_bank = u_dut.dep_wr_bank;
  wire dep_tail_valid = u_dut.dep_tail_valid;
  wire [1:0] dep_tail_bank = u_dut.dep_tail_bank;
  wire [2:0] bank_read = {
    u_dut.g_bank[2].llr_bank_read, u_dut.g_bank[1].llr_bank_read, u_dut.g_bank[0].llr_bank_read
  };
  wire [2:0] bank_write = {
    u_dut.g_bank[2].llr_bank_write, u_dut.g_bank[1].llr_bank_write, u_dut.g_bank[0].llr_bank_write
  };

  function automatic logic [1:0] state_of(input logic [5:0] states, input logic [1:0] bank);
    return (bank == 2'd3) ? 2'd3 : states[bank*2+:2];
  endfunction

  wire  [1:0] desc_bank = demap_desc[ERH_DESC_BANK_LSB+:ERH_BANK_WIDTH];
  wire        take = iter_take & llr_full_valid;

  // banks granted to bursts not yet ended on the stream, in grant order
  logic [1:0] grant_queue                                                      [0:2];
  logic [1:0] grant_count;
  logic       in_burst;
  logic [2:0] symbol_gap;
  wire        burst_end = (demap_llr_valid & demap_llr_last) | demap_llr_abort;
  wire        granted = llr_bank_ack & llr_bank_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_queue[0] <= 2'd0;
      grant_queue[1] <= 2'd0;
      grant_queue[2] <= 2'd0;
      grant_count <= 2'd0;
      in_burst <= 1'b0;
      symbol_gap <= 3'd4;
    end else begin
      logic [1:0] queue [0:2];
      logic [1:0] count;
      queue = grant_queue;
      count = grant_count;
      if (burst_end && count != 2'd0) begin
        queue[0] = queue[1];
        queue[1] = queue[2];
        count = count - 2'd1;
      end
      if (granted && count != 2'd3) begin
        queue[count] = llr_bank_id;
        count = count + 2'd1;
      end
      grant_queue <= queue;
      grant_count <= count;
      if (burst_end) in_burst <= 1'b0;
      else if (demap_llr_valid) in_burst <= 1'b1;
      symbol_gap <= demap_llr_valid ? 3'd1 : (symbol_gap == 3'd4) ? 3'd4 : symbol_gap + 3'd1;
    end
  end

  // banks held by the decoder
  logic [2:0] held;
  logic [2:0] hold_age  [0:2];
  logic [2:0] take_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 3'd0;
      take_wait <= 3'd0;
      for (int bank = 0; bank < 3; bank++) hold_age[bank] <= 3'd0;
    end else begin
      for (int bank = 0; bank < 3; bank++) begin
        if (iter_release && iter_release_bank == bank[1:0]) held[bank] <= 1'b0;
        else if (take && llr_full_bank == bank[1:0]) held[bank] <= 1'b1;
        hold_age[bank] <= (held[bank] && !(iter_release && iter_release_bank == bank[1:0])) ?
            hold_age[bank] + 3'd1 : 3'd0;
      end
      take_wait <= (llr_full_valid && held == 3'd0 && !iter_take) ? take_wait + 3'd1 : 3'd0;
    end
  end

  // FULL banks in fill order, this clock's new FULL bank appended
  logic [5:0] state_before;
  logic [1:0] fill_queue[0:2];
  logic [1:0] fill_count;
  logic [2:0] filled_now;
  logic [1:0] fill_view[0:2];
  logic [1:0] fill_view_count;
  logic [2:0] in_fill_view;

  always_comb begin
    fill_view = fill_queue;
    fill_view_count = fill_count;
    for (int bank = 0; bank < 3; bank++) begin
      filled_now[bank] = state_before[bank*2+:2] == FILLING && llr_bank_state[bank*2+:2] == FULL;
      if (filled_now[bank] && fill_view_count != 2'd3) begin
        fill_view[fill_view_count] = bank[1:0];
        fill_view_count = fill_view_count + 2'd1;
      end
    end
    in_fill_view = 3'd0;
    for (int index = 0; index < 3; index++) begin
      if (index < fill_view_count) in_fill_view[fill_view[index]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_before <= 6'd0;
      fill_queue[0] <= 2'd0;
      fill_queue[1] <= 2'd0;
      fill_queue[2] <= 2'd0;
      fill_count <= 2'd0;
    end else begin
      state_before <= llr_bank_state;
      if (take && fill_view_count != 2'd0) begin
        fill_queue[0] <= fill_view[1];
        fill_queue[1] <= fill_view[2];
        fill_queue[2] <= fill_view[2];
        fill_count <= fill_view_count - 2'd1;
      end else begin
        fill_queue <= fill_view;
        fill_count <= fill_view_count;
      end
    end
  end

  // time from FULL back to FREE
  logic [5:0] owned_age[0:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 3; bank++) owned_age[bank] <= 6'd0;
    end else begin
      for (int bank = 0; bank < 3; bank++) begin
        if (llr_bank_state[bank*2+1] && owned_age[bank] != 6'd63) begin
          owned_age[bank] <= owned_age[bank] + 6'd1;
        end else if (!llr_bank_state[bank*2+1]) begin
          owned_age[bank] <= 6'd0;
        end
      end
    end
  end

  // interface contract
  always_comb begin
    if (rst_n) begin
      if (demap_llr_valid) begin
        assume (symbol_gap == 3'd4);
        assume (grant_count != 2'd0);
        assume (demap_llr_count >= 3'd2 && demap_llr_count <= 3'd4);
        assume (demap_llr_first == !in_burst);
      end
      if (demap_llr_abort) begin
        assume (!demap_llr_valid);
        assume (grant_count != 2'd0);
      end
      if (demap_llr_valid || demap_llr_abort) assume (desc_bank == grant_queue[0]);
      if (iter_take) assume (llr_full_valid);
      if (iter_release) assume (iter_release_bank != 2'd3 && held[iter_release_bank]);
      if (FAIR) begin
        if (iter_take) assume (held == 3'd0);
        if (take_wait == TAKE_WAIT[2:0] && llr_full_valid && held == 3'd0) assume (iter_take);
        for (int bank = 0; bank < 3; bank++) begin
          if (hold_age[bank] == HOLD_MAX[2:0])
            assume (iter_release && iter_release_bank == bank[1:0]);
        end
      end
    end
  end

  // ownership
  always_comb begin
    if (rst_n) begin
      assert (!dep_wr_valid || state_of(llr_bank_state, dep_wr_bank) == FILLING);
      assert (!dep_tail_valid || state_of(llr_bank_state, dep_tail_bank) == FILLING);
      for (int bank = 0; bank < 3; bank++) begin
        assert (!bank_write[bank] || llr_bank_state[bank*2+:2] == FILLING);
        assert (!bank_read[bank] || llr_bank_state[bank*2+:2] == DECODING);
        assert (held[bank] == (llr_bank_state[bank*2+:2] == DECODING));
      end
      for (int index = 0; index < 3; index++) begin
        if (index < grant_count) begin
          assert (state_of(llr_bank_state, grant_queue[index]) == FILLING);
        end
      end
      assert (grant_count < 2'd2 || grant_queue[0] != grant_queue[1]);
      assert (grant_count < 2'd3 || (grant_queue[0] != grant_queue[2] &&
                                     grant_queue[1] != grant_queue[2]));
    end
  end

  // grants
  always_comb begin
    if (rst_n) begin
      assert (!granted || (state_of(
          state_before, llr_bank_id
      ) == FREE && state_of(
          llr_bank_state, llr_bank_id
      ) == FILLING));
      assert (!granted || llr_bank_id == 2'd0 || state_before[1:0] != FREE);
      assert (!granted || llr_bank_id != 2'd2 || state_before[3:2] != FREE);
      assert (!(llr_bank_ack && !llr_bank_ok) || (state_before[1:0] != FREE &&
                                                  state_before[3:2] != FREE &&
                                                  state_before[5:4] != FREE));
    end
  end

  // fill order
  always_comb begin
    if (rst_n) begin
      assert ($countones(filled_now) <= 1);
      assert (llr_full_valid == (fill_view_count != 2'd0));
      assert (!llr_full_valid || llr_full_bank == fill_view[0]);
      for (int bank = 0; bank < 3; bank++) begin
        assert (in_fill_view[bank] == (llr_bank_state[bank*2+:2] == FULL));
      end
    end
  end

  // return within a bound under the fair decoder
  always_comb begin
    if (rst_n && FAIR) begin
      for (int bank = 0; bank < 3; bank++) assert (owned_age[bank] <= RETURN_BOUND);
    end
  end


  // reachability, to show that the contract leaves room to move
  logic [2:0] cycled;
  logic abort_waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycled <= 3'd0;
      abort_waited <= 1'b0;
    end else begin
      for (int bank = 0; bank < 3; bank++) begin
        if (state_before[bank*2+:2] == DECODING && llr_bank_state[bank*2+:2] == FREE) begin
          cycled[bank] <= 1'b1;
        end
      end
      if (u_dut.llr_abort_held) abort_waited <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (cycled == 3'b111);
      cover (llr_bank_state == {FULL, FULL, DECODING});
      cover (llr_bank_ack && !llr_bank_ok);
      cover (abort_waited && cycled[0]);
      cover (llr_res_valid && llr_res_truncated && state_before[1:0] == FILLING && in_burst);
    end
  end

endmodule
