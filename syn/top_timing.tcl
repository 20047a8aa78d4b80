# Worst setup path into every unit instance of a synthesized arl_top, data pins only

source [file join [file dirname [info script]] timing_common.tcl]
set label_width 60
load_design

# Unit instance of a cell: the path up to its first u_ scope, or up to its second for the finer
# grouping, or to its last u_ scope when it has fewer. Names outside any u_ scope belong to the
# top module. A hierarchical netlist writes the scopes with slashes, which are read as dots.
proc scope_of {name depth} {
  set parts [split $name .]
  set scope {}
  set found 0
  set last {}
  foreach part [lrange $parts 0 end-1] {
    lappend scope $part
    if {[string match u_* $part]} {
      set last [join $scope .]
      incr found
      if {$found == $depth} {
        break
      }
    }
  }
  if {$found == 0} {
    return $::env(ARL_TOP)
  }
  return $last
}

# Data endpoints: register D pins and every macro input but its clock. Launch points: the
# registers and macros themselves.
set units [dict create]
set parts [dict create]
set unit_macros [dict create]
set unit_launch [dict create]
set data_pins {}
foreach cell [all_registers -cells] {
  set name [flat_name $cell]
  set pin [get_pins -of_objects $cell -filter "lib_pin_name == D"]
  dict lappend units [scope_of $name 1] $pin
  dict lappend parts [scope_of $name 2] $pin
  dict lappend unit_launch [scope_of $name 1] $cell
  lappend data_pins $pin
}
set macro_count 0
foreach cell [get_cells -hierarchical -filter "ref_name =~ fake*"] {
  set name [flat_name $cell]
  set data {}
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if {![string match *clk [get_property $pin lib_pin_name]]} {
      lappend data $pin
    }
  }
  dict lappend units [scope_of $name 1] {*}$data
  dict lappend parts [scope_of $name 2] {*}$data
  dict lappend unit_macros [scope_of $name 1] $cell
  dict lappend unit_launch [scope_of $name 1] $cell
  lappend data_pins {*}$data
  incr macro_count
}
puts "Macros: $macro_count"
set inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]

file delete -force $::env(ARL_DETAIL)
print_header
foreach unit [lsort -dictionary [dict keys $units]] {
  set pins [dict get $units $unit]
  summarize "$unit ([llength $pins] pins)" -to $pins

  # Paths that leave the unit for another one. Searching from the unit's own launch points keeps
  # each search to the unit's fan-out cone, where a search into the unit from every other one
  # would cover the whole block each time.
  set others {}
  dict for {target endpoints} $units {
    if {$target ne $unit} {
      lappend others {*}$endpoints
    }
  }
  set own {}
  if {[dict exists $unit_launch $unit]} {
    set own [dict get $unit_launch $unit]
  }
  summarize "  $unit to other units" -from $own -to $others
  if {[dict exists $unit_macros $unit]} {
    summarize "  $unit from macros" -from [dict get $unit_macros $unit]
  }
  foreach part [lsort -dictionary [dict keys $parts]] {
    if {$part ne $unit && [string first "$unit." $part] == 0} {
      summarize "  $part" -to [dict get $parts $part]
    }
  }
}
summarize "input to register" -from $inputs -to $data_pins
summarize "to output" -to [all_outputs]
puts "Timing complete"
