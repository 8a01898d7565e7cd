# ============================================================================
# unit.mk : AXI master unit testbench
# ============================================================================

AXI_DIR   := dv/units/axi
AXI_BUILD := build/axi

AXI_RTL := \
  rtl/pen_pkg.sv \
  rtl/pen_secded_enc.sv \
  rtl/pen_secded_dec.sv \
  rtl/pen_ram_array.sv \
  rtl/pen_ram_tp.sv \
  rtl/pen_ecc_tp.sv \
  rtl/pen_fifo.sv \
  rtl/pen_axi_arb.sv \
  rtl/pen_axi_rd_issue.sv \
  rtl/pen_axi_rob.sv \
  rtl/pen_axi_wr.sv \
  rtl/pen_axi.sv

# Checkers of the formal properties, bound into the unit
AXI_RTL += \
  formal/sva/pen_fifo_sva.sv \
  formal/sva/pen_fifo_bind.sv \
  formal/sva/pen_axi_rd_issue_sva.sv \
  formal/sva/pen_axi_rd_issue_bind.sv \
  formal/sva/pen_axi_wr_sva.sv \
  formal/sva/pen_axi_wr_bind.sv

AXI_CPP  := $(AXI_DIR)/tb_axi.cpp dv/models/pen_ram_flip.cpp
AXI_DEPS := $(AXI_RTL) $(AXI_CPP) dv/models/pen_ram_flip.h dv/models/models.f \
  $(wildcard dv/models/*.sv)

# pen_pkg holds parameters of units that this test does not build
AXI_FLAGS := --cc --exe --build -j 4 --assert -Wall -Wno-UNUSEDPARAM \
  --x-assign unique --x-initial unique --top-module pen_axi \
  -CFLAGS "-std=c++17 -I$(abspath dv/models)"

AXI_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+5

TEST_TARGETS += test-axi

.PHONY: test-axi test-axi-verilator lint-axi

$(AXI_BUILD)/simv: $(AXI_DEPS)
	$(SIM_VERILATE) $(AXI_FLAGS) $(SIM_OPT) -Mdir $(AXI_BUILD)/obj $(AXI_RTL) -F dv/models/models.f \
	  $(AXI_CPP) -o ../simv

test-axi: $(AXI_BUILD)/simv
	$(AXI_BUILD)/simv $(AXI_RUN_ARGS) $(UNIT_ARGS)

# Same testbench under Verilator, with line and branch coverage
$(AXI_BUILD)/vl/simv: $(AXI_DEPS)
	@mkdir -p $(AXI_BUILD)/vl
	$(VERILATOR) $(AXI_FLAGS) --coverage-line -Mdir $(AXI_BUILD)/vl/obj \
	  $(AXI_RTL) -F dv/models/models.f $(AXI_CPP) -o ../simv

test-axi-verilator: $(AXI_BUILD)/vl/simv
	cd $(AXI_BUILD)/vl && ./simv $(AXI_RUN_ARGS)

# The macro simulation models stand in for the SRAM macros below the wrapper
lint-axi:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $(AXI_RTL) -F dv/models/models.f \
	  --top-module pen_axi
	slang -q --top pen_axi $(AXI_RTL) -F dv/models/models.f
