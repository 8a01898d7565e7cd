# ============================================================================
# pnr.mk : layout by laypnr under the stock OpenROAD-flow-scripts
# ============================================================================

FLOW_HOME   ?= /opt/orfs/flow
PNR_EXE     ?= /usr/local/bin/laypnr
PNR_REPORT  := $(ROOT)/syn/pnr_report.py
PNR_DIR     := $(BUILD)/pnr
PNR_CORES   ?= 4

# Layouts: the units one by one, at full size (syn/README.rst gives the
# reason); PNR_LAYOUTS=pen_top lays out the whole block
PNR_LAYOUTS ?= pen_regs pen_jobq pen_axi pen_codemem pen_peel pen_inact \
               pen_dense pen_gfinv pen_sched pen_xeng pen_state

# Netlist: the gatesyn build for layout where synth.mk has one (its stages
# guide eqcheck), else the build for speed
ifdef SYNTH_LAYOUT_DIR
PNR_SYNTH       ?= synth-layout
PNR_NETLIST_DIR ?= $(SYNTH_LAYOUT_DIR)
else
PNR_SYNTH       ?= synth-speed
PNR_NETLIST_DIR ?= $(SYNTH_SPEED_DIR)
endif
PNR_NETLIST  = $(PNR_NETLIST_DIR)/$(1)/$(1).v
PNR_STAGES   = $(if $(wildcard $(PNR_NETLIST_DIR)/$(1)/stages),$(PNR_NETLIST_DIR)/$(1)/stages)

# Where the flow leaves a layout's files
PNR_WORK     = $(PNR_DIR)/$(1)
PNR_LOGS     = $(PNR_DIR)/$(1)/logs/ihp-sg13g2/$(1)/base
PNR_REPORTS  = $(PNR_DIR)/$(1)/reports/ihp-sg13g2/$(1)/base
PNR_RESULTS  = $(PNR_DIR)/$(1)/results/ihp-sg13g2/$(1)/base

# Each run takes a copy of syn/, which the flow reads again at every step.
# The flow's own steps run one at a time (-j1), because several of them write
# files that later steps need without naming them as targets, so layouts
# started side by side by make -jN must not pass their job slots down.
PNR_FLOW = $(MAKE) -j1 --no-print-directory -C $(call PNR_WORK,$(1)) \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(call PNR_WORK,$(1))/syn/config.mk \
  DESIGN_NAME=$(1) \
  WORK_HOME=$(call PNR_WORK,$(1)) SYNTH_NETLIST_FILES=$(call PNR_NETLIST,$(1)) \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)

# ============================================================================
# Runs
# ============================================================================

# One layout from its netlist to the final report and the GDS merged with the
# SRAM macros' GDS (the flow's finish target); the netlist is built first
.PHONY: pnr pnr-layout-% pnr-only-%
pnr-layout-%: $(PNR_SYNTH)-%
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-only-$*

# The flow alone, on the netlist already built
pnr-only-%:
	@test -s $(call PNR_NETLIST,$*) || { echo "layout: no netlist for $*"; exit 1; }
	@rm -rf $(call PNR_WORK,$*)
	@mkdir -p $(call PNR_WORK,$*)
	@cp -r $(ROOT)/syn $(call PNR_WORK,$*)/syn
	@echo "layout: $* on $(PNR_CORES) cores, log in $(call PNR_WORK,$*)/flow.log"
	@start=$$(date +%s); \
	$(call PNR_FLOW,$*) finish \
	  > $(call PNR_WORK,$*)/flow.log 2>&1; \
	status=$$?; \
	echo "layout: $* took $$(( ($$(date +%s) - start) / 60 )) min, exit $$status"; \
	exit $$status

# ============================================================================
# Equivalence
# ============================================================================

# eqcheck proves the routed netlist (the flow's 6_final.v, without fill and
# tap cells) equal to the RTL, guided by the stages of the synthesis build
# where it wrote them. The reference is written by gatesyn ref from
# rtl/, and the job lists the Liberty files of the macros, so that each SRAM
# is a box compared at its pins. Where the reference holds unknown values
# (findings x, undriven, full_case, parallel_case) the job takes golden_x:
# dont_care and the findings are printed; z, latches and asynchronous
# findings stop the run. eqcheck refuses inputs in its working folder and
# paths through links, so the inputs are copied to WORK/in. Only exit 0 with
# the verdict EQUIVALENT passes; no answer within the budget fails.
PNR_EQ_DIR      := $(BUILD)/eq/pnr
PNR_EQ_BUDGET_S ?= 1800
PNR_EQ_THREADS  ?= $(PNR_CORES)
PNR_EQ_LIBS      = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
                   $(sort $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib))
