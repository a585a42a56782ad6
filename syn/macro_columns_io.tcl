# PORTS BESIDE THE COLUMNS
# A port on the die edge beside a macro column could reach the core only
# through the pin channels of the macros, so those stretches of the left and
# right edges are kept free of ports.
set block [ord::get_db_block]
set dbu [expr {double([$block getDefUnits])}]
set core [$block getCoreArea]
set die [$block getDieArea]
set edge [expr {round(10.0 * $dbu)}] ;# a macro this close to a core edge is in a column
set span [dict create left {} right {}]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  if {[$box xMin] - [$core xMin] < $edge} {
    set side left
  } elseif {[$core xMax] - [$box xMax] < $edge} {
    set side right
  } else {
    continue
  }
  set low [$box yMin]
  set high [$box yMax]
  if {[dict get $span $side] ne {}} {
    lassign [dict get $span $side] old_low old_high
    set low [expr {min($low, $old_low)}]
    set high [expr {max($high, $old_high)}]
  }
  dict set span $side [list $low $high]
}
dict for {side range} $span {
  if {$range eq {}} {
    continue
  }
  lassign $range low high
  set low [expr {max([$die yMin], $low - ([$core yMin] - [$die yMin]))}]
  set high [expr {min([$die yMax], $high + ([$die yMax] - [$core yMax]))}]
  exclude_io_pin_region -region [format "%s:%.2f-%.2f" $side [expr {$low / $dbu}] [expr {$high / $dbu}]]
}
