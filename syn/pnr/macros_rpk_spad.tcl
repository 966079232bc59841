# SCRATCHPAD MACRO PLACEMENT
# The SRAM pins are all on one edge, so the macros stand in four columns of
# four, two columns facing each of two channels: banks 0 and 1 around the
# left channel, banks 2 and 3 around the right one. The bank logic and the
# clock leaves sit in the channels, next to every pin they drive, which
# keeps the macros' clock close to the flops' own.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set left [expr {[$core xMin] / double($dbu)}]
set right [expr {[$core xMax] / double($dbu)}]
set bottom [expr {[$core yMin] / double($dbu)}]
set top [expr {[$core yMax] / double($dbu)}]
set channel 22
set gap 4

set master [[ord::get_db] findMaster fakeram_256x64]
set width [expr {[$master getWidth] / double($dbu)}]
set height [expr {[$master getHeight] / double($dbu)}]

set span [expr {4 * $width + 2 * $channel + $gap}]
set x0 [expr {($left + $right - $span) / 2}]
set columns [list \
  0 $x0 MY \
  1 [expr {$x0 + $width + $channel}] R0 \
  2 [expr {$x0 + 2 * $width + $channel + $gap}] MY \
  3 [expr {$x0 + 3 * $width + 2 * $channel + $gap}] R0]
set stack [expr {4 * $height + 3 * $gap}]
set y0 [expr {($bottom + $top - $stack) / 2}]

foreach {bank x orientation} $columns {
  for {set row 0} {$row < 4} {incr row} {
    set y [expr {$y0 + $row * ($height + $gap)}]
    place_macro -macro_name "g_bank\\\[$bank\\\].u_ram.g_macro\\\[$row\\\].u_macro" \
      -location [list $x $y] -orientation $orientation
  }
}