PNR_EQ_QUOTED    = $(subst $(eval) ,$(comma) ,$(foreach lib,$(PNR_EQ_LIBS),'$(lib)'))
comma := ,

.PHONY: pnr-eq-%
pnr-eq-%:
	@test -s $(call PNR_RESULTS,$*)/6_final.v || { echo "eqcheck: $*: no routed netlist"; exit 1; }
	@rm -rf $(PNR_EQ_DIR)/$* && mkdir -p $(PNR_EQ_DIR)/$*/in
	@cp $(call PNR_RESULTS,$*)/6_final.v $(PNR_EQ_DIR)/$*/in/net.v
	@$(if $(call PNR_STAGES,$*),cp -a $(call PNR_STAGES,$*) $(PNR_EQ_DIR)/$*/in/hints)
	@gatesyn ref --top $* $(addprefix -G ,$(SYNTH_PARAMS_$*)) --threads $(PNR_EQ_THREADS) \
	  $(addprefix --lib ,$(PNR_EQ_LIBS)) -o $(PNR_EQ_DIR)/$*/in/ref.v \
	  --findings $(PNR_EQ_DIR)/$*/in/findings.txt -y $(ROOT)/rtl -F $(RTL_F) \
	  > $(PNR_EQ_DIR)/$*/ref.log 2>&1 || \
	  { tail -20 $(PNR_EQ_DIR)/$*/ref.log; echo "eqcheck: $*: reference not written"; exit 1; }
	@if grep -qE '^(z|latch|async|stop) ' $(PNR_EQ_DIR)/$*/in/findings.txt; then \
	  grep -E '^(z|latch|async|stop) ' $(PNR_EQ_DIR)/$*/in/findings.txt | head; \
	  echo "eqcheck: $*: the reference has findings that the job does not allow for"; exit 1; fi
	@if grep -qE '^(x|undriven|full_case|parallel_case) ' $(PNR_EQ_DIR)/$*/in/findings.txt; then \
	  echo "eqcheck: $*: unknown values in the reference, proved with golden_x: dont_care:"; \
	  grep -E '^(x|undriven|full_case|parallel_case) ' $(PNR_EQ_DIR)/$*/in/findings.txt | sed 's/^/  /'; \
	  echo dont_care > $(PNR_EQ_DIR)/$*/golden_x; else echo free > $(PNR_EQ_DIR)/$*/golden_x; fi
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$*'"; \
	   echo "verilog_design2_top: '$*'"; \
	   echo "liberty_files: [$(PNR_EQ_QUOTED)]"; \
	   echo "mode: replace"; \
	   echo "golden_x: $$(cat $(PNR_EQ_DIR)/$*/golden_x)"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['i_clk']"; \
	   $(if $(call PNR_STAGES,$*),echo "hints: ['in/hints']";) \
	   echo "report_json: 'report.json'"; \
	   echo "log_file: 'eq.log'"; \
	   echo "threads: $(PNR_EQ_THREADS)"; \
	   echo "budget_wall_s: $(PNR_EQ_BUDGET_S)"; \
	 } > $(PNR_EQ_DIR)/$*/job.yaml
	@start=$$(date +%s); \
	cd $(PNR_EQ_DIR)/$* && timeout $$(( $(PNR_EQ_BUDGET_S) + 300 )) eqcheck --config job.yaml > run.log 2>&1; \
	rc=$$?; \
	echo "eqcheck: $*: exit $$rc after $$(( $$(date +%s) - start )) s"; \
	grep -h 'Verdict:' run.log | tail -1 | sed 's/.*Verdict: //' | cut -c1-200; \
	test $$rc -eq 0 && grep -q 'Verdict: EQUIVALENT (exit 0)' run.log || \
	  { echo "eqcheck: $*: not proved, see $(PNR_EQ_DIR)/$*/run.log"; exit 1; }

# ============================================================================
# Sign-off
# ============================================================================

# Every layout, the table and the proofs; fails if a run, a figure or a
# proof fails
pnr:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k \
	  $(addprefix pnr-layout-,$(PNR_LAYOUTS)); \
	status=$$?; \
	python3 $(PNR_REPORT) $(PNR_DIR) $(PNR_LAYOUTS) || status=1; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k \
	  $(addprefix pnr-eq-,$(PNR_LAYOUTS)) || status=1; \
	exit $$status

# The table alone, from the reports already there
.PHONY: pnr-report
pnr-report:
	python3 $(PNR_REPORT) $(PNR_DIR) $(PNR_LAYOUTS)
