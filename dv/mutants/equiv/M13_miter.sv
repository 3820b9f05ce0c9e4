module erh_llrbuf_miter #(
    parameter int ENGINES = 2,
    parameter int MAX_K = 256,
    parameter int LLR_WIDTH = 5,
    parameter int ADDR_WIDTH = $clog2(MAX_K / ENGINES)
) (
    input logic                   clk,
    input logic                   rst_n,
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
    input logic [ ADDR_WIDTH-1:0] iter_rd_sys_addr,
    input logic [ ADDR_WIDTH-1:0] iter_rd_par_addr,
    input logic                   iter_release,
    input logic [            1:0] iter_release_bank
);

  `include "erh_defs.vh"

  typedef struct packed {
    logic                               bank_ack;
    logic                               bank_ok;
    logic [ERH_BANK_WIDTH-1:0]          bank_id;
    logic                               res_valid;
    logic [ERH_SLOT_WIDTH-1:0]          res_slot;
    logic                               res_truncated;
    logic                               full_valid;
    logic [ERH_BANK_WIDTH-1:0]          full_bank;
    logic [ERH_DESC_WIDTH-1:0]          full_desc;
    logic [ENGINES*LLR_WIDTH-1:0]       rd_sys;
    logic [ENGINES*LLR_WIDTH-1:0]       rd_par1;
    logic [ENGINES*LLR_WIDTH-1:0]       rd_par2;
    logic [ERH_TAIL_BITS*LLR_WIDTH-1:0] tail;
    logic [ERH_BANK_STATE_WIDTH-1:0]    bank_state;
  } outputs_t;

  // both designs see the same inputs
  outputs_t gold_out;
  outputs_t gate_out;

  erh_llrbuf #(
      .ENGINES  (ENGINES),
      .MAX_K    (MAX_K),
      .LLR_WIDTH(LLR_WIDTH)
  ) gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .sync_bank_req    (sync_bank_req),
      .llr_bank_ack     (gold_out.bank_ack),
      .llr_bank_ok      (gold_out.bank_ok),
      .llr_bank_id      (gold_out.bank_id),
      .demap_llr_valid  (demap_llr_valid),
      .demap_llr_data   (demap_llr_data),
      .demap_llr_count  (demap_llr_count),
      .demap_llr_first  (demap_llr_first),
      .demap_llr_last   (demap_llr_last),
      .demap_llr_abort  (demap_llr_abort),
      .demap_desc       (demap_desc),
      .llr_res_valid    (gold_out.res_valid),
      .llr_res_slot     (gold_out.res_slot),
      .llr_res_truncated(gold_out.res_truncated),
      .llr_full_valid   (gold_out.full_valid),
      .llr_full_bank    (gold_out.full_bank),
      .llr_full_desc    (gold_out.full_desc),
      .iter_take        (iter_take),
      .iter_rd_bank     (iter_rd_bank),
      .iter_rd_sys_addr (iter_rd_sys_addr),
      .iter_rd_par_addr (iter_rd_par_addr),
      .llr_rd_sys       (gold_out.rd_sys),
      .llr_rd_par1      (gold_out.rd_par1),
      .llr_rd_par2      (gold_out.rd_par2),
      .llr_tail         (gold_out.tail),
      .iter_release     (iter_release),
      .iter_release_bank(iter_release_bank),
      .llr_bank_state   (gold_out.bank_state)
  );

  erh_llrbuf_mutant #(
      .ENGINES  (ENGINES),
      .MAX_K    (MAX_K),
      .LLR_WIDTH(LLR_WIDTH)
  ) gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .sync_bank_req    (sync_bank_req),
      .llr_bank_ack     (gate_out.bank_ack),
      .llr_bank_ok      (gate_out.bank_ok),
      .llr_bank_id      (gate_out.bank_id),
      .demap_llr_valid  (demap_llr_valid),
      .demap_llr_data   (demap_llr_data),
      .demap_llr_count  (demap_llr_count),
      .demap_llr_first  (demap_llr_first),
      .demap_llr_last   (demap_llr_last),
      .demap_llr_abort  (demap_llr_abort),
      .demap_desc       (demap_desc),
      .llr_res_valid    (gate_out.res_valid),
      .llr_res_slot     (gate_out.res_slot),
      .llr_res_truncated(gate_out.res_truncated),
      .llr_full_valid   (gate_out.full_valid),
      .llr_full_bank    (gate_out.full_bank),
      .llr_full_desc    (gate_out.full_desc),
      .iter_take        (iter_take),
      .iter_rd_bank     (iter_rd_bank),
      .iter_rd_sys_addr (iter_rd_sys_addr),
      .iter_rd_par_addr (iter_rd_par_addr),
      .llr_rd_sys       (gate_out.rd_sys),
      .llr_rd_par1      (gate_out.rd_par1),
      .llr_rd_par2      (gate_out.rd_par2),
      .llr_tail         (gate_out.tail),
      .iter_release     (iter_release),
      .iter_release_bank(iter_release_bank),
      .llr_bank_state   (gate_out.bank_state)
  );

  // start in reset
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  // Registers without a reset start from one common unknown value, because only the reset value
  // of dep_wr_addr is meant to differ.
  always_comb begin
    if (init) begin
      assume (!rst_n);
      assume (gold.llr_tail == gate.llr_tail);
      for (int bank = 0; bank < ERH_BANKS; bank++) begin
        assume (gold.llr_desc[bank] == gate.llr_desc[bank]);
        for (int index = 0; index < ERH_TAIL_BITS; index++) begin
          assume (gold.llr_tail_mem[bank][index] == gate.llr_tail_mem[bank][index]);
        end
      end
    end
  end

  always_comb assert (gold_out == gate_out);

  // lane memories
  // Each memory is cut to a free read value that both designs share. Equal requests while a
  // memory is enabled then stand for equal contents.
  for (genvar bank = 0; bank < ERH_BANKS; bank++) begin : g_bank
    for (genvar lane = 0; lane < ENGINES; lane++) begin : g_lane
      always_comb begin
        assume (gold.g_bank[bank].g_lane[lane].u_sys.ram_free
                == gate.g_bank[bank].g_lane[lane].u_sys.ram_free);
        assume (gold.g_bank[bank].g_lane[lane].u_par.ram_free
                == gate.g_bank[bank].g_lane[lane].u_par.ram_free);

        assert (gold.g_bank[bank].g_lane[lane].u_sys.ram_en == gate.g_bank[bank].g_lane[lane].u_sys.ram_en);
        if (gold.g_bank[bank].g_lane[lane].u_sys.ram_en) begin
          assert (gold.g_bank[bank].g_lane[lane].u_sys.ram_we == gate.g_bank[bank].g_lane[lane].u_sys.ram_we);
          assert (gold.g_bank[bank].g_lane[lane].u_sys.ram_addr
                  == gate.g_bank[bank].g_lane[lane].u_sys.ram_addr);
          if (gold.g_bank[bank].g_lane[lane].u_sys.ram_we) begin
            assert (gold.g_bank[bank].g_lane[lane].u_sys.ram_wdata
                    == gate.g_bank[bank].g_lane[lane].u_sys.ram_wdata);
          end
        end

        assert (gold.g_bank[bank].g_lane[lane].u_par.ram_en == gate.g_bank[bank].g_lane[lane].u_par.ram_en);
        if (gold.g_bank[bank].g_lane[lane].u_par.ram_en) begin
          assert (gold.g_bank[bank].g_lane[lane].u_par.ram_we == gate.g_bank[bank].g_lane[lane].u_par.ram_we);
          assert (gold.g_bank[bank].g_lane[lane].u_par.ram_addr
                  == gate.g_bank[bank].g_lane[lane].u_par.ram_addr);
          if (gold.g_bank[bank].g_lane[lane].u_par.ram_we) begin
            assert (gold.g_bank[bank].g_lane[lane].u_par.ram_wdata
                    == gate.g_bank[bank].g_lane[lane].u_par.ram_wdata);
          end
        end
      end
    end
  end

  // reach task
  // A write and a later read of the same memory show that the assumptions leave the memory traffic
  // free, so the proof is not vacuous.
  logic written = 1'b0;
  always_ff @(posedge clk) begin
    if (gold.g_bank[0].g_lane[0].u_sys.ram_we) written <= 1'b1;
  end

  always_comb begin
    cover (gold.g_bank[0].g_lane[0].u_sys.ram_we);
    cover (written && gold.g_bank[0].g_lane[0].u_sys.ram_en && !gold.g_bank[0].g_lane[0].u_sys.ram_we);
  end

endmodule
