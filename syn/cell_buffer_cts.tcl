# MACRO CLOCK
# The latency balancer of clock tree synthesis delays the macro clocks by a chain of buffers to
# the insertion delay of the register tree. The link read is the one tight path that starts at a
# macro, and it ends at an output port that is timed against the ideal clock, so the chain only
# costs it slack. The chain is removed after clock tree synthesis, and the repair that follows
# times every flop-to-macro and macro-to-flop path on the clock tree as it is then.
rename clock_tree_synthesis cell_buffer_balanced_clock_tree_synthesis

proc clock_tree_synthesis {args} {
  cell_buffer_balanced_clock_tree_synthesis {*}$args

  set delay_buffers [get_cells -quiet delaybuf_*]
  if {[llength $delay_buffers] > 0} {
    remove_buffers {*}[lmap cell $delay_buffers {get_full_name $cell}]
  }
  if {[llength [get_cells -quiet delaybuf_*]] > 0} {
    error "the delay buffers of the macro clock tree were not removed"
  }
}
