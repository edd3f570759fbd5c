# Murphi models of the escalation ladder and the sequencer pipeline.

MURPHI_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
MURPHI_BUILD ?= $(BUILD)/murphi
MURPHI_MODELS := ladder seq_pipe
MURPHI_TIME_LIMIT ?= 300
RUMUR ?= rumur
MURPHI_CC ?= gcc
MURPHI_CFLAGS ?= -std=gnu11 -O2 -mcx16

.PHONY: model $(addprefix model-,$(MURPHI_MODELS))
model: $(addprefix model-,$(MURPHI_MODELS))

# A model passes only if the verifier ends within the time limit, exits 0 and reports no error.
$(addprefix model-,$(MURPHI_MODELS)): model-%: $(MURPHI_DIR)%.m
	@mkdir -p $(MURPHI_BUILD)
	$(RUMUR) --deadlock-detection stuck --output $(MURPHI_BUILD)/$*.c $<
	$(MURPHI_CC) $(MURPHI_CFLAGS) -o $(MURPHI_BUILD)/$* $(MURPHI_BUILD)/$*.c -lpthread
	@status=0; timeout $(MURPHI_TIME_LIMIT) $(MURPHI_BUILD)/$* > $(MURPHI_BUILD)/$*.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then echo "$*: FAIL, no result within $(MURPHI_TIME_LIMIT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(MURPHI_BUILD)/$*.log; then \
	  grep -m 3 -i "error\|failed\|deadlock" $(MURPHI_BUILD)/$*.log; \
	  echo "$*: FAIL, see $(MURPHI_BUILD)/$*.log"; exit 1; fi; \
	grep -A 2 "State Space Explored" $(MURPHI_BUILD)/$*.log | tail -1; \
	echo "$*: PASS"
