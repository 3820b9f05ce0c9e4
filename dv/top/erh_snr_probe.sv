// erh_snr by burst: the noise reference it takes, its erased payload symbols and its final descriptor
package erh_snr_probe_pkg;
  int bursts = 0;
  int erased_burst[$];
  int erased_index[$];
  int done_slot[$];
  int done_esn0[$];
  bit done_fade[$];
  int done_erased[$];
  bit done_ref[$];
  int entered[$];
  bit entered_abort[$];
  int most_inside = 0;
  int crowded = 0;
endpackage

module erh_snr_probe (
    input logic        clk,
    input logic        rst_n,
    input logic        sync_sym_valid,
    input logic        sync_sym_first,
    input logic        sync_sym_last,
    input logic        sync_sym_abort,
    input logic [27:0] cfg_snr_ref,
    input logic [25:0] det_ref,
    input logic [11:0] det_ref_age,
    input logic        det_ref_ready,
    input logic        snr_sym_valid,
    input logic [ 1:0] snr_sym_kind,
    input logic        snr_sym_first,
    input logic        snr_sym_last,
    input logic        snr_sym_erase,
    input logic [ERH_DESC_WIDTH-1:0] snr_desc
);

  `include "erh_defs.vh"

  int payload = 0;
  int erased = 0;

  // with +llr_probe=FOLDER the noise reference taken by each burst goes to FOLDER/snr_ref.txt for the model chain
  string folder;
  int reference_file = 0;

  initial begin
    if ($value$plusargs("llr_probe=%s", folder)) begin
      reference_file = $fopen({folder, "/snr_ref.txt"}, "w");
      if (reference_file == 0) $display("TEST FAILED: cannot open %s/snr_ref.txt", folder);
    end
  end

  // the reference is taken with the first symbol and SNR_REF after the last one
  logic [25:0] taken_ref;
  logic [11:0] taken_age;
  logic taken_ready;
  bit open = 0;

  always @(posedge clk) begin
    if (rst_n && reference_file != 0) begin
      if (sync_sym_valid && sync_sym_first) begin
        taken_ref = det_ref;
        taken_age = det_ref_age;
        taken_ready = det_ref_ready;
        open = 1;
      end
      if (open && ((sync_sym_valid && sync_sym_last) || sync_sym_abort)) begin
        $fdisplay(reference_file, "ref %0d %0d %0d %0d", taken_ref, taken_age, taken_ready, cfg_snr_ref);
        $fflush(reference_file);
        open = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && snr_sym_valid) begin
      if (snr_sym_first) begin
        erh_snr_probe_pkg::bursts++;
        payload = 0;
        erased = 0;
      end
      if (snr_sym_kind == ERH_SYM_PAYLOAD) begin
        if (snr_sym_erase) begin
          erh_snr_probe_pkg::erased_burst.push_back(erh_snr_probe_pkg::bursts);
          erh_snr_probe_pkg::erased_index.push_back(payload);
          erased++;
        end
        payload++;
      end
      if (snr_sym_last) begin
        erh_snr_probe_pkg::done_slot.push_back(int'(snr_desc[ERH_DESC_SLOT_LSB+:6]));
        erh_snr_probe_pkg::done_esn0.push_back(int'($signed(snr_desc[ERH_DESC_ESN0_LSB+:16])));
        erh_snr_probe_pkg::done_fade.push_back(snr_desc[ERH_DESC_FADE_BIT]);
        erh_snr_probe_pkg::done_ref.push_back(snr_desc[ERH_DESC_ESN0_REF_BIT]);
        erh_snr_probe_pkg::done_erased.push_back(erased);
      end
    end
  end

  // bursts inside the unit, each from its first symbol until 240 clocks after its last entry
  localparam int DELAY_CLOCKS = 240;
  longint clock_count = 0;
  longint leave_at[$];
  int entries = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      leave_at.delete();
      entries = 0;
    end else begin
      clock_count++;
      while (leave_at.size() != 0 && leave_at[0] >= 0 && leave_at[0] <= clock_count) void'(leave_at.pop_front());
      if (sync_sym_valid && sync_sym_first) begin
        leave_at.push_back(-1);
        entries = 0;
      end
      if (sync_sym_valid) entries++;
      if (sync_sym_abort) entries++;
      if (leave_at.size() != 0 && ((sync_sym_valid && sync_sym_last) || sync_sym_abort)) begin
        leave_at[leave_at.size()-1] = clock_count + DELAY_CLOCKS;
        erh_snr_probe_pkg::entered.push_back(entries);
        erh_snr_probe_pkg::entered_abort.push_back(sync_sym_abort);
      end
      if (leave_at.size() > erh_snr_probe_pkg::most_inside) erh_snr_probe_pkg::most_inside = leave_at.size();
      if (leave_at.size() >= 3 && sync_sym_valid && sync_sym_first) erh_snr_probe_pkg::crowded++;
    end
  end

endmodule

bind erh_snr erh_snr_probe u_snr_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .sync_sym_valid(sync_sym_valid),
    .sync_sym_first(sync_sym_first),
    .sync_sym_last(sync_sym_last),
    .sync_sym_abort(sync_sym_abort),
    .cfg_snr_ref  (cfg_snr_ref),
    .det_ref      (det_ref),
    .det_ref_age  (det_ref_age),
    .det_ref_ready(det_ref_ready),
    .snr_sym_valid(snr_sym_valid),
    .snr_sym_kind (snr_sym_kind),
    .snr_sym_first(snr_sym_first),
    .snr_sym_last (snr_sym_last),
    .snr_sym_erase(snr_sym_erase),
    .snr_desc     (snr_desc)
);
