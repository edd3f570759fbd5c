# Commands of the team's simulator, synthesis, router and equivalence checker.

SIMULATOR ?= poppy
SYNTHESIS ?= gatesyn
EQUIVALENCE ?= eqcheck

SIM_SEED ?= 1
SIM_ARGS ?=
# One thread for the simulation and one for the build. The tests already run side by side on
# every core, and the default threads cost up to half as much CPU time again on a top-level test.
SIM_THREADS ?= --threads 1 --build-threads 1

# One simulation: make sim SIM_TOP=tb SIM_FILES=dv/x/tb.f [SIM_SEED=n] [SIM_ARGS=+plusargs]
.PHONY: sim sim-run elab synth
sim: model-lib
	$(MAKE) --no-print-directory sim-run

# SIM_RANDOM_MODULE: modules whose state starts from random values drawn from the seed
SIM_RANDOM_MODULE ?=
SIM_RANDOM_ARGS = $(if $(strip $(SIM_RANDOM_MODULE)),--two-state=random:$(SIM_SEED) \
  $(foreach module,$(SIM_RANDOM_MODULE),--two-state-module $(module)))

sim-run:
	$(SIMULATOR) sim -f $(SIM_FILES) -sv_lib $(MODEL_LIB_BASE) --top $(SIM_TOP) \
	  --seed $(SIM_SEED) $(SIM_THREADS) $(SIM_RANDOM_ARGS) $(SIM_ARGS)

# Elaboration check of every build: no latch, loop, undriven or multiply driven net
.PHONY: $(addprefix elab-,$(BUILDS))
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab $*"
	@$(SYNTHESIS) lint --top pls_ldpc_top --rules chip --no-latches -f rtl/pls_ldpc_$*.f

# The four tools must be on the path, or every check that needs them fails
.PHONY: tools-check
tools-check:
	@for tool in $(SIMULATOR) $(SYNTHESIS); do \
	  command -v $$tool > /dev/null || { echo "FAIL missing tool: $$tool"; exit 1; }; \
	done

# Full-size synthesis at 450 MHz with the slow corner and the PDK's RAM macros
SYNTH_DIR ?= $(BUILD)/synth
# Constraints of synth and synth-unit: syn/pls_ldpc_margin.sdc measures the margin
SYNTH_SDC ?= syn/pls_ldpc_synth.sdc
# Threads of the synthesis script, which give the same netlist at any count
SYNTH_THREADS ?= 8
# Instances whose worst path is reported one by one
SYNTH_UNITS ?= u_regs u_job_tracker u_seq u_ingest u_cw_buffer u_dispatch g_core*.u_core \
  g_bf*.u_bf u_release u_rebuild u_rebuild_acc u_stats u_encoder
# The exit status goes into the log, because the pipe through tee would hide it
synth:
	mkdir -p $(SYNTH_DIR)
	{ SYNTH_UNITS="$(SYNTH_UNITS)" SYNTH_SDC="$(SYNTH_SDC)" SYNTH_THREADS="$(SYNTH_THREADS)" \
	  $(SYNTHESIS) tools/synth.tcl rtl/pls_ldpc_full.f pls_ldpc_top \
	  $(SYNTH_DIR) Z=256 NUM_CORES=4 BF_ENGINES=2 2>&1; echo "synthesis exit $$?"; } | tee $(SYNTH_DIR)/synth.log
	python3 tools/synth_check.py --no-sdc-warnings $(SYNTH_DIR)/synth.log

