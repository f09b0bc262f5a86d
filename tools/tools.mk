# Team tool commands, included by the top Makefile

SYNTH_TOOL ?= gatesyn
SIM_TOOL ?= poppy

# Structural check of the whole design: no latch, loop, undriven or multiply driven net
ELAB_CMD = $(SYNTH_TOOL) lint --top cpo_top --rules chip --no-latches -Irtl -f $(RTL_F)
ELAB_ASAP7_CMD = $(SYNTH_TOOL) lint --top cpo_top --rules chip --no-latches -Irtl -DCPO_ASAP7 \
    $(foreach model,$(wildcard dv/models/*.v),--ours $(model)) -f $(RTL_F)

# Compile and run one top-level test in the team simulator
SIM_RUN = $(SIM_TOOL) sim --cache $(BUILD)/sim-cache -Irtl -Idv/tb -f $(RTL_F) -f $(SVA_F) -f $(TB_F) \
    --top tb_top --seed {seed}
