# ============================================================================
# top.mk : top-level testbench build and runs
# ============================================================================

TOP_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
include $(TOP_ROOT)/tools/flow.mk

# ============================================================================
# Build settings
# ============================================================================

# sim builds with the team simulator, verilator with Verilator
TOP_TOOL      ?= sim
TOP_BUILD     ?= $(TOP_ROOT)/build/top
TOP_OBJ       := $(TOP_BUILD)/obj_$(TOP_TOOL)
TOP_BIN       := $(TOP_OBJ)/simv
TOP_RTL       ?= -F $(TOP_ROOT)/rtl/pen_top.f -F $(TOP_ROOT)/dv/models/models.f \
                 -F $(TOP_ROOT)/formal/sva/sva.f
TOP_RTL_DEPS  ?= $(wildcard $(TOP_ROOT)/rtl/*.sv $(TOP_ROOT)/rtl/*.f $(TOP_ROOT)/dv/models/*.sv \
                 $(TOP_ROOT)/formal/sva/*.sv $(TOP_ROOT)/formal/sva/*.f)
TOP_MODEL_CPP ?= $(addprefix $(TOP_ROOT)/dv/model/,pen_model.cpp pen_model_base.cpp \
                 pen_model_struct.cpp pen_model_dense.cpp pen_model_check.cpp pen_model_harq.cpp)
TOP_CPP       := $(wildcard $(TOP_ROOT)/dv/top/*.cpp) \
                 $(TOP_MODEL_CPP) \
                 $(TOP_ROOT)/dv/models/pen_ram_flip.cpp
TOP_HDR       := $(wildcard $(TOP_ROOT)/dv/top/*.h $(TOP_ROOT)/dv/model/*.h \
                 $(TOP_ROOT)/dv/models/*.h $(TOP_ROOT)/sw/*.h)
TOP_INC       := -I$(TOP_ROOT)/dv/top -I$(TOP_ROOT)/dv/model -I$(TOP_ROOT)/dv/models -I$(TOP_ROOT)/sw
TOP_LIST      ?= $(TOP_ROOT)/dv/top/tests.list
TOP_KNOWN     ?= $(TOP_ROOT)/dv/top/known_failures.list
TOP_JOBS      ?= $(shell nproc)
TOP_BUILD_JOBS ?= $(shell nproc)

# Verilator's own C++ levels (-Os, and none for the code that runs once)
# built the coverage testbench in a third of the CPU time of -O2, and it ran
# about a fifth faster
ifeq ($(TOP_TOOL),verilator)
TOP_VERILATE  := $(VERILATOR)
TOP_OPT       :=
else
TOP_VERILATE  := $(SIM_VERILATE)
TOP_OPT       := $(SIM_OPT)
endif

TOP_FLAGS     := --cc --exe --build -j $(TOP_BUILD_JOBS) --assert --top-module pen_top \
                 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
                 -CFLAGS "-std=c++17 $(TOP_INC)" $(TOP_OPT) $(TOP_VERILATE_EXTRA)

# ============================================================================
# Targets
# ============================================================================

.PHONY: test-top top-build top-run top-cycles top-cer top-check-cycles top-harq-cycles

TEST_TARGETS += test-top

top-build: $(TOP_BIN)

$(TOP_BIN): $(TOP_CPP) $(TOP_HDR) $(TOP_RTL_DEPS) $(TOP_ROOT)/dv/top/top.mk
	@mkdir -p $(TOP_OBJ)
	$(TOP_VERILATE) $(TOP_FLAGS) -Mdir $(TOP_OBJ) $(TOP_RTL) $(TOP_CPP) $(TOP_EXTRA_CPP) -o simv \
	  > $(TOP_OBJ)/build.log 2>&1 || (tail -40 $(TOP_OBJ)/build.log; exit 1)

test-top: $(TOP_BIN)
	$(TOP_ROOT)/dv/top/run_tests.sh $(TOP_BIN) $(TOP_LIST) $(TOP_KNOWN) $(TOP_BUILD)/logs $(TOP_JOBS) \
	  $(TOP_ROOT)/dv/tests/cases

top-run: $(TOP_BIN)
	$(TOP_BIN) +test=$(TEST) +seed=$(or $(SEED),1) +verilator+rand+reset+2 +verilator+seed+$(or $(SEED),1) \
	  +cases=$(TOP_ROOT)/dv/tests/cases $(ARGS)

# The recovery measurement and the error-rate table run as shards of their
# patterns, side by side, and the shards are summed after every run is done.
TOP_RECOVERY_PATTERNS := 1000
TOP_RECOVERY_TARGET   := 0.99
TOP_CER_PATTERNS      := 100

top-cycles: $(TOP_BIN)
	@rm -rf $(TOP_BUILD)/cycles
	status=0; \
	$(TOP_ROOT)/dv/top/run_tests.sh $(TOP_BIN) $(TOP_ROOT)/dv/top/cycles.list $(TOP_KNOWN) \
	  $(TOP_BUILD)/cycles $(TOP_JOBS) $(TOP_ROOT)/dv/tests/cases || status=1; \
	grep -h '^MEASURE' $(TOP_BUILD)/cycles/*.log || { echo "no measurement lines"; status=1; }; \
	python3 $(TOP_ROOT)/dv/top/sum_shards.py recovery $(TOP_ROOT)/dv/top/cycles.list $(TOP_BUILD)/cycles \
	  --total $(TOP_RECOVERY_PATTERNS) --target $(TOP_RECOVERY_TARGET) || status=1; \
	exit $$status

# Codeword error rate against erasure probability, measured on the RTL
top-cer: $(TOP_BIN)
	@rm -rf $(TOP_BUILD)/cer
	status=0; \
	$(TOP_ROOT)/dv/top/run_tests.sh $(TOP_BIN) $(TOP_ROOT)/dv/top/cer.list $(TOP_KNOWN) \
	  $(TOP_BUILD)/cer $(TOP_JOBS) $(TOP_ROOT)/dv/tests/cases || status=1; \
	python3 $(TOP_ROOT)/dv/top/sum_shards.py cer $(TOP_ROOT)/dv/top/cer.list $(TOP_BUILD)/cer \
	  --total $(TOP_CER_PATTERNS) || status=1; \
	exit $$status

# CHECK decoding of the team code, without and with a located error, and a
# block with no erasures. The requirements set no target for these figures.
top-check-cycles: $(TOP_BIN)
	@rm -rf $(TOP_BUILD)/check_cycles
	status=0; \
	$(TOP_ROOT)/dv/top/run_tests.sh $(TOP_BIN) $(TOP_ROOT)/dv/top/check_cycles.list $(TOP_KNOWN) \
	  $(TOP_BUILD)/check_cycles $(TOP_JOBS) $(TOP_ROOT)/dv/tests/cases || status=1; \
	grep -h '^MEASURE' $(TOP_BUILD)/check_cycles/*.log || { echo "no measurement lines"; status=1; }; \
	exit $$status

# A RESUME of the team code against a DECODE of the same received set, and
# an RS (255, 223) chain. The requirements set no target for these figures.
top-harq-cycles: $(TOP_BIN)
	@rm -rf $(TOP_BUILD)/harq_cycles
	status=0; \
	$(TOP_ROOT)/dv/top/run_tests.sh $(TOP_BIN) $(TOP_ROOT)/dv/top/harq_cycles.list $(TOP_KNOWN) \
	  $(TOP_BUILD)/harq_cycles $(TOP_JOBS) $(TOP_ROOT)/dv/tests/cases || status=1; \
	grep -h '^MEASURE' $(TOP_BUILD)/harq_cycles/*.log || { echo "no measurement lines"; status=1; }; \
	exit $$status
