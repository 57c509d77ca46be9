# ============================================================================
# utm.sdc
# Clock and port constraints at 384 MHz
# ============================================================================

# Times in ps, capacitance in fF

set clock_period    2604
set insertion_slow  600
set insertion_fast  300
set input_max       [expr {0.30 * $clock_period}]
set input_min       [expr {0.05 * $clock_period}]
set output_max      [expr {0.30 * $clock_period}]
set output_min      [expr {0.05 * $clock_period}]

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_in -period $clock_period
create_clock -name clk_out -period $clock_period
set_clock_uncertainty -setup 50 [get_clocks {clk clk_in clk_out}]

# Hold compares one edge at launch and capture, so cycle jitter drops out of
# it. The 20 ps left cover variation in the tree that the corner libraries
# do not model.
set_clock_uncertainty -hold 20 [get_clocks {clk clk_in clk_out}]

# The registers that drive and sample the ports sit on the same clock tree as
# ours, so the ports are timed against virtual clocks that carry its insertion
# delay (about 600 ps at the slow corner and 300 ps at the fast one). Inputs
# are launched at the slow corner's insertion and outputs captured at the fast
# one's. Each port check is then either harder than at the real corner, or
# one whose real slack the minimum port delay covers.
set_clock_latency -source $insertion_slow [get_clocks clk_in]
set_clock_latency -source $insertion_fast [get_clocks clk_out]

# Until the tree is built, the real clock carries the slow corner's insertion
# as ideal latency. The propagated clock replaces it with the tree's delay.
set_clock_latency $insertion_slow [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

set clock_port   [get_ports clk]
set other_inputs [delete_from_list [all_inputs] $clock_port]

set_input_delay  -max $input_max  -clock clk_in $other_inputs
set_input_delay  -min $input_min  -clock clk_in $other_inputs
set_output_delay -max $output_max -clock clk_out [all_outputs]
set_output_delay -min $output_min -clock clk_out [all_outputs]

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
