# ============================================================================
# config.mk : layout settings of the codec and its units
# ============================================================================

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM    = ihp-sg13g2
export DESIGN_NAME ?= pen_top

# The netlist of synthesis is given by the caller
export SDC_FILE    = $(SYN_DIR)/pen_top.sdc

# ============================================================================
# SRAM macros
# ============================================================================

# The macros that the RAM wrappers place at full size

SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_4096x16_c3_bm_bist \
              RM_IHPSG13_1P_8192x32_c4         \
              RM_IHPSG13_2P_1024x32_c2_bm_bist \
              RM_IHPSG13_2P_256x32_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# The macro GDS files of the kit share cell names, and the GDS merge reads
# every file into one layout, which adds each shared cell's content to the
# copy read first. The merge therefore reads one library, in which a shared
# cell is renamed and every macro keeps the cells of its own file.
SRAM_GDS_FILES = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_GDS = $(OBJECTS_DIR)/sram_macros.gds

%/sram_macros.gds: $(SRAM_GDS_FILES) $(SYN_DIR)/sram_gds.py
	mkdir -p $(@D)
	$(PYTHON_EXE) $(SYN_DIR)/sram_gds.py $@ $(SRAM_GDS_FILES)

# ============================================================================
# Corners
# ============================================================================

# Slow 1.08 V 125 C for setup, fast 1.32 V for hold
export CORNERS = slow fast

# ============================================================================
# Floorplan and power
# ============================================================================

export CORE_UTILIZATION  ?= 55
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 20
export MACRO_PLACE_HALO   = 25 25

# The wider job port of pen_peel moved the macro placer's arrangement, and
# the 38 um strip between a queue RAM tile and a variable RAM tile could not
# route. A 30 um halo keeps the tiles apart.
ifeq ($(DESIGN_NAME),pen_peel)
export MACRO_PLACE_HALO   = 30 30
endif

# The pin placer left the clock pin of pen_peel near a corner of its 5.5 mm
# die, about 4.8 mm from the middle of its sinks. The hold repair of every
# input then grew with the longer tree until it cost setup at the slow
# corner, so the pin is placed nearest the sinks.
ifeq ($(DESIGN_NAME),pen_peel)
export PRE_IO_PLACEMENT_TCL = $(SYN_DIR)/pen_clock_pin.tcl
endif
export PDN_TCL            = $(SYN_DIR)/pen_pdn.tcl
export TAPCELL_TCL        = $(SYN_DIR)/pen_tapcell.tcl

# The edge RAM tiles of pen_codemem are placed around their output registers
# (pen_codemem_macros.tcl gives the reason), and its pins are kept off the
# edges beside them; other units use the macro placer
ifeq ($(DESIGN_NAME),pen_codemem)
export MACRO_PLACEMENT_TCL  = $(SYN_DIR)/pen_codemem_macros.tcl
export PRE_IO_PLACEMENT_TCL = $(SYN_DIR)/pen_codemem_pins.tcl

# Its ports reach the logic over long wires around the tiles, and input
# paths lost up to 0.65 ns of hold slack between the repair on global routes
# and the extracted final wires, so the hold repairs aim further here
export HOLD_SLACK_MARGIN = 0.9
endif

# The write data of the symbol buffers reaches the two-port macros from
# registers beside them, and at the fast corner these paths came out up to
# 0.23 ns short of the margin on the final wires
ifeq ($(DESIGN_NAME),pen_xeng)
export HOLD_SLACK_MARGIN = 0.5
endif

# ============================================================================
# Placement, repair and routing
# ============================================================================

# The routed and extracted wires of the long read paths from the 8,192-word
# macros came out 0.35 ns slower than the estimate on global routes, so the
# repairs aim 0.3 ns past the clock
export PLACE_DENSITY     ?= 0.60
export HOLD_SLACK_MARGIN ?= 0.2
export SETUP_SLACK_MARGIN = 0.3
export TNS_END_PERCENT    = 100

# The reset fans out unbuffered until the first repair after placement, so
# data paths alone are timed before it
export PRE_FLOORPLAN_TCL    = $(SYN_DIR)/pen_reset_untimed.tcl
export POST_FLOORPLAN_TCL   = $(SYN_DIR)/pen_reset_timed.tcl
export PRE_GLOBAL_PLACE_TCL = $(SYN_DIR)/pen_reset_untimed.tcl

# Inputs are timed from the ideal clock edge, so the registers behind them
# need more hold buffers than the repair after the clock tree allows
export POST_CTS_TCL = $(SYN_DIR)/pen_hold_repair.tcl

# ============================================================================
# Reports
# ============================================================================

export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pen_signoff.tcl
