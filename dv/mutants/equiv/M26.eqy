[gold]
read_slang -I rtl/include rtl/units/erh_ingest.v rtl/common/erh_fifo.v --top erh_ingest
prep -top erh_ingest
memory_map
opt_clean

[gate]
read_slang -I rtl/include build/equiv/M26/rtl/units/erh_ingest.v rtl/common/erh_fifo.v --top erh_ingest
prep -top erh_ingest
memory_map
opt_clean

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc yices
