# default build (eight lanes), with the lane memories as flip-flops
# Both designs start from their reset state (sim -w). Only registers, memory words and ports are
# matched, which keeps the partition count down. The tail registers of the seven lanes below the
# last are left unmatched, so they are proven together with their readers, where the tied-low tail
# enable keeps the tail steps from running.
[gold]
read_slang -I rtl/include -G ENGINES=8 -G MAX_K=6144 -G LLR_WIDTH=6 rtl/units/erh_iter_engines.v rtl/units/erh_qpp_net.v rtl/units/erh_siso.v rtl/units/erh_siso_acs.v rtl/units/erh_siso_ext.v rtl/units/erh_siso_maxstar_corr.v rtl/units/erh_siso_terms.v rtl/common/erh_ram_flops.v rtl/common/erh_ram_1r1w.v rtl/macros/fakeregfile_128x64.v --top erh_iter_engines
prep -top erh_iter_engines
memory_map
opt_clean
sim -clock clk -clock siso_clk -resetn rst_n -rstlen 1 -n 1 -w erh_iter_engines
select -set registers t:$*dff* %x:+[Q] t:$*dff* %d
rename -hide w:* @registers %d x:* %d

[gate]
read_slang -I rtl/include -G ENGINES=8 -G MAX_K=6144 -G LLR_WIDTH=6 build/equiv/M32/rtl/units/erh_iter_engines.v rtl/units/erh_qpp_net.v rtl/units/erh_siso.v rtl/units/erh_siso_acs.v rtl/units/erh_siso_ext.v rtl/units/erh_siso_maxstar_corr.v rtl/units/erh_siso_terms.v rtl/common/erh_ram_flops.v rtl/common/erh_ram_1r1w.v rtl/macros/fakeregfile_128x64.v --top erh_iter_engines
prep -top erh_iter_engines
memory_map
opt_clean
sim -clock clk -clock siso_clk -resetn rst_n -rstlen 1 -n 1 -w erh_iter_engines
select -set registers t:$*dff* %x:+[Q] t:$*dff* %d
rename -hide w:* @registers %d x:* %d

[match erh_iter_engines]
gold-nomatch /g_engine\[[0-6]\]\..*tail.*/
gate-nomatch /g_engine\[[0-6]\]\..*tail.*/

[strategy sat]
use sat
depth 5

# the partitions with the unmatched tail registers need more than five clocks of induction
[strategy pdr]
use sby
engine abc pdr
