# REGISTER-FILE MACRO PLACEMENT
# The eight banks stand in a grid spread evenly over the core, so that the
# bank select and bypass logic between them reaches every bank's pins over
# channels of equal width.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set left [expr {[$core xMin] / double($dbu)}]
set right [expr {[$core xMax] / double($dbu)}]
set bottom [expr {[$core yMin] / double($dbu)}]
set top [expr {[$core yMax] / double($dbu)}]

set banks {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    dict set banks [$inst getName] $inst
  }
}
set names [lsort -dictionary [dict keys $banks]]
set master [[dict get $banks [lindex $names 0]] getMaster]
set width [expr {[$master getWidth] / double($dbu)}]
set height [expr {[$master getHeight] / double($dbu)}]

# GRID
# The shape with the widest narrowest channel is taken.
set count [llength $names]
set best_gap -1
for {set columns_try 1} {$columns_try <= $count} {incr columns_try} {
  set rows_try [expr {int(ceil($count / double($columns_try)))}]
  set gx [expr {($right - $left - $columns_try * $width) / ($columns_try + 1)}]
  set gy [expr {($top - $bottom - $rows_try * $height) / ($rows_try + 1)}]
  set gap [expr {min($gx, $gy)}]
  if {$gap > $best_gap} {
    lassign [list $gap $columns_try $rows_try $gx $gy] best_gap columns rows gap_x gap_y
  }
}
if {$best_gap < 2} {
  error "register-file banks do not fit the core (narrowest channel $best_gap um)"
}

set index 0
foreach name $names {
  set column [expr {$index % $columns}]
  set row [expr {$index / $columns}]
  set x [expr {$left + $gap_x + $column * ($width + $gap_x)}]
  set y [expr {$bottom + $gap_y + $row * ($height + $gap_y)}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr index
}
