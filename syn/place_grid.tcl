# Placement of one level's memory with its macros in the script's grid: pins, global placement of
# the cells around the locked macros and the flow's placed buffering, on the floorplan of the flow.
# The flow's own steps would cut the rows around 9,108 macros for tap cells and lay a power grid
# over them, which no timing here needs and which had not finished cutting rows after 20 minutes.
foreach lib $::env(ARL_LIBS) {
  read_liberty $lib
}
read_db $::env(ARL_FLOORPLAN_ODB)
read_sdc $::env(ARL_SDC)
source $::env(ARL_RC)
set_thread_count $::env(ARL_THREADS)

source [file join [file dirname [info script]] macro_grid.tcl]

place_pins -hor_layers M4 -ver_layers M5
global_placement -density 0.5 -pad_left 0 -pad_right 0
estimate_parasitics -placement
repair_design
write_db $::env(ARL_PLACED_ODB)
