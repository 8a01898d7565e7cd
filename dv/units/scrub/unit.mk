# ============================================================================
# unit.mk : pen_scrub unit testbench
# ============================================================================

SCRUB_DIR   := dv/units/scrub
SCRUB_BUILD := build/scrub

SCRUB_RTL := \
  rtl/pen_pkg.sv \
  rtl/pen_scrub.sv

SCRUB_CPP  := $(SCRUB_DIR)/tb_scrub.cpp
SCRUB_DEPS := $(SCRUB_RTL) $(SCRUB_CPP) $(SCRUB_DIR)/tb_scrub.sv

# pen_pkg holds parameters of units that this test does not build
SCRUB_FLAGS := --cc --exe --build -j 4 --assert -Wall -Wno-UNUSEDPARAM \
  --x-assign unique --x-initial unique --top-module tb_scrub \
  -CFLAGS "-std=c++17"

SCRUB_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+9

TEST_TARGETS += test-scrub

.PHONY: test-scrub lint-scrub

$(SCRUB_BUILD)/simv: $(SCRUB_DEPS)
	@mkdir -p $(SCRUB_BUILD)
	$(SIM_VERILATE) $(SCRUB_FLAGS) $(SIM_OPT) -Mdir $(SCRUB_BUILD)/obj $(SCRUB_RTL) $(SCRUB_DIR)/tb_scrub.sv \
	  $(SCRUB_CPP) -o ../simv

test-scrub: $(SCRUB_BUILD)/simv
	$(SCRUB_BUILD)/simv $(SCRUB_RUN_ARGS) $(UNIT_ARGS)

lint-scrub:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $(SCRUB_RTL) $(SCRUB_DIR)/tb_scrub.sv \
	  --top-module tb_scrub
