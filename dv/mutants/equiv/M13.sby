# the faulty copy is made by prove.sh, with its modules renamed so that both designs load together
[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 20

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -I include erh_llrbuf_depunct.v erh_llrbuf.v mutant/erh_llrbuf_depunct.v mutant/erh_llrbuf.v ram_cut.v M13_miter.sv --top erh_llrbuf_miter
prep -flatten -top erh_llrbuf_miter

# The front end drops the anyseq attribute of the memory cut, so its undriven read value is made
# free here. It would read as zero otherwise.
setundef -undriven -anyseq
prove: chformal -cover -remove
memory_map
opt -keepdc -fast
prove: techmap
prove: opt -fast
setundef -zero

[files]
include rtl/include
rtl/units/erh_llrbuf_depunct.v
rtl/units/erh_llrbuf.v
mutant/erh_llrbuf_depunct.v build/equiv/M13/rtl/units/erh_llrbuf_depunct.v
mutant/erh_llrbuf.v build/equiv/M13/rtl/units/erh_llrbuf.v
dv/mutants/equiv/ram_cut.v
dv/mutants/equiv/M13_miter.sv
