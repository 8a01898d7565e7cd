# ============================================================================
# flow.mk : tool commands of the build
# ============================================================================

# Simulation: the team simulator takes Verilator's options and harness
SIM_VERILATE ?= poppy verilate
VERILATOR    ?= verilator

# Elaboration checks: latches, loops, undriven and multiply driven nets
# $(1) top module, $(2) file list, $(3) work folder
ELAB_LINT = gatesyn lint --top $(1) --rules chip --no-latches \
  --empty-blackboxes --lists $(3)/ -F $(2) $(ELAB_EXTRA)
ELAB_EXTRA ?=