# One unit alone at 450 MHz with the slow corner, to measure its paths before full synthesis:
# make synth-unit UNIT=pls_stats UNIT_FILES=rtl/pls_stats.v [UNIT_PARAMS="Z=64"]
UNIT ?=
UNIT_FILES ?=
UNIT_PARAMS ?=
UNIT_SYNTH_DIR = $(BUILD)/synth_unit/$(UNIT)
.PHONY: synth-unit
synth-unit:
	@test -n "$(UNIT)" -a -n "$(UNIT_FILES)" || { echo "FAIL set UNIT and UNIT_FILES"; exit 1; }
	mkdir -p $(UNIT_SYNTH_DIR)
	printf '%s\n' +incdir+rtl $(UNIT_FILES) > $(UNIT_SYNTH_DIR)/files.f
	{ SYNTH_SDC="$(SYNTH_SDC)" SYNTH_THREADS="$(SYNTH_THREADS)" $(SYNTHESIS) tools/synth.tcl \
	  $(UNIT_SYNTH_DIR)/files.f $(UNIT) $(UNIT_SYNTH_DIR) $(UNIT_PARAMS) 2>&1; echo "synthesis exit $$?"; } | \
	  tee $(UNIT_SYNTH_DIR)/synth.log
	python3 tools/synth_check.py $(UNIT_SYNTH_DIR)/synth.log

# Compile only, used by the mutant runner to tell a build error from a kill
.PHONY: sim-lint
sim-lint:
	$(SIMULATOR) sim --lint-only -f $(SIM_FILES) --top $(SIM_TOP)

# One unit's RTL in a tree against the same unit at an earlier revision, for refactors:
# make eq-rtl UNIT=pls_core REF_REV=55cdebe [EQ_RTL_DIR=tree] [EQ_RTL_BUILD=no_soft]
# The reference comes from the revision's rtl folder, the tree's unit is synthesized and both
# keep the RAM wrappers as boxes. The full build's parameters are tried first and the reduced
# build's after a proof that gives no answer within EQ_RTL_BUDGET seconds.
REF_REV ?=
EQ_RTL_DIR ?= $(ROOT)
EQ_RTL_BUILD ?= full
EQ_RTL_OUT ?= $(EQ_RTL_DIR)/build/eq-rtl/$(UNIT)$(filter-out -full,-$(EQ_RTL_BUILD))
EQ_RTL_BUDGET ?= 1800
EQ_RTL_THREADS ?= 2
# rst_n=0 for a proof from the reset rather than from power-up
EQ_RTL_RESET ?=
EQ_RTL_BOXES := pls_ram_1p pls_ram_1r1w
# Modules whose file the refactor left alone, boxed on both sides to shrink the proof
EQ_RTL_SAME_BOXES ?=
EQ_RTL_LIBS = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
.PHONY: eq-rtl
eq-rtl:
	@test -n "$(UNIT)" -a -n "$(REF_REV)" || { echo "FAIL set UNIT and REF_REV"; exit 1; }
	@test -n "$(FLOW_HOME)" -a -d "$(FLOW_HOME)/platforms/asap7" || \
	  { echo "FAIL FLOW_HOME does not hold the ASAP7 platform"; exit 1; }
	@for tool in $(SYNTHESIS) $(EQUIVALENCE); do \
	  command -v $$tool > /dev/null || { echo "FAIL missing tool: $$tool"; exit 1; }; \
	done
	python3 tools/eq_rtl.py --unit $(UNIT) --ref-rev $(REF_REV) --tree $(EQ_RTL_DIR) \
	  --repository $(ROOT) --out $(EQ_RTL_OUT) --file-list rtl/pls_ldpc_$(EQ_RTL_BUILD).f --parameters Z=256 NUM_CORES=4 BF_ENGINES=2 \
	  --reduced $(PNR_PARAMETERS) $(addprefix --box ,$(EQ_RTL_BOXES)) \
	  $(addprefix --same-box ,$(EQ_RTL_SAME_BOXES)) \
	  $(addprefix --lib ,$(EQ_RTL_LIBS)) --checker $(EQUIVALENCE) --synthesis $(SYNTHESIS) \
	  --threads $(EQ_RTL_THREADS) --budget $(EQ_RTL_BUDGET) \
	  $(if $(strip $(EQ_RTL_RESET)),--reset $(EQ_RTL_RESET))

include tools/pnr.mk
