task automatic write_reg(input [11:0] address, input [31:0] data, input [3:0] strobes = 4'hf);
  @(posedge clk);
  awvalid <= 1; awaddr <= address; wvalid <= 1; wdata <= data; wstrb <= strobes;
  fork
    begin
      do @(posedge clk); while (!awready);
      awvalid <= 0;
    end
    begin
      do @(posedge clk); while (!wready);
      wvalid <= 0;
    end
  join
  bready <= 1;
  do @(posedge clk); while (!bvalid);
  if (bresp !== 2'b00) fail($sformatf("write of %h to %h answered %0d", data, address, bresp));
  bready <= 0;
endtask

task automatic read_reg(input [11:0] address, output [31:0] data);
  @(posedge clk);
  arvalid <= 1; araddr <= address;
  do @(posedge clk); while (!arready);
  arvalid <= 0;
  rready <= 1;
  do @(posedge clk); while (!rvalid);
  data = rdata;
  if (rresp !== 2'b00) fail($sformatf("read of %h answered %0d", address, rresp));
  rready <= 0;
endtask
