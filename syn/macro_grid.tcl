# Macros of one level's memory in an even grid over the core, in name order, so that the tiles of
# each table sit together. The macros are locked, so no later step moves them.
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x [$core xMin]
set core_y [$core yMin]
set core_w [expr {[$core xMax] - $core_x}]
set core_h [expr {[$core yMax] - $core_y}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]
set count [llength $macros]

# Largest macro sets the pitch, so every cell of the grid holds one with its channel
set macro_w 0
set macro_h 0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set macro_w [expr {max($macro_w, [$master getWidth])}]
  set macro_h [expr {max($macro_h, [$master getHeight])}]
}
set columns [expr {int(ceil(sqrt(double($count) * $core_w * $macro_h / ($core_h * $macro_w))))}]
set rows [expr {int(ceil(double($count) / $columns))}]
set pitch_x [expr {$core_w / $columns}]
set pitch_y [expr {$core_h / $rows}]
if {$pitch_x < $macro_w || $pitch_y < $macro_h} {
  puts "macro grid: $count macros do not fit a $columns by $rows grid"
  exit 1
}

set site [[lindex [$block getRows] 0] getSite]
set site_w [$site getWidth]
set row_h [$site getHeight]
set index 0
foreach entry $macros {
  set inst [lindex $entry 1]
  set column [expr {$index % $columns}]
  set row [expr {$index / $columns}]
  set x [expr {$core_x + $column * $pitch_x + ($pitch_x - $macro_w) / 2}]
  set y [expr {$core_y + $row * $pitch_y + ($pitch_y - $macro_h) / 2}]
  set x [expr {$core_x + (($x - $core_x) / $site_w) * $site_w}]
  set y [expr {$core_y + (($y - $core_y) / $row_h) * $row_h}]
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus LOCKED
  incr index
}
puts "macro grid: $count macros in $columns columns and $rows rows, pitch $pitch_x by $pitch_y"
