# SRAM macro placement of lb_mbist_top, sourced by the flow ahead of the macro placer.
# Every fakeram7 macro has all its pins on its left edge. We put the 2048 x 39 and
# 64 x 21 macros against the right edge of the core, one above the other, and the
# 256 x 34 macro mirrored against the left edge, so that every pin column faces the
# standard cells.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set row [lindex [$block getRows] 0]
set site_width [[$row getSite] getWidth]
set row_height [[$row getSite] getHeight]
# The flow reads halo_x and halo_y after this file, so our names differ
set macro_halo [expr {round([lindex $::env(MACRO_PLACE_HALO) 1] * $dbu)}]

proc macro_of { block master_name } {
  set found {}
  foreach inst [$block getInsts] {
    if { [[$inst getMaster] getName] eq $master_name } {
      lappend found $inst
    }
  }
  if { [llength $found] != 1 } {
    error "expected one $master_name, found [llength $found]"
  }
  return [lindex $found 0]
}

# Snap down to the site and row grid of the core
proc snap { value origin step } {
  return [expr {$origin + (($value - $origin) / $step) * $step}]
}

proc place { inst x y orientation } {
  global dbu
  place_macro -macro_name [$inst getName] -orientation $orientation \
    -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
  $inst setPlacementStatus FIRM
}

set large [macro_of $block fakeram7_2048x39]
set medium [macro_of $block fakeram7_256x34]
set small [macro_of $block fakeram7_64x21]

# Right edge, the large macro at the bottom and the small one above it
set large_master [$large getMaster]
set x [snap [expr {[$core xMax] - [$large_master getWidth]}] [$core xMin] $site_width]
set y [$core yMin]
place $large $x $y R0

set small_master [$small getMaster]
set x [snap [expr {[$core xMax] - [$small_master getWidth]}] [$core xMin] $site_width]
set y [snap [expr {$y + [$large_master getHeight] + 2 * $macro_halo + $row_height}] [$core yMin] $row_height]
if { $y + [$small_master getHeight] > [$core yMax] } {
  error "core too short for the 2048 x 39 and 64 x 21 macros"
}
place $small $x $y R0

# Left edge, mirrored, halfway up
set medium_master [$medium getMaster]
set y [expr {([$core yMin] + [$core yMax] - [$medium_master getHeight]) / 2}]
place $medium [$core xMin] [snap $y [$core yMin] $row_height] MY
