[tasks]
safety
progress
reach

[options]
safety: mode prove
progress: mode prove
reach: mode cover
safety: depth 20
progress: depth 60
reach: depth 40

[engines]
safety: abc pdr
progress: abc pdr
reach: smtbmc yices

[script]
safety: read_slang -I include -G FAIR=0 erh_llrbuf_depunct.v erh_llrbuf.v erh_ram_flops.v erh_ram_1rw.v erh_llrbuf_formal.sv --top erh_llrbuf_formal
progress: read_slang -I include -G FAIR=1 erh_llrbuf_depunct.v erh_llrbuf.v erh_ram_flops.v erh_ram_1rw.v erh_llrbuf_formal.sv --top erh_llrbuf_formal
reach: read_slang -I include -G FAIR=1 erh_llrbuf_depunct.v erh_llrbuf.v erh_ram_flops.v erh_ram_1rw.v erh_llrbuf_formal.sv --top erh_llrbuf_formal
prep -top erh_llrbuf_formal
flatten
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
include ../rtl/include
../rtl/units/erh_llrbuf_depunct.v
../rtl/units/erh_llrbuf.v
../rtl/common/erh_ram_flops.v
../rtl/common/erh_ram_1rw.v
erh_llrbuf_formal.sv
