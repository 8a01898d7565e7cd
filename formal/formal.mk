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

# Proofs as file.task, the file being formal/pen_<file>.sby
FORMAL_PROOFS := \
  secded.w16 secded.w17 secded.w22 secded.w28 secded.w29 secded.w32 \
  secded.w40 secded.w128 secded.w129 \
  fifo.d1 fifo.d3 fifo.d4 fifo.d5 fifo.d8 fifo.d5_cover \
  axi_rd_issue.prove_id axi_rd_issue.prove_split axi_rd_issue.prove_ar axi_rd_issue.cover \
  axi_wr.prove axi_wr.bmc axi_wr.cover \
  axi_rd.bmc axi_rd.cover \
  xeng_fence.d2 xeng_fence.d4_bmc xeng_fence.d4_cover

FORMAL_RESULTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_PROOFS)))

# Every proof runs, and the tally counts anything but PASS as a failure
.PHONY: formal
formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(NPROC) -f $(FORMAL_MK) ROOT=$(ROOT) BUILD=$(BUILD) \
	  $(FORMAL_RESULTS) || true
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$$(cat $(FORMAL_BUILD)/$$proof.result 2> /dev/null || echo "NO RESULT"); \
	  printf '%-24s %s\n' "$$proof" "$$result"; \
	  if [ "$$result" = PASS ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# yosys-abc needs a short TMPDIR
$(FORMAL_BUILD)/%.result:
	@rm -rf $(FORMAL_BUILD)/$*
	@cd $(FORMAL_DIR) && TMPDIR=/tmp $(SBY) -f -d $(FORMAL_BUILD)/$* \
	  pen_$(basename $*).sby $(patsubst .%,%,$(suffix $*)) > $(FORMAL_BUILD)/$*.log 2>&1; \
	head -n 1 $(FORMAL_BUILD)/$*/status 2> /dev/null | cut -d ' ' -f 1 > $@.tmp; \
	[ -s $@.tmp ] || echo ERROR > $@.tmp; \
	mv $@.tmp $@
