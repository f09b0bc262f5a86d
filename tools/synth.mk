# Synthesis and timing, included by the top Makefile

SYNTH_TOOL ?= gatesyn
BUILD ?= build
RTL_F ?= rtl/cpo_top.f
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_THREADS ?= $(or $(JOBS),1)
SYNTH_TOP ?= cpo_top
SYNTH_SDC ?= syn/cpo_top.sdc
SYNTH_EFFORT ?= medium
# Give a folder to write the inner stages that guide the equivalence checker
SYNTH_STAGES ?=
SYNTH_UNITS ?= cpo_regs cpo_seq cpo_align cpo_rep cpo_cmp cpo_axi_mux cpo_gate cpo_ckpt cpo_log

# ASAP7 slow corner, RVT cells first because the first library sets the time unit
ASAP7_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR ?= $(ASAP7_PLATFORM)/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/, \
    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram_256x64 fakeram7_128x64
SYNTH_MACRO_LIBS = $(foreach macro,$(SYNTH_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The top is built at full size with every unit kept, so each unit gets its own count
SYNTH_PARAMS_cpo_top = LINES=256 MAX_SKEW=16
SYNTH_KEEP_cpo_top = cpo_regs cpo_sync cpo_seq cpo_rep cpo_cmp cpo_align cpo_ckpt cpo_axi_mux cpo_gate cpo_log

SYNTH_ARGS = -filelist $(RTL_F) -sdc $(SYNTH_SDC) -define CPO_ASAP7 -reset rst_n \
    -threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT) -dont_use '$(SYNTH_DONT_USE)' \
    $(foreach library,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),-lib $(library))

# The logic BIST controller has its own file list and constraints, and no macros
BIST_RTL_F ?= rtl/cpo_bist_top.f
BIST_SYNTH_SDC ?= syn/asap7/cpo_bist_top.sdc
SYNTH_KEEP_cpo_bist_top = cpo_bist_regs cpo_bist_seq cpo_bist_occ cpo_bist_stim cpo_bist_fetch \
    cpo_bist_resp cpo_bist_port

.PHONY: synth synth-units synth-bist

synth: synth-$(SYNTH_TOP)

synth-units: $(addprefix synth-,$(SYNTH_UNITS))

synth-bist:
	@$(MAKE) --no-print-directory synth-cpo_bist_top RTL_F=$(BIST_RTL_F) SYNTH_SDC=$(BIST_SYNTH_SDC) \
	    SYNTH_MACRO_LIBS=

# The constraints leave the unbuffered reset untimed where CPO_PRE_LAYOUT is 1.
# A clock that is out of reach makes synthesis relax it, and an SDC command that fails is only
# warned of, so both stop the target before the report.
synth-%: | $(BUILD)
	@test -d $(ASAP7_LIB_DIR) || { echo "synth: no ASAP7 libraries in '$(ASAP7_LIB_DIR)'"; exit 1; }
	@mkdir -p $(SYNTH_DIR)/$* && rm -f $(SYNTH_DIR)/$*/*.tsv
	@echo "synth: $*, log in $(SYNTH_DIR)/$*/synth.log"
	@set -eo pipefail; start=$$SECONDS; \
	CPO_PRE_LAYOUT=1 TMPDIR=/tmp $(SYNTH_TOOL) tools/synth.tcl -top $* -out $(SYNTH_DIR)/$* $(SYNTH_ARGS) \
	    $(foreach parameter,$(SYNTH_PARAMS_$*),-param $(parameter)) \
	    $(if $(SYNTH_KEEP_$*),-keep '$(SYNTH_KEEP_$*)') \
	    $(if $(SYNTH_STAGES),-stages $(SYNTH_STAGES)) 2>&1 | tee $(SYNTH_DIR)/$*/synth.log; \
	echo "synth: $* took $$((SECONDS - start)) s"
	@if grep -n 'FLOW-042' $(SYNTH_DIR)/$*/synth.log; then \
	    echo "synth: the clock was out of reach, so synthesis relaxed it. Shorten the path named above."; exit 1; fi
	@if grep -n '\[SDC-[0-9]*\]' $(SYNTH_DIR)/$*/synth.log; then \
	    echo "synth: a constraint was not applied"; exit 1; fi
	@set -o pipefail; python3 syn/report.py $(SYNTH_DIR)/$* | tee $(SYNTH_DIR)/$*/summary.txt
