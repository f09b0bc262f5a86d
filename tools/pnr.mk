# Layout under OpenROAD-flow-scripts, included by the top Makefile

PNR_TOOL ?= laypnr
PNR_DIR ?= $(BUILD)/pnr
PNR_CORES ?= 4
PNR_CONFIG ?= syn/asap7/config.mk
PNR_TARGET ?= finish

include syn/asap7/units.mk

.PHONY: pnr pnr-report

# Lay out every run in turn, then sum them up. A failed run does not stop the others, and the
# report fails on its missing figures.
pnr: | $(BUILD)
	@status=0; for run in $(PNR_RUNS); do \
	    $(MAKE) --no-print-directory pnr-$$run || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-report:
	python3 syn/pnr_report.py --folder $(PNR_DIR) $(PNR_RUNS)

# Synthesize one run with its parameters, keeping the stages that guide the proof of its routed
# netlist, then hand the netlist and the constraints to the flow in place of its own synthesis.
pnr-%: | $(BUILD)
	@test -x "$$(command -v $(PNR_TOOL))" || { echo "pnr: $(PNR_TOOL) is missing"; exit 1; }
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME does not name OpenROAD-flow-scripts"; exit 1; }
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/results/asap7/$*/base
	@echo "pnr: $* ($(or $(PNR_TOP_$*),$*) $(PNR_PARAMS_$*)), synthesis log in $(PNR_DIR)/$*/synth/synth.log"
	@set -o pipefail; start=$$SECONDS; \
	CPO_PRE_LAYOUT=1 TMPDIR=/tmp $(SYNTH_TOOL) tools/synth.tcl -top $(or $(PNR_TOP_$*),$*) \
	    -out $(PNR_DIR)/$*/synth $(SYNTH_ARGS) \
	    $(foreach parameter,$(PNR_PARAMS_$*),-param $(parameter)) -stages $(PNR_DIR)/$*/synth/stages \
	    > $(PNR_DIR)/$*/synth/synth.log 2>&1 || { tail -20 $(PNR_DIR)/$*/synth/synth.log; exit 1; }; \
	echo "pnr: $* synthesized in $$((SECONDS - start)) s"
	@if grep -n 'FLOW-042\|\[SDC-[0-9]*\]' $(PNR_DIR)/$*/synth/synth.log; then \
	    echo "pnr: $* was synthesized against a relaxed clock or a constraint was dropped"; exit 1; fi
	@cp $(PNR_DIR)/$*/synth/$(or $(PNR_TOP_$*),$*).v $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.v
	@cp $(SYNTH_SDC) $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.sdc
	@echo "pnr: $* in the router with $(PNR_CORES) cores, log in $(PNR_DIR)/$*/flow.log"
	@set -o pipefail; start=$$SECONDS; results=$(abspath $(PNR_DIR)/$*/results/asap7/$*/base); \
	env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NICKNAME=$* WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	    OPENROAD_EXE=$$(command -v $(PNR_TOOL)) NUM_CORES=$(PNR_CORES) \
	    SYNTH_NETLIST_FILES=$$results/1_2_yosys.v \
	    -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc $(PNR_TARGET) \
	    > $(PNR_DIR)/$*/flow.log 2>&1; status=$$?; \
	echo "$$((SECONDS - start))" > $(PNR_DIR)/$*/wall_seconds; \
	echo "pnr: $* left the flow with status $$status after $$((SECONDS - start)) s"; \
	if [ $$status -ne 0 ]; then tail -30 $(PNR_DIR)/$*/flow.log; exit 1; fi
	@python3 syn/pnr_report.py --folder $(PNR_DIR) $*
