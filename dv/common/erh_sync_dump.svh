// synchronizer output lines of a dump file, read back by erh_sync_dump.py
// include inside a module body after erh_defs.vh

task automatic erh_sync_dump_write(input int fd, input logic drop_valid,
                                   input logic [ERH_SLOT_WIDTH-1:0] drop_slot, input logic sym_valid,
                                   input logic [1:0] sym_kind, input logic [ERH_SYM_WIDTH-1:0] sym_i,
                                   input logic [ERH_SYM_WIDTH-1:0] sym_q, input logic sym_first,
                                   input logic sym_last, input logic sym_abort,
                                   input logic [ERH_DESC_WIDTH-1:0] desc);
  if (drop_valid) $fdisplay(fd, "drop %0d", drop_slot);
  if (sym_valid)
    $fdisplay(fd, "sym %0d %0d %0d %0d %0d %017h", sym_kind, $signed(sym_i), $signed(sym_q),
              sym_first, sym_last, desc);
  if (sym_abort) $fdisplay(fd, "abort %017h", desc);
endtask
