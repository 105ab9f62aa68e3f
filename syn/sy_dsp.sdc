# CLOCK
set clock_period 2353.0
create_clock -name clk -period $clock_period [get_ports clk_i]

# PORT BUDGET
# Every data port gives up to 30% of the period to logic outside the core, and
# holds from the launching edge (minimum 0).
set input_max [expr {0.30 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set data_inputs [all_inputs -no_clocks]

# The logic beyond the ports runs from registers on a tree balanced with this
# one, so the port delays count from the arrival of clk at one register of the
# block and follow its tree latency at each corner. Counted from clk_i, a unit
# laid out alone sees its whole tree latency as skew on every port path,
# against hold at the inputs and setup at the outputs, and the large DTCM has
# some 500 ps of it.
#
# The reference stands for the median insertion delay of the tree, which does
# not exist yet when this file is read. It is the flip-flop whose clock pin
# sorts first by full name. The tree reaches the RAM macros on a branch of its
# own, far earlier than the flip-flops, while the flip-flops make up nearly
# every sink and lie close together, so any of them is near the median. The
# name keeps the choice apart from the order in which a tool lists its
# netlist. A block without flip-flops counts from clk_i.
set flop_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![get_property [get_cells -of_objects $pin] is_memory]} {
    lappend flop_pins [get_full_name $pin]
  }
}
set reference {}
if {[llength $flop_pins] > 0} {
  set reference [list -reference_pin [get_pins [lindex [lsort -dictionary $flop_pins] 0]]]
}

set_input_delay -clock clk {*}$reference -max $input_max $data_inputs
set_input_delay -clock clk {*}$reference -min 0.0 $data_inputs
set_output_delay -clock clk {*}$reference -max $output_max [all_outputs]
set_output_delay -clock clk {*}$reference -min 0.0 [all_outputs]

# TRACE PORTS
# The trc_* outputs of a unit feed only the commit monitor of the testbench.
# The core leaves them open and synthesis removes them, so their paths carry
# no function in the chip and are not timed.
set trace_ports [get_ports -quiet trc_*]
if {[llength $trace_ports] > 0} {
  set_false_path -to $trace_ports
}

# RESET
# rst_ni is asynchronous at the top and reaches only the reset synchronizer.
# The core's reset leaves it from a flop clocked by clk, so its paths into the
# TCM enables, which it gates as data, are timed like any data path.
# The reset net is unbuffered until placement builds its tree, so only data
# pins are timed before then. The layout drops the exception on the clear and
# preset pins before the clock tree step (reset_timing.tcl), and in a unit,
# where rst_ni is the synchronized reset, the one on rst_ni as well.
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]

# ASYNCHRONOUS INPUTS
# At the top, irq_i and nmi_i may come from any clock domain and reach only
# the first stage of their two-flop synchronizer, whose second stage absorbs
# a metastable sample, so the path into that stage is not timed. In a unit the
# same ports carry the synchronized levels and keep the port budget.
set async_inputs [get_ports -quiet {irq_i[*] nmi_i}]
if {[llength $async_inputs] > 0 && [llength [get_cells -quiet u_irq_sync*]] > 0} {
  set_false_path -from $async_inputs
}
