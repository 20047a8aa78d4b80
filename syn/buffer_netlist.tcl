# Buffer the macro nets of a synthesized netlist by gain and write it out, so that timing can run in
# a fresh OpenSTA process. Timing the whole block in the same OpenROAD process needs more memory
# than the build machine has.

source [file join [file dirname [info script]] timing_common.tcl]
load_design
write_verilog $::env(ARL_BUFFERED)
puts "Buffered netlist written"
