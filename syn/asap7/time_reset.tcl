# Port timing from the clock tree on

set constraints $::env(CPO_SDC_FILE)

# Take back the reset exception, since placement has buffered rst_n
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
    puts "layout: timing rst_n as a data input from here on"
    unset_path_exceptions -from $reset_ports
}

# Count the port delays from the clock at a register of the unit
set ::cpo_io_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
if {$::cpo_io_reference eq ""} {
    error "layout: no register clock pin to count the port delays from"
}
puts "layout: port delays count from [get_full_name $::cpo_io_reference]"
set ::env(CPO_PRE_LAYOUT) 0
source $constraints
