# Time the reset from the clock tree on. Placement has buffered the reset net
# by then, so the exception on the clear and preset pins is dropped. A unit
# without registers has none.
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}

# At the top, rst_ni is asynchronous and reaches only the reset synchronizer,
# on the data pin of the first stage of the core's reset and on the clear of
# the port reset flop, so it stays false. In a unit, rst_ni is the
# synchronized reset and is timed like any input.
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0 && [llength [get_cells -quiet u_rst_sync*]] == 0} {
  unset_path_exceptions -from $reset_port
  puts "reset timing: rst_ni is timed"
} else {
  puts "reset timing: rst_ni stays false"
}
