# Layout runs and their sizes

# Order the runs small to large
PNR_RUNS ?= cpo_sync cpo_seq cpo_cmp cpo_axi_mux cpo_ckpt cpo_regs cpo_align cpo_log \
    cpo_gate_dev cpo_gate_intake cpo_gate_read cpo_gate_drain cpo_gate_fwd cpo_rep cpo_gate \
    cpo_bist_top cpo_pair cpo_top

# Name the module and parameters of each run that is not a unit at full size.
# The gate is past 40,000 cells at any line count, because its line buffers do not scale with
# the lines, and at 128 lines it is larger than at 256. Its own units are laid out at full
# size, and the whole gate runs at full size as well.

# Build the synchronizer as the top builds it, four interrupt levels for each of the four cores
PNR_PARAMS_cpo_sync = WIDTH=16

# Spread the units whose pins need more edge than their cells give at 40 percent
PNR_UTILIZATION_cpo_cmp = 20

# The intake carries the write classes in its ports, 1,505 pins in all
PNR_UTILIZATION_cpo_gate_intake = 15

# The read unit takes the tag of every line as a port, over 10,000 pins in all
PNR_UTILIZATION_cpo_gate_read = 3

# Give the synchronizer room for the power straps, which need a core of about 15 um
PNR_UTILIZATION_cpo_sync = 1

# Place the gate's 20 macros in columns, away from the core edge, and keep the rows
# 6 um from their sides
PNR_MACRO_PLACEMENT_TCL_cpo_gate = $(CPO_ROOT)/syn/asap7/gate_macros.tcl
PNR_MACRO_ROWS_HALO_cpo_gate = 6 2

# Place the pair's 32 macros in seven columns by unit, with the gate's pin rules
PNR_MACRO_PLACEMENT_TCL_cpo_pair = $(CPO_ROOT)/syn/asap7/column_macros.tcl
PNR_MACRO_ROWS_HALO_cpo_pair = 6 2

# Place the top's 64 macros in two bands of the pair's columns, one band per pair
PNR_MACRO_PLACEMENT_TCL_cpo_top = $(CPO_ROOT)/syn/asap7/column_macros.tcl
PNR_MACRO_ROWS_HALO_cpo_top = 6 2

# Lay out the logic BIST controller whole, from its own file list and constraints
PNR_SDC_cpo_bist_top = syn/asap7/cpo_bist_top.sdc
pnr-cpo_bist_top: RTL_F = rtl/cpo_bist_top.f
pnr-cpo_bist_top: SYNTH_SDC = $(PNR_SDC_cpo_bist_top)
