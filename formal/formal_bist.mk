# Logic BIST controller proofs and their checkers in the simulator, included by the top Makefile

FORMAL_BIST_WORK ?= $(BUILD)/formal-bist
FORMAL_BIST_JOBS ?= 2
FORMAL_BIST_TASKS := formal/tasks_bist.txt
FORMAL_BIST_SVA := formal/sva/cpo_bist_props_sva.sv

# Tests run with the proofs' checker bound
FORMAL_BIST_SVA_TESTS ?= prpg_basic,det_basic,chain_only,prpg_div2,det_div2,pulses2,deny,offline_timeout_ack,offline_timeout_deny,fetch_error,fetch_timeout,abort_offline,abort_enter,abort_load,abort_late,every_core,random_fabric

.PHONY: formal-bist formal-bist-sva

# Run every task in formal/tasks_bist.txt, failing on any result but a clean pass
formal-bist:
	@command -v sby > /dev/null || { echo "formal-bist: sby is missing, so no proof can run"; echo "0 passed, 1 failed"; exit 1; }
	python3 formal/run_formal.py --work $(FORMAL_BIST_WORK) --jobs $(FORMAL_BIST_JOBS) \
	    --tasks $(FORMAL_BIST_TASKS) $(if $(FORMAL_ONLY),--only $(FORMAL_ONLY))

# Add the checker to the block's own bound checkers, in a build folder of its own
formal-bist-sva: BIST_SVA_ARGS = -f $(BIST_SVA_F) $(FORMAL_BIST_SVA)
formal-bist-sva: BUILD := $(BUILD)/formal-bist-sva

formal-bist-sva:
	mkdir -p $(BUILD)
	python3 scripts/run_tests.py --label "formal-bist-sva (simulator)" --tests $(BIST_TESTS) \
	    --known $(BIST_KNOWN) --only "$(FORMAL_BIST_SVA_TESTS)" --seeds 1 --jobs $(JOBS) \
	    --logs $(BUILD)/logs --run "$(BIST_SIM_RUN) +TEST={test} +SEED={seed}"
