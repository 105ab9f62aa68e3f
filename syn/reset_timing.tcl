# Time the reset from the clock tree on. Placement has buffered the reset net
# by then, so both exceptions that the SDC holds for it are dropped.
unset_path_exceptions -from [get_ports rst_ni]
unset_path_exceptions -to [all_registers -async_pins]
