# Layout of the reduced build (Z = 64, one core, one BF engine) with the stock flow, outside CI.
# Synthesis by gatesyn, place and route by laypnr under OpenROAD-flow-scripts, equivalence by
# eqcheck and the gate-level test by Poppy.

ROUTER ?= laypnr
EQUIVALENCE ?= eqcheck
PNR_DIR ?= $(BUILD)/pnr
PNR_TOP := pls_ldpc_top
PNR_PARAMETERS := Z=64 NUM_CORES=1 BF_ENGINES=1
PNR_NETLIST := $(PNR_DIR)/synth/$(PNR_TOP).v
PNR_FLOW_DIR := $(PNR_DIR)/flow
PNR_RESULTS := $(PNR_FLOW_DIR)/results/asap7/pls_ldpc/base
PNR_REPORTS := $(PNR_FLOW_DIR)/reports/asap7/pls_ldpc/base
PNR_LOGS := $(PNR_FLOW_DIR)/logs/asap7/pls_ldpc/base
PNR_THREADS ?= 2
PNR_TIMES := $(PNR_DIR)/times.txt
# Modules kept apart through synthesis and layout, each proved alone against its RTL
PNR_UNITS := pls_regs pls_job_tracker pls_seq pls_ingest pls_cw_buffer pls_dispatch pls_core \
  pls_bf_engine pls_release pls_rebuild pls_rebuild_acc pls_stats pls_encoder
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
PNR_MACROS := fakeram7_256x256 fakeregfile_128x64
PNR_CELL_LIBS = $(addprefix $(ASAP7_DIR)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

# Each step appends its wall time to PNR_TIMES
define pnr_timed
	@start=$$(date +%s); $(2); status=$$?; \
	echo "$(1) $$(( $$(date +%s) - start )) s exit $$status" | tee -a $(PNR_TIMES); exit $$status
endef

.PHONY: pnr pnr-synth pnr-layout pnr-check pnr-eq gate pnr-flow-home
pnr: pnr-synth pnr-layout pnr-check pnr-eq gate

pnr-flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FAIL FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	@for tool in $(SYNTHESIS) $(ROUTER) $(EQUIVALENCE) $(SIMULATOR); do \
	  command -v $$tool > /dev/null || { echo "FAIL missing tool: $$tool"; exit 1; }; \
	done

pnr-synth: pnr-flow-home
	rm -rf $(PNR_DIR)/synth && mkdir -p $(PNR_DIR)/synth
	$(call pnr_timed,synthesis,PNR_UNITS="$(PNR_UNITS)" SYNTH_THREADS=$(PNR_THREADS) $(SYNTHESIS) tools/pnr_synth.tcl rtl/pls_ldpc_full.f $(PNR_TOP) \
	  $(PNR_DIR)/synth syn/pls_ldpc_pnr.sdc $(PNR_PARAMETERS) > $(PNR_DIR)/synth/synth.log 2>&1)
	@grep -q "worst slack" $(PNR_DIR)/synth/synth.log || { echo "FAIL no timing report"; exit 1; }
	@! grep -E "^(FAIL|ERROR|Error)" $(PNR_DIR)/synth/synth.log || { echo "FAIL synthesis"; exit 1; }
	@grep -E "^macros|worst slack" $(PNR_DIR)/synth/synth.log

# The flow's synthesis step only copies the netlist and the SDC
pnr-layout: pnr-flow-home
	rm -rf $(PNR_FLOW_DIR) && mkdir -p $(PNR_FLOW_DIR)
	$(call pnr_timed,layout,cd $(PNR_FLOW_DIR) && $(MAKE) --no-print-directory \
	  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(PNR_FLOW_DIR) \
	  FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$$(command -v $(ROUTER)) NUM_CORES=$(PNR_THREADS) \
	  SYNTH_NETLIST_FILES=$(PNR_NETLIST) > $(PNR_DIR)/layout.log 2>&1)

pnr-check:
	python3 tools/pnr_check.py $(PNR_REPORTS) $(PNR_LOGS)

# Each synthesized unit against its RTL module, the top's own logic with the units as boxes, and
# the routed netlist against the synthesized one, in parallel jobs under one wall budget each.
# A job without an answer fails the step.
PNR_EQ_DIR := $(PNR_DIR)/eq
PNR_EQ_NETLIST ?= $(PNR_RESULTS)/6_final.v
PNR_EQ_JOBS ?= $(PNR_THREADS)
PNR_EQ_BUDGET ?= 1800
pnr-eq: pnr-flow-home
	@test -f $(PNR_EQ_NETLIST) || { echo "FAIL no routed netlist $(PNR_EQ_NETLIST)"; exit 1; }
	$(call pnr_timed,equivalence,python3 tools/pnr_eq.py --netlist $(PNR_NETLIST) \
	  --routed $(PNR_EQ_NETLIST) \
	  --file-list rtl/pls_ldpc_full.f --top $(PNR_TOP) --top-rtl rtl/$(PNR_TOP).v \
	  --out $(PNR_EQ_DIR) --units $(PNR_UNITS) \
	  --parameters $(PNR_PARAMETERS) $(addprefix --lib ,$(PNR_CELL_LIBS)) \
	  $(addprefix --macro ,$(PNR_MACROS)) \
	  $(addprefix --macro-model dv/gate/,$(addsuffix .v,$(PNR_MACROS))) --define PLS_RAM_MACROS \
	  --checker $(EQUIVALENCE) --synthesis $(SYNTHESIS) --jobs $(PNR_EQ_JOBS) --threads 1 \
	  --budget $(PNR_EQ_BUDGET))

# Synthesized netlist in one top-level test, from unknown state, with the kit's cell models
# and the project's macro models
GATE_DIR := $(PNR_DIR)/gate
GATE_TEST_ARGS ?= +test=backpressure +jobs=32 +ber=3e-3
GATE_SEED ?= 16
GATE_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(ASAP7_DIR)/verilog/stdcell/empty.v
gate: model-lib pnr-flow-home
	rm -rf $(GATE_DIR) && mkdir -p $(GATE_DIR)
	sed 's/^module $(PNR_TOP) *(/module $(PNR_TOP)_netlist (/' $(PNR_NETLIST) > $(GATE_DIR)/netlist.v
	@grep -q "^module $(PNR_TOP)_netlist" $(GATE_DIR)/netlist.v || { echo "FAIL no top in netlist"; exit 1; }
	$(call pnr_timed,gate-level test,$(SIMULATOR) sim -f dv/gate/tb_gate.f $(GATE_DIR)/netlist.v \
	  $(GATE_CELL_MODELS) -nospecify -sv_lib $(MODEL_LIB_BASE) --top pls_tb_z64_c1 \
	  --seed $(GATE_SEED) $(GATE_TEST_ARGS) > $(GATE_DIR)/gate.log 2>&1)
	@grep -q "^PASS" $(GATE_DIR)/gate.log || { echo "FAIL no PASS line"; exit 1; }
	@! grep -q "^FAIL" $(GATE_DIR)/gate.log || { echo "FAIL test"; exit 1; }
	@grep -qE "^GATE control outputs checked in [1-9][0-9]* cycles after reset, 0 with" \
	  $(GATE_DIR)/gate.log || { echo "FAIL control outputs after reset"; exit 1; }
	@grep -qE "^GATE control outputs unknown in [1-9][0-9]* cycles of reset" $(GATE_DIR)/gate.log || \
	  { echo "FAIL the netlist did not start from unknown values"; exit 1; }
	@grep -E "^(PASS|GATE)" $(GATE_DIR)/gate.log
