`timescale 1ns / 1ps

// erased payload symbols leaving erh_snr, by burst
package erh_erase_pkg;
  int bursts = 0;
  int erased_burst[$];
  int erased_index[$];
endpackage

module erh_erase_probe (
    input logic       clk,
    input logic       rst_n,
    input logic       snr_sym_valid,
    input logic [1:0] snr_sym_kind,
    input logic       snr_sym_first,
    input logic       snr_sym_erase
);

  int payload = 0;

  always @(posedge clk) begin
    if (rst_n && snr_sym_valid) begin
      if (snr_sym_first) begin
        erh_erase_pkg::bursts++;
        payload = 0;
      end
      if (snr_sym_kind == 2'd2) begin
        if (snr_sym_erase) begin
          erh_erase_pkg::erased_burst.push_back(erh_erase_pkg::bursts);
          erh_erase_pkg::erased_index.push_back(payload);
        end
        payload++;
      end
    end
  end

endmodule

bind erh_snr erh_erase_probe u_erase_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .snr_sym_valid(snr_sym_valid),
    .snr_sym_kind (snr_sym_kind),
    .snr_sym_first(snr_sym_first),
    .snr_sym_erase(snr_sym_erase)
);
