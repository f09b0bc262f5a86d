# Time the buffered reset

set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
    puts "layout: timing rst_n as a data input from here on"
    unset_path_exceptions -from $reset_ports
}
