# Layout runs and their sizes

# Order the runs small to large
PNR_RUNS ?= cpo_sync cpo_seq cpo_cmp cpo_axi_mux cpo_ckpt cpo_regs cpo_align cpo_log \
    cpo_rep cpo_gate_64 cpo_gate_128

# Name the module and parameters of each run that is not a unit at full size.
# The gate is past 40,000 cells at 256 lines, so it is laid out with fewer lines. At 64 and
# 128 lines its arrays still exceed 4,096 bits and stay in macros.
PNR_TOP_cpo_gate_64 = cpo_gate
PNR_PARAMS_cpo_gate_64 = LINES=64
PNR_TOP_cpo_gate_128 = cpo_gate
PNR_PARAMS_cpo_gate_128 = LINES=128

# Spread the units whose pins need more edge than their cells give at 40 percent
PNR_UTILIZATION_cpo_cmp = 20

# Give the synchronizer room for the power straps, which need a core of about 15 um
PNR_UTILIZATION_cpo_sync = 1
