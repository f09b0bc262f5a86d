# Gate macro columns

# Read the core outline
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_width [ord::dbu_to_microns [$core dx]]
set core_height [ord::dbu_to_microns [$core dy]]

# Sort the macros into five columns of four
foreach instance [$block getInsts] {
    set master [$instance getMaster]
    if {![$master isBlock]} {
        continue
    }
    set macro_width [ord::dbu_to_microns [$master getWidth]]
    set macro_height [ord::dbu_to_microns [$master getHeight]]
    set name [$instance getName]
    if {[regexp {^g_bank\\?\[(\d)\\?\]\.u_data\..*g_column\\?\[(\d)\\?\]} $name -> bank column]} {
        set slot [expr {$bank * 3 + $column / 4}]
        set order [expr {$column % 4}]
    } elseif {[regexp {^g_bank\\?\[(\d)\\?\]\.u_valid\.} $name -> bank]} {
        set slot 2
        set order [expr {$bank * 3}]
    } elseif {[regexp {^u_attr\..*g_bank\\?\[(\d)\\?\]} $name -> bank]} {
        set slot 2
        set order [expr {$bank + 1}]
    } else {
        puts "layout: $name is left to the macro placer"
        continue
    }
    lappend columns($slot) [list $order $instance]
}

# Snap a coordinate to a grid
proc snap {value step} {
    return [expr {round($value / $step) * $step}]
}

# Place each column unmirrored near the middle of its slot
# Every pin of the macro is on its left edge on M4, so each column faces a wide channel of cells.
# The origin's x is 0.122 um past a multiple of 0.144 um, so that no M3 or M5 track crosses the
# 24 nm pin. Where one did, the router dropped vias on the pins next to the macro's own M4 supply
# stripes, and each such column kept hundreds of spacing faults. The origin's y is a multiple of
# 2.16 um, which is on the rows and puts every pin on an M4 track.
set slot_width [expr {$core_width / 5}]
set row_pitch 36.72
foreach slot [lsort -integer [array names columns]] {
    set column [lsort -integer -index 0 $columns($slot)]
    set stack_height [expr {([llength $column] - 1) * $row_pitch + $macro_height}]
    set x [expr {$core_left + ($slot + 0.5) * $slot_width - $macro_width / 2}]
    set x [expr {[snap $x 0.144] + 0.122}]
    set y [snap [expr {$core_bottom + ($core_height - $stack_height) / 2}] 2.16]
    foreach entry $column {
        set instance [lindex $entry 1]
        place_macro -macro_name [$instance getName] -location [list $x $y] -orientation R0
        set box [$instance getBBox]
        puts "layout: [$instance getName] placed at [ord::dbu_to_microns [$box xMin]] [ord::dbu_to_microns [$box yMin]] [$instance getOrient]"
        set y [expr {$y + $row_pitch}]
    }
}
