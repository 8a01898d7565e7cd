# ============================================================================
# pen_reset_timed.tcl : reset paths timed again
# ============================================================================

# Ends the exception of pen_reset_untimed.tcl before the constraints are
# written, so that every later stage times the reset
unset_path_exceptions -from [get_ports i_rst_n]
