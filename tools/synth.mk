# ============================================================================
# synth.mk : synthesis and timing at the slow corner
# ============================================================================

SYNTH         ?= gatesyn
SYNTH_TCL     := $(ROOT)/tools/synth.tcl
SYNTH_SDC     := $(ROOT)/syn/pen_top.sdc
SYNTH_LIST    ?= $(RTL_F)
SYNTH_DIR     := $(BUILD)/synth
SYNTH_THREADS ?= $(NPROC)

# Units built alone, at full size
SYNTH_UNITS := pen_regs pen_jobq pen_axi pen_codemem pen_peel pen_inact pen_dense \
               pen_gfinv pen_sched pen_xeng pen_state pen_ecc_sp pen_ecc_tp

# The RAM wrappers are built at the largest single-port macro array (variable
# state) and at the reorder buffer shape
SYNTH_PARAMS_pen_ecc_sp := DEPTH=16384 WIDTH=32
SYNTH_PARAMS_pen_ecc_tp := DEPTH=256 WIDTH=129

# ============================================================================
# Runs
# ============================================================================

# A run fails on a tool error, a constraint that was not applied (SDC-002),
# a missing summary or a negative estimated setup slack
define SYNTH_RUN
	@mkdir -p $(SYNTH_DIR)/$(1)
	@rm -f $(SYNTH_DIR)/$(1)/summary.txt
	@echo "synthesis: $(1)"
	@SYNTH_GOAL=balanced SYNTH_THREADS=$(SYNTH_THREADS) \
	  $(SYNTH) $(SYNTH_TCL) $(1) $(SYNTH_LIST) \
	  $(SYNTH_SDC) $(SYNTH_DIR)/$(1) $(SYNTH_PARAMS_$(1)) \
	  > $(SYNTH_DIR)/$(1)/synth.log 2>&1 || \
	  { grep -E '^ERROR' $(SYNTH_DIR)/$(1)/synth.log | head -20; \
	    echo "synthesis: $(1) failed, see $(SYNTH_DIR)/$(1)/synth.log"; exit 1; }
	@if grep -q 'SDC-002' $(SYNTH_DIR)/$(1)/synth.log; then \
	  grep 'SDC-002' $(SYNTH_DIR)/$(1)/synth.log; \
	  echo "synthesis: $(1) has constraints that were not applied"; exit 1; fi
	@test -s $(SYNTH_DIR)/$(1)/summary.txt || \
	  { echo "synthesis: $(1) wrote no summary"; exit 1; }
	@$(call SYNTH_TABLE,$(SYNTH_DIR)/$(1)/summary.txt)
	@awk '$$1 == "estimate_slack" { seen = 1; bad = ($$2 < 0) } \
	  END { exit !seen || bad }' \
	  $(SYNTH_DIR)/$(1)/summary.txt || \
	  { echo "synthesis: $(1) misses the 12.5 ns clock or has no slack"; exit 1; }
endef

# One line a unit: slack by the layout estimate, slack of the netlist with
# wires by fan-out, area, cells, macros and the worst estimated path
SYNTH_TABLE = awk ' \
  BEGIN { printf "%-12s %9s %9s %12s %12s %8s %6s %6s  %s\n", "unit", \
          "slack_ns", "netlist", "area_um2", "macro_um2", "cells", \
          "macros", "levels", "worst path" } \
  FNR == 1 { if (unit != "") row(); unit = "" } \
  { v[$$1] = $$2; if ($$1 == "top") unit = $$2 } \
  END { if (unit != "") row() } \
  function row() { printf "%-12s %9.3f %9.3f %12d %12d %8d %6d %6d  %s -> %s\n", \
    unit, v["estimate_slack"], v["netlist_slack"], v["area"], v["macro_area"], \
    v["cells"], v["macros"], v["path_levels"], v["path_from"], v["path_to"] }' $(1)

# ============================================================================
# Builds for speed
# ============================================================================

# A build whose period is free shows the period that the RTL can reach and
# the path that limits it. It is reported, not judged.
SYNTH_SPEED_DIR := $(SYNTH_DIR)/speed

