# Equivalence of the netlists, included by the top Makefile after synth.mk

EQ_TOOL ?= eqcheck
EQ_DIR ?= $(BUILD)/equiv
EQ_THREADS ?= 3
EQ_BUDGET ?= 3600
EQ_GOLDEN_X ?= free
SIGNOFF_SYNTH_DIR ?= $(BUILD)/equiv/synth
EQ_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
EQ_IGNORED_CELLS ?= TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R DECAPx1_ASAP7_75t_R \
    DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R DECAPx10_ASAP7_75t_R

# A routed netlist, its module and the parameters it was built with
EQ_NETLIST ?=
EQ_TOP ?=
EQ_PARAMS ?=
EQ_NAME ?= $(subst $(space),-,$(strip routed $(EQ_TOP) $(subst =,,$(EQ_PARAMS))))

# The flow leaves each run's routed netlist here
PNR_DIR ?= $(BUILD)/pnr

comma := ,
empty :=
space := $(empty) $(empty)
eq_list = [$(subst $(space),$(comma) ,$(foreach item,$(1),'$(item)'))]

# Prove one netlist against the RTL: name, top, parameters, netlist, stages folder (may be empty).
# The checker refuses inputs in its working folder, so they go one folder below it.
define eq_prove
	@test -f "$(4)" || { echo "equiv: no netlist '$(4)'"; exit 1; }
	@rm -rf $(EQ_DIR)/$(1) && mkdir -p $(EQ_DIR)/$(1)/in
	@echo "equiv: $(1), writing the reference of $(2) $(3)"
	@$(SYNTH_TOOL) ref --top $(2) $(foreach library,$(EQ_LIBS),--lib $(library)) -DCPO_ASAP7 \
	    $(foreach parameter,$(3),-G $(parameter)) -f $(RTL_F) -o $(EQ_DIR)/$(1)/in/ref.v \
	    --findings $(EQ_DIR)/$(1)/in/findings.txt > $(EQ_DIR)/$(1)/ref.log 2>&1 || \
	    { tail -20 $(EQ_DIR)/$(1)/ref.log; echo "equiv: $(1), the reference was not written"; exit 1; }
	@grep -v '^\(wire\|file\|module\|memory\|box\) ' $(EQ_DIR)/$(1)/in/findings.txt | \
	    sed 's/^/equiv: $(1), reference finding: /' || true
	@cp $(4) $(EQ_DIR)/$(1)/in/net.v
	@$(if $(5),cp -r $(5) $(EQ_DIR)/$(1)/in/stages,true)
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(2)'"; \
	   echo "verilog_design2_top: '$(2)'"; \
	   echo "liberty_files: $(call eq_list,$(EQ_LIBS))"; \
	   echo "ignored_cells: $(call eq_list,$(EQ_IGNORED_CELLS))"; \
	   echo "mode: replace"; \
	   echo "golden_x: $(EQ_GOLDEN_X)"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   $(if $(5),echo "hints: ['in/stages']";) \
	   echo "threads: $(EQ_THREADS)"; \
	   echo "budget_wall_s: $(EQ_BUDGET)"; \
	   echo "report_json: report.json"; \
	   echo "log_file: eqcheck.log"; } > $(EQ_DIR)/$(1)/job.yaml
	@echo "equiv: $(1), proving $(notdir $(4)) with $(EQ_THREADS) threads for at most $(EQ_BUDGET) s, log in $(EQ_DIR)/$(1)/run.log"
	@cd $$(realpath $(EQ_DIR)/$(1)) && start=$$SECONDS; \
	$(EQ_TOOL) --config job.yaml > run.log 2>&1; status=$$?; \
	echo "$$status $$((SECONDS - start))" > status; \
	tail -5 run.log | sed 's/^/equiv: $(1): /'; \
	case $$status in \
	    0) echo "equiv: $(1) proved equivalent in $$((SECONDS - start)) s" ;; \
	    1) echo "equiv: $(1) is NOT equivalent"; exit 1 ;; \
	    2) echo "equiv: $(1) got no answer, which fails"; exit 1 ;; \
	    *) echo "equiv: $(1) did not run (exit $$status), which fails"; exit 1 ;; \
	esac
