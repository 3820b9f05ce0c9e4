# tool commands, kept here so the rest of the flow names no tool

SIM_TOOL := poppy
ELAB_TOOL := gatesyn
SYNTH_TOOL := gatesyn
PNR_TOOL := laypnr
EQUIV_TOOL := eqcheck

# simulation of one test: {filelist} {top} {seed} {args} {build} are filled in by dv/run_tests.py
export ERH_SIM_CMD := poppy sim --timescale 1ns/1ps -f {filelist} --top {top} --seed {seed} {args}
export ERH_PARAM_FMT := -G {name}={value}

# synthesis lint of the whole design: latches, loops, undriven and multiply driven nets are refused
ELAB_CMD = gatesyn lint --top erh_top --rules chip --no-latches --blackbox erh_clkgate \
	--ours rtl/macros/fakeram7_256x32.v --ours rtl/macros/fakeram7_2048x39.v \
	--ours rtl/macros/fakeram_256x64.v --ours rtl/macros/fakeregfile_128x64.v \
	--empty-blackboxes -f rtl/erh_top.f $(1)

tools-check:
	@for t in $(SIM_TOOL) $(ELAB_TOOL) verilator slang python3; do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# synthesis at the slow corner; macros' libraries come last because the first library sets the time unit
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/fakeram7_256x32.lib $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib \
	$(ASAP7_LIB_DIR)/fakeram_256x64.lib $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib

# $(1) top, $(2) sdc, $(3) output folder, $(4) parameters as NAME=VALUE, $(5) margin in ps (0 for none)
# the script writes the netlist, cell usage, results, the worst endpoints and the full paths
# of those under 280 ps into $(3)
SYNTH_THREADS ?= 4
SYNTH_CMD = gatesyn tools/synth.tcl -top $(1) -sdc $(2) -out $(3) -f rtl/erh_top.f \
	-D ERH_ASAP7_CELLS -threads $(SYNTH_THREADS) $(foreach l,$(ASAP7_SLOW_LIBS),-lib $(l)) \
	$(foreach p,$(4),-G $(p)) -margin $(if $(5),$(5),0)

# result and relaxed-clock notes of a synthesis log
SYNTH_SUMMARY = grep -E "FLOW-040|FLOW-042" $(1)
