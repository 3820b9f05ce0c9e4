# tool commands, kept here so the rest of the flow names no tool

SIM_TOOL := poppy
ELAB_TOOL := gatesyn
SYNTH_TOOL := gatesyn
PNR_TOOL := laypnr
EQUIV_TOOL := eqcheck

# simulation of one test: {filelist} {top} {seed} {args} {build} are filled in by dv/run_tests.py
export ERH_SIM_CMD := poppy sim -f {filelist} --top {top} --seed {seed} {args}
export ERH_PARAM_FMT := -G {name}={value}

# synthesis lint of the whole design: latches, loops, undriven and multiply driven nets are refused
ELAB_CMD = gatesyn lint --top erh_top --rules chip --no-latches --blackbox erh_clkgate \
	--ours rtl/macros/fakeram7_256x32.v --ours rtl/macros/fakeram7_2048x39.v \
	--ours rtl/macros/fakeram_256x64.v --ours rtl/macros/fakeregfile_128x64.v \
	--empty-blackboxes -f rtl/erh_top.f $(1)

tools-check:
	@for t in $(SIM_TOOL) $(ELAB_TOOL) verilator slang python3; do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done
