# CORE AND ROWS
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]
set site [[lindex [$block getRows] 0] getSite]
set row_height [$site getHeight]
set site_width [$site getWidth]
set margin [expr {round(100.0 * $dbu)}] ;# free core below and above each column

# MACROS BY WRAPPER
set groups [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  regsub {/g_macros.*$} $name {} wrapper
  dict lappend groups $wrapper [list $name [$master getWidth] [$master getHeight]]
}

# SPLIT
# The left column takes the wrappers in name order up to half of the macro
# height, and the right column the rest, so a RAM's macros stay together.
set total 0
dict for {wrapper macros} $groups {
  foreach macro $macros {
    incr total [lindex $macro 2]
  }
}
set columns [dict create left {} right {}]
set left_height 0
foreach wrapper [lsort [dict keys $groups]] {
  set macros [lsort -index 0 [dict get $groups $wrapper]]
  set height 0
  foreach macro $macros {
    incr height [lindex $macro 2]
  }
  if {[dict get $columns right] eq {} && 2 * ($left_height + $height) <= $total} {
    dict lappend columns left {*}$macros
    incr left_height $height
  } else {
    dict lappend columns right {*}$macros
  }
}

# PLACEMENT
# Every macro is mirrored (MX) so that its pins, all on one long edge, face
# up into a channel of its own that opens into the core. The macros block
# Metal2 to Metal4 and global routing finds no Metal5 track between the
# stripes of their power grid, so wires leave a column only through these
# channels.
dict for {side macros} $columns {
  set height 0
  foreach macro $macros {
    incr height [lindex $macro 2]
  }
  set channel [expr {([$core dy] - 2 * $margin - $height) / [llength $macros]}]
  set channel [expr {$channel / $row_height * $row_height}]
  if {$channel < 0} {
    error "macro_columns.tcl: the $side column is taller than the core"
  }
  set y [expr {[$core yMin] + $margin}]
  foreach macro $macros {
    lassign $macro name width macro_height
    if {$side eq "left"} {
      set x [$core xMin]
    } else {
      set x [expr {[$core xMax] - $width}]
      set x [expr {[$core xMin] + ($x - [$core xMin]) / $site_width * $site_width}]
    }
    set y [expr {[$core yMin] + ($y - [$core yMin] + $row_height - 1) / $row_height * $row_height}]
    place_macro -macro_name $name -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
      -orientation MX
    set y [expr {$y + $macro_height + $channel}]
  }
}
