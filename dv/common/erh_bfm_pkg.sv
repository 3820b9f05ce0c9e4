package erh_bfm_pkg;

  import erh_tb_pkg::*;

  // AXI4-Lite host

  class erh_axil_host;

    virtual erh_axil_if vif;
    int timeout_cycles = 4000;
    // clocks that bready stays low after bvalid rises
    int bready_delay = 0;
    bit start_now = 0;
    int errors = 0;
    bit busy = 0;

    function new(virtual erh_axil_if vif);
      this.vif = vif;
      vif.awaddr = '0;
      vif.awvalid = 0;
      vif.wdata = '0;
      vif.wstrb = '0;
      vif.wvalid = 0;
      vif.bready = 0;
      vif.araddr = '0;
      vif.arvalid = 0;
      vif.rready = 0;
    endfunction

    function void drop_write();
      vif.awvalid <= 0;
      vif.wvalid  <= 0;
      vif.bready  <= 0;
    endfunction

    function void drop_read();
      vif.arvalid <= 0;
      vif.rready  <= 0;
    endfunction

    // status is the response code, or HOST_ABORTED when a reset cut the access
    // start_now drives the request in the current clock instead of after the next edge
    task write(input bit [11:0] addr, input bit [31:0] data, output int status,
               input bit [3:0] strobe = 4'hf);
      bit address_done;
      bit data_done;
      int cycles;
      int held;

      busy = 1;
      if (!start_now) @(posedge vif.clk);
      start_now = 0;
      vif.awaddr  <= addr;
      vif.awvalid <= 1;
      vif.wdata   <= data;
      vif.wstrb   <= strobe;
      vif.wvalid  <= 1;
      vif.bready  <= (bready_delay == 0);
      address_done = 0;
      data_done = 0;
      cycles = 0;
      held = 0;
      status = HOST_TIMED_OUT;
      while (cycles < timeout_cycles) begin
        @(posedge vif.clk);
        cycles++;
        if (!vif.rst_n) begin
          status = HOST_ABORTED;
          break;
        end
        if (vif.awvalid && vif.awready) begin
          address_done = 1;
          vif.awvalid <= 0;
        end
        if (vif.wvalid && vif.wready) begin
          data_done = 1;
          vif.wvalid <= 0;
        end
        if (vif.bvalid && !vif.bready) held++;
        if (address_done && data_done && held >= bready_delay) vif.bready <= 1;
        if (vif.bvalid && vif.bready) begin
          if (!address_done || !data_done) begin
            $display("ERROR: write response before address and data at %h", addr);
            errors++;
          end
          status = int'(vif.bresp);
          break;
        end
      end
      drop_write();
      busy = 0;
    endtask

    task read(input bit [11:0] addr, output bit [31:0] data, output int status);
      bit address_done;
      int cycles;

      busy = 1;
      if (!start_now) @(posedge vif.clk);
      start_now = 0;
      vif.araddr  <= addr;
      vif.arvalid <= 1;
      vif.rready  <= 1;
      address_done = 0;
      cycles = 0;
      data = 'x;
      status = HOST_TIMED_OUT;
      while (cycles < timeout_cycles) begin
        @(posedge vif.clk);
        cycles++;
        if (!vif.rst_n) begin
          status = HOST_ABORTED;
          break;
        end
        if (vif.arvalid && vif.arready) begin
          address_done = 1;
          vif.arvalid <= 0;
        end
        if (vif.rvalid && vif.rready) begin
          if (!address_done) begin
            $display("ERROR: read data before address at %h", addr);
            errors++;
          end
          data   = vif.rdata;
          status = int'(vif.rresp);
          break;
        end
      end
      drop_read();
      busy = 0;
    endtask

    // checked forms for ordinary register traffic

    task write_ok(input bit [11:0] addr, input bit [31:0] data);
      int status;
      write(addr, data, status);
      if (status != 0) begin
        $display("ERROR: write %h = %h gave status %0d", addr, data, status);
        errors++;
      end
    endtask

    task read_ok(input bit [11:0] addr, output bit [31:0] data);
      int status;
      read(addr, data, status);
      if (status != 0) begin
        $display("ERROR: read %h gave status %0d", addr, status);
        errors++;
      end
    endtask

    task expect_read(input bit [11:0] addr, input bit [31:0] want, input bit [31:0] mask,
                     input string what);
      bit [31:0] data;
      read_ok(addr, data);
      if ((data & mask) !== (want & mask)) begin
        $display("ERROR: %s: register %h reads %h, %h expected under mask %h", what, addr, data,
                 want, mask);
        errors++;
      end
    endtask
  endclass

  // sample source

  class erh_sample_source;

    virtual erh_sample_if vif;
    erh_spacing_e spacing = SPACING_REGULAR;
    int over_rate_interval = 3;
    int regular_interval = ERH_CLOCKS_PER_SAMPLE;
    longint accepted = 0;
    bit stop = 0;
    bit busy = 0;
    int jitter_pattern[4] = '{4, 5, 3, 4};

    function new(virtual erh_sample_if vif);
      this.vif   = vif;
      vif.tvalid = 0;
      vif.tdata  = '0;
      vif.tlast  = 0;
    endfunction

    // clocks from one sample to the next
    function int interval(int index);
      case (spacing)
        SPACING_JITTER: return jitter_pattern[index%4];
        SPACING_GROUPED: return (index % 8 == 7) ? 25 : 1;
        SPACING_OVER_RATE: return over_rate_interval;
        default: return regular_interval;
      endcase
    endfunction

    // sends samples [first, first+count) of the capture, a reset or stop ends it early
    task play(erh_capture capture, int first = 0, int count = -1);
      int last_index;
      int gap;
      int n;

      busy = 1;
      stop = 0;
      last_index = (count < 0) ? capture.size() : first + count;
      n = first;
      @(posedge vif.clk);
      while (n < last_index) begin
        if (stop || !vif.rst_n) break;
        vif.tvalid <= 1;
        vif.tdata  <= capture.words[n];
        vif.tlast  <= capture.last[n];
        do begin
          @(posedge vif.clk);
        end while (vif.rst_n && !stop && !vif.tready);
        if (!vif.rst_n || stop) break;
        accepted++;
        gap = interval(n) - 1;
        n++;
        if (gap > 0) begin
          vif.tvalid <= 0;
          vif.tlast  <= 0;
          repeat (gap) @(posedge vif.clk);
        end
      end
      vif.tvalid <= 0;
      vif.tlast  <= 0;
      busy = 0;
    endtask
  endclass

endpackage
