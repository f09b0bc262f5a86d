# Chirripo-DCLS build, lint and test

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
SEEDS ?= 1
RTL_F := rtl/cpo_top.f
BIST_RTL_F := rtl/cpo_bist_top.f
SVA_F := dv/sva/sva.f
TB_F := dv/tb/tb.f
TESTS := dv/tests/tests.txt
KNOWN := dv/tests/known_issues.txt
GATE_TB_F := dv/unit/gate/tb.f
GATE_TESTS := dv/unit/gate/tests.txt
GATE_KNOWN := dv/unit/gate/known_issues.txt
VERILATOR ?= verilator
IVERILOG ?= iverilog
SLANG ?= slang

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk tools/gls.mk
include tools/bist.mk dv/bist/bist.mk
include tools/cluster.mk dv/cluster/cluster.mk
include dv/coverage/coverage.mk
include formal/formal.mk
include formal/formal_bist.mk

# The logic BIST controller's proofs run with the main block's
formal: formal-bist

.PHONY: all lint test elab mutants mutants-bist mutants-draw model clean format format-check \
        lint-verilator lint-slang lint-bist-verilator lint-bist-slang test-verilator test-icarus test-sim test-gate test-gate-sim \
        fault-copies review-faults review-faults-bare

all: lint test elab

# Lint every shipped build
lint: format-check lint-verilator lint-slang lint-bist-verilator lint-bist-slang

# Format the RTL with the project's settings
VERIBLE_FORMAT ?= verible-verilog-format
VERIBLE_FLAGS := --indentation_spaces=4 --column_limit=100

