# CLOCK
set clock_period 2353.0
create_clock -name clk -period $clock_period [get_ports clk_i]

# PORT CLOCK
# The logic on the far side of every port runs from registers on a tree that
# is balanced with this one, so port delays are counted from a virtual clock
# whose source latency is the arrival of clk at the registers of the block.
# Without it a port path would see the whole tree latency as skew (near 800 ps
# in the large DTCM), against hold at inputs and against setup at outputs. The
# latency is 0 with ideal clocks and follows the tree once it is built.
create_clock -name clk_io -period $clock_period
set_clock_latency -source 0.0 [get_clocks clk_io]

# PORT BUDGET
# Every data port gives up to 30% of the period to logic outside the core, and
# holds from the launching edge (minimum 0).
set input_max [expr {0.30 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk_io -max $input_max $data_inputs
set_input_delay -clock clk_io -min 0.0 $data_inputs
set_output_delay -clock clk_io -max $output_max [all_outputs]
set_output_delay -clock clk_io -min 0.0 [all_outputs]

# RESET
# rst_ni is asynchronous at the top and reaches only the reset synchronizer.
# The reset net is unbuffered until placement builds its tree, so only data
# pins are timed before then. The layout drops the exception on the clear and
# preset pins before the clock tree step (reset_timing.tcl), and in a unit,
# where rst_ni is the synchronized reset, the one on rst_ni as well.
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]
