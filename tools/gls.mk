# ============================================================================
# gls.mk : gate-level simulation of the synthesized netlist
# ============================================================================

# The netlist of make synth-layout runs with the kit's cell models, without
# timing (-nospecify in the four-state run; the C++ harness build has no
# timing in any case), and with the project's own SRAM macro models.
GLS_DIR       := $(BUILD)/gls
GLS_NETLIST   ?= $(SYNTH_LAYOUT_DIR)/$(TOP)/$(TOP).v
GLS_CELL_DIR  := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_CELLS     := $(GLS_CELL_DIR)/sg13g2_stdcell.v $(GLS_CELL_DIR)/sg13g2_udp.v
GLS_MODELS    := -F $(ROOT)/dv/models/models.f $(ROOT)/rtl/pen_ram_array.sv
GLS_TEST      ?= inactivation
GLS_SEED      ?= 1
GLS_TIMEOUT_S ?= 7200
GLS_JOBS      ?= 3

.PHONY: gls gls-build gls-test gls-reset

gls: gls-reset gls-test

# ============================================================================
# (a) one top-level test of the C++ harness on the netlist
# ============================================================================

GLS_OBJ   := $(GLS_DIR)/obj
GLS_BIN   := $(GLS_OBJ)/simv
GLS_FLAGS := --cc --exe --build -j $(GLS_JOBS) --assert --top-module pen_top \
             --timescale 1ns/1ps --x-assign unique --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style \
             -CFLAGS "-O1 -std=c++17 $(TOP_INC)"

gls-build: $(GLS_BIN)

$(GLS_BIN): $(GLS_NETLIST) $(TOP_CPP) $(TOP_HDR) $(ROOT)/tools/gls.mk
	@test -s $(GLS_NETLIST) || { echo "gls: netlist $(GLS_NETLIST) is missing"; exit 1; }
	@mkdir -p $(GLS_OBJ)
	@echo "gls: building the harness on $(GLS_NETLIST)"
	@start=$$(date +%s); \
	$(SIM_VERILATE) $(GLS_FLAGS) -Mdir $(GLS_OBJ) $(GLS_NETLIST) $(GLS_CELLS) $(GLS_MODELS) \
	  $(TOP_CPP) -o simv > $(GLS_OBJ)/build.log 2>&1 || \
	  { tail -40 $(GLS_OBJ)/build.log; echo "gls: harness build failed"; exit 1; }; \
	echo "gls: harness built in $$(( $$(date +%s) - start )) s"

# Passes only on exit 0 with the harness's PASS line for the test. A binary
# that was linked a moment before can still be busy (exit 126 of timeout),
# so that start is tried once more.
gls-test: $(GLS_BIN)
	@mkdir -p $(GLS_DIR)/logs
	@echo "gls: $(GLS_TEST) seed $(GLS_SEED) on the netlist"
	@start=$$(date +%s); \
	for try in 1 2; do \
	  timeout $(GLS_TIMEOUT_S) $(GLS_BIN) +test=$(GLS_TEST) +seed=$(GLS_SEED) \
	    +verilator+rand+reset+2 +verilator+seed+$(GLS_SEED) +cases=$(ROOT)/dv/tests/cases \
	    $(GLS_ARGS) > $(GLS_DIR)/logs/$(GLS_TEST)_$(GLS_SEED).log 2>&1; \
	  rc=$$?; \
	  test $$rc -eq 126 || break; \
	  sleep 10; \
	done; \
	echo "gls: $(GLS_TEST) exit $$rc after $$(( $$(date +%s) - start )) s"; \
	tail -1 $(GLS_DIR)/logs/$(GLS_TEST)_$(GLS_SEED).log; \
	test $$rc -eq 0 && grep -q "^PASS $(GLS_TEST) " $(GLS_DIR)/logs/$(GLS_TEST)_$(GLS_SEED).log || \
	  { echo "gls: $(GLS_TEST) failed, see $(GLS_DIR)/logs/$(GLS_TEST)_$(GLS_SEED).log"; exit 1; }

# ============================================================================
# (b) four-state run from unknown values through reset
# ============================================================================

GLS_RESET_TB := $(ROOT)/dv/gls/pen_gls_reset_tb.sv

# Passes only on exit 0 with the testbench's PASS line
gls-reset:
	@test -s $(GLS_NETLIST) || { echo "gls: netlist $(GLS_NETLIST) is missing"; exit 1; }
	@mkdir -p $(GLS_DIR)/reset
	@echo "gls: reset from unknown values on $(GLS_NETLIST)"
	@start=$$(date +%s); \
	cd $(GLS_DIR)/reset && timeout $(GLS_TIMEOUT_S) poppy sim -nospecify --timescale 1ns/1ps \
	  --top pen_gls_reset_tb $(GLS_RESET_TB) $(GLS_NETLIST) $(GLS_CELLS) $(GLS_MODELS) \
	  $(ROOT)/dv/models/pen_ram_flip.cpp --seed $(GLS_SEED) > run.log 2>&1; \
	rc=$$?; \
	echo "gls: reset run exit $$rc after $$(( $$(date +%s) - start )) s"; \
	grep -h '^PASS\|^FAIL' $(GLS_DIR)/reset/run.log | head -10; \
	test $$rc -eq 0 && grep -q '^PASS gls_reset' $(GLS_DIR)/reset/run.log || \
	  { echo "gls: reset check failed, see $(GLS_DIR)/reset/run.log"; exit 1; }
