module tb_siso;

  parameter LLR_WIDTH = 6;
  parameter LANE_MAX = 768;

  localparam W = LLR_WIDTH;
  localparam MW = W + 8;
  localparam ADDR_WIDTH = $clog2(LANE_MAX);
  localparam LEN_WIDTH = $clog2(LANE_MAX + 1);
  localparam WATCHDOG_CYCLES = 2000000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = ~clk;

  reg                   iter_start;
  reg  [ LEN_WIDTH-1:0] iter_length;
  reg  [      8*MW-1:0] iter_alpha_init;
  reg  [      8*MW-1:0] iter_beta_init;
  reg                   iter_tail_enable;
  reg  [       6*W-1:0] iter_tail;
  reg  [           4:0] iter_ext_scale;
  reg                   iter_in_valid;
  reg  [         W-1:0] iter_in_sys;
  reg  [         W-1:0] iter_in_par;
  reg  [         W+1:0] iter_in_apriori;
  wire                  siso_out_valid;
  wire [ADDR_WIDTH-1:0] siso_out_addr;
  wire [         W+1:0] siso_out_ext;
  wire                  siso_out_hd;
  wire                  siso_out_last;
  wire                  siso_alpha_edge_valid;
  wire [      8*MW-1:0] siso_alpha_edge;
  wire                  siso_beta_edge_valid;
  wire [      8*MW-1:0] siso_beta_edge;


  erh_siso #(
      .LLR_WIDTH(LLR_WIDTH),
      .LANE_MAX (LANE_MAX)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .iter_start           (iter_start),
      .iter_length          (iter_length),
      .iter_alpha_init      (iter_alpha_init),
      .iter_beta_init       (iter_beta_init),
      .iter_tail_enable     (iter_tail_enable),
      .iter_tail            (iter_tail),
      .iter_ext_scale       (iter_ext_scale),
      .iter_in_valid        (iter_in_valid),
      .iter_in_sys          (iter_in_sys),
      .iter_in_par          (iter_in_par),
      .iter_in_apriori      (iter_in_apriori),
      .siso_out_valid       (siso_out_valid),
      .siso_out_addr        (siso_out_addr),
      .siso_out_ext         (siso_out_ext),
      .siso_out_hd          (siso_out_hd),
      .siso_out_last        (siso_out_last),
      .siso_alpha_edge_valid(siso_alpha_edge_valid),
      .siso_alpha_edge      (siso_alpha_edge),
      .siso_beta_edge_valid (siso_beta_edge_valid),
      .siso_beta_edge       (siso_beta_edge)
  );

  // expected values of the current case
  integer exp_ext      [0:LANE_MAX-1];
  integer exp_hd       [0:LANE_MAX-1];
  integer in_sys       [0:LANE_MAX-1];
  integer in_par       [0:LANE_MAX-1];
  integer in_apriori   [0:LANE_MAX-1];
  integer seen         [0:LANE_MAX-1];
  longint exp_alpha_end[         0:7];
  longint exp_beta_zero[         0:7];

  integer errors = 0;
  integer cycle = 0;
  integer outputs;
  integer lane_length;
  reg     alpha_seen;
  reg     beta_seen;
  reg     last_seen;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    finish_failed($sformatf("watchdog expired after %0d cycles", cycle));
  end

  task automatic finish_failed(input string message);
    $display("TEST FAILED");
    $error("%s", message);
    $finish;
  endtask

  // mismatches are listed, and the test stops after the case or at the twentieth
  task automatic fail(input string message);
    errors = errors + 1;
    $display("mismatch: %s", message);
    if (errors >= 20) finish_failed("too many mismatches");
  endtask

  // metrics are compared modulo the metric width
  function automatic reg [MW-1:0] wrap(input longint value);
    wrap = value[MW-1:0];
  endfunction

  always @(posedge clk) begin
    if (rst_n && siso_out_valid) begin
      if (siso_out_addr >= lane_length) begin
        fail($sformatf("output address %0d beyond the lane", siso_out_addr));
      end else begin
        if (seen[siso_out_addr] != 0) fail($sformatf("address %0d emitted twice", siso_out_addr));
        seen[siso_out_addr] = 1;
        outputs = outputs + 1;
        if ($signed(
                siso_out_ext
            ) != exp_ext[siso_out_addr] || siso_out_hd != exp_hd[siso_out_addr][0]) begin
          fail($sformatf(
               "address %0d: extrinsic %0d hd %0d, model %0d hd %0d",
               siso_out_addr,
               $signed(
                   siso_out_ext
               ),
               siso_out_hd,
               exp_ext[siso_out_addr],
               exp_hd[siso_out_addr]
               ));
        end
      end
      if (siso_out_last) last_seen = 1'b1;
    end
    if (rst_n && siso_alpha_edge_valid) begin
      alpha_seen = 1'b1;
      for (int s = 0; s < 8; s++) begin
        if (siso_alpha_edge[s*MW+:MW] != wrap(exp_alpha_end[s]))
          fail($sformatf("alpha end metric of state %0d", s));
      end
    end
    if (rst_n && siso_beta_edge_valid) begin
      beta_seen = 1'b1;
      for (int s = 0; s < 8; s++) begin
        if (siso_beta_edge[s*MW+:MW] != wrap(exp_beta_zero[s]))
          fail($sformatf("beta start metric of state %0d", s));
      end
    end
  end

  string  path;
  integer file;
  integer cases;
  integer value;
  integer scale;
  integer tail_enable;
  integer status;
  integer start_cycle;
  integer stretch;
  longint metric;

  initial begin
    iter_start = 1'b0;
    iter_in_valid = 1'b0;
    iter_length = '0;
    iter_alpha_init = '0;
    iter_beta_init = '0;
    iter_tail_enable = 1'b0;
    iter_tail = '0;
    iter_ext_scale = '0;
    iter_in_sys = '0;
    iter_in_par = '0;
    iter_in_apriori = '0;
    lane_length = 0;
    if (!$value$plusargs("vectors=%s", path)) begin
      finish_failed($sformatf("no +vectors=FILE given"));
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      finish_failed($sformatf("cannot open %s", path));
    end
    status = $fscanf(file, "%d", cases);
    if (status != 1 || cases < 1) begin
      finish_failed($sformatf("vector file %s has no cases", path));
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int c = 0; c < cases; c++) begin
      status = $fscanf(file, "%d %d %d", lane_length, scale, tail_enable);
      if (status != 3 || lane_length < 32 || lane_length > LANE_MAX) begin
        finish_failed($sformatf("case %0d: bad header", c));
      end
      for (int s = 0; s < 8; s++) begin
        status = $fscanf(file, "%d", metric);
        iter_alpha_init[s*MW+:MW] = wrap(metric);
      end
      for (int s = 0; s < 8; s++) begin
        status = $fscanf(file, "%d", metric);
        iter_beta_init[s*MW+:MW] = wrap(metric);
      end
      for (int j = 0; j < 6; j++) begin
        status = $fscanf(file, "%d", value);
        iter_tail[j*W+:W] = value[W-1:0];
      end
      for (int k = 0; k < lane_length; k++) begin
        status = $fscanf(file, "%d %d %d", in_sys[k], in_par[k], in_apriori[k]);
      end
      for (int k = 0; k < lane_length; k++) begin
        status  = $fscanf(file, "%d %d", exp_ext[k], exp_hd[k]);
        seen[k] = 0;
      end
      for (int s = 0; s < 8; s++) status = $fscanf(file, "%d", exp_alpha_end[s]);
      for (int s = 0; s < 8; s++) status = $fscanf(file, "%d", exp_beta_zero[s]);
      if (status != 1) begin
        finish_failed($sformatf("case %0d: vector file ends early", c));
      end

      outputs = 0;
      alpha_seen = 1'b0;
      beta_seen = 1'b0;
      last_seen = 1'b0;
      iter_length <= lane_length[LEN_WIDTH-1:0];
      iter_tail_enable <= tail_enable[0];
      iter_ext_scale <= scale[4:0];

      // feed one position per clock
      start_cycle = cycle;
      for (int k = 0; k < lane_length; k++) begin
        @(negedge clk);
        iter_start = (k == 0);
        iter_in_valid = 1'b1;
        iter_in_sys = in_sys[k][W-1:0];
        iter_in_par = in_par[k][W-1:0];
        iter_in_apriori = in_apriori[k][W+1:0];
      end
      @(negedge clk);
      iter_start = 1'b0;
      iter_in_valid = 1'b0;
      iter_in_sys = 'x;
      iter_in_par = 'x;
      iter_in_apriori = 'x;

      // scrambled inits show that the engine sampled them at its start
      iter_alpha_init = 'x;
      iter_beta_init = 'x;

      wait (last_seen);
      @(posedge clk);
      stretch = cycle - start_cycle - lane_length;
      if (outputs != lane_length)
        fail($sformatf("case %0d: %0d outputs for L = %0d", c, outputs, lane_length));
      if (!alpha_seen) fail($sformatf("case %0d: no alpha end metrics", c));
      if (!beta_seen) fail($sformatf("case %0d: no beta start metrics", c));
      if (errors != 0) finish_failed($sformatf("case %0d: %0d mismatches", c, errors));
      $display(
          "case %0d: L = %0d, scale %0d, tail %0d, last output %0d cycles after the last input", c,
          lane_length, scale, tail_enable, stretch);
    end
    $fclose(file);

    $display("TEST PASSED");
    $finish;
  end

endmodule
