# Unmirrored macro pins

# Turn each macro that the placer mirrored about its vertical axis back, in the same footprint.
# The fakeregfile pins on M4 sit on the routing grid only unmirrored, and the detailed router
# could not reach them on the mirrored side.
foreach instance [[ord::get_db_block] getInsts] {
    if {![[$instance getMaster] isBlock]} {
        continue
    }
    switch -- [$instance getOrient] {
        MY { set orient R0 }
        R180 { set orient MX }
        default { continue }
    }
    set box [$instance getBBox]
    set x [$box xMin]
    set y [$box yMin]
    $instance setPlacementStatus PLACED
    $instance setOrient $orient
    $instance setLocation $x $y
    $instance setPlacementStatus FIRM
    puts "layout: [$instance getName] turned to $orient at [ord::dbu_to_microns $x] [ord::dbu_to_microns $y]"
}
