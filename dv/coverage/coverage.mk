# ============================================================================
# coverage.mk : line and branch coverage of the RTL
# ============================================================================

COV_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
COV_MAKE    := $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))
COV_DIR     := $(COV_ROOT)/dv/coverage
COV_BUILD   := $(COV_ROOT)/build/coverage
COV_DATA    := $(COV_BUILD)/data
COV_STATUS  := $(COV_BUILD)/status
COV_LOGS    := $(COV_BUILD)/logs
COV_MIN     ?= 90
COV_JOBS    ?= $(shell nproc)
COV_TIMEOUT ?= 1800
LCOV_FLAGS  := --branch-coverage --quiet

# Every testbench that builds with Verilator. The top level takes longest
# and starts first.
COV_SOURCES := top axi peel inact xeng edac dense gfinv regs scrub sched state

COV_FLAGS   := --coverage-line --coverage-user
COV_DUMP    := $(COV_DIR)/pen_cov_dump.sv $(COV_DIR)/pen_cov_dump.cpp

.PHONY: coverage cov-report $(addprefix cov-,$(COV_SOURCES))

# ============================================================================
# Merge and report
# ============================================================================

# Up to COV_JOBS sources build and run at once. A source that fails to
# build or run leaves its exit code in status/ and is reported as failed, so
# the target fails.
coverage:
	@rm -rf $(COV_DATA) $(COV_STATUS) $(COV_LOGS) $(COV_BUILD)/report
	@mkdir -p $(COV_DATA) $(COV_STATUS) $(COV_LOGS) $(COV_BUILD)/report
	@$(COV_MAKE) -k -j$(COV_JOBS) \
	  $(addprefix cov-status-,$(COV_SOURCES)); true
	@$(COV_MAKE) cov-report

COV_REPORT := $(COV_BUILD)/report

