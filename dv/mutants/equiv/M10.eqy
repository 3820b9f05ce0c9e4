# the extra lane reads and writes past its vectors, which the simulator and synthesis drop
[gold]
read_slang -I rtl/include -Wno-index-oob -Wno-range-oob rtl/units/erh_qpp.v --top erh_qpp
prep -top erh_qpp
memory_map
opt_clean

[gate]
read_slang -I rtl/include -Wno-index-oob -Wno-range-oob build/equiv/M10/rtl/units/erh_qpp.v --top erh_qpp
prep -top erh_qpp
memory_map
opt_clean

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc yices
