# ============================================================================
# pen_tapcell.tcl : placement rows cut around the macros
# ============================================================================

# The kit has no tap or end cap cells. A row piece narrower than the pitch of
# the TopMetal1 straps may not meet a strap, and its rail would float, so
# such pieces are dropped.
set ROW_MIN_WIDTH 80.0

cut_rows -row_min_width $ROW_MIN_WIDTH
