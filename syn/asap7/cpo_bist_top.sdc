# Logic BIST controller timing constraints

# Times are in the unit of the first library read, picoseconds for the ASAP7 cells
set clock_period 2222

# A fifth of the cycle is left on the far side of every port. The core test ports face the
# cores' own scan flops and clock gates, which share the clock, so they get the same budget as
# the bus ports.
set input_delay_max [expr {0.2 * $clock_period}]
set output_delay_max [expr {0.2 * $clock_period}]

# The minimum input delay is the clock-to-output of the neighbor's register at the fast
# corner. The negative minimum output delay covers the neighbor's hold time and the skew
# between the two clock trees.
set input_delay_min 35
set output_delay_min -20

# Create the core clock
if {[llength [get_clocks -quiet clk]] == 0} {
    create_clock -name clk -period $clock_period [get_ports clk]
}

# Tell timing before placement from timing after it
set pre_layout [expr {[info exists ::env(CPO_PRE_LAYOUT)] && $::env(CPO_PRE_LAYOUT) eq "1"}]

# Once layout has built the clock tree, it names one register clock pin in cpo_io_reference,
# and the port delays count from the clock's arrival there, as in the main block's constraints.
set reference {}
if {[info exists ::cpo_io_reference]} {
    set reference [list -reference_pin $::cpo_io_reference]
}

# Delay every port but the clock
set clock_index [lsearch [all_inputs] [get_ports clk]]
set data_inputs [lreplace [all_inputs] $clock_index $clock_index]
set_input_delay -max $input_delay_max -clock clk {*}$reference $data_inputs
set_input_delay -min $input_delay_min -clock clk {*}$reference $data_inputs
set_output_delay -max $output_delay_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $output_delay_min -clock clk {*}$reference [all_outputs]

# Before placement rst_n is one unbuffered net that fans out to every flop of the block, so
# its delay means nothing until layout buffers it. Pre-layout timing leaves it out, and layout
# times it as a data input with the delays above.
if {$pre_layout} {
    set_false_path -from [get_ports rst_n]
}
