# Layout figures per corner

set figures_path $::env(REPORTS_DIR)/6_figures.rpt
set channel [open $figures_path w]

# Count cells and macros
set block [ord::get_db_block]
set cells 0
set macros 0
set physical_only [find_physical_only_masters]
foreach instance [$block getInsts] {
    set master [$instance getMaster]
    if {[lsearch -exact $physical_only [$master getName]] >= 0} {
        continue
    }
    if {[$master isBlock]} {
        incr macros
    } else {
        incr cells
    }
}
puts $channel "cells $cells"
puts $channel "macros $macros"

# Sum the area of every placed cell but fillers and taps
set area 0.0
set dbu [$block getDefUnits]
foreach instance [$block getInsts] {
    set master [$instance getMaster]
    if {[lsearch -exact $physical_only [$master getName]] >= 0} {
        continue
    }
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $channel [format "area %.3f" $area]

# Count signal nets and those with wires
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
    if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK"} {
        continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
        continue
    }
    incr signal_nets
    if {[$net getWire] ne "NULL"} {
        incr routed_nets
    }
}
puts $channel "signal_nets $signal_nets"
puts $channel "routed_nets $routed_nets"

# Take setup and hold slack at each corner
foreach corner $::env(CORNERS) {
    foreach side {max min} {
        set worst [worst_slack -$side -corner $corner]
        set total [total_negative_slack -$side -corner $corner]
        puts $channel [format "slack %s %s %.2f %.2f" $corner $side $worst $total]
    }
}
close $channel
puts "layout: figures written to $figures_path"
