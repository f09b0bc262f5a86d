# Formal proofs with SymbiYosys, included by the top Makefile

FORMAL_WORK ?= $(BUILD)/formal
FORMAL_JOBS ?= 4
FORMAL_ONLY ?=
FORMAL_SVA_F = formal/sva/sva.f

# Tests run with the proofs' properties bound as SVA
FORMAL_SVA_GATE_TESTS ?= commit_discard_8,queued_epochs_8,forward_versions_8,discard_state_8,post_exit_drain_8,device_write_order_8,random_8,random_256
FORMAL_SVA_TOP_TESTS ?= lock_entry_exit,mode_queue,rollback_recover,drain_timeout,retry_limit_7,device_replay,ckpt_compare_mismatch,fault_retry_limit,fault_restore_clear
FORMAL_SVA_RESET_GATE_TESTS ?= reset_traffic_8,reset_traffic_256
FORMAL_SVA_RESET_TOP_TESTS ?= reset_regs,reset_traffic

.PHONY: formal formal-deep formal-sva formal-sva-gate formal-sva-top formal-sva-reset-gate \
        formal-sva-reset-top

# Run every task in formal/tasks.txt; any result but a clean pass fails the target
formal:
	@command -v sby > /dev/null || { echo "formal: sby is missing, so no proof can run"; echo "0 passed, 1 failed"; exit 1; }
	python3 formal/run_formal.py --work $(FORMAL_WORK) --jobs $(FORMAL_JOBS) $(if $(FORMAL_ONLY),--only $(FORMAL_ONLY))

# Deeper bounds, outside CI
formal-deep:
	@command -v sby > /dev/null || { echo "formal: sby is missing, so no proof can run"; echo "0 passed, 1 failed"; exit 1; }
	python3 formal/run_formal.py --work $(FORMAL_WORK)-deep --jobs $(FORMAL_JOBS) \
	    --tasks formal/tasks_deep.txt $(if $(FORMAL_ONLY),--only $(FORMAL_ONLY))

# Gate and top-level tests in the simulator with the proofs' SVA bound; every group runs
formal-sva: | $(BUILD)
	@status=0; \
	for group in gate top reset-gate reset-top; do \
	    $(MAKE) --no-print-directory formal-sva-$$group || status=1; \
	done; \
	echo "formal-sva: $$( [ $$status = 0 ] && echo passed || echo FAILED)"; exit $$status

formal-sva-gate: | $(BUILD)
	python3 scripts/run_tests.py --label "formal-sva (gate unit)" --tests $(GATE_TESTS) \
	    --known $(GATE_KNOWN) --only "$(FORMAL_SVA_GATE_TESTS)" --seeds 1 --jobs $(JOBS) \
	    --logs $(BUILD)/logs/$@ --run "$(FORMAL_SVA_GATE_RUN) +TEST={test} +SEED={seed}"

formal-sva-top: | $(BUILD)
	python3 scripts/run_tests.py --label "formal-sva (top level)" --tests $(TESTS) \
	    --known $(KNOWN) --only "$(FORMAL_SVA_TOP_TESTS)" --seeds 1 --jobs $(JOBS) \
	    --logs $(BUILD)/logs/$@ --run "$(FORMAL_SVA_TOP_RUN) +TEST={test} +SEED={seed}"

# The reset checker also binds, with its own list of known failures
formal-sva-reset-gate formal-sva-reset-top: FORMAL_SVA_F = formal/sva/sva_reset.f

formal-sva-reset-gate: | $(BUILD)
	python3 scripts/run_tests.py --label "formal-sva reset (gate unit)" --tests $(GATE_TESTS) \
	    --known formal/sva/known_issues.txt --only "$(FORMAL_SVA_RESET_GATE_TESTS)" --seeds 1 \
	    --jobs $(JOBS) --logs $(BUILD)/logs/$@ --run "$(FORMAL_SVA_GATE_RUN) +TEST={test} +SEED={seed}"

formal-sva-reset-top: | $(BUILD)
	python3 scripts/run_tests.py --label "formal-sva reset (top level)" --tests $(TESTS) \
	    --known formal/sva/known_issues.txt --only "$(FORMAL_SVA_RESET_TOP_TESTS)" --seeds 1 \
	    --jobs $(JOBS) --logs $(BUILD)/logs/$@ --run "$(FORMAL_SVA_TOP_RUN) +TEST={test} +SEED={seed}"
