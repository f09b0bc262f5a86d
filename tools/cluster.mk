# Team simulator command of the cluster testbench, included by the top Makefile

SIM_TOOL ?= poppy

# Compile and run one cluster test
CLUSTER_SIM_RUN = $(SIM_TOOL) sim --cache $(CLUSTER_BUILD)/sim-cache $(CLUSTER_INCLUDES) \
    $(CLUSTER_RTL_ARGS) $(CLUSTER_SVA_ARGS) -f $(CLUSTER_TB_F) --top tb_cluster --seed {seed}