format:
	$(VERIBLE_FORMAT) $(VERIBLE_FLAGS) --inplace rtl/*.v

format-check:
	@echo "lint: checking the RTL's formatting"
	@status=0; for file in rtl/*.v; do \
	    $(VERIBLE_FORMAT) $(VERIBLE_FLAGS) $$file | diff -q - $$file > /dev/null || \
	    { echo "lint: $$file is not formatted (run make format)"; status=1; }; \
	done; exit $$status

lint-verilator:
	@echo "lint: verilator, behavioral RAM build"
	$(VERILATOR) --lint-only -Wall -Irtl -f $(RTL_F) --top-module cpo_top
	@echo "lint: verilator, ASAP7 macro build"
	$(VERILATOR) --lint-only -Wall -Irtl -DCPO_ASAP7 -f $(RTL_F) -f dv/models/models.f --top-module cpo_top
	@echo "lint: verilator passed"

# Slang waivers:
#   arith-op-mismatch: an index times a width macro (integer) selects a packed lane, as intended
#   unused-but-set-net: ports of a sub-module that this configuration leaves unread
#   unused-port: PPROT is accepted and ignored, because every register is open to every master
SLANG_FLAGS := -Weverything -Werror -Wno-arith-op-mismatch -Wno-unused-but-set-net -Wno-unused-port

lint-slang:
	@echo "lint: slang, behavioral RAM build"
	$(SLANG) -Irtl -f $(RTL_F) --top cpo_top $(SLANG_FLAGS)
	@echo "lint: slang, ASAP7 macro build"
	$(SLANG) -Irtl -DCPO_ASAP7 -f $(RTL_F) -f dv/models/models.f --top cpo_top $(SLANG_FLAGS)
	@echo "lint: slang passed"

# The logic BIST controller has one build, with its stream buffer in flops
lint-bist-verilator:
	@echo "lint: verilator, logic BIST controller"
	$(VERILATOR) --lint-only -Wall -Irtl -f $(BIST_RTL_F) --top-module cpo_bist_top
	@echo "lint: verilator passed on the logic BIST controller"

# Slang waivers of the logic BIST controller:
#   arith-op-mismatch: a slice index times a width macro (integer) selects a packed lane, as intended
#   unused-port: PPROT, RID and RLAST are accepted and ignored, because every register is open to
#   every master, every read response belongs to the one ID the controller uses, and the fetch
#   unit counts the beats of each burst itself
BIST_SLANG_FLAGS := -Weverything -Werror -Wno-arith-op-mismatch -Wno-unused-port

lint-bist-slang:
	@echo "lint: slang, logic BIST controller"
	$(SLANG) -Irtl -f $(BIST_RTL_F) --top cpo_bist_top $(BIST_SLANG_FLAGS)
	@echo "lint: slang passed on the logic BIST controller"

# Self-checking tests
test: test-sim test-gate-sim test-verilator test-gate test-icarus fault-copies \
    test-bist-sim test-bist-verilator test-bist-icarus \
    test-cluster-sim test-cluster-verilator test-cluster-icarus

# Verilator runs every test on the coverage builds (dv/coverage/coverage.mk), so that
# make coverage reuses these runs instead of building and running everything again
test-verilator: | $(BUILD)
	@$(MAKE) --no-print-directory $(COV_TOP_DIR)/Vtb_top
	@$(MAKE) --no-print-directory $(COV_TOP_STAMP)

test-gate: | $(BUILD)
	@$(MAKE) --no-print-directory $(COV_GATE_DIR)/Vtb_gate
	@$(MAKE) --no-print-directory $(COV_GATE_STAMP)

# Icarus has no concurrent assertions, so the bound checkers stay out of this build
ICARUS_TESTS ?= $(shell grep -v '^\#' dv/tests/smoke.txt 2>/dev/null | tr '\n' ',' | sed 's/,$$//')

test-icarus: | $(BUILD)
	@echo "test: building the top-level testbench with icarus"
	$(IVERILOG) -g2012 -Irtl -Idv/tb -f $(RTL_F) -f $(TB_F) -s tb_top -o $(BUILD)/tb_top.vvp
	python3 scripts/run_tests.py --label "test (icarus)" --tests $(TESTS) --known $(KNOWN) \
	    --only "$(ICARUS_TESTS)" --seeds 1 --jobs $(JOBS) --logs $(BUILD)/logs/icarus \
	    --run "vvp -n $(BUILD)/tb_top.vvp +TEST={test} +SEED={seed}"

test-sim: | $(BUILD)
	python3 scripts/run_tests.py --label "test (team simulator)" --tests $(TESTS) --known $(KNOWN) \
	    --seeds $(SEEDS) --jobs $(JOBS) --logs $(BUILD)/logs/sim \
	    --run "$(SIM_RUN) +TEST={test} +SEED={seed}"

test-gate-sim: | $(BUILD)
	python3 scripts/run_tests.py --label "test (gate unit, team simulator)" --tests $(GATE_TESTS) \
	    --known $(GATE_KNOWN) --seeds $(SEEDS) --jobs $(JOBS) --logs $(BUILD)/logs/gate-sim \
	    --run "$(SIM_GATE_RUN) +TEST={test} +SEED={seed}"

# Tests that need a planted fault, each run on a copy of the design
fault-copies: | $(BUILD)
	python3 dv/faults/run_fault_copies.py --table dv/faults/faults.tsv --work $(BUILD)/faults \
	    --jobs $(JOBS) --top-run "$(MUTANT_TOP_RUN)"

# Critical design review rows, each test run on a copy with the row's fix taken out (outside CI)
REVIEW_FAULTS = python3 dv/faults/run_review_faults.py --table dv/faults/review_faults.tsv \
    --jobs $(JOBS) --top-run "$(MUTANT_TOP_RUN)" --gate-run "$(MUTANT_GATE_RUN)"

review-faults: | $(BUILD)
	$(REVIEW_FAULTS) --work $(BUILD)/review-faults

review-faults-bare: | $(BUILD)
	$(REVIEW_FAULTS) --work $(BUILD)/review-faults-bare --without-checkers

# Structural checks of the whole design
elab: | $(BUILD)
	@echo "elab: reading the whole design for latches, loops and bad nets"
	$(ELAB_CMD)
	@echo "elab: ASAP7 macro build"
	$(ELAB_ASAP7_CMD)
	@echo "elab: logic BIST controller"
	$(ELAB_BIST_CMD)
	@echo "elab: passed"

# Planted faults, applied to a copy
mutants: | $(BUILD)
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --enabled dv/mutants/enabled.txt \
	    --work $(BUILD)/mutants --jobs $(JOBS) --top-run "$(MUTANT_TOP_RUN)" --gate-run "$(MUTANT_GATE_RUN)" \
	    --bist-run "$(MUTANT_BIST_RUN)"

# Planted faults of the logic BIST controller, whether or not their units are listed (outside CI)
BIST_MUTANT_UNITS := cpo_bist_seq cpo_bist_occ cpo_bist_port cpo_bist_stim cpo_bist_resp cpo_bist_fetch \
    cpo_bist_regs

mutants-bist: | $(BUILD)
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --enabled dv/mutants/enabled.txt \
	    --units "$(BIST_MUTANT_UNITS)" --work $(BUILD)/mutants-bist --jobs $(JOBS) \
	    --top-run "$(MUTANT_TOP_RUN)" --gate-run "$(MUTANT_GATE_RUN)" --bist-run "$(MUTANT_BIST_RUN)"

mutants-draw:
	python3 dv/mutants/draw_mutants.py --table dv/mutants/mutants.tsv

# Protocol models, outside CI
model:
	@command -v rumur > /dev/null || { apt-get update && apt-get install -y rumur; }
	bash model/run.sh

$(BUILD):
	mkdir -p $(BUILD)

clean:
	rm -rf $(BUILD)
