# Worst setup path into each pipeline stage of a synthesized unit, data pins only

source [file join [file dirname [info script]] timing_common.tcl]
load_design

# Registers group by the stage suffix in their names, and by their own name without one
proc stage_of {name} {
  if {[regexp {_(s[0-9]+)(?![0-9])} $name -> stage]} {
    return $stage
  }
  regexp {^[^\[\.\$ ]+} $name base
  return $base
}

set groups [dict create]
set data_pins {}
foreach cell [all_registers -cells] {
  set pin [get_pins -of_objects $cell -filter "lib_pin_name == D"]
  dict lappend groups [stage_of [flat_name $cell]] $pin
  lappend data_pins $pin
}
set inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set launch [all_registers -clock_pins]

file delete -force $::env(ARL_DETAIL)
print_header
foreach stage [lsort -dictionary [dict keys $groups]] {
  set pins [dict get $groups $stage]
  summarize "$stage ([llength $pins] D pins)" -to $pins
  summarize "  $stage from registers" -from $launch -to $pins
}
summarize "input to register" -from $inputs -to $data_pins
summarize "register to output" -from $launch -to [all_outputs]
summarize "input to output" -from $inputs -to [all_outputs]
