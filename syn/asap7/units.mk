# Layout runs and their sizes

# Order the runs small to large
PNR_RUNS ?= cpo_sync cpo_seq cpo_cmp cpo_axi_mux cpo_ckpt cpo_regs cpo_align cpo_log \
    cpo_gate_dev cpo_gate_intake cpo_gate_read cpo_gate_drain cpo_gate_fwd cpo_rep cpo_gate

# Name the module and parameters of each run that is not a unit at full size.
# The gate is past 40,000 cells at any line count, because its line buffers do not scale with
# the lines, and at 128 lines it is larger than at 256. Its own units are laid out at full
# size, and the whole gate runs at full size as well.

# Build the synchronizer as the top builds it, four interrupt levels for each of the four cores
PNR_PARAMS_cpo_sync = WIDTH=16

# Spread the units whose pins need more edge than their cells give at 40 percent
PNR_UTILIZATION_cpo_cmp = 20
PNR_UTILIZATION_cpo_gate_intake = 20

# The read unit takes the tag of every line as a port, over 10,000 pins in all
PNR_UTILIZATION_cpo_gate_read = 3

# Give the synchronizer room for the power straps, which need a core of about 15 um
PNR_UTILIZATION_cpo_sync = 1

# Keep wide channels between the gate's 20 macros. With 2 um the detailed router still had
# about 1,300 spacing faults at the pins of facing macro edges after nine iterations.
PNR_MACRO_HALO_cpo_gate = 6 6
PNR_MACRO_ORIENT_TCL_cpo_gate = $(CPO_ROOT)/syn/asap7/macro_orient.tcl
