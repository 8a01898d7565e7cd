# ============================================================================
# unit.mk : pen_inact label array testbench
# ============================================================================

INACT_DIR   := dv/units/inact
INACT_BUILD := build/inact

INACT_RTL := \
  rtl/pen_pkg.sv \
  rtl/pen_secded_enc.sv \
  rtl/pen_secded_dec.sv \
  rtl/pen_ram_array.sv \
  rtl/pen_ram_sp.sv \
  rtl/pen_ecc_sp.sv \
  rtl/pen_fifo.sv \
  rtl/pen_inact.sv \
  formal/sva/pen_fifo_sva.sv \
  formal/sva/pen_fifo_bind.sv

INACT_CPP  := $(INACT_DIR)/tb_inact.cpp dv/models/pen_ram_flip.cpp
INACT_DEPS := $(INACT_RTL) $(INACT_CPP) $(INACT_DIR)/tb_inact.sv dv/models/pen_ram_flip.h \
  dv/models/models.f $(wildcard dv/models/*.sv)

# pen_pkg holds parameters of units that this test does not build
INACT_FLAGS := --cc --exe --build -j 2 --assert -Wall -Wno-UNUSEDPARAM \
  --x-assign unique --x-initial unique --top-module tb_inact $(abspath lint/waivers.vlt) \
  -CFLAGS "-std=c++17 -I$(abspath dv/models)"

INACT_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+13

TEST_TARGETS += test-inact

.PHONY: test-inact

$(INACT_BUILD)/simv: $(INACT_DEPS)
	@mkdir -p $(INACT_BUILD)
	$(SIM_VERILATE) $(INACT_FLAGS) $(SIM_OPT) -Mdir $(INACT_BUILD)/obj $(INACT_RTL) -F dv/models/models.f \
	  $(INACT_DIR)/tb_inact.sv $(INACT_CPP) -o ../simv

test-inact: $(INACT_BUILD)/simv
	$(INACT_BUILD)/simv $(INACT_RUN_ARGS) $(UNIT_ARGS)
