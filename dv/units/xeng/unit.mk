# ============================================================================
# unit.mk : symbol engine unit testbench
# ============================================================================

XENG_DIR   := dv/units/xeng
XENG_BUILD := build/xeng

XENG_RTL := \
  rtl/pen_pkg.sv \
  rtl/pen_secded_enc.sv \
  rtl/pen_secded_dec.sv \
  rtl/pen_ram_array.sv \
  rtl/pen_ram_sp.sv \
  rtl/pen_ram_tp.sv \
  rtl/pen_ecc_sp.sv \
  rtl/pen_ecc_tp.sv \
  rtl/pen_fifo.sv \
  rtl/pen_xeng_crc128.sv \
  rtl/pen_xeng_lane.sv \
  rtl/pen_xeng_fence.sv \
  rtl/pen_xeng_claim.sv \
  rtl/pen_xeng_crc.sv \
  rtl/pen_xeng_gather.sv \
  rtl/pen_xeng_exec.sv \
  rtl/pen_xeng.sv

# Checkers of the formal properties, bound into the unit
XENG_RTL += \
  formal/sva/pen_fifo_sva.sv \
  formal/sva/pen_fifo_bind.sv \
  formal/sva/pen_xeng_fence_sva.sv \
  formal/sva/pen_xeng_fence_bind.sv

XENG_CPP  := $(XENG_DIR)/tb_xeng.cpp dv/models/pen_ram_flip.cpp
XENG_DEPS := $(XENG_RTL) $(XENG_CPP) $(XENG_DIR)/tb_xeng.sv $(XENG_DIR)/observe.vlt \
  dv/models/pen_ram_flip.h dv/models/models.f $(wildcard dv/models/*.sv)

# pen_pkg holds parameters of units that this test does not build. The
# control file makes CRC check state readable from the harness only.
XENG_FLAGS := --cc --exe --build -j 4 --assert -Wall -Wno-UNUSEDPARAM \
  --x-assign unique --x-initial unique --top-module tb_xeng $(abspath $(XENG_DIR)/observe.vlt) \
  -CFLAGS "-std=c++17 -I$(abspath dv/models)"

XENG_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+7
XENG_ARGS     ?=

TEST_TARGETS += test-xeng

.PHONY: test-xeng test-xeng-verilator lint-xeng

$(XENG_BUILD)/simv: $(XENG_DEPS)
	$(SIM_VERILATE) $(XENG_FLAGS) $(SIM_OPT) -Mdir $(XENG_BUILD)/obj $(XENG_RTL) -F dv/models/models.f \
	  $(XENG_DIR)/tb_xeng.sv $(XENG_CPP) -o ../simv

test-xeng: $(XENG_BUILD)/simv
	$(XENG_BUILD)/simv $(XENG_RUN_ARGS) $(XENG_ARGS) $(UNIT_ARGS)

# Same testbench under Verilator, with line and branch coverage
$(XENG_BUILD)/vl/simv: $(XENG_DEPS)
	@mkdir -p $(XENG_BUILD)/vl
	$(VERILATOR) $(XENG_FLAGS) --coverage-line --coverage-toggle -Mdir $(XENG_BUILD)/vl/obj \
	  $(XENG_RTL) -F dv/models/models.f $(XENG_DIR)/tb_xeng.sv $(XENG_CPP) -o ../simv

test-xeng-verilator: $(XENG_BUILD)/vl/simv
	cd $(XENG_BUILD)/vl && ./simv $(XENG_RUN_ARGS)

lint-xeng:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $(XENG_RTL) -F dv/models/models.f \
	  --top-module pen_xeng
	slang -q --top pen_xeng $(XENG_RTL) -F dv/models/models.f
