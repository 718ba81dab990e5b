# Free list of sur_wot placed by hand, before the macro placer runs
#
# The eight fakeregfile_128x64 of u_alloc.u_free bring their 210 signal pins
# out on one 33.6 um edge, on M4. Placed by the macro placer, that edge faced
# another macro or lay under a supply strap, and the router left hundreds of
# violations there. We stack them in one column near the left of the core,
# turned so that the pin edge faces the open core, with that edge midway
# between two M5 strap pairs and each pin on an M4 track. A strip beside the
# pin edge is kept free of cells, so that the wires can fan out, and the
# macro placer gets a fence that keeps the other macros 50 um away from it.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_height [expr {double([$core yMax] - [$core yMin]) / $dbu}]

# The platform's grid puts an M5 pair every 5.4 um, over 0.24 to 0.604 um
# from the left of the core, so 3.122 um is midway between two pairs.
set strap_pitch 5.4
set strap_gap_middle 3.122
set track_x 0.048
set track_y 0.048
set gap 2.16
set strip 5.0
set open 50.0

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "fakeregfile_128x64" &&
      [string match {u_alloc.u_free.u_ram.rows*} [$inst getName]]} {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]
if {[llength $macros] == 0} {
  puts "free_list.tcl: no fakeregfile_128x64 under u_alloc.u_free, so the macro placer places them all"
  return
}

set master [[$block findInst [lindex $macros 0]] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set column [expr {[llength $macros] * $height + ([llength $macros] - 1) * $gap}]

# The pins sit on the left edge in R0, so MY turns them to the right. The
# pins lie 0.060 um above a multiple of 0.144 um in the macro, and the M4
# tracks 0.012 um above a multiple of 0.048 um, so the bottom of each macro
# goes on a multiple of 0.048 um.
#
# Each pin is 0.024 um wide and ends 0.024 um from the end of a supply
# strip of the macro on M4. A via put on the pin breaks the spacing to that
# strip, and with an M5 track across the pins the router put one on most of
# them. The pin edge therefore goes 0.004 um short of an M5 track (tracks at
# 0.012 um above a multiple of 0.048 um), so that no track crosses a pin.
set pin_edge [expr {$core_x + $strap_gap_middle + 4 * $strap_pitch}]
set pin_edge [expr {0.008 + $track_x * round(($pin_edge - 0.008) / $track_x)}]
set x [expr {$pin_edge - $width}]
set y [expr {$track_y * ceil(($core_y + ($core_height - $column) / 2) / $track_y)}]

foreach name $macros {
  place_macro -macro_name $name -location [list $x $y] -orientation MY -exact
  set y [expr {$y + $height + $gap}]
}

set bottom [expr {[[[$block findInst [lindex $macros 0]] getBBox] yMin] / double($dbu)}]
set top [expr {[[[$block findInst [lindex $macros end]] getBBox] yMax] / double($dbu)}]
# The strip starts past the end caps that tapcell puts beside the macros.
set strip_x [expr {$pin_edge + $::env(MACRO_ROWS_HALO_X) + 1}]
create_blockage -region [list $strip_x [expr {$bottom - 2}] [expr {$pin_edge + $strip}] [expr {$top + 2}]]

# fence of the macro placer, which the flow reads after this script
set ::env(RTLMP_FENCE_LX) [expr {$pin_edge + $open}]
set ::env(RTLMP_FENCE_LY) $core_y
set ::env(RTLMP_FENCE_UX) [expr {double([$core xMax]) / $dbu}]
set ::env(RTLMP_FENCE_UY) [expr {double([$core yMax]) / $dbu}]

# M5 is kept clear for 1 um beside the pins, so that each pin leaves on M4
# before it turns up. Without it the router stacked vias of neighbouring pins
# on the first M5 tracks and left cut and end-of-line spacing faults there.
set m5 [[ord::get_db_tech] findLayer M5]
odb::dbObstruction_create $block $m5 [expr {round($pin_edge * $dbu)}] [expr {round(($bottom - 1) * $dbu)}] \
  [expr {round(($pin_edge + 1.0) * $dbu)}] [expr {round(($top + 1) * $dbu)}]
