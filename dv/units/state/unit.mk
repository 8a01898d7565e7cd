# ============================================================================
# unit.mk : pen_state unit testbench
# ============================================================================

STATE_DIR   := dv/units/state
STATE_BUILD := build/state

STATE_RTL := \
  rtl/pen_pkg.sv \
  rtl/pen_state_pkg.sv \
  rtl/pen_fifo.sv \
  rtl/pen_xeng_crc128.sv \
  rtl/pen_state_load.sv \
  rtl/pen_state_save.sv \
  rtl/pen_state.sv

# Checkers of the formal properties, bound into the unit
STATE_RTL += \
  formal/sva/pen_fifo_sva.sv \
  formal/sva/pen_fifo_bind.sv \
  formal/sva/pen_state_sva.sv \
  formal/sva/pen_state_bind.sv

STATE_CPP  := $(STATE_DIR)/tb_state.cpp
STATE_DEPS := $(STATE_RTL) $(STATE_CPP) $(STATE_DIR)/tb_state.sv

# pen_pkg holds parameters of units that this test does not build
STATE_FLAGS := --cc --exe --build -j 2 --assert -Wall -Wno-UNUSEDPARAM \
  --x-assign unique --x-initial unique --top-module tb_state $(abspath lint/waivers.vlt) \
  -CFLAGS "-std=c++17"

STATE_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+29

TEST_TARGETS += test-state

.PHONY: test-state

$(STATE_BUILD)/simv: $(STATE_DEPS)
	@mkdir -p $(STATE_BUILD)
	$(SIM_VERILATE) $(STATE_FLAGS) $(SIM_OPT) -Mdir $(STATE_BUILD)/obj $(STATE_RTL) \
	  $(STATE_DIR)/tb_state.sv $(STATE_CPP) -o ../simv

test-state: $(STATE_BUILD)/simv
	$(STATE_BUILD)/simv $(STATE_RUN_ARGS)

# ============================================================================
# Lint and elaboration of the unit on its own
# ============================================================================

# The unit alone, beside the shipped build that holds it
STATE_F := $(abspath rtl/pen_state.f)

.PHONY: lint-state elab-state

lint-state:
	$(VERILATOR) --lint-only -Wall $(abspath lint/waivers.vlt) -F $(STATE_F) --top-module pen_state
	slang -q --top pen_state -F $(STATE_F)

elab-state:
	@mkdir -p $(abspath build/elab/pen_state)
	$(call ELAB_LINT,pen_state,$(STATE_F),$(abspath build/elab/pen_state))

