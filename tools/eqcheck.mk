# ============================================================================
# eqcheck.mk : equivalence of netlists to the RTL
# ============================================================================

EQ_REF       ?= gatesyn ref
EQ_CHECK     ?= eqcheck
EQ_DIR       := $(BUILD)/eq
EQ_BUDGET_S  ?= 3600
EQ_THREADS   ?= $(NPROC)
EQ_LIB_DIR   := $(PDK_ROOT)/ihp-sg13g2/libs.ref
EQ_CELL_LIB  := $(EQ_LIB_DIR)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
EQ_MACRO_LIB  = $(sort $(wildcard $(EQ_LIB_DIR)/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib))

eq_comma := ,
eq_empty :=
eq_space := $(eq_empty) $(eq_empty)

# Extra lines for the job file, for example the fill and tap cells of a routed
# netlist: EQ_JOB_EXTRA = ignored_cells: ['sg13g2_fill_*']
EQ_JOB_EXTRA ?=

# ============================================================================
# One proof
# ============================================================================

# $(call EQ_RUN,TOP,NETLIST,WORK,HINTS,PARAMS)
#   TOP     top module of the RTL and of the netlist
#   NETLIST gate-level netlist, synthesized or routed
#   WORK    folder of the run, emptied first
#   HINTS   folder of synthesis stages (synthesize -stages), or empty
#   PARAMS  top parameters as NAME=VALUE, or empty
#
# The reference is written from rtl/ by gatesyn with the SRAM macros as
# library cells without a function, so they are compared at their pins. eqcheck refuses
# inputs in its working folder and paths through symbolic links, so the
# inputs are hard links in WORK/in. Where the reference holds unknown values
# (findings x, undriven, full_case, parallel_case) the job takes golden_x:
# dont_care, and the findings are printed; z, latches and asynchronous
# findings stop the run. Only the verdict EQUIVALENT with exit 0 passes; no
# answer within budget_wall_s (exit 2) is a failure.
define EQ_RUN
	@test -s $(2) || { echo "eqcheck: $(1): netlist $(2) is missing"; exit 1; }
	@$(if $(4),test -d $(4) || { echo "eqcheck: $(1): hints $(4) are missing"; exit 1; })
	@rm -rf $(3) && mkdir -p $(3)/in
	@cp -l $(2) $(3)/in/net.v 2>/dev/null || cp $(2) $(3)/in/net.v
	@$(if $(4),cp -al $(4) $(3)/in/hints 2>/dev/null || cp -a $(4) $(3)/in/hints)
	@echo "eqcheck: $(1): reference"
	@$(EQ_REF) --top $(1) $(addprefix -G ,$(5)) --threads $(EQ_THREADS) \
	  --lib $(EQ_CELL_LIB) $(addprefix --lib ,$(EQ_MACRO_LIB)) \
	  -o $(3)/in/ref.v --findings $(3)/in/findings.txt \
	  -y $(ROOT)/rtl -F $(RTL_F) > $(3)/ref.log 2>&1 || \
	  { tail -20 $(3)/ref.log; echo "eqcheck: $(1): reference not written"; exit 1; }
	@test -s $(3)/in/ref.v && test -f $(3)/in/ref.v.boxes || \
	  { echo "eqcheck: $(1): reference or box list missing"; exit 1; }
	@if grep -qE '^(z|latch|async|stop) ' $(3)/in/findings.txt; then \
	  grep -E '^(z|latch|async|stop) ' $(3)/in/findings.txt | head -20; \
	  echo "eqcheck: $(1): the reference has findings that the job does not allow for"; exit 1; fi
	@if grep -qE '^(x|undriven|full_case|parallel_case) ' $(3)/in/findings.txt; then \
	  echo "eqcheck: $(1): unknown values in the reference, proved with golden_x: dont_care:"; \
	  grep -E '^(x|undriven|full_case|parallel_case) ' $(3)/in/findings.txt | sed 's/^/  /'; \
	  echo dont_care > $(3)/golden_x; else echo free > $(3)/golden_x; fi
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(1)'"; \
	   echo "verilog_design2_top: '$(1)'"; \
	   echo "liberty_files: [$(subst $(eq_space),$(eq_comma) ,$(foreach lib,$(EQ_CELL_LIB) $(EQ_MACRO_LIB),'$(lib)'))]"; \
	   echo "mode: replace"; \
	   echo "golden_x: $$(cat $(3)/golden_x)"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['i_clk']"; \
	   $(if $(4),echo "hints: ['in/hints']";) \
	   echo "report_json: 'report.json'"; \
	   echo "log_file: 'eq.log'"; \
	   echo "threads: $(EQ_THREADS)"; \
	   echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	   $(if $(EQ_JOB_EXTRA),echo "$(EQ_JOB_EXTRA)";) \
	 } > $(3)/job.yaml
	@echo "eqcheck: $(1): proof, budget $(EQ_BUDGET_S) s"
	@start=$$(date +%s); \
	cd $(3) && timeout $$(( $(EQ_BUDGET_S) + 300 )) $(EQ_CHECK) --config job.yaml > run.log 2>&1; \
	rc=$$?; \
	echo "eqcheck: $(1): exit $$rc after $$(( $$(date +%s) - start )) s"; \
	grep -h 'Verdict:' $(3)/run.log | tail -1 | cut -c1-400; \
	test $$rc -eq 0 && grep -q 'Verdict: EQUIVALENT (exit 0)' $(3)/run.log || \
	  { echo "eqcheck: $(1): not proved, see $(3)/run.log"; exit 1; }
endef

# ============================================================================
# Synthesized netlists
# ============================================================================

# The netlists of make synth-layout, with their stages as hints
.PHONY: eq-synth eq-synth-units
eq-synth: eq-synth-$(TOP)

eq-synth-%:
	$(call EQ_RUN,$*,$(SYNTH_LAYOUT_DIR)/$*/$*.v,$(EQ_DIR)/synth/$*,$(SYNTH_LAYOUT_DIR)/$*/stages,$(SYNTH_PARAMS_$*))

eq-synth-units:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k \
	  $(addprefix eq-synth-,$(SYNTH_UNITS))
