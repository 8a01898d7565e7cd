# ============================================================================
# unit.mk : pen_sched unit testbench of the RS, KEEP and RESUME programs
# ============================================================================

SCHED_DIR   := dv/units/sched
SCHED_BUILD := build/sched

SCHED_RTL := \
  rtl/pen_pkg.sv \
  rtl/pen_sched_pkg.sv \
  rtl/pen_fifo.sv \
  rtl/pen_sched_walk.sv \
  rtl/pen_sched_gen.sv \
  rtl/pen_sched_rs.sv \
  rtl/pen_sched_resume_fetch.sv \
  rtl/pen_sched_resume.sv \
  rtl/pen_sched.sv

# Checkers of the formal properties, bound into the unit
SCHED_RTL += \
  formal/sva/pen_fifo_sva.sv \
  formal/sva/pen_fifo_bind.sv \
  formal/sva/pen_sched_sva.sv \
  formal/sva/pen_sched_bind.sv

SCHED_CPP  := $(SCHED_DIR)/tb_sched.cpp
SCHED_DEPS := $(SCHED_RTL) $(SCHED_CPP) $(SCHED_DIR)/tb_sched.sv

# pen_pkg holds parameters of units that this test does not build
SCHED_FLAGS := --cc --exe --build -j 4 --assert -Wall -Wno-UNUSEDPARAM $(WAIVERS) \
  --x-assign unique --x-initial unique --top-module tb_sched -CFLAGS "-std=c++17"

SCHED_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+7 +seed=1

TEST_TARGETS += test-sched

.PHONY: test-sched

$(SCHED_BUILD)/simv: $(SCHED_DEPS)
	@mkdir -p $(SCHED_BUILD)
	$(SIM_VERILATE) $(SCHED_FLAGS) $(SIM_OPT) -Mdir $(SCHED_BUILD)/obj $(SCHED_RTL) $(SCHED_DIR)/tb_sched.sv \
	  $(SCHED_CPP) -o ../simv

test-sched: $(SCHED_BUILD)/simv
	$(SCHED_BUILD)/simv $(SCHED_RUN_ARGS) $(UNIT_ARGS)
