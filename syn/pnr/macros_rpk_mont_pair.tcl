# PAIR MACRO PLACEMENT
# Serves rpk_mont_pair and rpk_ecc_mul. rpk_mont has its pins on its left
# and bottom edges, so mont0 is mirrored and both multipliers face the
# channel between them, where the operand file (pair only) and the control
# are placed. The space below the blocks takes the routes to their bottom
# pins.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set left [expr {[$core xMin] / double($dbu)}]
set right [expr {[$core xMax] / double($dbu)}]
set bottom [expr {[$core yMin] / double($dbu)}]
set edge 2
set below 20
set gap 6

set monts {}
set memories {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[$master getName] eq "rpk_mont"} {
    dict set monts [$inst getName] $inst
  } else {
    dict set memories [$inst getName] $inst
  }
}
set names [lsort [dict keys $monts]]
set width [expr {[[[dict get $monts [lindex $names 0]] getMaster] getWidth] / double($dbu)}]
set height [expr {[[[dict get $monts [lindex $names 0]] getMaster] getHeight] / double($dbu)}]

# MULTIPLIERS
set y [expr {$bottom + $below}]
place_macro -macro_name [lindex $names 0] -location [list [expr {$left + $edge}] $y] \
  -orientation MY
place_macro -macro_name [lindex $names 1] -location [list [expr {$right - $edge - $width}] $y] \
  -orientation R0

# OPERAND FILE
# One column in the middle of the channel, level with the multipliers' pins.
set center [expr {($left + $right) / 2}]
set y [expr {$bottom + $below + 0.2 * $height}]
foreach name [lsort [dict keys $memories]] {
  set master [[dict get $memories $name] getMaster]
  set w [expr {[$master getWidth] / double($dbu)}]
  set h [expr {[$master getHeight] / double($dbu)}]
  place_macro -macro_name $name -location [list [expr {$center - $w / 2}] $y] -orientation R0
  set y [expr {$y + $h + $gap}]
}
