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

lint-verilator:
	@set -e; for build in $(BUILDS); do \
	  echo "verilator lint $$build"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f rtl/pls_ldpc_$$build.f \
	    --top-module pls_ldpc_top; \
	done

lint-slang:
	@set -e; for build in $(BUILDS); do \
	  echo "slang $$build"; \
	  slang -q --top pls_ldpc_top -f rtl/pls_ldpc_$$build.f; \
	done

lint-format:
	@status=0; for file in $(RTL_SOURCES) rtl/sva/*.sv; do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

test: model-lib
	python3 dv/run_tests.py --jobs $(JOBS)

# Line and branch coverage of rtl/ from every simulation test, built in Verilator
coverage: model-lib
	python3 dv/coverage.py --jobs $(JOBS)

# Mutants: every row of the table (mutants-ci is the same set)
mutants: model-lib
	python3 dv/mutants/run.py --jobs $(JOBS)

mutants-ci: mutants
