# Netlist loading and path summaries shared by the unit and whole-block timing scripts

# Output-port timing groups in the cell libraries are known and harmless
suppress_msg 1212

# Libraries, netlist and constraints; with LEFs given (OpenROAD), the macro nets are buffered.
# With a placed database given instead (OpenROAD), wire loads are estimated from the placement.
proc load_design {} {
  if {[info exists ::env(ARL_LEFS)]} {
    foreach lef $::env(ARL_LEFS) {
      read_lef $lef
    }
  }
  foreach lib $::env(ARL_LIBS) {
    read_liberty $lib
  }
  if {[info exists ::env(ARL_ODB)]} {
    read_db $::env(ARL_ODB)
  } else {
    read_verilog $::env(ARL_NETLIST)
    link_design $::env(ARL_TOP)
  }
  read_sdc $::env(ARL_SDC)

  # Stop on any data port the constraint file missed. The reset is a false path and gets a
  # zero delay here only so that the check can be strict.
  set_input_delay 0 -clock clk [get_ports rst_n]
  if {![check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints]} {
    error "constraints do not cover every port"
  }
  puts "Constraint check passed"

  # ABC cannot see the loads of black-box macros, so the nets into macro pins leave synthesis
  # unbuffered. Under OpenROAD they are buffered by gain before timing, with no placement and so
  # no wire load, as a first estimate of what placement will do.
  if {[info exists ::env(ARL_LEFS)]} {
    repair_design -pre_placement -buffer_gain $::env(ARL_BUFFER_GAIN)
    puts "Buffered before timing"
  }
  if {[info exists ::env(ARL_ODB)]} {
    source $::env(ARL_RC)
    estimate_parasitics -placement
    puts "Parasitics from placement"
  }
}

# Cell name with the hierarchy written with dots, as in a flattened netlist
proc flat_name {object} {
  set name [get_full_name $object]
  regsub {^\\} $name {} name
  return [string map {/ .} $name]
}

# Logic cells on a path, between the launching and the capturing register or port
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

# Width of the group label column
set label_width 28

proc print_header {} {
  puts ""
  puts [format "%-${::label_width}s %8s %5s %6s %6s  %s" "Endpoint group" "Slack" "Cells" "Stage" \
    "Loads" "Worst path"]
}

# One line per group on stdout, and the full path in the detail report
proc summarize {label args} {
  set path_ends {}
  if {[lsearch -exact $args {}] < 0} {
    set path_ends [find_timing_paths -path_delay max {*}$args]
  }
  if {[llength $path_ends] == 0} {
    puts [format "%-${::label_width}s %s" $label "no path"]
    return
  }
  set path_end [lindex $path_ends 0]
  set slack [get_property $path_end slack]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  lassign [worst_stage $path_end] stage loads
  puts [format "%-${::label_width}s %8.1f %5d %6.1f %6d  %s -> %s" $label $slack \
    [path_cells $path_end] $stage $loads $start $end]
  set detail [open $::env(ARL_DETAIL) a]
  puts $detail "==== [string trim $label]"
  close $detail

  # Report the path already found, because report_checks would search the whole design again
  sta::set_report_path_format full
  sta::set_report_path_digits 1
  sta::redirect_file_append_begin $::env(ARL_DETAIL)
  sta::report_path_ends [list $path_end]
  sta::redirect_file_end
}
