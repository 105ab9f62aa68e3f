# Time the reset from the clock tree on. Placement has buffered the reset net
# by then, so both exceptions that the SDC holds for it are dropped. A unit
# without registers has neither.
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  unset_path_exceptions -from $reset_port
}
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}
