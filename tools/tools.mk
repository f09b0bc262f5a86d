# Team tool commands, included by the top Makefile

SYNTH_TOOL ?= gatesyn
SIM_TOOL ?= poppy

# Structural check of the whole design: no latch, loop, undriven or multiply driven net
ELAB_CMD = $(SYNTH_TOOL) lint --top cpo_top --rules chip --no-latches -Irtl -f $(RTL_F)
ELAB_ASAP7_CMD = $(SYNTH_TOOL) lint --top cpo_top --rules chip --no-latches -Irtl -DCPO_ASAP7 \
    $(foreach model,$(wildcard dv/models/*.v),--ours $(model)) -f $(RTL_F)

# Structural check of the logic BIST controller, which has no macros
BIST_RTL_F ?= rtl/cpo_bist_top.f
ELAB_BIST_CMD = $(SYNTH_TOOL) lint --top cpo_bist_top --rules chip --no-latches -Irtl -f $(BIST_RTL_F)

# Compile and run one top-level test in the team simulator
SIM_RUN = $(SIM_TOOL) sim --cache $(BUILD)/sim-cache -Irtl -Idv/tb -f $(RTL_F) -f $(SVA_F) -f $(TB_F) \
    --top tb_top --seed {seed}

# Fail early where a team tool is missing
.PHONY: tools-check
tools-check:
	@for tool in $(SYNTH_TOOL) $(SIM_TOOL); do \
	    command -v $$tool > /dev/null || { echo "tools: $$tool is missing, so the checks can't run"; exit 1; }; \
	done
	@echo "tools: team tools found"

# Run one test on a mutated copy of rtl/; the mutant runner fills in the braces
MUTANT_TOP_RUN = $(SIM_TOOL) sim --cache {work}/cache -I{rtl} -Idv/tb -f {rtl_f} -f $(SVA_F) -f $(TB_F) \
    --top tb_top --seed 1 +TEST={test} +SEED=1
MUTANT_GATE_RUN = $(SIM_TOOL) sim --cache {work}/cache -I{rtl} -f {gate_f} --top tb_gate --seed 1 \
    +TEST={test} +SEED=1
MUTANT_BIST_RUN = $(SIM_TOOL) sim --cache {work}/cache -I{rtl} -Idv/bist -f {bist_rtl_f} -f $(BIST_SVA_F) \
    -f $(BIST_TB_F) --top tb_bist --seed 1 +TEST={test} +SEED=1
SIM_GATE_RUN = $(SIM_TOOL) sim --cache $(BUILD)/sim-gate-cache -Irtl -f $(GATE_TB_F) --top tb_gate --seed {seed}

# Gate and top-level tests with the formal properties bound as SVA
FORMAL_SVA_TOP_RUN = $(SIM_TOOL) sim --cache $(BUILD)/sim-cache-$@ -Irtl -Idv/tb -f $(RTL_F) -f $(SVA_F) \
    -f $(FORMAL_SVA_F) -f $(TB_F) --top tb_top --seed {seed}
FORMAL_SVA_GATE_RUN = $(SIM_TOOL) sim --cache $(BUILD)/sim-cache-$@ -Irtl -f $(GATE_TB_F) \
    -f $(FORMAL_SVA_F) --top tb_gate --seed {seed}
