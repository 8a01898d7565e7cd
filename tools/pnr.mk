# ============================================================================
# pnr.mk : layout by laypnr under the stock OpenROAD-flow-scripts
# ============================================================================

FLOW_HOME   ?= /opt/orfs/flow
PNR_EXE     ?= /usr/local/bin/laypnr
PNR_REPORT  := $(ROOT)/syn/pnr_report.py
PNR_DIR     := $(BUILD)/pnr
PNR_CORES   ?= 4

# Layouts: pen_top whole, or the units one by one
PNR_LAYOUTS ?= pen_top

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

# Each run takes a copy of syn/, which the flow reads again at every step
PNR_FLOW = $(MAKE) --no-print-directory -C $(call PNR_WORK,$(1)) \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(call PNR_WORK,$(1))/syn/config.mk \
  DESIGN_NAME=$(1) \
  WORK_HOME=$(call PNR_WORK,$(1)) SYNTH_NETLIST_FILES=$(call PNR_NETLIST,$(1)) \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)

# ============================================================================
# Runs
# ============================================================================

# One layout from its netlist to the final report; the netlist is built first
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
	$(call PNR_FLOW,$*) $(call PNR_LOGS,$*)/6_report.log \
	  > $(call PNR_WORK,$*)/flow.log 2>&1; \
	status=$$?; \
	echo "layout: $* took $$(( ($$(date +%s) - start) / 60 )) min, exit $$status"; \
	exit $$status

# ============================================================================
# Equivalence
# ============================================================================

# The routed netlist against the RTL, by the recipe of eqcheck.mk; the
# flow's final netlist leaves out fill and tap cells
.PHONY: pnr-eq-%
pnr-eq-%:
	@$(if $(value EQ_RUN),true,{ echo "layout: $*: no equivalence recipe (EQ_RUN of tools/eqcheck.mk)"; exit 1; })
	$(call EQ_RUN,$*,$(call PNR_RESULTS,$*)/6_final.v,$(EQ_DIR)/pnr/$*,$(call PNR_STAGES,$*),$(SYNTH_PARAMS_$*))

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
