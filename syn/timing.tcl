source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset tree is not buffered before placement, so recovery and removal are left to the layout and
# only data pins are timed here.
set_false_path -to [all_registers -async_pins]

# Synthesis leaves nets of several thousand loads unbuffered, which no layout would keep, so they
# are buffered here as repair_design does in layout, with no wire length because nothing is placed.
repair_design -max_wire_length 0

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]

  puts "SETUP $corner"
  report_checks -path_delay max -scenes $corner -fields {slew cap fanout} -digits 3
  puts "worst setup slack $corner [format %.3f [expr {1e9 * [sta::worst_slack_scene $scene max]}]] ns"

  puts "HOLD $corner"
  report_checks -path_delay min -scenes $corner -fields {slew cap fanout} -digits 3
  puts "worst hold slack $corner [format %.3f [expr {1e9 * [sta::worst_slack_scene $scene min]}]] ns"
}
