# ============================================================================
# flow.mk : tool commands of the build
# ============================================================================

SIM_VERILATE ?= poppy verilate
VERILATOR    ?= verilator
