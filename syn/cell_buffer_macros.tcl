# The read mux of every data bit takes one word from each bank, so the four banks of a slice are
# stacked in one column, not spread over the die as the automatic placer leaves them. Facing rows
# (MX below, R0 above) share a channel of standard cells for their pins.
set data_height 336.46
set small_height 385.37
set margin 60.0
set column_pitch 1195.0
set facing_gap 350.0
set back_gap 200.0
set macro_gap 80.0

proc snap {value pitch} {
  return [expr {round($value / $pitch) * $pitch}]
}

proc place {inst x y orientation} {
  place_macro -macro_name [$inst getName] -location [list [snap $x 0.48] [snap $y 0.01]] \
    -orientation $orientation
  $inst setPlacementStatus LOCKED
}

# DATA MACROS
# Slices 0 to 3 form the lower group and slices 4 to 7 the upper one, with the small macros between.
set group_height [expr {4 * $data_height + 2 * $facing_gap + $back_gap}]
set small_base [expr {$margin + $group_height + $back_gap}]
set small_height_all [expr {2 * $small_height + $facing_gap}]
set upper_base [expr {$small_base + $small_height_all + $back_gap}]

set bank_offset [list 0.0 \
  [expr {$data_height + $facing_gap}] \
  [expr {2 * $data_height + $facing_gap + $back_gap}] \
  [expr {3 * $data_height + 2 * $facing_gap + $back_gap}]]
set bank_orientation {MX R0 MX R0}

foreach inst [[ord::get_db_block] getInsts] {
  set name [string map {\\ ""} [$inst getName]]
  if {![regexp {^g_data\[(\d)\]\..*g_slice\[(\d)\]\.u_macro$} $name -> bank slice]} {
    continue
  }
  set base [expr {$slice < 4 ? $margin : $upper_base}]
  set x [expr {$margin + ($slice % 4) * $column_pitch}]
  set y [expr {$base + [lindex $bank_offset $bank]}]
  place $inst $x $y [lindex $bank_orientation $bank]
}

# LINK, FREE LIST AND CHAIN MACROS
# Each RAM takes one pair of facing columns: two macros in the lower row (MX) and two above them
# (R0). Link copy A sits at the left edge, beside the pins of the read port, because its output
# leaves the block in the cycle of the macro read. The walker reads copy B and feeds the free
# lists, so those two pairs are neighbours.
set small_columns [list \
  [list "u_link_a/g_macros.g_block\[0\]" "u_link_a/g_macros.g_block\[2\]"] \
  [list "u_link_a/g_macros.g_block\[1\]" "u_link_a/g_macros.g_block\[3\]"] \
  [list "g_bank\[0\].u_free_list" "g_bank\[2\].u_free_list"] \
  [list "g_bank\[1\].u_free_list" "g_bank\[3\].u_free_list"] \
  [list "u_link_b/g_macros.g_block\[0\]" "u_link_b/g_macros.g_block\[2\]"] \
  [list "u_link_b/g_macros.g_block\[1\]" "u_link_b/g_macros.g_block\[3\]"] \
  [list "u_chain_fifo/g_ram\[0\].u_sram/g_macros.g_block\[0\]" \
    "u_chain_fifo/g_ram\[1\].u_sram/g_macros.g_block\[0\]"] \
  [list "u_chain_fifo/g_ram\[0\].u_sram/g_macros.g_block\[1\]" \
    "u_chain_fifo/g_ram\[1\].u_sram/g_macros.g_block\[1\]"]]

proc find_macro {prefix} {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    set name [string map {\\ ""} [$inst getName]]
    if {[string first $prefix $name] == 0 && [[$inst getMaster] getType] == "BLOCK"} {
      lappend found $inst
    }
  }
  if {[llength $found] != 1} {
    error "expected one macro under $prefix, found [llength $found]"
  }
  return [lindex $found 0]
}

set upper_row [expr {$small_base + $small_height + $facing_gap}]
set x $margin
foreach column $small_columns {
  lassign $column lower_prefix upper_prefix
  set lower [find_macro $lower_prefix]
  set upper [find_macro $upper_prefix]
  place $lower $x $small_base MX
  place $upper $x $upper_row R0
  set width [expr {max([[$lower getMaster] getWidth], [[$upper getMaster] getWidth]) / 1000.0}]
  set x [expr {$x + $width + $macro_gap}]
}

foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getType] == "BLOCK" && [$inst getPlacementStatus] != "LOCKED"} {
    error "macro [$inst getName] has no place in the cell buffer floorplan"
  }
}
