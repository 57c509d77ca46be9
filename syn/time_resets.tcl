# ============================================================================
# time_resets.tcl
# Time the reset tree once the design is placed
# ============================================================================

# The reset tree is buffered by now, so recovery and removal at the
# asynchronous pins are timed from here on.
unset_path_exceptions -to [all_registers -async_pins]
