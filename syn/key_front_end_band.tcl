# Placement blockages of key_front_end outside the band between its two macro rows
# Without them the placer also fills the channels between the macros and the strip that the core
# keeps right of the rows for the power rails, and the flops spread along the macros. They are
# added after macro placement, which would count them against the cells' room.
set bottom_row_top 169.72
set top_row_bottom 233.744
set halo 2.0
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set band_bottom [expr {int(($bottom_row_top + $halo) * $dbu)}]
set band_top [expr {int(($top_row_bottom - $halo) * $dbu)}]
odb::dbBlockage_create $block [$core xMin] [$core yMin] [$core xMax] $band_bottom
odb::dbBlockage_create $block [$core xMin] $band_top [$core xMax] [$core yMax]