endef

.PHONY: equiv-synth equiv-routed equiv-pnr equiv-bist-synth

# Synthesize the full-size top with the stages that guide the proof
$(SIGNOFF_SYNTH_DIR)/$(SYNTH_TOP)/$(SYNTH_TOP).v: $(shell grep -v '^[-+]' $(RTL_F) 2>/dev/null) \
        $(wildcard rtl/*.vh) $(SYNTH_SDC)
	$(MAKE) --no-print-directory synth-$(SYNTH_TOP) SYNTH_DIR=$(SIGNOFF_SYNTH_DIR) \
	    SYNTH_STAGES=$(SIGNOFF_SYNTH_DIR)/$(SYNTH_TOP)/stages

equiv-synth: $(SIGNOFF_SYNTH_DIR)/$(SYNTH_TOP)/$(SYNTH_TOP).v
	$(call eq_prove,synth-$(SYNTH_TOP),$(SYNTH_TOP),$(SYNTH_PARAMS_$(SYNTH_TOP)),$<,$(SIGNOFF_SYNTH_DIR)/$(SYNTH_TOP)/stages)

# One routed netlist, named by EQ_NETLIST, EQ_TOP and EQ_PARAMS
equiv-routed:
	@test -n "$(EQ_NETLIST)" -a -n "$(EQ_TOP)" || { echo "equiv: give EQ_NETLIST and EQ_TOP"; exit 1; }
	$(call eq_prove,$(EQ_NAME),$(EQ_TOP),$(EQ_PARAMS),$(EQ_NETLIST),)

# Prove every layout run, passing each its module and parameters so that they reach the run's
# own make. A run without a routed netlist is named and fails.
equiv-pnr:
	@test -n "$(PNR_RUNS)" || { echo "equiv: PNR_RUNS names no layout run"; exit 1; }
	@status=0; \
	$(foreach run,$(PNR_RUNS),$(MAKE) --no-print-directory equiv-pnr-$(run) \
	    PNR_TOP_$(run)=$(or $(PNR_TOP_$(run)),$(run)) PNR_PARAMS_$(run)='$(PNR_PARAMS_$(run))' || status=1;) \
	exit $$status

# Stages that the layout run's synthesis wrote, if any, guide the proof
equiv-pnr-%:
	$(call eq_prove,pnr-$*,$(or $(PNR_TOP_$*),$*),$(PNR_PARAMS_$*),$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v,$(wildcard $(PNR_DIR)/$*/synth/stages))

# The logic BIST controller has its own file list and no macros, in synthesis and in layout
BIST_SIGNOFF_NETLIST = $(SIGNOFF_SYNTH_DIR)/cpo_bist_top/cpo_bist_top.v

$(BIST_SIGNOFF_NETLIST): $(shell grep -v '^[-+]' $(BIST_RTL_F) 2>/dev/null) \
        $(wildcard rtl/cpo_bist*.vh) $(BIST_SYNTH_SDC)
	$(MAKE) --no-print-directory synth-bist SYNTH_DIR=$(SIGNOFF_SYNTH_DIR) \
	    SYNTH_STAGES=$(SIGNOFF_SYNTH_DIR)/cpo_bist_top/stages

equiv-bist-synth equiv-pnr-cpo_bist_top: RTL_F = $(BIST_RTL_F)
equiv-bist-synth equiv-pnr-cpo_bist_top: EQ_LIBS = $(SYNTH_CELL_LIBS)

equiv-bist-synth: $(BIST_SIGNOFF_NETLIST)
	$(call eq_prove,synth-cpo_bist_top,cpo_bist_top,,$<,$(SIGNOFF_SYNTH_DIR)/cpo_bist_top/stages)
