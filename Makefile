# Erhu-DEMOD build and test entry points

include tools/flow.mk

BUILDS := default engines2 engines4 maxk2048 llr5 llr7
PARAMS_default := ENGINES=8 MAX_K=6144 LLR_WIDTH=6
PARAMS_engines2 := ENGINES=2 MAX_K=6144 LLR_WIDTH=6
PARAMS_engines4 := ENGINES=4 MAX_K=6144 LLR_WIDTH=6
PARAMS_maxk2048 := ENGINES=8 MAX_K=2048 LLR_WIDTH=6
PARAMS_llr5 := ENGINES=8 MAX_K=6144 LLR_WIDTH=5
PARAMS_llr7 := ENGINES=8 MAX_K=6144 LLR_WIDTH=7

TIERS ?= unit top
ONLY ?=
SEED ?= 1
JOBS ?=
# the model's packages live in a virtual environment in the build folder, and its python3
# comes first on PATH, so recipes and the commands of dv/tests.list run the same interpreter
VENV := build/venv
VENV_READY := $(VENV)/installed
export PATH := $(CURDIR)/$(VENV)/bin:$(PATH)
PYTHON := python3

.PHONY: all venv ci accuracy false-alarms sync-study fade-study dc-study dc-loss frontend-loss frontend-points short-study snr-study erase-decode lint test elab tables long mutants formal equiv coverage synth synth-margin pnr pnr-runs pnr-run gate clean tools-check

all: lint test elab

venv: $(VENV_READY)

$(VENV_READY): model/requirements.txt
	@rm -rf $(VENV)
	python3 -m venv $(VENV)
	$(VENV)/bin/python3 -m pip install --quiet --disable-pip-version-check -r model/requirements.txt
	@touch $@

tools-check tables coverage accuracy false-alarms snr-study erase-decode dc-loss sync-study fade-study short-study \
frontend-loss frontend-points dc-study traffic-thresholds fade-points: $(VENV_READY)

lint: tools-check
	@set -e; for b in $(BUILDS); do \
	  case $$b in \
	    default) p="$(PARAMS_default)";; engines2) p="$(PARAMS_engines2)";; \
	    engines4) p="$(PARAMS_engines4)";; maxk2048) p="$(PARAMS_maxk2048)";; \
	    llr5) p="$(PARAMS_llr5)";; llr7) p="$(PARAMS_llr7)";; esac; \
	  echo "lint $$b: $$p"; \
	  verilator --lint-only -Wall -f rtl/erh_top.f -f rtl/macros.f --top-module erh_top \
	    $$(for x in $$p; do echo -G$$x; done); \
	  slang --quiet -f rtl/erh_top.f -f rtl/macros.f --top erh_top \
	    $$(for x in $$p; do echo -G $$x; done); \
	done; echo "lint clean on $(words $(BUILDS)) builds"

tables:
	$(PYTHON) model/gen_tables.py --check
	$(PYTHON) model/test_model.py

test: tools-check tables
	$(PYTHON) dv/run_tests.py --tiers "$(TIERS)" --seed $(SEED) $(if $(ONLY),--only "$(ONLY)") $(if $(JOBS),--jobs $(JOBS))

long:
	$(MAKE) test TIERS=long

MUTANTS ?=
mutants: tools-check
	$(PYTHON) dv/mutants/run.py $(if $(MUTANTS),--only "$(MUTANTS)")

FORMAL_JOBS := llrbuf_own:safety llrbuf_own:progress llrbuf_own:reach plan_order:order plan_order:reach

