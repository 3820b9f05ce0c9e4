# compared at erh_detect_corr, the only reader of det_corr_cand_s5
# Both designs start from their reset state (sim -w). Reset is held over the one simulated clock
# (-rstlen 2), because a release before that edge leaves det_corr_stage[1] undefined.
# det_corr_cand_s5 and det_corr_stage are left unmatched, so every partition that reads the
# candidate flag carries the whole stage shift register from its reset value. With the stage bits
# as free partition inputs the flag could be read before its first load.
[gold]
read_slang -I rtl/include rtl/units/erh_detect_corr.v --top erh_detect_corr
prep -top erh_detect_corr
opt_clean
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w erh_detect_corr
select -set registers t:$*dff* %x:+[Q] t:$*dff* %d
rename -hide w:* @registers %d x:* %d

[gate]
read_slang -I rtl/include build/equiv/M16/rtl/units/erh_detect_corr.v --top erh_detect_corr
prep -top erh_detect_corr
opt_clean
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w erh_detect_corr
select -set registers t:$*dff* %x:+[Q] t:$*dff* %d
rename -hide w:* @registers %d x:* %d

[match erh_detect_corr]
gold-nomatch *det_corr_cand_s5
gold-nomatch *det_corr_stage
gate-nomatch *det_corr_cand_s5
gate-nomatch *det_corr_stage

[strategy sat]
use sat
depth 5

# the partitions that carry the stage register need more than five clocks of induction
[strategy pdr]
use sby
engine abc pdr
