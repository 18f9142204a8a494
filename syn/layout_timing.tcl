source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# CELLS AND AREA
set logic_cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type == "BLOCK"} {
    incr macros
  } elseif {$type == "CORE" && ![regexp {fill|decap|tap} [$master getName]]} {
    incr logic_cells
  }
}
puts "CELLS"
puts "logic cells $logic_cells"
puts "macros $macros"
report_design_area

# ROUTING
# Signal nets with two or more pins and no wire are counted, so a partial route cannot pass.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts "ROUTING"
puts "unrouted nets $unrouted"

# CONSTRAINTS
# Every input and output must carry a delay and every endpoint a clock, or the slacks below leave
# paths out.
set constrained [check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay \
  -no_clock -loops -multiple_clock]
puts "CONSTRAINTS"
puts "constraint check [expr {$constrained ? {clean} : {failed}}]"

# TIMING
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]

  puts "SETUP $corner"
  report_checks -path_delay max -scenes $corner -digits 3
  puts "worst setup slack $corner [format %.3f [expr {1e9 * [sta::worst_slack_scene $scene max]}]] ns"

  puts "HOLD $corner"
  report_checks -path_delay min -scenes $corner -digits 3
  puts "worst hold slack $corner [format %.3f [expr {1e9 * [sta::worst_slack_scene $scene min]}]] ns"
}
