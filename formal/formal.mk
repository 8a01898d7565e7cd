# ============================================================================
# formal.mk : SymbiYosys proofs at small sizes
# ============================================================================

FORMAL_MK    := $(abspath $(lastword $(MAKEFILE_LIST)))
ROOT         ?= $(abspath $(dir $(FORMAL_MK))/..)
BUILD        ?= $(ROOT)/build
NPROC        ?= $(shell nproc)
SBY          ?= sby
FORMAL_DIR   := $(ROOT)/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_SRC   := $(FORMAL_BUILD)/src

# Proofs as file.task, the file being formal/pen_<file>.sby
FORMAL_PROOFS := \
  secded.w16 secded.w17 secded.w22 secded.w28 secded.w29 secded.w32 \
  secded.w40 secded.w128 secded.w129 \
  fifo.d1 fifo.d2 fifo.d3 fifo.d4 fifo.d5 fifo.d6 fifo.d8 fifo.d16 fifo.d32 \
  fifo.d5_cover \
  axi_rd_issue.prove_id axi_rd_issue.prove_cap axi_rd_issue.prove_split axi_rd_issue.prove_ar axi_rd_issue.cover \
  axi_wr.prove axi_wr.bmc axi_wr.cover \
  axi_rd.bmc axi_rd.cover \
  xeng_fence.d2 xeng_fence.d4_bmc xeng_fence.d4_cover \
  jobq.c2 jobq.c4 jobq.c8 jobq.c4_cover jobq.c2_exec jobq.c2_exec_halt jobq.c2_exec_cover \
  sched.gen sched.gen_cover sched.bmc sched.cover \
  state.bmc state.bmc_clean state.cover

# Tasks that fail on a fault of the design listed in doc/known_issues.rst.
# Their FAIL is tallied apart and does not fail the target, and any other
# status of theirs does.
FORMAL_KNOWN :=

FORMAL_RESULTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_PROOFS)))

# Tasks that took over 20 CPU-seconds start first, so that the longest does
# not start last
FORMAL_LONG  := $(filter $(FORMAL_PROOFS),sched.bmc axi_rd.cover secded.w128 secded.w129 \
  state.bmc_clean state.cover axi_rd.bmc axi_rd_issue.cover xeng_fence.d4_bmc sched.gen jobq.c8)
FORMAL_ORDER := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_LONG) \
  $(filter-out $(FORMAL_LONG),$(FORMAL_PROOFS))))

# The RTL is read with its assertion section cut off, because the proof
# tools take no implication. The checkers of formal/sva stay in.
FORMAL_RTL    := $(wildcard $(ROOT)/rtl/*.sv)
FORMAL_COPIES := $(wildcard $(FORMAL_DIR)/*.sv $(FORMAL_DIR)/*.f $(FORMAL_DIR)/sva/*.sv \
                 $(ROOT)/dv/models/*.sv)

# Every proof runs, and the tally counts anything but PASS as a failure
.PHONY: formal formal-src
formal:
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -f $(FORMAL_MK) ROOT=$(ROOT) BUILD=$(BUILD) formal-src
	@$(MAKE) --no-print-directory -k -j$(NPROC) -f $(FORMAL_MK) ROOT=$(ROOT) BUILD=$(BUILD) \
	  $(FORMAL_ORDER) || true
	@passed=0; failed=0; known=0; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$$(cat $(FORMAL_BUILD)/$$proof.result 2> /dev/null || echo "NO RESULT"); \
	  case " $(FORMAL_KNOWN) " in *" $$proof "*) listed=1 ;; *) listed=0 ;; esac; \
	  if [ "$${result%% *}" = PASS ]; then passed=$$((passed + 1)); \
	  elif [ "$${result%% *}" = FAIL ] && [ $$listed -eq 1 ]; then \
	    known=$$((known + 1)); result="$$result (known issue)"; \
	  else failed=$$((failed + 1)); fi; \
	  printf '%-24s %s\n' "$$proof" "$$result"; \
	done; \
	echo "$$passed passed, $$known known failures, $$failed failed"; \
	[ $$failed -eq 0 ]

formal-src:
	@rm -rf $(FORMAL_SRC)
	@mkdir -p $(FORMAL_SRC)
	@cp $(FORMAL_COPIES) $(FORMAL_SRC)/
	@for file in $(FORMAL_RTL); do \
	  awk '/^  \/\/ Assertions$$/ { cut = 1 } /^endmodule/ { cut = 0 } !cut' $$file \
	    > $(FORMAL_SRC)/$$(basename $$file); \
	  if grep -n -E '\<(assert|assume|cover)\>' $(FORMAL_SRC)/$$(basename $$file); then \
	    echo "$$file: assertion outside its assertion section"; exit 1; \
	  fi; \
	done
	@for contexts in 2 4; do \
	  sed -e 's/\(CONTEXTS *= *\)8;/\1'$$contexts';/' -e 's/\(SEQ_W *= *\)16;/\15;/' \
	    -e 's/\(TAG_W *= *\)16;/\13;/' $(FORMAL_SRC)/pen_pkg.sv > $(FORMAL_SRC)/pen_pkg_ctx$$contexts.sv; \
	  [ $$(grep -c -E "(CONTEXTS *= *$$contexts|SEQ_W *= *5|TAG_W *= *3);" \
	    $(FORMAL_SRC)/pen_pkg_ctx$$contexts.sv) -eq 3 ] || \
	    { echo "pen_pkg.sv: job queue sizes not found"; exit 1; }; \
	done
	@cp $(FORMAL_DIR)/*.sby $(FORMAL_BUILD)/

# yosys-abc needs a short TMPDIR. The result line is the status and the
# wall-clock seconds of the task.
$(FORMAL_BUILD)/%.result:
	@rm -rf $(FORMAL_BUILD)/$*
	@start=$$(date +%s); \
	cd $(FORMAL_BUILD) && TMPDIR=/tmp $(SBY) -f -d $(FORMAL_BUILD)/$* \
	  pen_$(basename $*).sby $(patsubst .%,%,$(suffix $*)) > $(FORMAL_BUILD)/$*.log 2>&1; \
	status=$$(head -n 1 $(FORMAL_BUILD)/$*/status 2> /dev/null | cut -d ' ' -f 1); \
	echo "$${status:-ERROR} $$(( $$(date +%s) - start )) s" > $@.tmp; \
	mv $@.tmp $@
