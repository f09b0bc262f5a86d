# Cluster tests of Chirripo-DCLS and the logic BIST controller

RTL_F ?= rtl/cpo_top.f
SVA_F ?= dv/sva/sva.f
BIST_RTL_F ?= rtl/cpo_bist_top.f
BIST_SVA_F ?= dv/sva/bist_sva.f
CLUSTER_TB_F := dv/cluster/tb_cluster.f
CLUSTER_TESTS := dv/cluster/tests.txt
CLUSTER_KNOWN := dv/cluster/known_issues.txt
CLUSTER_SMOKE := dv/cluster/smoke.txt
CLUSTER_BUILD := $(BUILD)/cluster
CLUSTER_VL_DIR := $(CLUSTER_BUILD)/vl
CLUSTER_INCLUDES := -Irtl -Idv/tb -Idv/bist -Idv/cluster
CLUSTER_RTL_ARGS := -f $(RTL_F) -f $(BIST_RTL_F)
CLUSTER_SVA_ARGS := -f $(SVA_F) -f $(BIST_SVA_F)
CLUSTER_VL_FLAGS := --unroll-count 4 --output-split 3000 --output-split-cfuncs 300

CLUSTER_SOURCES := $(shell cat $(RTL_F) $(BIST_RTL_F) $(SVA_F) $(BIST_SVA_F) $(CLUSTER_TB_F) \
    2>/dev/null | grep -v '^[-+]') $(wildcard rtl/*.vh dv/tb/*.svh dv/bist/*.svh dv/cluster/*.svh)

ICARUS_CLUSTER_TESTS = $(shell grep -v '^\#' $(CLUSTER_SMOKE) 2>/dev/null | sed 's/\#.*//' | \
    tr -s ' \n' '\n' | grep . | tr '\n' ',' | sed 's/,$$//')

.PHONY: test-cluster test-cluster-sim test-cluster-verilator test-cluster-icarus

test-cluster: test-cluster-sim test-cluster-verilator test-cluster-icarus

$(CLUSTER_BUILD):
	mkdir -p $(CLUSTER_BUILD)

test-cluster-sim: | $(CLUSTER_BUILD)
	python3 scripts/run_tests.py --label "test-cluster (simulator)" --tests $(CLUSTER_TESTS) \
	    --known $(CLUSTER_KNOWN) --seeds $(SEEDS) --jobs $(JOBS) --logs $(CLUSTER_BUILD)/logs/sim \
	    --run "$(CLUSTER_SIM_RUN) +TEST={test} +SEED={seed}"

# The bound checkers of both blocks run in the Verilator build
$(CLUSTER_VL_DIR)/Vtb_cluster: $(CLUSTER_SOURCES) | $(CLUSTER_BUILD)
	@echo "building the cluster testbench in verilator (log in $(CLUSTER_BUILD)/vl.build.log)"
	$(VERILATOR) --binary --timing --assert $(CLUSTER_VL_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
	    -j $(JOBS) $(CLUSTER_INCLUDES) $(CLUSTER_RTL_ARGS) $(CLUSTER_SVA_ARGS) -f $(CLUSTER_TB_F) \
	    --top-module tb_cluster --Mdir $(CLUSTER_VL_DIR) -o Vtb_cluster \
	    > $(CLUSTER_BUILD)/vl.build.log 2>&1 || (tail -40 $(CLUSTER_BUILD)/vl.build.log; exit 1)

test-cluster-verilator: $(CLUSTER_VL_DIR)/Vtb_cluster
	python3 scripts/run_tests.py --label "test-cluster (verilator)" --tests $(CLUSTER_TESTS) \
	    --known $(CLUSTER_KNOWN) --seeds $(SEEDS) --jobs $(JOBS) \
	    --logs $(CLUSTER_BUILD)/logs/verilator --run "$(CLUSTER_VL_DIR)/Vtb_cluster +TEST={test} +SEED={seed}"

# Icarus has no concurrent assertions, so the bound checkers stay out of this build
test-cluster-icarus: | $(CLUSTER_BUILD)
	@echo "test-cluster: building the cluster testbench with icarus"
	$(IVERILOG) -g2012 $(CLUSTER_INCLUDES) $(CLUSTER_RTL_ARGS) -f $(CLUSTER_TB_F) -s tb_cluster \
	    -o $(CLUSTER_BUILD)/tb_cluster.vvp
	python3 scripts/run_tests.py --label "test-cluster (icarus)" --tests $(CLUSTER_TESTS) \
	    --known $(CLUSTER_KNOWN) --only "$(ICARUS_CLUSTER_TESTS)" --seeds 1 --jobs $(JOBS) \
	    --logs $(CLUSTER_BUILD)/logs/icarus --run "vvp -n $(CLUSTER_BUILD)/tb_cluster.vvp +TEST={test} +SEED={seed}"
