# ============================================================================
# Makefile : lint, test and elaboration of Peniche-FEC
# ============================================================================

SHELL      := /bin/bash
ROOT       := $(abspath .)
BUILD      := $(ROOT)/build
NPROC      ?= $(shell nproc)

include tools/flow.mk

TOP        := pen_top
RTL_F      := $(ROOT)/rtl/pen_top.f
WAIVERS    := $(ROOT)/lint/waivers.vlt

# ============================================================================
# Lint
# ============================================================================

# Shipped builds: full size, and the reduced size used for layout
LINT_BUILDS := full reduced
LINT_PARAMS_full    :=
LINT_PARAMS_reduced := -GSEGS=1024 -GCHKS=1024 -GEDGES=8192 -GPTRS=4096 -GRECORDS=1024

.PHONY: lint
lint: $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -F $(RTL_F) -F $(ROOT)/dv/models/models.f \
	  --top-module $(TOP) $(LINT_PARAMS_$*)

lint-slang-%:
	slang -q --top $(TOP) -F $(RTL_F) -F $(ROOT)/dv/models/models.f $(subst -G,-G ,$(LINT_PARAMS_$*))

# ============================================================================
# Tests
# ============================================================================

TEST_TARGETS :=

# Extra plusargs of every unit testbench run (+first_failure stops a
# testbench at its first failing test)
UNIT_ARGS ?=

-include $(wildcard dv/units/*/unit.mk)
-include $(wildcard dv/model/model.mk)
-include $(wildcard dv/top/top.mk)
-include dv/coverage/coverage.mk
-include formal/formal.mk

# The top-level tests take longest and start first. Each target leaves its
# log, exit code, wall seconds and CPU times in build/logs.
.PHONY: test
test:
	@mkdir -p $(BUILD)/logs
	@$(MAKE) --no-print-directory -k -j$(NPROC) \
	  $(addprefix log-,$(filter test-top,$(TEST_TARGETS)) $(filter-out test-top,$(TEST_TARGETS))); \
	python3 dv/tally.py $(BUILD)/logs $(TEST_TARGETS)

log-%:
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory $* > $(BUILD)/logs/$*.log 2>&1; \
	echo $$? > $(BUILD)/logs/$*.rc; \
	echo $$(( $$(date +%s) - begin )) > $(BUILD)/logs/$*.wall; \
	times > $(BUILD)/logs/$*.times

# ============================================================================
# Mutants (deliberate test bugs, applied to copies under build/mutants)
# ============================================================================

.PHONY: mutants
mutants:
	dv/mutants/run.sh

# ============================================================================
# Elaboration checks
# ============================================================================

.PHONY: elab
elab:
	@mkdir -p $(BUILD)/elab
	$(call ELAB_LINT,$(TOP),$(RTL_F),$(BUILD)/elab)

# ============================================================================
# Synthesis (outside the per-landing checks)
# ============================================================================

include tools/synth.mk
include tools/pnr.mk

# ============================================================================
# Continuous integration
# ============================================================================

# Every command that a check calls must be on PATH, or the run stops here
.PHONY: check-tools
check-tools:
	@missing=0; \
	for tool in $(CI_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is missing"; missing=1; }; \
	done; \
	[ $$missing -eq 0 ] && echo "check-tools: $(words $(CI_TOOLS)) commands found"

.PHONY: clean
clean:
	rm -rf $(BUILD)
