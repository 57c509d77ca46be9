# ============================================================================
# utm.sdc
# Clock and port constraints at 384 MHz
# ============================================================================

# Times in ps, capacitance in fF

set clock_period    2604
set clock_insertion 600
set input_max       [expr {0.30 * $clock_period}]
set input_min       [expr {0.05 * $clock_period}]
set output_max      [expr {0.30 * $clock_period}]
set output_min      [expr {0.05 * $clock_period}]

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_io -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk clk_io}]

# The registers that drive and sample the ports sit on the same clock tree as
# ours, so the ports are timed against a virtual clock that arrives with the
# expected insertion delay (600 ps at the slow corner). Against the ideal
# clock, the input minimum delay would be short of the insertion and every
# ingress register would need hold padding that the real launch does not.
set_clock_latency -source $clock_insertion [get_clocks clk_io]

# Until the tree is built, the real clock carries the same insertion as ideal
# latency, so that port paths are timed alike before and after it. The
# propagated clock replaces this value with the tree's own delay.
set_clock_latency $clock_insertion [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

set clock_port   [get_ports clk]
set other_inputs [delete_from_list [all_inputs] $clock_port]

set_input_delay  -max $input_max  -clock clk_io $other_inputs
set_input_delay  -min $input_min  -clock clk_io $other_inputs
set_output_delay -max $output_max -clock clk_io [all_outputs]
set_output_delay -min $output_min -clock clk_io [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $other_inputs
set_load 2.0 [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# The reset input asserts asynchronously and is released through the reset
# synchronizer, so no path from it is timed.
set_false_path -from [get_ports rst_n]

# Until placement has buffered the synchronized reset, its one net reaches
# every register, so recovery and removal at the asynchronous pins are left
# untimed and only data pins are timed. syn/time_resets.tcl takes this
# exception back once the design is placed.
set_false_path -to [all_registers -async_pins]
