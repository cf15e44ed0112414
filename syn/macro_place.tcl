# Columns are two M5 strap pitches apart, so the rows of every channel keep a strap pair above them
# and the power grid needs no channel repair.
set strap_pitch 5.4
set channel [expr {2 * $strap_pitch}]
set site_width 0.054
set row_height 0.27

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

proc macro_size {inst} {
  set master [$inst getMaster]
  set dbu [[ord::get_db_block] getDefUnits]
  return [list [expr {[$master getWidth] / double($dbu)}] [expr {[$master getHeight] / double($dbu)}]]
}

proc snap {value step} {
  return [expr {round(ceil($value / $step - 1e-6)) * $step}]
}

# tallest first, then by name to keep a unit together
set macros {}
foreach inst [find_macros] {
  lassign [macro_size $inst] width height
  lappend macros [list $height [[$inst getMaster] getName] [$inst getName] $inst]
}
set macros [lsort -index 2 $macros]
set macros [lsort -index 1 $macros]
set macros [lsort -index 0 -real -decreasing $macros]

# Fill columns bottom up, two rows apart. place_macro moves a macro by up to a row to align its pins
# with the tracks, and stacked macros must keep at least one row between them: the fakeram7_128x64 is
# a whole number of rows high, and without a gap its lowest read data pin lies within M4 spacing of
# the blockage of the macro below.
set columns {}
set column {}
set top $core_ly
foreach entry $macros {
  lassign $entry height master name inst
  if { [llength $column] > 0 && $top + $height > $core_uy } {
    lappend columns $column
    set column {}
    set top $core_ly
  }
  lappend column [list $inst $top]
  set top [expr {[snap [expr {$top + $height}] $row_height] + 2 * $row_height}]
}
if { [llength $column] > 0 } {
  lappend columns $column
}

# each column goes to the side with less width so far
set left_x $core_lx
set right_x $core_ux
foreach column $columns {
  set column_width 0.0
  foreach item $column {
    lassign [macro_size [lindex $item 0]] width height
    set column_width [expr {max($column_width, $width)}]
  }
  set left_used [expr {$left_x - $core_lx}]
  set right_used [expr {$core_ux - $right_x}]
  if { $left_used <= $right_used } {
    set x [snap $left_x $site_width]
    set orientation MY
    set left_x [expr {$x + $column_width + $channel}]
    set align_right 1
  } else {
    set x [expr {$right_x - $column_width}]
    set x [expr {floor($x / $site_width + 1e-6) * $site_width}]
    set orientation R0
    set right_x [expr {$x - $channel}]
    set align_right 0
  }
  set below_top {}
  foreach item $column {
    lassign $item inst y
    lassign [macro_size $inst] width height
    # pins sit on the macro's left edge, so the left columns are mirrored and every column keeps its
    # pin edge on a straight line facing the core
    if { $align_right } {
      set macro_x [expr {round(($x + $column_width - $width) / $site_width) * $site_width}]
    } else {
      set macro_x $x
    }
    # raise the macro until the one below is a row away
    for { set try 0 } { 1 } { incr try } {
      place_macro -macro_name [$inst getName] -location [list $macro_x $y] -orientation $orientation
      set bottom [expr {[[$inst getBBox] yMin] / double($dbu)}]
      if { $below_top eq "" || $bottom >= $below_top + $row_height - 1e-6 } {
        break
      }
      if { $try == 3 } {
        error "macro [$inst getName] stays within a row of the macro below"
      }
      set y [expr {$y + $row_height}]
    }
    set below_top [expr {[[$inst getBBox] yMax] / double($dbu)}]
    if { $below_top > $core_uy } {
      error "macro [$inst getName] ends above the core"
    }
  }
}
puts "macro columns: [llength $columns], left edge to [format %.1f $left_x], right edge from\
  [format %.1f $right_x]"
