# Worst setup path into every unit instance of a synthesized arl_top, data pins only

# Output-port timing groups in the cell libraries are known and harmless
suppress_msg 1212

if {[info exists ::env(ARL_LEFS)]} {
  foreach lef $::env(ARL_LEFS) {
    read_lef $lef
  }
}
foreach lib $::env(ARL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ARL_NETLIST)
link_design $::env(ARL_TOP)
read_sdc $::env(ARL_SDC)

set_input_delay 0 -clock clk [get_ports rst_n]
if {![check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints]} {
  error "constraints do not cover every port"
}
puts "Constraint check passed"

# ABC cannot see the loads of black-box macros, so the nets into macro pins leave synthesis
# unbuffered. Under OpenROAD (LEFs given) those nets are buffered by gain before timing, with no
# placement and so no wire load, as a first estimate of what placement will do.
if {[info exists ::env(ARL_LEFS)]} {
  repair_design -pre_placement -buffer_gain $::env(ARL_BUFFER_GAIN)
  puts "Buffered before timing"
}

# Unit instance of a flattened name: the path up to its first u_ scope, or up to its second for
# the finer grouping, or to its last u_ scope when it has fewer. Names outside any u_ scope belong
# to the top module.
proc scope_of {name depth} {
  regsub {^\\} $name {} name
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

proc path_cells {path_end} {
  set cells {}
  foreach point [get_property $path_end points] {
    set pin [get_full_name [get_property $point pin]]
    set cell [expr {[string first / $pin] < 0 ? $pin : [file dirname $pin]}]
    if {[lsearch -exact $cells $cell] < 0} {
      lappend cells $cell
    }
  }
  return [expr {[llength $cells] - 2}]
}

# Slowest single stage of a path and the number of loads on the net it drives. Synthesis does not
# buffer the nets into macro pins, so a stage of several hundred ps marks a net that placement
# will buffer rather than logic depth.
proc worst_stage {path_end} {
  set worst 0.0
  set worst_pin {}
  set previous {}
  foreach point [get_property $path_end points] {
    set arrival [get_property $point arrival]
    if {$previous ne {} && $arrival - $previous > $worst} {
      set worst [expr {$arrival - $previous}]
      set worst_pin [get_property $point pin]
    }
    set previous $arrival
  }
  set loads 0
  if {$worst_pin ne {}} {
    set loads [expr {[llength [get_pins -of_objects [get_nets -of_objects $worst_pin]]] - 1}]
  }
  return [list $worst $loads]
}

proc summarize {label args} {
  set path_ends [find_timing_paths -path_delay max {*}$args]
  if {[llength $path_ends] == 0} {
    puts [format "%-60s %s" $label "no path"]
    return
  }
  set path_end [lindex $path_ends 0]
  set slack [get_property $path_end slack]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  lassign [worst_stage $path_end] stage loads
  puts [format "%-60s %8.1f %5d %6.1f %6d  %s -> %s" $label $slack [path_cells $path_end] $stage \
    $loads $start $end]
  set detail [open $::env(ARL_DETAIL) a]
  puts $detail "==== [string trim $label]"
  close $detail
  report_checks -path_delay max {*}$args -format full -digits 1 >> $::env(ARL_DETAIL)
}

# Data endpoints: register D pins and every macro input but its clock
set units [dict create]
set parts [dict create]
set unit_macros [dict create]
set data_pins {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  set pin [get_pins -of_objects $cell -filter "lib_pin_name == D"]
  dict lappend units [scope_of $name 1] $pin
  dict lappend parts [scope_of $name 2] $pin
  lappend data_pins $pin
}
set macro_count 0
foreach cell [get_cells -hierarchical -filter "ref_name =~ fake*"] {
  set name [get_full_name $cell]
  set data {}
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if {![string match *clk [get_property $pin lib_pin_name]]} {
      lappend data $pin
    }
  }
  dict lappend units [scope_of $name 1] {*}$data
  dict lappend parts [scope_of $name 2] {*}$data
  lappend data_pins {*}$data
  dict lappend unit_macros [scope_of $name 1] $cell
  incr macro_count
}
puts "Macros: $macro_count"

file delete -force $::env(ARL_DETAIL)
puts ""
puts [format "%-60s %8s %5s %6s %6s  %s" "Endpoint group" "Slack" "Cells" "Stage" "Loads" \
  "Worst path"]
foreach unit [lsort -dictionary [dict keys $units]] {
  set pins [dict get $units $unit]
  summarize "$unit ([llength $pins] pins)" -to $pins
  if {[dict exists $unit_macros $unit]} {
    summarize "  $unit from macros" -from [dict get $unit_macros $unit]
  }
  foreach part [lsort -dictionary [dict keys $parts]] {
    if {$part ne $unit && [string first "$unit." $part] == 0} {
      summarize "  $part" -to [dict get $parts $part]
    }
  }
}
set inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
summarize "input to register" -from $inputs -to $data_pins
summarize "to output" -to [all_outputs]
