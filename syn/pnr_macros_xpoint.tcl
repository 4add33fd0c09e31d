# Macro placement of the crosspoint

# Place the six RAM macros by hand in three columns, with every pin edge
# facing a wide channel of standard cells. All 210 signal pins of a macro are
# on one edge in M4. The macro placer puts the macros in a row with 4 um
# between the pins of one and the back of the next, and detailed route then
# leaves about 2,000 violations there. The outer columns sit at the core
# edges with their pins inward, and the middle two are placed back to back.
set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]
if {[llength $macros] != 6} {
  error "expected six macros in the crosspoint, found [llength $macros]"
}

# Find the core, the site and the macro size in microns
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_x0 [expr {[$core xMin] / double($dbu)}]
set core_y0 [expr {[$core yMin] / double($dbu)}]
set core_x1 [expr {[$core xMax] / double($dbu)}]
set core_y1 [expr {[$core yMax] / double($dbu)}]
set row [lindex [$block getRows] 0]
set site_width [expr {[[$row getSite] getWidth] / double($dbu)}]
set row_height [expr {[[$row getSite] getHeight] / double($dbu)}]
set master [[$block findInst [lindex $macros 0]] getMaster]
set width [expr {[$master getWidth] / double($dbu)}]
set height [expr {[$master getHeight] / double($dbu)}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Round a position to the site and row grid
proc snap {value origin step} {
  return [expr {$origin + round(($value - $origin) / $step) * $step}]
}

# Work out the columns and rows
set left_x [snap [expr {$core_x0 + $halo_x}] $core_x0 $site_width]
set right_x [snap [expr {$core_x1 - $halo_x - $width}] $core_x0 $site_width]
set middle_x [snap [expr {($core_x0 + $core_x1) / 2.0 - $width}] $core_x0 $site_width]
set bottom_y [snap [expr {$core_y0 + $halo_y}] $core_y0 $row_height]
set top_y [snap [expr {$core_y1 - $halo_y - $height}] $core_y0 $row_height]
set middle_y [snap [expr {($core_y0 + $core_y1 - $height) / 2.0}] $core_y0 $row_height]

# Place each macro, with MY turning its pins to the right
set places [list \
  [list $left_x $bottom_y MY] [list $left_x $top_y MY] \
  [list $middle_x $middle_y R0] [list [expr {$middle_x + $width}] $middle_y MY] \
  [list $right_x $bottom_y R0] [list $right_x $top_y R0]]
foreach name $macros place $places {
  lassign $place x y orientation
  puts "place $name at ($x, $y) $orientation"
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}
