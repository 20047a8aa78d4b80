# Root table macros of key_front_end in two rows of four, with the standard cells in a band
# between the rows
# The bottom row is R0 and the top row MX, so every macro's clock pin sits at the band and the
# clock tree stays as wide as one row. The pins of a macro face the channel on its left.
set macro_pitch 24.33
set macro_left 3.026
set bottom_row 3.104
set top_row 233.704

for {set tile 0} {$tile < 4} {incr tile} {
  foreach {column row orientation} [list 0 $bottom_row R0 1 $top_row MX] {
    set name "u_root_ram.gen_macros.gen_tile\\\[$tile\\\].gen_column\\\[$column\\\].gen_2048x39.u_macro"
    place_macro -macro_name $name -location [list [expr {$macro_left + $tile * $macro_pitch}] $row] \
      -orientation $orientation
  }
}
