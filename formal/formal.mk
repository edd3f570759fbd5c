# Formal proofs at small sizes, run by make formal.

FORMAL_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_TIME_LIMIT ?= 600
FORMAL_JOBS ?= 4
SBY ?= sby

# proof.task, with an empty task for a file of one task. A new proof is one more word here.
FORMAL_PROOFS := \
  pls_fifo.depth3 \
  pls_fifo.depth4 \
  pls_job_tracker. \
  pls_rebuild. \
  pls_release.cols2 \
  pls_release.cols4 \
  pls_seq_fifo.depth2 \
  pls_seq_fifo.depth4 \
  pls_seq_slots. \
  pls_seq_wait. \
  pls_dispatch.queue \
  pls_dispatch.order \
  pls_dispatch.progress \
  pls_dispatch.slot \
  pls_dispatch.result \
  pls_seq_rid. \
  pls_seq_owner.

.PHONY: formal formal-ci formal-proofs $(addprefix formal-,$(FORMAL_PROOFS))
formal:
	@rm -rf $(FORMAL_BUILD)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-proofs

# CI runs the same set
formal-ci: formal

formal-proofs: $(addprefix formal-,$(FORMAL_PROOFS))

# A proof passes only if it ends within the time limit and its status is PASS.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@proof=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); \
	name=$$proof$${task:+_$$task}; dir=$(FORMAL_BUILD)/$$name; \
	mkdir -p $(FORMAL_BUILD); start=$$(date +%s); status=0; \
	cd $(FORMAL_DIR) && timeout $(FORMAL_TIME_LIMIT) $(SBY) -f -d $$dir $$proof.sby $$task \
	  > $(FORMAL_BUILD)/$$name.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 124 ]; then echo "$$name: FAIL, no result within $(FORMAL_TIME_LIMIT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q "^PASS" $$dir/status 2>/dev/null; then \
	  grep -m 3 "failed assertion\|ERROR" $(FORMAL_BUILD)/$$name.log; \
	  echo "$$name: FAIL after $$seconds s, see $(FORMAL_BUILD)/$$name.log"; exit 1; fi; \
	echo "$$name: PASS in $$seconds s"
