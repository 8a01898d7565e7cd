# ============================================================================
# pen_pdn.tcl : power grid of the core and the SRAM macros
# ============================================================================

# ============================================================================
# Supply nets
# ============================================================================

# Standard cells
add_global_connection -net VDD -pin_pattern {^VDD$} -power
add_global_connection -net VSS -pin_pattern {^VSS$} -ground

# SRAM macros: periphery and array supplies both join VDD
add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

set_voltage_domain -name CORE -power VDD -ground VSS

# ============================================================================
# Core grid
# ============================================================================

set RAIL_WIDTH        0.44
set TOP_STRAP_WIDTH   2.20
set TOP_STRAP_PITCH   75.60
set TOP_STRAP_OFFSET  13.60
set RING_WIDTH        5.00
set RING_SPACING      2.00
set RING_OFFSET       4.50

define_pdn_grid -name core -voltage_domains CORE -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid core -layers {TopMetal1 TopMetal2} -widths $RING_WIDTH \
  -spacings $RING_SPACING -core_offsets $RING_OFFSET
add_pdn_stripe -grid core -layer Metal1 -width $RAIL_WIDTH -followpins \
  -extend_to_core_ring
add_pdn_stripe -grid core -layer TopMetal1 -width $TOP_STRAP_WIDTH \
  -pitch $TOP_STRAP_PITCH -offset $TOP_STRAP_OFFSET -extend_to_core_ring
add_pdn_stripe -grid core -layer TopMetal2 -width $TOP_STRAP_WIDTH \
  -pitch $TOP_STRAP_PITCH -offset $TOP_STRAP_OFFSET -extend_to_core_ring
add_pdn_connect -grid core -layers {Metal1 TopMetal1}
add_pdn_connect -grid core -layers {TopMetal1 TopMetal2}

# ============================================================================
# SRAM macro grid
# ============================================================================

# The macros bring VDD!, VDDARRAY! and VSS! up as Metal4 columns. VDD! covers
# only the periphery end of a macro and VDDARRAY! only the array end (about
# 19 um of the 64-word macros), so the Metal5 straps repeat every 12 um to
# land on both ends in any orientation.
set MACRO_STRAP_WIDTH   1.80
set MACRO_STRAP_SPACING 2.20
set MACRO_STRAP_PITCH   12.00
set MACRO_STRAP_OFFSET  2.00

define_pdn_grid -name sram -macro -cells {^RM_IHPSG13_} -voltage_domains CORE
add_pdn_stripe -grid sram -layer Metal5 -width $MACRO_STRAP_WIDTH \
  -spacing $MACRO_STRAP_SPACING -pitch $MACRO_STRAP_PITCH \
  -offset $MACRO_STRAP_OFFSET -starts_with POWER
add_pdn_connect -grid sram -layers {Metal4 Metal5}
add_pdn_connect -grid sram -layers {Metal5 TopMetal1}
