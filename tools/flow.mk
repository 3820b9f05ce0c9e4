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

# layout runs: synthesis for the router, the stock flow on laypnr, and the equivalence job
PNR_EXE := $(shell command -v laypnr)
PNR_CORES ?= 3
PNR_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF*

# $(1) top, $(2) run folder, $(3) parameters as NAME=VALUE, $(4) hard block modules, $(5) their libraries
PNR_SYNTH_CMD = gatesyn --top $(1) $(foreach l,$(ASAP7_SLOW_LIBS) $(5),--lib $(l)) --threads $(PNR_CORES) \
	$(foreach d,$(PNR_DONT_USE),--dont-use '$(d)') --sdc syn/erh_top.sdc --same-polarity -D ERH_ASAP7_CELLS \
	$(foreach p,$(3),-G $(p)) $(foreach m,$(4),--blackbox $(m)) \
	--stages $(2)/eq/in/stages -o $(2)/$(1).v --stat $(2)/$(1).stat -f rtl/erh_top.f

PNR_REF_CMD = gatesyn ref --top $(1) $(foreach l,$(ASAP7_SLOW_LIBS) $(5),--lib $(l)) -D ERH_ASAP7_CELLS \
	$(foreach p,$(3),-G $(p)) $(foreach m,$(4),--blackbox $(m)) \
	-o $(2)/eq/in/ref.v --findings $(2)/eq/in/ref.found -f rtl/erh_top.f

# $(1) run name, $(2) top, $(3) flow settings as NAME=VALUE, $(4) goals of the flow
PNR_FLOW_CMD = MAKEFLAGS= $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	DESIGN_NAME=$(2) FLOW_VARIANT=$(1) WORK_HOME=$(CURDIR)/build/pnr/flow \
	SYNTH_NETLIST_FILES=$(CURDIR)/build/pnr/$(1)/$(2).v OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) $(3) $(4)

# The routed netlist is compared with registers free (mode replace), because the
# reference keeps registers that synthesis merges or drops; a pass still needs
# every output equal for each power-up state of the netlist.
# $(1) top, $(2) run folder, $(3) libraries of hard blocks
define PNR_EQUIV_CMD
printf '%s\n' "input_paths:" "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/routed.v', 'in/ref.v.boxes']" \
	"verilog_design1_top: '$(1)'" "verilog_design2_top: '$(1)'" \
	"liberty_files: [$(call PNR_EQUIV_LIBS,$(3))]" \
	"mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['clk']" "hints: ['in/stages']" \
	"budget_wall_s: 1200" "report_json: 'report.json'" > $(2)/eq/job.yaml
(cd $(2)/eq && eqcheck --config job.yaml > equiv.log 2>&1)
endef

empty :=
space := $(empty) $(empty)
comma := ,
PNR_EQUIV_LIBS = $(subst $(space),$(comma)$(space),$(foreach l,$(ASAP7_SLOW_LIBS) $(1),'$(abspath $(l))'))

# gate-level simulation of a synthesized netlist with the ASAP7 cell models, timing checks off
# $(1) file lists, $(2) top, $(3) plusargs
ASAP7_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM_CMD = poppy sim --timescale 1ns/1ps -nospecify $(foreach f,$(1),-f $(f)) --top $(2) --seed 1 $(3)
