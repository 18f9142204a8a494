# ROWS
# Every SG13G2 SRAM macro has its pins on its bottom edge, which MX turns to the top. Rows are cut
# close to every macro, and a hard blockage keeps cells out of the band in front of each pin edge,
# where the macro pins leave through the channel. The 200 um gaps between macros that turn their
# backs to each other therefore hold rows. Clock tree synthesis puts the leaf buffer of the four
# banks of a slice at their centroid, which lies in such a gap, and with no row there detailed
# placement could not legalize it.
lassign $::env(MACRO_PLACE_HALO) side_halo pin_halo
set back_halo 20

cut_rows -halo_width_x $side_halo -halo_width_y $back_halo

set block [ord::get_db_block]
set unit [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] != "BLOCK"} {
    continue
  }
  set box [$inst getBBox]
  set left [expr {[$box xMin] - round($side_halo * $unit)}]
  set right [expr {[$box xMax] + round($side_halo * $unit)}]
  switch [$inst getOrient] {
    MX {
      set bottom [$box yMax]
      set top [expr {[$box yMax] + round($pin_halo * $unit)}]
    }
    R0 {
      set bottom [expr {[$box yMin] - round($pin_halo * $unit)}]
      set top [$box yMin]
    }
    default {
      error "macro [$inst getName] has orientation [$inst getOrient], not MX or R0"
    }
  }
  odb::dbBlockage_create $block $left $bottom $right $top
}
