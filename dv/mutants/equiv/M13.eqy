# compared at erh_llrbuf, the only reader of dep_wr_addr, with the lane memories as black boxes
# Both designs start from their reset state (sim -w), because the two registers differ only there.
[gold]
read_slang --best-effort-hierarchy -I rtl/include -G ENGINES=2 -G MAX_K=256 -G LLR_WIDTH=5 rtl/units/erh_llrbuf_depunct.v rtl/units/erh_llrbuf.v rtl/common/erh_ram_1rw.v --top erh_llrbuf
hierarchy -top erh_llrbuf
setattr -mod -set keep_hierarchy 1 erh_ram_1rw*
flatten
prep -top erh_llrbuf
memory_map erh_llrbuf
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w erh_llrbuf
blackbox erh_ram_1rw*

[gate]
read_slang --best-effort-hierarchy -I rtl/include -G ENGINES=2 -G MAX_K=256 -G LLR_WIDTH=5 build/equiv/M13/rtl/units/erh_llrbuf_depunct.v build/equiv/M13/rtl/units/erh_llrbuf.v rtl/common/erh_ram_1rw.v --top erh_llrbuf
hierarchy -top erh_llrbuf
setattr -mod -set keep_hierarchy 1 erh_ram_1rw*
flatten
prep -top erh_llrbuf
memory_map erh_llrbuf
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w erh_llrbuf
blackbox erh_ram_1rw*

[match erh_llrbuf]
gold-nomatch *dep_wr_addr
gold-nomatch *dep_wr_valid
gate-nomatch *dep_wr_addr
gate-nomatch *dep_wr_valid

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc yices
