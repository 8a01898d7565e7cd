# ============================================================================
# flow.mk : tool commands of the build
# ============================================================================

# Simulation: the team simulator takes Verilator's options and harness
SIM_VERILATE ?= poppy verilate
VERILATOR    ?= verilator

# C++ level of the harness in the simulator's builds, whose model of the RTL
# is not compiled as C++. Verilator builds keep Verilator's own levels.
SIM_OPT      := -CFLAGS -O2

# Elaboration checks: latches, loops, undriven and multiply driven nets
# $(1) top module, $(2) file list, $(3) work folder
SRAM_STUBS  := syn/pen_sram_blackbox.v
SRAM_MACROS  = $(shell sed -n 's/^module \(RM_IHPSG13_[A-Za-z0-9_]*\).*/\1/p' $(SRAM_STUBS))
ELAB_LINT    = gatesyn lint --top $(1) --rules chip --no-latches \
  --empty-blackboxes --ours $(SRAM_STUBS) $(addprefix --blackbox ,$(SRAM_MACROS)) \
  --lists $(3)/ -F $(2)

# Commands that the checks of continuous integration call
CI_TOOLS := poppy gatesyn verilator verilator_coverage slang sby eqy yosys lcov genhtml

# Compiler cache for the C++ of the simulation builds, where installed
OBJCACHE ?= $(shell command -v ccache 2> /dev/null)
export OBJCACHE
