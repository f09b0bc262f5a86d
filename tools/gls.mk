# Simulation of the synthesized netlist, included by the top Makefile after equiv.mk

GLS_DIR ?= $(BUILD)/gls
GLS_TEST ?= rollback_recover
GLS_SEED ?= 1
SIGNOFF_SYNTH_DIR ?= $(BUILD)/equiv/synth
GLS_NETLIST ?= $(SIGNOFF_SYNTH_DIR)/$(SYNTH_TOP)/$(SYNTH_TOP).v

# The logic BIST controller's netlist and test
GLS_BIST_TEST ?= pulses2
GLS_BIST_NETLIST ?= $(SIGNOFF_SYNTH_DIR)/cpo_bist_top/cpo_bist_top.v

# The kit's cell models, without timing; the macros come from dv/models
GLS_CELL_DIR ?= $(ASAP7_PLATFORM)/verilog/stdcell
GLS_CELL_MODELS = $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GLS_CELL_DIR)/empty.v

GLS_SIM = $(SIM_TOOL) sim -nospecify --timescale 1ns/10ps \
    $(foreach model,$(GLS_CELL_MODELS),-v $(model))

.PHONY: gls-top gls-reset gls-bist gls-bist-reset

$(GLS_DIR):
	mkdir -p $(GLS_DIR)

# Run one top-level test on the netlist
gls-top: $(SIGNOFF_SYNTH_DIR)/$(SYNTH_TOP)/$(SYNTH_TOP).v | $(GLS_DIR)
	@test -d $(GLS_CELL_DIR) || { echo "gls: no cell models in '$(GLS_CELL_DIR)'"; exit 1; }
	@echo "gls: $(GLS_TEST) seed $(GLS_SEED) on $(GLS_NETLIST), log in $(GLS_DIR)/$(GLS_TEST).log"
	@set -o pipefail; start=$$SECONDS; \
	$(GLS_SIM) --cache $(GLS_DIR)/cache-top -f dv/gls/gls_top.f $(GLS_NETLIST) --top tb_top \
	    --seed $(GLS_SEED) +TEST=$(GLS_TEST) +SEED=$(GLS_SEED) 2>&1 | tee $(GLS_DIR)/$(GLS_TEST).log; \
	status=$$?; echo "gls: $(GLS_TEST) ran for $$((SECONDS - start)) s"; \
	grep -q '^PASS $(GLS_TEST)$$' $(GLS_DIR)/$(GLS_TEST).log && [ $$status -eq 0 ] || \
	    { echo "gls: $(GLS_TEST) failed on the netlist"; exit 1; }
	@echo "gls: $(GLS_TEST) passed on the netlist"

# Reset the netlist from unknown state and name every control output left unknown
gls-reset: $(SIGNOFF_SYNTH_DIR)/$(SYNTH_TOP)/$(SYNTH_TOP).v | $(GLS_DIR)
	@test -d $(GLS_CELL_DIR) || { echo "gls: no cell models in '$(GLS_CELL_DIR)'"; exit 1; }
	@echo "gls: reset from X on $(GLS_NETLIST), log in $(GLS_DIR)/reset.log"
	@set -o pipefail; start=$$SECONDS; \
	$(GLS_SIM) --cache $(GLS_DIR)/cache-reset -f dv/gls/gls_reset.f $(GLS_NETLIST) --top gls_reset \
	    2>&1 | tee $(GLS_DIR)/reset.log; status=$$?; echo "gls: reset check ran for $$((SECONDS - start)) s"; \
	grep -q '^PASS gls_reset$$' $(GLS_DIR)/reset.log && [ $$status -eq 0 ] || \
	    { echo "gls: the netlist left reset with unknown or wrong control outputs"; exit 1; }
	@echo "gls: every control output is known after reset"

# Run one logic BIST test on the controller's netlist
gls-bist: $(SIGNOFF_SYNTH_DIR)/cpo_bist_top/cpo_bist_top.v | $(GLS_DIR)
	@test -d $(GLS_CELL_DIR) || { echo "gls: no cell models in '$(GLS_CELL_DIR)'"; exit 1; }
	@test -f "$(GLS_BIST_NETLIST)" || { echo "gls: no netlist '$(GLS_BIST_NETLIST)'"; exit 1; }
	@echo "gls: $(GLS_BIST_TEST) seed $(GLS_SEED) on $(GLS_BIST_NETLIST), log in $(GLS_DIR)/bist-$(GLS_BIST_TEST).log"
	@set -o pipefail; start=$$SECONDS; \
	$(GLS_SIM) --cache $(GLS_DIR)/cache-bist -f dv/gls/gls_bist.f $(GLS_BIST_NETLIST) --top tb_bist \
	    --seed $(GLS_SEED) +TEST=$(GLS_BIST_TEST) +SEED=$(GLS_SEED) 2>&1 | tee $(GLS_DIR)/bist-$(GLS_BIST_TEST).log; \
	status=$$?; echo "gls: $(GLS_BIST_TEST) ran for $$((SECONDS - start)) s"; \
	grep -q '^PASS $(GLS_BIST_TEST)$$' $(GLS_DIR)/bist-$(GLS_BIST_TEST).log && [ $$status -eq 0 ] || \
	    { echo "gls: $(GLS_BIST_TEST) failed on the netlist"; exit 1; }
	@echo "gls: $(GLS_BIST_TEST) passed on the netlist"

# Reset the controller's netlist from unknown state and name every control output left unknown
gls-bist-reset: $(SIGNOFF_SYNTH_DIR)/cpo_bist_top/cpo_bist_top.v | $(GLS_DIR)
	@test -d $(GLS_CELL_DIR) || { echo "gls: no cell models in '$(GLS_CELL_DIR)'"; exit 1; }
	@test -f "$(GLS_BIST_NETLIST)" || { echo "gls: no netlist '$(GLS_BIST_NETLIST)'"; exit 1; }
	@echo "gls: reset from X on $(GLS_BIST_NETLIST), log in $(GLS_DIR)/bist-reset.log"
	@set -o pipefail; start=$$SECONDS; \
	$(GLS_SIM) --cache $(GLS_DIR)/cache-bist-reset -f dv/gls/gls_bist_reset.f $(GLS_BIST_NETLIST) \
	    --top gls_bist_reset 2>&1 | tee $(GLS_DIR)/bist-reset.log; status=$$?; \
	echo "gls: reset check ran for $$((SECONDS - start)) s"; \
	grep -q '^PASS gls_bist_reset$$' $(GLS_DIR)/bist-reset.log && [ $$status -eq 0 ] || \
	    { echo "gls: the netlist left reset with unknown or wrong control outputs"; exit 1; }
	@echo "gls: every control output is known after reset"
