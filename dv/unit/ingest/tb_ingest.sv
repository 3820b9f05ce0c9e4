`timescale 1ns / 1ps
module tb_ingest;
  `include "erh_defs.vh"

  logic clk = 0;
  logic rst_n = 0;
  always #1.39 clk = ~clk;

  logic s_axis_sample_tvalid = 0;
  logic s_axis_sample_tready;
  logic [23:0] s_axis_sample_tdata = 0;
  logic s_axis_sample_tlast = 0;
  logic cfg_agc_enable = 0;
  logic [15:0] cfg_agc_target = 16'h200;
  logic [3:0] cfg_agc_shift = 4'd8;
  logic [11:0] cfg_agc_gain_init = 12'h100;
  logic [3:0] cfg_dc_shift = 4'd0;
  logic det_agc_step = 0;
  logic ing_valid;
  logic [11:0] ing_i, ing_q;
  logic [31:0] ing_time;
  logic ing_last, ing_overrun_inc, ing_saturation_inc;
  logic [11:0] ing_gain;
  int errors = 0;
  int seed = 7;

  erh_ingest dut (
      .clk(clk), .rst_n(rst_n),
      .s_axis_sample_tvalid(s_axis_sample_tvalid), .s_axis_sample_tready(s_axis_sample_tready),
      .s_axis_sample_tdata(s_axis_sample_tdata), .s_axis_sample_tlast(s_axis_sample_tlast),
      .cfg_agc_enable(cfg_agc_enable), .cfg_agc_target(cfg_agc_target), .cfg_agc_shift(cfg_agc_shift),
      .cfg_agc_gain_init(cfg_agc_gain_init), .cfg_dc_shift(cfg_dc_shift), .det_agc_step(det_agc_step),
      .ing_valid(ing_valid), .ing_i(ing_i), .ing_q(ing_q), .ing_time(ing_time), .ing_last(ing_last),
      .ing_overrun_inc(ing_overrun_inc), .ing_saturation_inc(ing_saturation_inc), .ing_gain(ing_gain));

  function automatic void fail(input string message);
    if (errors < 20) $display("check failed: %s", message);
    errors++;
  endfunction

  // front-end conditioning as the interface specification gives it
  longint estimate[2];

  function automatic int sat12(input longint value);
    sat12 = value > 2047 ? 2047 : value < -2048 ? -2048 : int'(value);
  endfunction

  function automatic longint floor_shift(input longint value, input int shift);
    floor_shift = value >>> shift;
  endfunction

  function automatic int condition(input int rail, input int x, input int shift, input int gain);
    int y;
    if (shift == 0) begin
      y = x;
      estimate[rail] = 0;
    end else begin
      y = sat12(x - floor_shift(estimate[rail], 16));
      estimate[rail] = estimate[rail] + floor_shift(longint'(x) * 65536 - estimate[rail], shift);
    end
    condition = sat12(floor_shift(longint'(y) * gain + 128, 8));
  endfunction

  int expected_i[$];
  int expected_q[$];
  int outputs = 0;
  int bypassed = 0;
  int removed = 0;
  int clipped = 0;

  always @(posedge clk) begin
    if (rst_n && ing_valid) begin
      if (expected_i.size() == 0) begin
        fail("output without an input sample");
      end else begin
        int want_i;
        int want_q;
        want_i = expected_i.pop_front();
        want_q = expected_q.pop_front();
        if ($signed(ing_i) != want_i || $signed(ing_q) != want_q)
          fail($sformatf("sample %0d: %0d %0d, expected %0d %0d", ing_time, $signed(ing_i),
                         $signed(ing_q), want_i, want_q));
        if (want_i == 2047 || want_i == -2048 || want_q == 2047 || want_q == -2048) clipped++;
      end
      outputs++;
    end
  end

  // one sample into an empty front end; DC_CTRL and GAIN_INIT stay put for two clocks after it
  task automatic send(input int x_i, input int x_q, input int spacing);
    int gain;
    gain = cfg_agc_gain_init;
    if (cfg_dc_shift == 0) bypassed++;
    else removed++;
    expected_i.push_back(condition(0, x_i, cfg_dc_shift, gain));
    expected_q.push_back(condition(1, x_q, cfg_dc_shift, gain));
    s_axis_sample_tvalid <= 1;
    s_axis_sample_tdata <= {x_q[11:0], x_i[11:0]};
    @(posedge clk);
    s_axis_sample_tvalid <= 0;
    repeat (spacing - 1) @(posedge clk);
  endtask

  function automatic int clamp_input(input int value);
    clamp_input = value > 2047 ? 2047 : value < -2048 ? -2048 : value;
  endfunction

  // offset plus a tone and noise, up to the rails
  task automatic stream(input int count, input int offset_i, input int offset_q, input int level,
                        input bit shift_changes);
    for (int n = 0; n < count; n++) begin
      int x_i;
      int x_q;
      real phase;
      phase = 0.3 * n;
      x_i = clamp_input(offset_i + int'(level * $cos(phase)) + $dist_normal(seed, 0, 40));
      x_q = clamp_input(offset_q + int'(level * $sin(phase)) + $dist_normal(seed, 0, 40));
      if (shift_changes && $urandom_range(0, 40) == 0) begin
        // a write lands while the sample before it is still in the pipeline
        send(x_i, x_q, 3);
        cfg_dc_shift <= $urandom_range(0, 3) == 0 ? 4'd0 : 4'($urandom_range(1, 15));
        @(posedge clk);
        repeat ($urandom_range(4, 8)) @(posedge clk);
      end else begin
        send(x_i, x_q, $urandom_range(4, 9));
      end
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    estimate[0] = 0;
    estimate[1] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);

    // bypass, then each shift on an offset stream at unity gain
    stream(200, 300, -500, 600, 0);
    for (int shift = 1; shift < 16; shift++) begin
      cfg_dc_shift <= 4'(shift);
      repeat (4) @(posedge clk);
      stream(shift < 8 ? 300 : 1500, 700 - 90 * shift, 40 * shift - 400, 1200, 0);
    end

    // offsets at the rails, so that both the difference and the output saturate
    cfg_dc_shift <= 4'd2;
    repeat (4) @(posedge clk);
    stream(300, 2047, -2048, 100, 0);
    stream(300, -2048, 2047, 1500, 0);

    // gain away from unity
    cfg_dc_shift <= 4'd6;
    cfg_agc_gain_init <= 12'd700;
    repeat (4) @(posedge clk);
    stream(500, -200, 150, 900, 0);
    cfg_agc_gain_init <= 12'd37;
    repeat (4) @(posedge clk);
    stream(500, 100, 100, 1800, 0);
    cfg_agc_gain_init <= 12'h100;

    // shift writes between the samples, to zero and back
    repeat (4) @(posedge clk);
    stream(20000, 350, -250, 800, 1);

    // a reset clears the estimate
    cfg_dc_shift <= 4'd5;
    repeat (4) @(posedge clk);
    stream(400, 900, 900, 300, 0);
    repeat (10) @(posedge clk);
    rst_n <= 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    estimate[0] = 0;
    estimate[1] = 0;
    repeat (3) @(posedge clk);
    stream(400, -900, 900, 300, 0);

    repeat (20) @(posedge clk);
    $display("%0d samples compared, %0d with DC removal, %0d bypassed, %0d at a rail", outputs,
             removed, bypassed, clipped);
    if (expected_i.size() != 0) fail($sformatf("%0d samples never left", expected_i.size()));
    if (removed < 20000 || bypassed < 500 || clipped < 100) fail("stimulus too thin");
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (2000000) @(posedge clk);
    $error("watchdog");
    $display("TEST FAILED");
    $finish;
  end
endmodule
