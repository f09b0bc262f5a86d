# Pair macro columns

# Read the core outline
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_width [ord::dbu_to_microns [$core dx]]
set core_height [ord::dbu_to_microns [$core dy]]

# Name the column and the order in it of a macro, from its path inside the pair
proc pair_slot {path} {
    if {[regexp {^u_rep\.u_line_a\..*g_column\[(\d+)\]} $path -> column]} {
        return [list 0 $column]
    }
    if {[regexp {^u_gate\.g_bank\[(\d)\]\.u_data\..*g_column\[(\d)\]} $path -> bank column]} {
        return [list [expr {1 + $bank * 3 + $column / 4}] [expr {$column % 4}]]
    }
    if {[regexp {^u_gate\.g_bank\[(\d)\]\.u_valid\.} $path -> bank]} {
        return [list 3 [expr {$bank * 3}]]
    }
    if {[regexp {^u_gate\.u_attr\..*g_bank\[(\d)\]} $path -> bank]} {
        return [list 3 [expr {$bank + 1}]]
    }
    if {[regexp {^u_ckpt\.u_image\..*g_bank\[(\d)\]} $path -> bank]} {
        return [list 6 $bank]
    }
    return {}
}
set slot_count 7

# Sort the macros into columns, one band of columns per pair
set bands {}
foreach instance [$block getInsts] {
    set master [$instance getMaster]
    if {![$master isBlock]} {
        continue
    }
    set name [$instance getName]
    set path [string map {\\ ""} $name]
    set band 0
    if {[regexp {^g_pair\[(\d)\]\.u_pair\.(.*)$} $path -> band inner]} {
        set path $inner
    }
    set slot [pair_slot $path]
    if {$slot eq ""} {
        error "layout: no column for macro $name"
    }
    lassign $slot column order
    lappend columns($band,$column) [list $order $instance]
    if {[lsearch -exact $bands $band] < 0} {
        lappend bands $band
    }
}
set bands [lsort -integer $bands]

# Snap a coordinate up to a grid
proc snap_up {value step} {
    return [expr {ceil($value / $step - 1e-9) * $step}]
}

# Snap a coordinate to a grid
proc snap {value step} {
    return [expr {round($value / $step) * $step}]
}

# Place each column unmirrored near the middle of its slot
# Every pin of these macros is on the left edge on M4, so each column faces a channel of cells.
# The origin's x is 0.122 um past a multiple of 0.144 um, so that no M3 or M5 track crosses the
# 24 nm pins, and its y is a multiple of 2.16 um, which is on the rows and puts every pin on an
# M4 track. The stacking pitch keeps at least 2.5 um between macros and stays on that grid.
set slot_width [expr {$core_width / $slot_count}]
set band_height [expr {$core_height / [llength $bands]}]
foreach band $bands {
    set band_bottom [expr {$core_bottom + [lsearch -exact $bands $band] * $band_height}]
    for {set slot 0} {$slot < $slot_count} {incr slot} {
        if {![info exists columns($band,$slot)]} {
            continue
        }
        set column [lsort -integer -index 0 $columns($band,$slot)]

        # Measure the stack
        set stack_height 0.0
        set column_width 0.0
        foreach entry $column {
            set master [[lindex $entry 1] getMaster]
            set macro_height [ord::dbu_to_microns [$master getHeight]]
            set column_width [expr {max($column_width, [ord::dbu_to_microns [$master getWidth]])}]
            set stack_height [expr {$stack_height + [snap_up [expr {$macro_height + 2.5}] 2.16]}]
        }
        set stack_height [expr {$stack_height - 2.5}]
        if {$stack_height > $band_height} {
            error "layout: column $slot of band $band is $stack_height um high, the band $band_height um"
        }

        # Stack the macros
        set x [expr {$core_left + ($slot + 0.5) * $slot_width - $column_width / 2}]
        set x [expr {[snap $x 0.144] + 0.122}]
        set y [snap [expr {$band_bottom + ($band_height - $stack_height) / 2}] 2.16]
        foreach entry $column {
            set instance [lindex $entry 1]
            set macro_height [ord::dbu_to_microns [[$instance getMaster] getHeight]]
            place_macro -macro_name [$instance getName] -location [list $x $y] -orientation R0
            set box [$instance getBBox]
            puts "layout: [$instance getName] placed at [ord::dbu_to_microns [$box xMin]]\
                [ord::dbu_to_microns [$box yMin]] [$instance getOrient]"
            set y [expr {$y + [snap_up [expr {$macro_height + 2.5}] 2.16]}]
        }
    }
}
