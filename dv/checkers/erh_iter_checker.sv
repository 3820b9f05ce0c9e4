module erh_iter_checker #(
    parameter int ENGINES = 8,
    parameter int MAX_K = 6144,
    parameter int HALF_OVERHEAD = 150,
    parameter int ADDR_WIDTH = $clog2(MAX_K / ENGINES),
    parameter int LEN_WIDTH = $clog2(MAX_K / ENGINES + 1),
    parameter int BANK_WIDTH = $clog2(ENGINES)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          iter_half_go,
    input logic                          iter_interleaved,
    input logic [         LEN_WIDTH-1:0] iter_length,
    input logic                          iss_valid,
    input logic [        ADDR_WIDTH-1:0] iss_addr,
    input logic [ENGINES*BANK_WIDTH-1:0] iss_sel,
    input logic                          ext_wr_en,
    input logic [        ADDR_WIDTH-1:0] ext_wr_addr,
    input logic                          iter_wb_done,
    input logic                          iter_take,
    input logic                          iter_release,
    input logic                          iter_hd_valid,
    input logic                          iter_hd_last,
    input logic                          iter_busy,
    input logic                          siso_clk,
    input logic                          test_mode
);

  localparam int L_MAX = MAX_K / ENGINES;

  function automatic logic banks_distinct(input logic [ENGINES*BANK_WIDTH-1:0] banks);
    logic [ENGINES-1:0] seen;
    seen = '0;
    for (int lane = 0; lane < ENGINES; lane++) begin
      seen[banks[lane*BANK_WIDTH+:BANK_WIDTH]] = 1'b1;
    end
    return &seen;
  endfunction

  // reads and write-backs of the running half-iteration
  logic [L_MAX-1:0] read_seen;
  logic [L_MAX-1:0] write_seen;
  int               read_count;
  int               write_count;
  int               half_cycles;
  logic             half_running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen    <= '0;
      write_seen   <= '0;
      read_count   <= 0;
      write_count  <= 0;
      half_cycles  <= 0;
      half_running <= 1'b0;
    end else begin
      if (iter_half_go) begin
        read_seen    <= '0;
        write_seen   <= '0;
        read_count   <= 0;
        write_count  <= 0;
        half_cycles  <= 1;
        half_running <= 1'b1;
      end else begin
        if (half_running) half_cycles <= half_cycles + 1;
        if (iss_valid) begin
          read_seen[iss_addr] <= 1'b1;
          read_count <= read_count + 1;
        end
        if (ext_wr_en) begin
          write_seen[ext_wr_addr] <= 1'b1;
          write_count <= write_count + 1;
        end
        if (iter_wb_done) half_running <= 1'b0;
      end
    end
  end

  // every interleaved step hits distinct banks
  always_ff @(posedge clk) begin
    if (rst_n && iss_valid && iter_interleaved) begin
      assert (banks_distinct(iss_sel))
      else $error("interleaved step with a repeated bank: %h", iss_sel);
    end
  end

  // every lane address is read and written once per half-iteration
  always_ff @(posedge clk) begin
    if (rst_n && iss_valid) begin
      assert (!iter_half_go && half_running && iss_addr < iter_length && !read_seen[iss_addr])
      else $error("read of address %0d repeated or outside the half-iteration", iss_addr);
    end
    if (rst_n && ext_wr_en) begin
      assert (half_running && ext_wr_addr < iter_length && !write_seen[ext_wr_addr])
      else $error("write-back of address %0d repeated or outside the half-iteration", ext_wr_addr);
    end
    if (rst_n && iter_wb_done) begin
      assert (read_count == int'(iter_length) && write_count + 1 == int'(iter_length))
      else
        $error(
            "half-iteration covered %0d reads and %0d writes for L = %0d",
            read_count,
            write_count + 1,
            iter_length
        );
    end
  end

  // a half-iteration takes at most L plus the pipeline overhead
  always_ff @(posedge clk) begin
    if (rst_n && half_running) begin
      assert (half_cycles <= int'(iter_length) + HALF_OVERHEAD)
      else $error("half-iteration has run %0d cycles for L = %0d", half_cycles, iter_length);
    end
  end

  // one hand-over and one release per take
  int takes;
  int releases;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      takes    <= 0;
      releases <= 0;
    end else begin
      takes    <= takes + int'(iter_take);
      releases <= releases + int'(iter_release);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && iter_release) begin
      assert (takes == releases + 1)
      else $error("release without a matching take");
    end
    if (rst_n && iter_take) begin
      assert (takes == releases)
      else $error("take while a block is still held");
    end
    if (rst_n && iter_hd_last) begin
      assert (iter_hd_valid)
      else $error("last hand-over word without valid");
    end
    if (rst_n && iter_half_go) begin
      assert (iter_busy)
      else $error("half-iteration started while idle");
    end
  end

  // engine clocks are gated outside half-iterations
  always @(posedge siso_clk) begin
    if (rst_n && !test_mode) begin
      assert (half_running)
      else $error("engine clock running outside a half-iteration");
    end
  end

endmodule

bind erh_iter erh_iter_checker #(
    .ENGINES(ENGINES),
    .MAX_K  (MAX_K)
) u_iter_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .iter_half_go    (iter_half_go),
    .iter_interleaved(iter_interleaved),
    .iter_length     (iter_length),
    .iss_valid       (iss_valid),
    .iss_addr        (iss_addr),
    .iss_sel         (iss_sel),
    .ext_wr_en       (ext_wr_en),
    .ext_wr_addr     (ext_wr_addr),
    .iter_wb_done    (iter_wb_done),
    .iter_take       (iter_take),
    .iter_release    (iter_release),
    .iter_hd_valid   (iter_hd_valid),
    .iter_hd_last    (iter_hd_last),
    .iter_busy       (iter_busy),
    .siso_clk        (siso_clk),
    .test_mode       (test_mode)
);