synth-speed-%:
	@mkdir -p $(SYNTH_SPEED_DIR)/$*
	@rm -f $(SYNTH_SPEED_DIR)/$*/summary.txt
	@echo "synthesis for speed: $*"
	@SYNTH_GOAL=speed SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH) $(SYNTH_TCL) $* \
	  $(SYNTH_LIST) $(SYNTH_SDC) $(SYNTH_SPEED_DIR)/$* $(SYNTH_PARAMS_$*) \
	  > $(SYNTH_SPEED_DIR)/$*/synth.log 2>&1 || \
	  { echo "synthesis for speed: $* failed"; exit 1; }
	@if grep -q 'SDC-002' $(SYNTH_SPEED_DIR)/$*/synth.log; then \
	  grep 'SDC-002' $(SYNTH_SPEED_DIR)/$*/synth.log; \
	  echo "synthesis for speed: $* has constraints that were not applied"; exit 1; fi
	@test -s $(SYNTH_SPEED_DIR)/$*/summary.txt || \
	  { echo "synthesis for speed: $* wrote no summary"; exit 1; }
	@period=$$(sed -n 's/.*FLOW-040.*the period comes to \([0-9.]*\) ns.*/\1/p' \
	  $(SYNTH_SPEED_DIR)/$*/synth.log); \
	test -n "$$period" || { echo "synthesis for speed: $* gave no period"; exit 1; }; \
	echo "period $$period" >> $(SYNTH_SPEED_DIR)/$*/summary.txt

SYNTH_SPEED_TABLE = awk ' \
  BEGIN { printf "%-12s %10s %12s %12s  %s\n", "unit", "period_ns", \
          "slack_12.5", "area_um2", "limiting path" } \
  FNR == 1 { if (unit != "") row(); unit = "" } \
  { v[$$1] = $$2; if ($$1 == "top") unit = $$2 } \
  END { if (unit != "") row() } \
  function row() { printf "%-12s %10.2f %12.3f %12d  %s -> %s\n", unit, \
    v["period"], v["netlist_slack"], v["area"], v["path_from"], v["path_to"] }' $(1)

synth-speed:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k \
	  $(addprefix synth-speed-,$(SYNTH_UNITS) $(TOP)); \
	status=$$?; \
	echo; echo "synthesis for speed, slow corner"; \
	summaries=$$(ls $(addsuffix /summary.txt,$(addprefix $(SYNTH_SPEED_DIR)/,$(SYNTH_UNITS) $(TOP))) \
	  2>/dev/null); \
	$(call SYNTH_SPEED_TABLE,$$summaries); \
	exit $$status

.PHONY: synth synth-units synth-speed
synth: synth-$(TOP)

synth-%:
	$(call SYNTH_RUN,$*)

# All units, then one table; fails if any unit failed
synth-units:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k \
	  $(addprefix synth-,$(SYNTH_UNITS)); \
	status=$$?; \
	echo; echo "synthesis summary at 12.5 ns, slow corner"; \
	summaries=$$(ls $(addsuffix /summary.txt,$(addprefix $(SYNTH_DIR)/,$(SYNTH_UNITS))) \
	  2>/dev/null); \
	$(call SYNTH_TABLE,$$summaries); \
	exit $$status

# ============================================================================
# Netlists for layout
# ============================================================================

# The netlist is built against the tighter target of syn/pen_top_target.sdc
# (syn/README.rst gives the reason) and timed again at syn/pen_top.sdc, which
# is written beside it for the layout flow. The stages guide eqcheck.
# The wire figure doubles the wire loads of the estimate, because the
# netlist as written is timed with the library's wire loads by fan-out for
# the area of the whole block, which are about twice as heavy.
SYNTH_LAYOUT_DIR     := $(SYNTH_DIR)/layout
SYNTH_TARGET_SDC     := $(ROOT)/syn/pen_top_target.sdc
SYNTH_LAYOUT_FIGURES ?= wires 2
SYNTH_LAYOUT_SLACK   ?= 0.0
SYNTH_LAYOUT_AIM     ?= 1.0

.PHONY: synth-layout synth-layout-units
synth-layout: synth-layout-$(TOP)

