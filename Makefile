ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
MODEL_LIB_BASE ?= $(BUILD)/model/libpls_model
REPO_ROOT := $(ROOT)
MODEL_BUILD := $(BUILD)/model
SVDPI_INCLUDE ?= $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
BUILDS := full no_soft no_rebuild hard_only
JOBS ?= $(shell nproc)

.PHONY: all lint lint-verilator lint-slang lint-format test mutants mutants-ci coverage
all: lint test elab

include dv/model/model.mk
-include dv/murphi/murphi.mk
include formal/formal.mk
include tools/tools.mk

RTL_SOURCES = $(wildcard rtl/*.v)

lint: lint-verilator lint-slang lint-format

# One target per build, so that make -j lints the builds side by side
lint-verilator: $(addprefix lint-verilator-,$(BUILDS))
lint-slang: $(addprefix lint-slang-,$(BUILDS))
.PHONY: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	@echo "verilator lint $*"
	@verilator --lint-only -Wall lint/verilator.vlt -f rtl/pls_ldpc_$*.f --top-module pls_ldpc_top

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	@echo "slang $*"
	@slang -q --top pls_ldpc_top -f rtl/pls_ldpc_$*.f

lint-format:
	@status=0; for file in $(RTL_SOURCES) rtl/sva/*.sv; do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

# Lint, elaboration and the proofs in one make, so that at most JOBS of them run at once
.PHONY: checks
checks:
	@rm -rf $(FORMAL_BUILD)
	@$(MAKE) --no-print-directory -k -j$(JOBS) -O formal-proofs lint elab

test: model-lib
	python3 dv/run_tests.py --jobs $(JOBS)

# Line and branch coverage of rtl/ and the cover points, from the tests of dv/coverage_tests.txt
# built in Verilator. coverage-all runs every simulation test, and coverage-select also
# chooses the list again from that run's data and writes it.
.PHONY: coverage-all coverage-select
coverage: model-lib
	python3 dv/coverage.py --jobs $(JOBS)

coverage-all: model-lib
	python3 dv/coverage.py --all --jobs $(JOBS)

coverage-select: model-lib
	python3 dv/coverage.py --all --select --jobs $(JOBS)

# Mutants: every row of the table (mutants-ci is the same set)
mutants: model-lib
	python3 dv/mutants/run.py --jobs $(JOBS)

mutants-ci: mutants
