# Line and branch coverage in Verilator

COV_TOP_DIR := $(BUILD)/cov-vl
COV_GATE_DIR := $(BUILD)/cov-gate
COV_DATA := $(BUILD)/cov-data
COV_MERGED := $(BUILD)/coverage.dat
COV_REPORT := $(BUILD)/coverage.txt
COV_BIST_MERGED := $(BUILD)/coverage-bist.dat
COV_BIST_REPORT := $(BUILD)/coverage-bist.txt
COV_EXCLUSIONS := dv/coverage/exclusions
COV_TARGET := 90
VERILATOR_COVERAGE ?= verilator_coverage
COV_FLAGS := --coverage-line --coverage-user
comma := ,
COV_TOP_STAMP := $(COV_DATA)/top.seeds-$(subst $(comma),-,$(SEEDS)).complete
COV_GATE_STAMP := $(COV_DATA)/gate.seeds-$(subst $(comma),-,$(SEEDS)).complete

COV_TOP_SOURCES := $(shell cat $(RTL_F) $(SVA_F) $(TB_F) 2>/dev/null | grep -v '^[-+]') \
    $(wildcard rtl/*.vh dv/tb/*.svh)
COV_GATE_SOURCES := $(shell cat $(GATE_TB_F) 2>/dev/null | grep -v '^[-+]') \
    $(wildcard rtl/*.v rtl/*.vh dv/unit/gate/*.svh)

.PHONY: coverage coverage-tools coverage-build coverage-run coverage-report

# A failed test still leaves its data for the report, but fails the target
coverage: coverage-tools
	@echo "coverage: started $$(date +%T)"
	@$(MAKE) --no-print-directory coverage-build
	@status=0; \
	$(MAKE) --no-print-directory coverage-run || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	echo "coverage: finished $$(date +%T)"; \
	if [ $$status -ne 0 ]; then echo "coverage: FAIL"; fi; exit $$status

# Fail early where a tool is missing
coverage-tools:
	@for tool in $(VERILATOR) $(VERILATOR_COVERAGE) python3; do \
	    command -v $$tool > /dev/null || { echo "coverage: $$tool is missing, so coverage can't run"; exit 1; }; \
	done

coverage-build: $(COV_TOP_DIR)/Vtb_top $(COV_GATE_DIR)/Vtb_gate $(BIST_VL_DIR)/Vtb_bist

$(COV_TOP_DIR)/Vtb_top: $(COV_TOP_SOURCES) | $(BUILD)
	@echo "building the top-level testbench in verilator with coverage (log in $(BUILD)/cov-vl.build.log)"
	$(VERILATOR) --binary --timing --assert $(COV_FLAGS) -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	    -Irtl -Idv/tb -f $(RTL_F) -f $(SVA_F) -f $(TB_F) --top-module tb_top \
	    --Mdir $(COV_TOP_DIR) -o Vtb_top > $(BUILD)/cov-vl.build.log 2>&1 || \
	    (tail -40 $(BUILD)/cov-vl.build.log; exit 1)

$(COV_GATE_DIR)/Vtb_gate: $(COV_GATE_SOURCES) | $(BUILD)
	@echo "building the gate testbench in verilator with coverage (log in $(BUILD)/cov-gate.build.log)"
	$(VERILATOR) --binary --timing --assert $(COV_FLAGS) -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	    --unroll-count 4 --output-split 3000 --output-split-cfuncs 300 \
	    -Irtl -f $(GATE_TB_F) --top-module tb_gate --Mdir $(COV_GATE_DIR) -o Vtb_gate \
	    > $(BUILD)/cov-gate.build.log 2>&1 || (tail -40 $(BUILD)/cov-gate.build.log; exit 1)

# Run every test, one data file a run. A set of runs that passed leaves a stamp, so the
# runs of make test serve make coverage. The logic BIST controller's runs and stamp are those
# of test-bist-verilator (dv/bist/bist.mk).
coverage-run: coverage-build
	@status=0; \
	$(MAKE) --no-print-directory $(COV_TOP_STAMP) || status=1; \
	$(MAKE) --no-print-directory $(COV_GATE_STAMP) || status=1; \
	$(MAKE) --no-print-directory $(BIST_COV_STAMP) || status=1; \
	exit $$status

$(COV_TOP_STAMP): $(COV_TOP_DIR)/Vtb_top $(TESTS) $(KNOWN)
	rm -rf $(COV_DATA)/top.* $(BUILD)/logs/cov-top
	mkdir -p $(COV_DATA)
	python3 scripts/run_tests.py --label "test (verilator, top level)" --tests $(TESTS) \
	    --known $(KNOWN) --seeds $(SEEDS) --jobs $(JOBS) --logs $(BUILD)/logs/cov-top \
	    --run "$(COV_TOP_DIR)/Vtb_top +TEST={test} +SEED={seed} \
	    +verilator+coverage+file+$(COV_DATA)/top.{test}.{seed}.dat"
	touch $@

$(COV_GATE_STAMP): $(COV_GATE_DIR)/Vtb_gate $(GATE_TESTS) $(GATE_KNOWN)
	rm -rf $(COV_DATA)/gate.* $(BUILD)/logs/cov-gate
	mkdir -p $(COV_DATA)
	python3 scripts/run_tests.py --label "test (verilator, gate unit)" --tests $(GATE_TESTS) \
	    --known $(GATE_KNOWN) --seeds $(SEEDS) --jobs $(JOBS) --logs $(BUILD)/logs/cov-gate \
	    --run "$(COV_GATE_DIR)/Vtb_gate +TEST={test} +SEED={seed} \
	    +verilator+coverage+file+$(COV_DATA)/gate.{test}.{seed}.dat"
	touch $@

# Merge the passing runs and judge each block on its own
coverage-report:
	@rm -f $(COV_REPORT) $(COV_BIST_REPORT); \
	status=0; \
	python3 dv/coverage/coverage_report.py --block cpo_top --data-dir $(COV_DATA) \
	    --log-dir top=$(BUILD)/logs/cov-top --log-dir gate=$(BUILD)/logs/cov-gate \
	    --merged $(COV_MERGED) --rtl-list $(RTL_F) --other-rtl-list $(BIST_RTL_F) \
	    --exclusions $(COV_EXCLUSIONS) --plan dv/tb/tb_cov.sv \
	    --known-misses dv/coverage/known_misses --checkers $(SVA_F) \
	    --target $(COV_TARGET) --report $(COV_REPORT) \
	    --merge-tool $(VERILATOR_COVERAGE) || status=1; \
	python3 dv/coverage/coverage_report.py --block cpo_bist_top --data-dir $(BIST_COV_DATA) \
	    --log-dir bist=$(BUILD)/logs/bist-verilator \
	    --merged $(COV_BIST_MERGED) --rtl-list $(BIST_RTL_F) --other-rtl-list $(RTL_F) \
	    --exclusions $(COV_EXCLUSIONS) --plan $(BIST_COV_PLAN) \
	    --known-misses dv/coverage/known_misses --checkers $(BIST_SVA_F) \
	    --target $(COV_TARGET) --report $(COV_BIST_REPORT) \
	    --merge-tool $(VERILATOR_COVERAGE) || status=1; \
	grep -h "figures:" $(COV_REPORT) $(COV_BIST_REPORT) 2>/dev/null; \
	exit $$status