formal:
	@mkdir -p build/formal
	@set -e; for job in $(FORMAL_JOBS); do \
	  file=$${job%%:*}; task=$${job##*:}; \
	  if (cd formal && sby -f -d ../build/formal/$${file}_$$task $$file.sby $$task \
	      > ../build/formal/$${file}_$$task.log 2>&1); then \
	    echo "formal $$file $$task: pass"; \
	  else \
	    tail -n 20 build/formal/$${file}_$$task.log; \
	    echo "formal $$file $$task: did not pass"; exit 1; \
	  fi; \
	done

equiv:
	dv/mutants/equiv/run_proved.sh

COVERAGE_ARGS ?=
coverage: tables
	$(PYTHON) dv/coverage.py --tiers "$(TIERS)" $(if $(ONLY),--only "$(ONLY)") $(COVERAGE_ARGS)

elab: tools-check
	@mkdir -p build/elab
	$(call ELAB_CMD,) > build/elab/elab.log 2>&1 || { cat build/elab/elab.log; exit 1; }
	@tail -n 5 build/elab/elab.log
	@echo "elab clean"

# decoder accuracy against floating-point log-MAP, outside continuous integration
ACCURACY_ARGS ?=
accuracy:
	$(PYTHON) model/accuracy.py $(ACCURACY_ARGS)

# noise-only false alarms of the bit-exact detector model with the running floor, outside continuous integration
FALSE_ALARMS_ARGS ?=
false-alarms:
	$(PYTHON) -m model.erh_model.detect alarms $(FALSE_ALARMS_ARGS)

# float study of the low-end Es/N0 estimators and the fade tests, outside continuous integration
SNR_STUDY_ARGS ?=
snr-study:
	$(PYTHON) -m model.erh_model.snr_study $(SNR_STUDY_ARGS)

# blocks of the bit-exact model decoded with the fade erasure on and off, outside continuous integration
ERASE_DECODE_ARGS ?=
erase-decode:
	$(PYTHON) dv/unit/snr_demap/erase_decode.py $(ERASE_DECODE_ARGS)

# loss of a burst through the DC removal at every DC_CTRL.SHIFT, outside continuous integration
DC_LOSS_ARGS ?=
dc-loss:
	$(PYTHON) dv/unit/ingest/dc_loss.py $(DC_LOSS_ARGS)

# float and bit-exact studies of the frequency choice and its whole-turn slips, outside continuous integration
SYNC_STUDY_ARGS ?=
sync-study:
	$(PYTHON) -m model.erh_model.sync_study $(SYNC_STUDY_ARGS)

# decoding of bursts with a deep fade across a pilot block through the bit-exact model chain, outside continuous
# integration
FADE_STUDY_ARGS ?=
fade-study:
	$(PYTHON) -m model.erh_model.fade_study $(FADE_STUDY_ARGS)

# phase loss of bursts without pilots through the bit-exact model chain, against the true carrier and ideal
# symbols, outside continuous integration
SHORT_STUDY_ARGS ?=
short-study:
	$(PYTHON) -m model.erh_model.short_study $(SHORT_STUDY_ARGS)

# loss of the 8PSK and 16APSK MODCODs against ideal symbols at FER 1e-2 through the bit-exact model chain, outside
# continuous integration
FRONTEND_LOSS_ARGS ?=
frontend-loss:
	$(PYTHON) -m model.erh_model.frontend_loss $(FRONTEND_LOSS_ARGS)

# ideal FER 1e-2 points of the front-end loss tests, written into their testbench include
frontend-points:
	$(PYTHON) -m model.erh_model.frontend_loss --no-goal --include dv/top/erh_frontend_points.svh

# decoding of bursts behind a DC offset and each DC_CTRL.SHIFT through the bit-exact model chain, outside continuous
# integration
DC_STUDY_ARGS ?=
dc-study:
	$(PYTHON) -m model.erh_model.dc_study $(DC_STUDY_ARGS)

# decoding thresholds of the random traffic test at each LLR width, written into its testbench includes;
# 7 to 23 minutes a width on three cores, outside continuous integration
TRAFFIC_THRESHOLD_WIDTHS ?= 5 6 7
traffic-thresholds:
	@set -e; for width in $(TRAFFIC_THRESHOLD_WIDTHS); do \
	  $(PYTHON) model/traffic_thresholds.py --llr-width $$width --jobs 3; \
	done

# FER 1e-2 points of the fade flag, erasure and deep-fade goals, written into the deep-fade tests' include;
# FADE_POINTS_ARGS="--only 0:6144" measures some cases alone
FADE_POINTS_ARGS ?=
fade-points:
	$(PYTHON) dv/top/fade_points.py $(FADE_POINTS_ARGS)

# full-size synthesis at the slow corner, outside continuous integration
synth: tools-check
	@mkdir -p build/synth/default
	$(call SYNTH_CMD,erh_top,syn/erh_top.sdc,build/synth/default,$(PARAMS_default)) \
	  > build/synth/default/synth.log 2>&1 || { tail -n 20 build/synth/default/synth.log; exit 1; }
	@$(call SYNTH_SUMMARY,build/synth/default/synth.log)

# the same synthesis with every clock shortened by SYNTH_MARGIN, to list the paths that lack it
SYNTH_MARGIN ?= 280
synth-margin: tools-check
	@mkdir -p build/synth/margin
	$(call SYNTH_CMD,erh_top,syn/erh_top.sdc,build/synth/margin,$(PARAMS_default),$(SYNTH_MARGIN)) \
	  > build/synth/margin/synth.log 2>&1 || { tail -n 20 build/synth/margin/synth.log; exit 1; }
	@$(call SYNTH_SUMMARY,build/synth/margin/synth.log)

# layout runs of syn/runs.list, then the netlist checks; outside continuous integration
PNR_RUNS := $(shell awk '!/^\#/ && NF {print $$1}' syn/runs.list)
PNR_JOBS ?= 2
pnr_field = $(subst -,,$(subst $(comma), ,$(word $(2),$(shell awk '$$1 == "$(1)"' syn/runs.list))))
pnr_setting = $(patsubst $(2)=%,%,$(filter $(2)=%,$(call pnr_field,$(1),4)))
pnr_block_runs = $(subst +, ,$(call pnr_setting,$(1),HARD_BLOCK_RUNS))
pnr_block_tops = $(foreach b,$(call pnr_block_runs,$(1)),$(call pnr_field,$(b),2))
pnr_block_libs = $(foreach b,$(call pnr_block_runs,$(1)),build/pnr/flow/results/asap7/erh/$(b)/$(call pnr_field,$(b),2)_WC.lib)
pnr_goals = all $(if $(filter HARD_BLOCK=1,$(call pnr_field,$(1),4)),generate_abstract)

pnr: tools-check
	@mkdir -p build/pnr
	@status=0; \
	$(MAKE) -k -j$(PNR_JOBS) pnr-runs || status=1; \
	$(PYTHON) syn/pnr_report.py build/pnr $(PNR_RUNS) || status=1; \
	$(MAKE) gate || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr failed"; exit 1; fi; echo "pnr passed"

pnr-runs: $(foreach r,$(PNR_RUNS),build/pnr/$(r)/run.done)

# one run made again, the hard blocks it holds only where they are missing, and its summary line
pnr-run: tools-check
	@test -n "$(RUN)" && grep -q "^$(RUN) " syn/runs.list || { echo "usage: make pnr-run RUN=<run of syn/runs.list>"; exit 1; }
	@rm -f build/pnr/$(RUN)/run.done
	@status=0; \
	$(MAKE) build/pnr/$(RUN)/run.done || status=1; \
	$(PYTHON) syn/pnr_report.py build/pnr $(RUN) || status=1; \
	exit $$status

$(foreach r,$(PNR_RUNS),$(eval build/pnr/$(r)/run.done: $(foreach b,$(call pnr_block_runs,$(r)),build/pnr/$(b)/run.done)))

build/pnr/%/run.done:
	@rm -rf build/pnr/$* build/pnr/flow/*/asap7/erh/$*
	@mkdir -p build/pnr/$*/eq/in
	@echo "$$(git rev-parse --short=7 HEAD)$$(git status --porcelain -- rtl syn tools Makefile | grep -q . && echo -uncommitted)" \
	  > build/pnr/$*/commit
	@echo "pnr $*: synthesis"
	@$(call PNR_SYNTH_CMD,$(call pnr_field,$*,2),build/pnr/$*,$(call pnr_field,$*,3),$(call pnr_block_tops,$*),$(call pnr_block_libs,$*)) \
	  > build/pnr/$*/synth.log 2>&1 || { tail -n 20 build/pnr/$*/synth.log; exit 1; }
	@echo "pnr $*: layout"
	@$(call PNR_FLOW_CMD,$*,$(call pnr_field,$*,2),$(call pnr_field,$*,4),$(call pnr_goals,$*)) \
	  > build/pnr/$*/flow.log 2>&1 || { tail -n 20 build/pnr/$*/flow.log; exit 1; }
	@echo "pnr $*: equivalence of the routed netlist"
	@$(call PNR_REF_CMD,$(call pnr_field,$*,2),build/pnr/$*,$(call pnr_field,$*,3),$(call pnr_block_tops,$*),$(call pnr_block_libs,$*)) \
	  > build/pnr/$*/ref.log 2>&1 || { tail -n 20 build/pnr/$*/ref.log; exit 1; }
	@cp build/pnr/flow/results/asap7/erh/$*/6_final.v build/pnr/$*/eq/in/routed.v
	@$(call PNR_EQUIV_CMD,$(call pnr_field,$*,2),build/pnr/$*,$(call pnr_block_libs,$*)) \
	  && touch build/pnr/$*/equiv.pass || { tail -n 5 build/pnr/$*/eq/equiv.log; exit 1; }
	@touch $@

# the default build's synthesized netlist from an unknown state, then one decoded burst;
# synthesis is redone only when the RTL, the constraints or the tool commands change
GATE_TEST ?= decode_k1024
GATE_PARAMS := $(PARAMS_default)
GATE_RTL := rtl/erh_top.f $(shell grep -v '^+' rtl/erh_top.f) $(wildcard rtl/include/*.vh) \
	syn/erh_top.sdc tools/flow.mk

build/gate/erh_top_netlist.v: $(GATE_RTL)
	@rm -rf build/gate
	@mkdir -p build/gate
	@echo "gate: synthesis, $(GATE_PARAMS)"
	@start=$$(date +%s); \
	$(call GATE_SYNTH_CMD,erh_top,build/gate,$(GATE_PARAMS)) \
	  > build/gate/synth.log 2>&1 || { tail -n 20 build/gate/synth.log; exit 1; }; \
	echo "gate: synthesis took $$(( $$(date +%s) - start )) s"
	@sed 's/^module erh_top(/module erh_top_netlist(/' build/gate/erh_top.v > $@.tmp
	@grep -q '^module erh_top_netlist(' $@.tmp
	@mv $@.tmp $@

gate: tools-check build/gate/erh_top_netlist.v
	@printf '%s\n' build/gate/erh_top_netlist.v $(ASAP7_CELL_MODELS) > build/gate/netlist.f
	@rm -f build/gate/reset_x.log build/gate/$(GATE_TEST).log
	@echo "gate: reset from an unknown state and $(GATE_TEST), side by side"
	@start=$$(date +%s); status=0; \
	$(call GATE_SIM_CMD,build/gate/netlist.f dv/gate/tb_reset_x.f,tb_reset_x,) \
	  > build/gate/reset_x.log 2>&1 & reset=$$!; \
	$(call GATE_SIM_CMD,build/gate/netlist.f dv/gate/tb_erh_top_gate.f,tb_erh_top,+ERH_TEST=$(GATE_TEST)) \
	  > build/gate/$(GATE_TEST).log 2>&1 & decode=$$!; \
	wait $$reset && grep -q "TEST PASSED" build/gate/reset_x.log || status=1; \
	echo "gate: reset from an unknown state"; tail -n 3 build/gate/reset_x.log; \
	wait $$decode && grep -q "TEST PASSED" build/gate/$(GATE_TEST).log \
	  && ! grep -q "TEST FAILED" build/gate/$(GATE_TEST).log || status=1; \
	echo "gate: $(GATE_TEST)"; tail -n 3 build/gate/$(GATE_TEST).log; \
	echo "gate: simulations took $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then echo "gate: failed"; exit 1; fi; echo "gate: passed"

# every per-landing check; the proofs run beside the simulations because they use one core each
ci:
	$(MAKE) lint
	$(MAKE) elab
	@mkdir -p build
	@set -e; \
	$(MAKE) formal > build/ci-formal.log 2>&1 & formal=$$!; \
	$(MAKE) equiv > build/ci-equiv.log 2>&1 & equiv=$$!; \
	status=0; \
	$(MAKE) mutants || status=1; \
	$(MAKE) coverage || status=1; \
	$(MAKE) test || status=1; \
	wait $$formal || status=1; cat build/ci-formal.log; \
	wait $$equiv || status=1; cat build/ci-equiv.log; \
	if [ $$status -ne 0 ]; then echo "ci failed"; exit 1; fi; echo "ci passed"

clean:
	rm -rf build
