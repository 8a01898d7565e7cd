# ============================================================================
# unit.mk : pen_gfinv unit testbench and lint
# ============================================================================

GFINV_DIR   := dv/units/gfinv
GFINV_BUILD := build/gfinv

GFINV_RTL := \
  rtl/pen_pkg.sv \
  rtl/pen_gfinv_pkg.sv \
  rtl/pen_fifo.sv \
  rtl/pen_secded_enc.sv \
  rtl/pen_secded_dec.sv \
  rtl/pen_ram_array.sv \
  rtl/pen_ram_tp.sv \
  rtl/pen_ecc_tp.sv \
  rtl/pen_gfinv_locate.sv \
  rtl/pen_gfinv.sv

# Checkers of the formal properties, bound into the unit
GFINV_RTL += \
  formal/sva/pen_fifo_sva.sv \
  formal/sva/pen_fifo_bind.sv

GFINV_CPP  := $(GFINV_DIR)/tb_gfinv.cpp dv/models/pen_ram_flip.cpp \
  dv/model/pen_model_base.cpp dv/model/pen_model_struct.cpp dv/model/pen_model_dense.cpp
GFINV_DEPS := $(GFINV_RTL) $(GFINV_CPP) $(GFINV_DIR)/tb_gfinv.sv dv/models/pen_ram_flip.h \
  dv/model/pen_model.h dv/models/models.f $(wildcard dv/models/*.sv)

# pen_pkg holds parameters of units that this test does not build
GFINV_FLAGS := --cc --exe --build -j 4 --assert -Wall -Wno-UNUSEDPARAM \
  --x-assign unique --x-initial unique --top-module tb_gfinv \
  -CFLAGS "-std=c++17 -I$(abspath dv/models) -I$(abspath dv/model)"

GFINV_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+7 +cases=$(abspath dv/tests/cases)

TEST_TARGETS += test-gfinv

.PHONY: test-gfinv test-gfinv-verilator lint-gfinv

$(GFINV_BUILD)/simv: $(GFINV_DEPS)
	@mkdir -p $(GFINV_BUILD)
	$(SIM_VERILATE) $(GFINV_FLAGS) $(SIM_OPT) -Mdir $(GFINV_BUILD)/obj $(GFINV_RTL) -F dv/models/models.f \
	  $(GFINV_DIR)/tb_gfinv.sv $(GFINV_CPP) -o ../simv

# The unit's matrices are applied to codewords and the solutions checked by galois
test-gfinv: $(GFINV_BUILD)/simv
	$(GFINV_BUILD)/simv $(GFINV_RUN_ARGS) +out=$(abspath $(GFINV_BUILD)) $(UNIT_ARGS)
	python3 dv/check/check_galois.py --rs-only $(GFINV_BUILD) dv/tests/cases

# Same testbench under Verilator, with line and branch coverage
$(GFINV_BUILD)/vl/simv: $(GFINV_DEPS)
	@mkdir -p $(GFINV_BUILD)/vl
	$(VERILATOR) $(GFINV_FLAGS) --coverage-line --coverage-toggle -Mdir $(GFINV_BUILD)/vl/obj \
	  $(GFINV_RTL) -F dv/models/models.f $(GFINV_DIR)/tb_gfinv.sv $(GFINV_CPP) -o ../simv

test-gfinv-verilator: $(GFINV_BUILD)/vl/simv
	cd $(GFINV_BUILD)/vl && ./simv $(GFINV_RUN_ARGS) +out=$(abspath $(GFINV_BUILD)/vl)

lint-gfinv:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $(GFINV_RTL) -F dv/models/models.f \
	  --top-module pen_gfinv
	slang -q --top pen_gfinv $(GFINV_RTL) -F dv/models/models.f
