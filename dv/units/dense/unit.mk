# ============================================================================
# unit.mk : pen_dense unit testbench and lint
# ============================================================================

DENSE_DIR   := dv/units/dense
DENSE_BUILD := build/dense

DENSE_RTL := \
  rtl/pen_pkg.sv \
  rtl/pen_dense.sv

DENSE_CPP  := $(DENSE_DIR)/tb_dense.cpp dv/model/pen_model_dense.cpp
DENSE_DEPS := $(DENSE_RTL) $(DENSE_CPP) $(DENSE_DIR)/tb_dense.sv dv/model/pen_model.h

# pen_pkg holds parameters of units that this test does not build
DENSE_FLAGS := --cc --exe --build -j 4 --assert -Wall -Wno-UNUSEDPARAM \
  --x-assign unique --x-initial unique --top-module tb_dense \
  -CFLAGS "-std=c++17 -I$(abspath dv/model)"

DENSE_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+5
DENSE_PYTHON   ?= python3

TEST_TARGETS += test-dense

.PHONY: test-dense test-dense-verilator lint-dense

$(DENSE_BUILD)/simv: $(DENSE_DEPS)
	@mkdir -p $(DENSE_BUILD)
	$(SIM_VERILATE) $(DENSE_FLAGS) $(SIM_OPT) -Mdir $(DENSE_BUILD)/obj $(DENSE_RTL) \
	  $(DENSE_DIR)/tb_dense.sv $(DENSE_CPP) -o ../simv

# The simulation dumps every system it ran, and galois checks the model's
# ranks and determinacy on them.
test-dense: $(DENSE_BUILD)/simv
	@set -o pipefail; \
	{ $(DENSE_BUILD)/simv $(abspath $(DENSE_BUILD))/systems.txt $(DENSE_RUN_ARGS) $(UNIT_ARGS) && \
	  $(DENSE_PYTHON) dv/check/check_dense.py $(DENSE_BUILD)/systems.txt; } 2>&1 | tee $(DENSE_BUILD)/test.log; \
	status=$$?; \
	awk -v status=$$status '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3 } \
	  END { if (status && !f) f = 1; print p + 0 " passed, " f + 0 " failed" }' $(DENSE_BUILD)/test.log; \
	exit $$status

# Same testbench under Verilator, with line and branch coverage
$(DENSE_BUILD)/vl/simv: $(DENSE_DEPS)
	@mkdir -p $(DENSE_BUILD)/vl
	$(VERILATOR) $(DENSE_FLAGS) --coverage-line --coverage-toggle -Mdir $(DENSE_BUILD)/vl/obj \
	  $(DENSE_RTL) $(DENSE_DIR)/tb_dense.sv $(DENSE_CPP) -o ../simv

test-dense-verilator: $(DENSE_BUILD)/vl/simv
	cd $(DENSE_BUILD)/vl && ./simv systems.txt $(DENSE_RUN_ARGS)

# pen_top does not instantiate pen_dense yet, so the shipped builds miss it
lint: lint-dense

lint-dense:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $(DENSE_RTL) --top-module pen_dense
	slang -q --top pen_dense $(DENSE_RTL)
