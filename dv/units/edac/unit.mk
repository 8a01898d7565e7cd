# ============================================================================
# unit.mk : SEC-DED RAM wrapper test
# ============================================================================

EDAC_DIR   := dv/units/edac
EDAC_BUILD := build/edac
EDAC_SIM   ?= $(SIM_VERILATE)
EDAC_SEED  ?= 1

EDAC_RTL := \
  rtl/pen_pkg.sv \
  rtl/pen_secded_enc.sv \
  rtl/pen_secded_dec.sv \
  rtl/pen_ram_array.sv \
  rtl/pen_ram_sp.sv \
  rtl/pen_ram_tp.sv \
  rtl/pen_ecc_sp.sv \
  rtl/pen_ecc_tp.sv

EDAC_CPP := $(EDAC_DIR)/tb_edac.cpp dv/models/pen_ram_flip.cpp

# pen_pkg holds parameters of units that this test does not build
EDAC_FLAGS := --cc --exe --build -j 4 --assert -Wall -Wno-UNUSEDPARAM \
  --x-assign unique --x-initial unique --top-module pen_edac_tb \
  -CFLAGS -I$(abspath dv/models)

TEST_TARGETS += test-edac

.PHONY: test-edac lint-edac

$(EDAC_BUILD)/simv: $(EDAC_RTL) $(EDAC_CPP) $(EDAC_DIR)/pen_edac_tb.sv dv/models/pen_ram_flip.h \
    $(wildcard dv/models/*.sv) dv/models/models.f
	$(EDAC_SIM) $(EDAC_FLAGS) -Mdir $(EDAC_BUILD)/obj $(EDAC_RTL) -F dv/models/models.f \
	  $(EDAC_DIR)/pen_edac_tb.sv $(EDAC_CPP) -o ../simv

test-edac: $(EDAC_BUILD)/simv
	$(EDAC_BUILD)/simv +verilator+rand+reset+2 +verilator+seed+$(EDAC_SEED) +seed=$(EDAC_SEED) $(UNIT_ARGS)

lint-edac:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $(EDAC_RTL) -F dv/models/models.f \
	  $(EDAC_DIR)/pen_edac_tb.sv --top-module pen_edac_tb
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM -DSYNTHESIS $(EDAC_RTL) -F dv/models/models.f \
	  $(EDAC_DIR)/pen_edac_tb.sv --top-module pen_edac_tb
