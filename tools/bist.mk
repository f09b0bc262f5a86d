# Team simulator commands of the logic BIST testbench, included by the top Makefile

SIM_TOOL ?= poppy

# Compile and run one BIST test
BIST_SIM_RUN = $(SIM_TOOL) sim --cache $(BUILD)/bist-sim-cache -Irtl -Idv/bist -f $(BIST_RTL_F) \
    $(BIST_SVA_ARGS) -f $(BIST_TB_F) --top tb_bist --seed {seed}