cov-report:
	@for tool in verilator_coverage lcov genhtml python3; do \
	  command -v $$tool > /dev/null || { echo "coverage: $$tool is missing (apt-get install -y lcov)"; exit 1; }; \
	done
	@for source in $(COV_SOURCES); do \
	  status=$$(cat $(COV_STATUS)/$$source 2> /dev/null || echo missing); \
	  [ "$$status" = 0 ] || { echo "coverage: source $$source failed ($$status)"; exit 1; }; \
	done
	verilator_coverage --write $(COV_REPORT)/merged.dat $(COV_DATA)/*.dat
	verilator_coverage --annotate $(COV_REPORT)/annotate --annotate-min 1 \
	  $(COV_REPORT)/merged.dat > $(COV_REPORT)/annotate.txt
	python3 $(COV_DIR)/report.py flatten $(COV_REPORT)/merged.dat $(COV_REPORT)/sources.dat
	verilator_coverage --write $(COV_REPORT)/by_source.dat $(COV_REPORT)/sources.dat
	verilator_coverage --write-info $(COV_REPORT)/all.info $(COV_REPORT)/by_source.dat
	@! grep '^SF:rtl/' $(COV_REPORT)/all.info || \
	  { echo "coverage: RTL named by a relative path would be left out"; exit 1; }
	lcov $(LCOV_FLAGS) --extract $(COV_REPORT)/all.info '$(COV_ROOT)/rtl/*' \
	  --output-file $(COV_REPORT)/rtl.info
	verilator_coverage --write $(COV_REPORT)/top.dat $(COV_DATA)/top_*.dat
	verilator_coverage --write-info $(COV_REPORT)/top_all.info $(COV_REPORT)/top.dat
	lcov $(LCOV_FLAGS) --extract $(COV_REPORT)/top_all.info '$(COV_ROOT)/rtl/*' \
	  --output-file $(COV_REPORT)/top.info
	genhtml $(LCOV_FLAGS) --output-directory $(COV_REPORT)/html $(COV_REPORT)/rtl.info > /dev/null
	lcov $(LCOV_FLAGS) --list $(COV_REPORT)/rtl.info > $(COV_REPORT)/files.txt
	lcov --branch-coverage --summary $(COV_REPORT)/rtl.info 2>&1 | tee $(COV_REPORT)/summary.txt
	@status=0; \
	python3 $(COV_DIR)/report.py units $(COV_REPORT)/rtl.info $(COV_REPORT)/top.info \
	  $(COV_DIR)/units.tsv $(COV_MIN) | tee $(COV_REPORT)/units.txt; \
	[ $${PIPESTATUS[0]} = 0 ] || status=1; \
	python3 $(COV_DIR)/report.py covers $(COV_REPORT)/top.dat $(COV_DIR)/cover_points.tsv \
	  | tee $(COV_REPORT)/covers.txt; \
	[ $${PIPESTATUS[0]} = 0 ] || status=1; \
	$(COV_DIR)/threshold.sh $(COV_REPORT)/summary.txt $(COV_MIN) || status=1; \
	exit $$status

cov-status-%:
	@echo "coverage: $* started"
	@$(COV_MAKE) cov-$* > $(COV_LOGS)/$*.log 2>&1; \
	echo $$? > $(COV_STATUS)/$*; \
	echo "coverage: $* finished, exit $$(cat $(COV_STATUS)/$*)"

# ============================================================================
# Unit testbenches
# ============================================================================

# Each build reuses the unit's own sources, flags and run arguments. Units
# whose harness does not write coverage get the final-block writer bound in.

$(COV_BUILD)/axi/simv: $(AXI_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(AXI_FLAGS) $(COV_FLAGS) -Mdir $(@D)/obj \
	  $(addprefix $(COV_ROOT)/,$(AXI_RTL)) -F dv/models/models.f $(AXI_CPP) -o ../simv

$(COV_BUILD)/peel/simv: $(PEEL_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(PEEL_FLAGS) $(COV_FLAGS) -Mdir $(@D)/obj \
	  $(addprefix $(COV_ROOT)/,$(PEEL_RTL)) -F dv/models/models.f $(PEEL_DIR)/tb_peel.sv $(PEEL_CPP) -o ../simv

$(COV_BUILD)/inact/simv: $(INACT_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(INACT_FLAGS) $(COV_FLAGS) -Mdir $(@D)/obj \
	  $(addprefix $(COV_ROOT)/,$(INACT_RTL)) -F dv/models/models.f $(INACT_DIR)/tb_inact.sv $(INACT_CPP) -o ../simv

$(COV_BUILD)/xeng/simv: $(XENG_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(XENG_FLAGS) $(COV_FLAGS) -Mdir $(@D)/obj \
	  $(addprefix $(COV_ROOT)/,$(XENG_RTL)) -F dv/models/models.f $(XENG_DIR)/tb_xeng.sv $(XENG_CPP) -o ../simv

$(COV_BUILD)/dense/simv: $(DENSE_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(DENSE_FLAGS) $(COV_FLAGS) -Mdir $(@D)/obj \
	  $(addprefix $(COV_ROOT)/,$(DENSE_RTL)) $(DENSE_DIR)/tb_dense.sv $(DENSE_CPP) -o ../simv

$(COV_BUILD)/gfinv/simv: $(GFINV_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(GFINV_FLAGS) $(COV_FLAGS) -Mdir $(@D)/obj \
	  $(addprefix $(COV_ROOT)/,$(GFINV_RTL)) -F dv/models/models.f $(GFINV_DIR)/tb_gfinv.sv $(GFINV_CPP) -o ../simv

$(COV_BUILD)/edac/simv: $(EDAC_RTL) $(EDAC_CPP) $(EDAC_DIR)/pen_edac_tb.sv $(COV_DUMP) \
    \
    dv/models/pen_ram_flip.h dv/models/models.f $(wildcard dv/models/*.sv)
	@mkdir -p $(@D)
	@echo 'bind pen_edac_tb pen_cov_dump u_cov_dump ();' > $(@D)/bind.sv
	$(VERILATOR) $(EDAC_FLAGS) $(COV_FLAGS) -Mdir $(@D)/obj \
	  $(addprefix $(COV_ROOT)/,$(EDAC_RTL)) -F dv/models/models.f $(EDAC_DIR)/pen_edac_tb.sv $(COV_DUMP) $(@D)/bind.sv \
	  $(EDAC_CPP) -o ../simv

$(COV_BUILD)/regs/simv: $(REGS_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(REGS_FLAGS) $(COV_FLAGS) -Mdir $(@D)/obj \
	  $(addprefix $(COV_ROOT)/,$(REGS_RTL)) $(REGS_DIR)/tb_regs.sv $(REGS_CPP) -o ../simv

$(COV_BUILD)/scrub/simv: $(SCRUB_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(SCRUB_FLAGS) $(COV_FLAGS) -Mdir $(@D)/obj \
	  $(addprefix $(COV_ROOT)/,$(SCRUB_RTL)) $(SCRUB_DIR)/tb_scrub.sv $(SCRUB_CPP) -o ../simv

$(COV_BUILD)/sched/simv: $(SCHED_DEPS) $(COV_DUMP)
	@mkdir -p $(@D)
	@echo 'bind tb_sched pen_cov_dump u_cov_dump ();' > $(@D)/bind.sv
	$(VERILATOR) $(SCHED_FLAGS) $(COV_FLAGS) -Mdir $(@D)/obj \
	  $(addprefix $(COV_ROOT)/,$(SCHED_RTL)) $(SCHED_DIR)/tb_sched.sv $(COV_DUMP) $(@D)/bind.sv \
	  $(SCHED_CPP) -o ../simv

$(COV_BUILD)/state/simv: $(STATE_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(STATE_FLAGS) $(COV_FLAGS) -Mdir $(@D)/obj \
	  $(addprefix $(COV_ROOT)/,$(STATE_RTL)) $(STATE_DIR)/tb_state.sv $(STATE_CPP) -o ../simv

# Runs start in an empty folder, and only a passing run hands over its data
define COV_UNIT_RUN
	@rm -rf $(COV_BUILD)/$(1)/run
	@mkdir -p $(COV_BUILD)/$(1)/run
	cd $(COV_BUILD)/$(1)/run && ../simv $(2)
	@ls $(COV_BUILD)/$(1)/run/*.dat > /dev/null 2>&1 || \
	  { echo "coverage: $(1) wrote no coverage data"; exit 1; }
	@mkdir -p $(COV_DATA)
	@for f in $(COV_BUILD)/$(1)/run/*.dat; do cp $$f $(COV_DATA)/$(1)_$$(basename $$f); done
endef

cov-axi: $(COV_BUILD)/axi/simv
	$(call COV_UNIT_RUN,axi,$(AXI_RUN_ARGS))

cov-peel: $(COV_BUILD)/peel/simv
	$(call COV_UNIT_RUN,peel,$(PEEL_RUN_ARGS))

cov-inact: $(COV_BUILD)/inact/simv
	$(call COV_UNIT_RUN,inact,$(INACT_RUN_ARGS))

cov-xeng: $(COV_BUILD)/xeng/simv
	$(call COV_UNIT_RUN,xeng,$(XENG_RUN_ARGS))

cov-regs: $(COV_BUILD)/regs/simv
	$(call COV_UNIT_RUN,regs,$(REGS_RUN_ARGS))

cov-scrub: $(COV_BUILD)/scrub/simv
	$(call COV_UNIT_RUN,scrub,$(SCRUB_RUN_ARGS))

cov-dense: $(COV_BUILD)/dense/simv
	$(call COV_UNIT_RUN,dense,$(DENSE_RUN_ARGS))

cov-state: $(COV_BUILD)/state/simv
	$(call COV_UNIT_RUN,state,$(STATE_RUN_ARGS))

cov-gfinv: $(COV_BUILD)/gfinv/simv
	$(call COV_UNIT_RUN,gfinv,$(GFINV_RUN_ARGS) +out=.)

cov-sched: $(COV_BUILD)/sched/simv
	$(call COV_UNIT_RUN,sched,$(SCHED_RUN_ARGS) +verilator+coverage+file+coverage.dat)

cov-edac: $(COV_BUILD)/edac/simv
	$(call COV_UNIT_RUN,edac,+verilator+rand+reset+2 +verilator+seed+$(EDAC_SEED) \
	  +seed=$(EDAC_SEED) +verilator+coverage+file+coverage.dat)

# ============================================================================
# Top-level testbench
# ============================================================================

COV_TOP_BIN := $(COV_BUILD)/top/obj_verilator/simv

cov-top:
	@mkdir -p $(COV_BUILD)/top
	@{ echo 'bind pen_top pen_cov_dump u_cov_dump ();'; \
	  echo 'bind pen_top pen_cover u_cover (.*);'; } > $(COV_BUILD)/top/bind.sv
	$(MAKE) --no-print-directory -f $(COV_ROOT)/dv/top/top.mk top-build TOP_TOOL=verilator \
	  TOP_BUILD=$(COV_BUILD)/top TOP_BUILD_JOBS=$(COV_JOBS) TOP_VERILATE_EXTRA="$(COV_FLAGS)" \
	  TOP_RTL_DEPS="$(wildcard $(COV_ROOT)/rtl/*.sv $(COV_ROOT)/rtl/*.f $(COV_ROOT)/dv/models/*.sv) \
	  $(COV_DIR)/pen_cover.sv $(COV_DIR)/pen_cov_dump.sv" \
	  TOP_RTL="-F $(COV_ROOT)/rtl/pen_top.f -F $(COV_ROOT)/dv/models/models.f \
	  $(COV_DIR)/pen_cov_dump.sv $(COV_DIR)/pen_cover.sv $(COV_BUILD)/top/bind.sv" \
	  TOP_EXTRA_CPP=$(COV_DIR)/pen_cov_dump.cpp
	$(COV_DIR)/run_top.sh $(COV_TOP_BIN) $(COV_ROOT)/dv/top/tests.list \
	  $(COV_ROOT)/dv/top/known_failures.list $(COV_BUILD)/top/run \
	  $(COV_DATA) $(COV_JOBS) $(COV_TIMEOUT) $(COV_ROOT)/dv/tests/cases
