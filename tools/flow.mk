# tool commands, kept here so the rest of the flow names no tool

SIM_TOOL := poppy
ELAB_TOOL := gatesyn
SYNTH_TOOL := gatesyn
PNR_TOOL := laypnr
EQUIV_TOOL := eqcheck

# simulation of one test: {filelist} {top} {seed} {args} {build} are filled in by dv/run_tests.py
export ERH_SIM_CMD := poppy sim --timescale 1ns/1ps -f {filelist} --top {top} --seed {seed} {args}
export ERH_PARAM_FMT := -G {name}={value}

# failure lines of the simulator, and its exit status after $error or a failed assertion
# (a null handle or a compile fault is printed as file, line and "error:")
export ERH_SIM_FAILURE := ^(ERROR|FATAL): |^[^ ]+:[0-9]+: error:
export ERH_SIM_FAIL_STATUS := 1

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

# The routed netlist is proven in two steps. The synthesized netlist is compared with
# the reference with registers free (mode replace), because the reference keeps
# registers that synthesis merges or drops; a pass still needs every output equal for
# each power-up state of the netlist. The routed netlist is then compared with the
# synthesized one register by register (mode strict), since layout only buffers,
# resizes and rewires. A single job from the reference to the routed netlist left
# erh_snr_calc undecided, where each of the two steps decides in about a minute.
# $(1) top, $(2) run folder, $(3) libraries of hard blocks
PNR_EQUIV_WALL_S ?= 7200
PNR_EQUIV_JOB = printf '%s\n' "input_paths:" "  - $(2)" "  - $(3)" \
	"verilog_design1_top: '$(1)'" "verilog_design2_top: '$(1)'" \
	"liberty_files: [$(call PNR_EQUIV_LIBS,$(4))]" $(5) \
	"clock: ['clk']" "threads: $(PNR_CORES)" "budget_wall_s: $(PNR_EQUIV_WALL_S)"

define PNR_EQUIV_CMD
cp $(2)/$(1).v $(2)/eq/in/synth.v && \
$(call PNR_EQUIV_JOB,$(1),['in/ref.v'$(comma) 'in/ref.v.boxes'],['in/synth.v'$(comma) 'in/ref.v.boxes'],$(3),\
	"mode: replace" "golden_x: free" "coarse_cells: true" "hints: ['in/stages']" "report_json: 'synth.json'") \
	> $(2)/eq/synth.yaml && \
$(call PNR_EQUIV_JOB,$(1),['in/synth.v'],['in/routed.v'],$(3),"mode: strict" "report_json: 'routed.json'") \
	> $(2)/eq/routed.yaml && \
(cd $(2)/eq && echo "synthesized netlist against the RTL" > equiv.log && \
	eqcheck --config synth.yaml >> equiv.log 2>&1 && \
	echo "routed netlist against the synthesized one" >> equiv.log && \
	eqcheck --config routed.yaml >> equiv.log 2>&1)
endef

empty :=
space := $(empty) $(empty)
comma := ,
PNR_EQUIV_LIBS = $(subst $(space),$(comma)$(space),$(foreach l,$(ASAP7_SLOW_LIBS) $(1),'$(abspath $(l))'))

# synthesis for the gate-level runs, as for layout but without the stages of the equivalence check
# $(1) top, $(2) output folder, $(3) parameters as NAME=VALUE
GATE_THREADS ?= 4
GATE_SYNTH_CMD = gatesyn --top $(1) $(foreach l,$(ASAP7_SLOW_LIBS),--lib $(l)) --threads $(GATE_THREADS) \
	$(foreach d,$(PNR_DONT_USE),--dont-use '$(d)') --sdc syn/erh_top.sdc --same-polarity -D ERH_ASAP7_CELLS \
	$(foreach p,$(3),-G $(p)) -o $(2)/$(1).v --stat $(2)/$(1).stat -f rtl/erh_top.f

# gate-level simulation of a synthesized netlist with the ASAP7 cell models, timing checks off
# $(1) file lists, $(2) top, $(3) plusargs
ASAP7_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM_CMD = poppy sim --timescale 1ns/1ps -nospecify $(foreach f,$(1),-f $(f)) --top $(2) --seed 1 $(3)
