# Synthesis and timing of one top

# Parse the option pairs
set options [dict create -threads 1 -effort medium -reset "" -stages ""]
set libraries {}
set parameters {}
set defines {}
set keep_modules {}
set dont_use {}
if {[llength $argv] % 2 != 0} {
    error "synth: options come in pairs, got: $argv"
}
foreach {name value} $argv {
    switch -- $name {
        -lib { lappend libraries $value }
        -param { lappend parameters $value }
        -define { lappend defines $value }
        -keep { lappend keep_modules {*}$value }
        -dont_use { lappend dont_use {*}$value }
        -top - -filelist - -sdc - -out - -threads - -effort - -reset - -stages {
            dict set options $name $value
        }
        default { error "synth: unknown option $name" }
    }
}

# Check the required options
foreach required {-top -filelist -sdc -out} {
    if {![dict exists $options $required]} {
        error "synth: $required is missing"
    }
}
if {[llength $libraries] == 0} {
    error "synth: no -lib given"
}
set top [dict get $options -top]
set out [dict get $options -out]
file mkdir $out

proc progress {text} {
    puts "synth: $text"
    flush stdout
}

# Read the file list, refusing lines it can't place
proc read_file_list {path} {
    set sources {}
    set includes {}
    set channel [open $path r]
    set lines [split [read $channel] "\n"]
    close $channel
    foreach line $lines {
        set line [string trim $line]
        if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
            continue
        }
        if {[string match "+incdir+*" $line]} {
            foreach folder [lrange [split $line "+"] 2 end] {
                if {$folder ne ""} {
                    lappend includes $folder
                }
            }
            continue
        }
        if {[string match "-*" $line] || [string match "+*" $line]} {
            error "synth: $path: line not understood: $line"
        }
        lappend sources $line
    }
    if {[llength $sources] == 0} {
        error "synth: $path lists no source"
    }
    return [list $sources $includes]
}

# Read libraries, standard cells first
progress "reading [llength $libraries] libraries"
foreach library $libraries {
    read_liberty $library
}
if {[llength $dont_use] > 0} {
    set_dont_use $dont_use
}
set_thread_count [dict get $options -threads]

# Name the design
lassign [read_file_list [dict get $options -filelist]] sources includes
set rtl_options [list -top $top]
foreach folder $includes {
    lappend rtl_options -include $folder
}
foreach define $defines {
    lappend rtl_options -define $define
}
foreach parameter $parameters {
    lappend rtl_options -parameter $parameter
}
if {[dict get $options -reset] ne ""} {
    set_reset_inputs [dict get $options -reset]
}
if {[llength $keep_modules] > 0} {
    set_keep_hierarchy $keep_modules
}
read_rtl {*}$rtl_options {*}$sources

# Map kept instances to their modules
progress "elaborating $top from [llength $sources] files"
link_design
set unit_of [dict create]
foreach cell [get_cells -hierarchical *] {
    if {[get_property $cell is_hierarchical]} {
        dict set unit_of [get_full_name $cell] [get_property $cell ref_name]
    }
}

# Constrain and build
read_sdc [dict get $options -sdc]
progress "synthesizing $top at [dict get $options -effort] effort"
set synthesis_options [list -effort [dict get $options -effort]]
if {[dict get $options -stages] ne ""} {
    file mkdir [dict get $options -stages]
    lappend synthesis_options -stages [dict get $options -stages]
}
synthesize {*}$synthesis_options

# Keep the full reports for reading
progress "writing reports to $out"
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate > $out/estimate.txt
report_checks -path_count 10 -as_given > $out/paths.txt
report_checks -path_count 10000000 -format end -as_given > $out/endpoints.txt
write_netlist $out/$top.v

proc instance_of {name} {
    set slash [string first "/" $name]
    if {$slash < 0} {
        return "-"
    }
    return [string range $name 0 [expr {$slash - 1}]]
}

proc pin_instance {name} {
    set slash [string last "/" $name]
    if {$slash < 0} {
        return "-"
    }
    return [instance_of [string range $name 0 [expr {$slash - 1}]]]
}

proc write_table {path header rows} {
    set channel [open $path w]
    puts $channel [join $header "\t"]
    foreach row $rows {
        puts $channel [join $row "\t"]
    }
    close $channel
}

# Count cells per kept instance
set registers [dict create]
foreach cell [all_registers -cells] {
    dict set registers [get_full_name $cell] 1
}
set counts [dict create]
set macro_rows {}
foreach cell [get_cells *] {
    set name [get_full_name $cell]
    set instance [instance_of $name]
    if {![dict exists $counts $instance]} {
        dict set counts $instance [list 0 0 0 0.0]
    }
    lassign [dict get $counts $instance] cells flops macros area
    incr cells
    set area [expr {$area + [get_property $cell area]}]
    if {[get_property $cell is_macro]} {
        incr macros
        lappend macro_rows [list $name [get_property $cell ref_name] $instance]
    } elseif {[dict exists $registers $name]} {
        incr flops
    }
    dict set counts $instance [list $cells $flops $macros $area]
}
set unit_rows {}
foreach instance [lsort [dict keys $counts]] {
    set unit $top
    if {$instance ne "-"} {
        if {![dict exists $unit_of $instance]} {
            error "synth: cells under $instance, which is no kept instance"
        }
        set unit [dict get $unit_of $instance]
    }
    lassign [dict get $counts $instance] cells flops macros area
    lappend unit_rows [list $instance $unit $cells $flops $macros [format %.3f $area]]
}
write_table $out/units.tsv {instance unit cells registers macros area} $unit_rows
write_table $out/macros.tsv {instance cell owner} [lsort -index 0 $macro_rows]

# Convert the endpoint report, one line per endpoint
set endpoint_rows {}
set channel [open $out/endpoints.txt r]
foreach line [split [read $channel] "\n"] {
    if {$line eq ""} {
        continue
    }
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> endpoint slack startpoint]} {
        close $channel
        error "synth: endpoint report line not understood: $line"
    }
    lappend endpoint_rows [list $slack $endpoint [pin_instance $endpoint] $startpoint [pin_instance $startpoint]]
}
close $channel
if {[llength $endpoint_rows] == 0} {
    error "synth: no timed endpoint"
}
write_table $out/endpoints.tsv {slack endpoint endpoint_instance startpoint startpoint_instance} $endpoint_rows

# Take the layout estimate's worst slack from its paths
set estimate_slack ""
set channel [open $out/estimate.txt r]
foreach line [split [read $channel] "\n"] {
    if {[regexp {^Path from .*, slack (\S+)$} $line -> slack]} {
        if {$estimate_slack eq "" || $slack < $estimate_slack} {
            set estimate_slack $slack
        }
    }
}
close $channel
if {$estimate_slack eq ""} {
    error "synth: the layout estimate names no path"
}

# Sum up timing at the given period
set timing_rows {}
foreach clock [all_clocks] {
    lappend timing_rows [list clock [get_full_name $clock] [get_property $clock period]]
}
lappend timing_rows [list worst_slack - [format %.1f [worst_slack -as_given]]]
lappend timing_rows [list total_negative_slack - [format %.1f [total_negative_slack -as_given]]]
lappend timing_rows [list estimate_worst_slack - [format %.1f $estimate_slack]]
lappend timing_rows [list endpoints - [llength $endpoint_rows]]
write_table $out/timing.tsv {item name value} $timing_rows

progress "done, netlist in $out/$top.v"
