# ============================================================================
# pen_reset_untimed.tcl : reset paths left out before placement
# ============================================================================

# Timing exception, before placement only. The reset port fans out to every
# reset gate with no buffers until the repair after global placement, so its
# paths would steer the early repair and the timed placement by a delay that
# layout never keeps. Data paths alone are timed until then, and the stage
# that writes its constraints takes the exception out first.
set_false_path -from [get_ports i_rst_n]
