# ============================================================================
# unit.mk : pen_peel and pen_inact unit testbench and lint
# ============================================================================

PEEL_DIR   := dv/units/peel
PEEL_BUILD := build/peel

PEEL_RAM ?= \
  rtl/pen_secded_enc.sv \
  rtl/pen_secded_dec.sv \
  rtl/pen_ram_array.sv \
  rtl/pen_ram_sp.sv \
  rtl/pen_ecc_sp.sv

PEEL_RTL := \
  rtl/pen_pkg.sv \
  rtl/pen_peel_pkg.sv \
  $(PEEL_RAM) \
  rtl/pen_fifo.sv \
  rtl/pen_peel_chk.sv \
  rtl/pen_peel_var.sv \
  rtl/pen_peel_queue.sv \
  rtl/pen_peel_intake.sv \
  rtl/pen_peel_lookup.sv \
  rtl/pen_peel_cursor.sv \
  rtl/pen_peel_elim.sv \
  rtl/pen_peel_resid.sv \
  rtl/pen_peel_label.sv \
  rtl/pen_peel_lram.sv \
  rtl/pen_peel_locate.sv \
  rtl/pen_peel_resume.sv \
  rtl/pen_peel.sv \
  rtl/pen_inact.sv \
  rtl/pen_dense.sv

# Checkers of the formal properties, bound into the unit
PEEL_RTL += \
  formal/sva/pen_fifo_sva.sv \
  formal/sva/pen_fifo_bind.sv

# The expected results come from the reference model, built into the harness
PEEL_MODEL_CPP := $(addprefix $(abspath dv/model)/,pen_model.cpp pen_model_base.cpp pen_model_struct.cpp \
  pen_model_dense.cpp pen_model_check.cpp pen_model_harq.cpp)
PEEL_CPP  := $(PEEL_DIR)/tb_peel.cpp dv/models/pen_ram_flip.cpp $(PEEL_MODEL_CPP)
PEEL_DEPS := $(PEEL_RTL) $(PEEL_CPP) $(PEEL_DIR)/tb_peel.sv dv/models/pen_ram_flip.h \
  dv/model/pen_model.h dv/model/pen_model_int.h dv/models/models.f $(wildcard dv/models/*.sv)

# pen_pkg holds parameters of units that this test does not build
PEEL_FLAGS := --cc --exe --build -j 4 --assert -Wall -Wno-UNUSEDPARAM \
  --x-assign unique --x-initial unique --top-module tb_peel $(abspath lint/waivers.vlt) \
  -CFLAGS "-std=c++17 -I$(abspath dv/models) -I$(abspath dv/model)"

PEEL_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+11 +cases=$(abspath dv/tests/cases)

TEST_TARGETS += test-peel

.PHONY: test-peel test-peel-verilator lint-peel

$(PEEL_BUILD)/simv: $(PEEL_DEPS)
	@mkdir -p $(PEEL_BUILD)
	$(SIM_VERILATE) $(PEEL_FLAGS) $(SIM_OPT) -Mdir $(PEEL_BUILD)/obj $(PEEL_RTL) -F dv/models/models.f \
	  $(PEEL_DIR)/tb_peel.sv $(PEEL_CPP) -o ../simv

# The same testbench at the reduced size of the layout build runs the RESUME
# cases alone
PEEL_REDUCED_BUILD  := build/peel_reduced
PEEL_REDUCED_PARAMS := $(filter -GSEGS=% -GCHKS=% -GRECORDS=%,$(LINT_PARAMS_reduced))

$(PEEL_REDUCED_BUILD)/simv: $(PEEL_DEPS)
	@mkdir -p $(PEEL_REDUCED_BUILD)
	$(SIM_VERILATE) $(PEEL_FLAGS) $(SIM_OPT) $(PEEL_REDUCED_PARAMS) -Mdir $(PEEL_REDUCED_BUILD)/obj $(PEEL_RTL) \
	  -F dv/models/models.f $(PEEL_DIR)/tb_peel.sv $(PEEL_CPP) -o ../simv

# Both sizes run, and their counts are summed on the last line
test-peel: $(PEEL_BUILD)/simv $(PEEL_REDUCED_BUILD)/simv
	@set -o pipefail; status=0; \
	$(PEEL_BUILD)/simv $(PEEL_RUN_ARGS) $(UNIT_ARGS) | tee $(PEEL_BUILD)/run.log || status=1; \
	$(PEEL_REDUCED_BUILD)/simv $(PEEL_RUN_ARGS) $(UNIT_ARGS) | tee $(PEEL_REDUCED_BUILD)/run.log || status=1; \
	: > $(PEEL_BUILD)/counts.txt; \
	for log in $(PEEL_BUILD)/run.log $(PEEL_REDUCED_BUILD)/run.log; do \
	  grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -1 >> $(PEEL_BUILD)/counts.txt || \
	    { echo "$$log: no result line"; status=1; }; \
	done; \
	awk '{ p += $$1; f += $$3 } END { printf "%d passed, %d failed\n", p, f }' $(PEEL_BUILD)/counts.txt; \
	exit $$status

# Same testbench under Verilator, with line and branch coverage
$(PEEL_BUILD)/vl/simv: $(PEEL_DEPS)
	@mkdir -p $(PEEL_BUILD)/vl
	$(VERILATOR) $(PEEL_FLAGS) --coverage-line --coverage-toggle -Mdir $(PEEL_BUILD)/vl/obj \
	  $(PEEL_RTL) -F dv/models/models.f $(PEEL_DIR)/tb_peel.sv $(PEEL_CPP) -o ../simv

test-peel-verilator: $(PEEL_BUILD)/vl/simv
	cd $(PEEL_BUILD)/vl && ./simv $(PEEL_RUN_ARGS)

lint-peel:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM lint/waivers.vlt $(PEEL_RTL) \
	  -F dv/models/models.f --top-module pen_peel
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM lint/waivers.vlt $(PEEL_RTL) \
	  -F dv/models/models.f --top-module pen_inact
	slang -q --top pen_peel $(PEEL_RTL) -F dv/models/models.f
	slang -q --top pen_inact $(PEEL_RTL) -F dv/models/models.f
