# Logic BIST controller top-level tests

BIST_RTL_F ?= rtl/cpo_bist_top.f
BIST_TB_F := dv/bist/tb_bist.f
BIST_SVA_F := dv/sva/bist_sva.f
BIST_TESTS := dv/bist/tests.txt
BIST_KNOWN := dv/bist/known_issues.txt
BIST_SMOKE := dv/bist/smoke.txt
BIST_VL_DIR := $(BUILD)/bist-vl
BIST_COV_DATA := $(BUILD)/cov-data-bist
BIST_COV_PLAN := dv/bist/tb_bist_cov.sv
comma := ,
BIST_COV_STAMP := $(BIST_COV_DATA)/bist.seeds-$(subst $(comma),-,$(SEEDS)).complete
BIST_VL_FLAGS := --coverage-line --coverage-user --unroll-count 4 --output-split 3000 --output-split-cfuncs 300

# Bound checkers of the simulator and Verilator builds
BIST_SVA_ARGS = -f $(BIST_SVA_F)

BIST_SOURCES := $(shell cat $(BIST_RTL_F) $(BIST_TB_F) $(BIST_SVA_F) 2>/dev/null | \
    grep -v '^[-+]') $(BIST_COV_PLAN) $(wildcard rtl/cpo_bist*.vh dv/bist/*.svh)

ICARUS_BIST_TESTS = $(shell grep -v '^\#' $(BIST_SMOKE) 2>/dev/null | sed 's/\#.*//' | \
    tr -s ' \n' '\n' | grep . | tr '\n' ',' | sed 's/,$$//')

.PHONY: test-bist test-bist-sim test-bist-verilator test-bist-icarus

test-bist: test-bist-sim test-bist-verilator test-bist-icarus

test-bist-sim: | $(BUILD)
	python3 scripts/run_tests.py --label "test-bist (simulator)" --tests $(BIST_TESTS) \
	    --known $(BIST_KNOWN) --seeds $(SEEDS) --jobs $(JOBS) --logs $(BUILD)/logs/bist-sim \
	    --run "$(BIST_SIM_RUN) +TEST={test} +SEED={seed}"

# Verilator runs every test on a coverage build with the test plan's cover points bound in.
# A set of runs that passed leaves a stamp, so make coverage reuses them.
$(BIST_VL_DIR)/Vtb_bist: $(BIST_SOURCES) | $(BUILD)
	@echo "building the BIST testbench in verilator with coverage (log in $(BUILD)/bist-vl.build.log)"
	$(VERILATOR) --binary --timing --assert $(BIST_VL_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
	    -j $(JOBS) -Irtl -Idv/bist -f $(BIST_RTL_F) $(BIST_SVA_ARGS) -f $(BIST_TB_F) $(BIST_COV_PLAN) \
	    --top-module tb_bist --Mdir $(BIST_VL_DIR) -o Vtb_bist > $(BUILD)/bist-vl.build.log 2>&1 || \
	    (tail -40 $(BUILD)/bist-vl.build.log; exit 1)

test-bist-verilator: $(BIST_COV_STAMP)

$(BIST_COV_STAMP): $(BIST_VL_DIR)/Vtb_bist $(BIST_TESTS) $(BIST_KNOWN)
	rm -rf $(BIST_COV_DATA)/bist.* $(BUILD)/logs/bist-verilator
	mkdir -p $(BIST_COV_DATA)
	python3 scripts/run_tests.py --label "test-bist (verilator)" --tests $(BIST_TESTS) \
	    --known $(BIST_KNOWN) --seeds $(SEEDS) --jobs $(JOBS) --logs $(BUILD)/logs/bist-verilator \
	    --run "$(BIST_VL_DIR)/Vtb_bist +TEST={test} +SEED={seed} \
	    +verilator+coverage+file+$(BIST_COV_DATA)/bist.{test}.{seed}.dat"
	touch $@

# Icarus has no concurrent assertions, so the bound checkers stay out of this build
test-bist-icarus: | $(BUILD)
	@echo "test-bist: building the BIST testbench with icarus"
	$(IVERILOG) -g2012 -Irtl -Idv/bist -f $(BIST_RTL_F) -f $(BIST_TB_F) -s tb_bist \
	    -o $(BUILD)/tb_bist.vvp
	python3 scripts/run_tests.py --label "test-bist (icarus)" --tests $(BIST_TESTS) \
	    --known $(BIST_KNOWN) --only "$(ICARUS_BIST_TESTS)" --seeds 1 --jobs $(JOBS) \
	    --logs $(BUILD)/logs/bist-icarus --run "vvp -n $(BUILD)/tb_bist.vvp +TEST={test} +SEED={seed}"
