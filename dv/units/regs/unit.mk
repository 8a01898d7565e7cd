# ============================================================================
# unit.mk : pen_regs statistics counter testbench
# ============================================================================

REGS_DIR   := dv/units/regs
REGS_BUILD := build/regs

REGS_RTL := \
  rtl/pen_pkg.sv \
  rtl/pen_regs.sv

REGS_CPP  := $(REGS_DIR)/tb_regs.cpp
REGS_DEPS := $(REGS_RTL) $(REGS_CPP) $(REGS_DIR)/tb_regs.sv $(REGS_DIR)/preload.vlt

# The control file makes the counter flops writable from the harness only
REGS_FLAGS := --cc --exe --build -j 4 --assert -Wall -Wno-UNUSEDPARAM \
  --x-assign unique --x-initial unique --top-module tb_regs $(abspath $(REGS_DIR)/preload.vlt) \
  -CFLAGS "-std=c++17"

REGS_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+3

TEST_TARGETS += test-regs

.PHONY: test-regs lint-regs

$(REGS_BUILD)/simv: $(REGS_DEPS)
	@mkdir -p $(REGS_BUILD)
	$(SIM_VERILATE) $(REGS_FLAGS) $(SIM_OPT) -Mdir $(REGS_BUILD)/obj $(REGS_RTL) $(REGS_DIR)/tb_regs.sv \
	  $(REGS_CPP) -o ../simv

test-regs: $(REGS_BUILD)/simv
	$(REGS_BUILD)/simv $(REGS_RUN_ARGS) $(UNIT_ARGS)

lint-regs:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $(REGS_RTL) $(REGS_DIR)/tb_regs.sv --top-module tb_regs