# A build fails on a tool error, a constraint that was not applied, a missing
# netlist or summary, or a netlist slack at 12.5 ns below SYNTH_LAYOUT_SLACK.
# A slack short of SYNTH_LAYOUT_AIM is printed. The estimate is timed at the
# tighter target and is not judged here.
synth-layout-%:
	@test -s $(SYNTH_TARGET_SDC) || { echo "synthesis for layout: no $(SYNTH_TARGET_SDC)"; exit 1; }
	@rm -rf $(SYNTH_LAYOUT_DIR)/$* && mkdir -p $(SYNTH_LAYOUT_DIR)/$*
	@echo "synthesis for layout: $*"
	@start=$$(date +%s); \
	SYNTH_GOAL=balanced SYNTH_THREADS=$(SYNTH_THREADS) \
	  SYNTH_SDC_TARGET=$(SYNTH_TARGET_SDC) SYNTH_FIGURES="$(SYNTH_LAYOUT_FIGURES)" \
	  SYNTH_STAGES=$(SYNTH_LAYOUT_DIR)/$*/stages \
	  $(SYNTH) $(SYNTH_TCL) $* $(SYNTH_LIST) $(SYNTH_SDC) $(SYNTH_LAYOUT_DIR)/$* \
	  $(SYNTH_PARAMS_$*) > $(SYNTH_LAYOUT_DIR)/$*/synth.log 2>&1 || \
	  { grep -E '^ERROR' $(SYNTH_LAYOUT_DIR)/$*/synth.log | head -20; \
	    echo "synthesis for layout: $* failed, see $(SYNTH_LAYOUT_DIR)/$*/synth.log"; exit 1; }; \
	echo "seconds         $$(( $$(date +%s) - start ))" > $(SYNTH_LAYOUT_DIR)/$*/time.txt
	@if grep -q 'SDC-002' $(SYNTH_LAYOUT_DIR)/$*/synth.log; then \
	  grep 'SDC-002' $(SYNTH_LAYOUT_DIR)/$*/synth.log; \
	  echo "synthesis for layout: $* has constraints that were not applied"; exit 1; fi
	@test -s $(SYNTH_LAYOUT_DIR)/$*/$*.v || { echo "synthesis for layout: $* wrote no netlist"; exit 1; }
	@test -s $(SYNTH_LAYOUT_DIR)/$*/summary.txt || \
	  { echo "synthesis for layout: $* wrote no summary"; exit 1; }
	@cp $(SYNTH_SDC) $(SYNTH_LAYOUT_DIR)/$*/$*.sdc
	@$(call SYNTH_TABLE,$(SYNTH_LAYOUT_DIR)/$*/summary.txt)
	@awk -v least=$(SYNTH_LAYOUT_SLACK) '$$1 == "netlist_slack" { seen = 1; bad = ($$2 < least) } \
	  END { exit !seen || bad }' $(SYNTH_LAYOUT_DIR)/$*/summary.txt || \
	  { echo "synthesis for layout: $* netlist slack at 12.5 ns is below $(SYNTH_LAYOUT_SLACK) ns or missing"; exit 1; }
	@awk -v aim=$(SYNTH_LAYOUT_AIM) '$$1 == "netlist_slack" && $$2 < aim { \
	  printf "synthesis for layout: netlist slack %s ns is short of the %s ns aim\n", $$2, aim }' \
	  $(SYNTH_LAYOUT_DIR)/$*/summary.txt
	@echo "synthesis for layout: $* netlist and constraints in $(SYNTH_LAYOUT_DIR)/$*"

# All units, then one table; fails if any unit failed
synth-layout-units:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k \
	  $(addprefix synth-layout-,$(SYNTH_UNITS)); \
	status=$$?; \
	echo; echo "synthesis for layout, netlist timed at 12.5 ns, slow corner"; \
	summaries=$$(ls $(addsuffix /summary.txt,$(addprefix $(SYNTH_LAYOUT_DIR)/,$(SYNTH_UNITS))) \
	  2>/dev/null); \
	$(call SYNTH_TABLE,$$summaries); \
	exit $$status

include $(ROOT)/tools/eqcheck.mk
include $(ROOT)/tools/gls.mk
