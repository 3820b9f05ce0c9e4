module erh_axis_sink
  import erh_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        tvalid,
    output logic        tready,
    input  logic [63:0] tdata,
    input  logic [ 7:0] tkeep,
    input  logic        tlast,
    input  logic [ 0:0] tuser
);

  int ready_percent = 100;
  longint cycle = 0;
  int cut_packets = 0;
  erh_packet packets[$];
  erh_packet current;
  erh_rng rng;

  initial begin
    tready = 0;
    rng = new(64'd1);
    current = new();
  end

  function automatic void reseed(bit [63:0] seed);
    rng = new(seed);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (current.data.size() != 0) cut_packets++;
      current = new();
    end else if (tvalid && tready) begin
      current.data.push_back(tdata);
      current.keep.push_back(tkeep);
      current.user.push_back(tuser[0]);
      if (tlast) begin
        current.end_cycle = cycle;
        packets.push_back(current);
        current = new();
      end
    end
    tready <= (ready_percent >= 100) || (rng.below(100) < ready_percent);
  end

endmodule
