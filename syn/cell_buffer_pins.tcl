# READ PORT AND ALLOCATOR PINS
# The link read leaves the block in the cycle of the macro read, and the write bank answers the read
# bank in the same cycle, so these pins share the left end of the channel between the two rows of
# link, free-list and chain macros, where link copy A and the allocator sit. The clock enters there
# too, near the middle of the die, which keeps the insertion delay of the macro clocks short.
set channel_bottom 2900
set channel_top 3230

set_io_pin_constraint -region left:${channel_bottom}-${channel_top} -pin_names {
  clk
  egress_buffer_read_valid egress_buffer_read_cell*
  buffer_egress_link*
  buffer_egress_avoid_valid buffer_egress_avoid_bank*
  ingress_buffer_write_s1 buffer_ingress_ready_s1 buffer_ingress_cell_s1*
  ingress_buffer_link_s1 ingress_buffer_link_cell_s1*
}
