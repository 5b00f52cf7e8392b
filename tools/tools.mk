# Site tools

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck
SITE_TOOLS := $(GATESYN) $(LAYPNR) $(POPPY) $(EQCHECK)

# Four-state simulator command for one test, as dv/run_unit.sh expects it
export SIM4 := $(POPPY) sim -f {files} --top {top}
export SIM4_SEED := --seed {seed}
export SIM4_RANDOM_INIT := --two-state=random:{seed} --two-state-module ym_top

# Declare the macros from their models, which are trusted and stay boxes
ELAB_FLAGS := --rules chip --no-latches \
	$(MACROS:%=--blackbox %) $(MACRO_MODELS:%=--ours %)

.PHONY: elab sim4 synth pnr

# Refuse latches, loops, and undriven or multiply driven nets in each build
elab:
	status=0; \
	$(GATESYN) lint --top ym_top $(ELAB_FLAGS) -f $(SYN_LIST) || status=1; \
	$(GATESYN) lint --top ym_top_pnr $(ELAB_FLAGS) -f $(PNR_LIST) || status=1; \
	exit $$status

# Run one unit test in the four-state simulator: make sim4 UNIT=ym_crc32
sim4:
	@[[ -n "$(UNIT)" ]] || { echo "make sim4 needs UNIT=name" >&2; exit 1; }
	@dv/run_unit.sh $(UNIT) sim4 $(BUILD)/results/unit.$(UNIT).sim4
	@grep -qx PASS $(BUILD)/results/unit.$(UNIT).sim4

# Synthesis and layout
FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS := $(ASAP7_DIR)/lib/NLDM
SYN_CELL_LIBS := $(addprefix $(ASAP7_LIBS)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_LIBS := $(SYN_CELL_LIBS) $(MACROS:%=$(ASAP7_LIBS)/%.lib)
SYN_SDC := syn/ym_top.sdc
SYN_THREADS ?= $(shell nproc)
SYN_SUMMARY := grep -E '^(synth:|  |Warning|ERROR|Note: \[FLOW-04[0-2]\])'
SYN_DIR = $(BUILD)/synth
PNR_DIR = $(BUILD)/pnr
PNR_NETLIST = $(PNR_DIR)/synth/ym_top_pnr.v
PNR_RESULTS = $(PNR_DIR)/flow/results/asap7/ym_top_pnr/base
PNR_REPORTS = $(PNR_DIR)/flow/reports/asap7/ym_top_pnr/base
EQ_DIR = $(BUILD)/eq
GLS_DIR = $(BUILD)/gls

# Gate-level simulation: the kit's cell models, the RAM models and a stand-in
# for ym_top that wraps the reduced netlist, under the testbench of the reduced
# configuration. The seed is that of the test's reduced RTL run.
GLS_TEST ?= clean_random
GLS_CELLS := $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v)) \
	$(ASAP7_DIR)/verilog/stdcell/empty.v
GLS_SIM = $(POPPY) sim -nospecify --seed $(or $(TOP_SEED_reduced_$(GLS_TEST)),1)

.PHONY: eq gls

# Synthesize the full design at the slow corner
synth:
	@mkdir -p $(SYN_DIR)
	@start=$$SECONDS; \
	$(GATESYN) tools/synth.tcl ym_top $(SYN_LIST) $(SYN_SDC) $(SYN_DIR) $(SYN_THREADS) \
	  $(SYN_LIBS) 2>&1 | tee $(SYN_DIR)/synth.log | $(SYN_SUMMARY); \
	echo "synth: $$((SECONDS - start)) s, log in $(SYN_DIR)/synth.log"

# Synthesize the reduced build
$(PNR_NETLIST): $(shell cat $(PNR_LIST)) $(PNR_LIST) $(SYN_SDC) tools/synth.tcl
	@mkdir -p $(@D)
	@start=$$SECONDS; \
	$(GATESYN) tools/synth.tcl ym_top_pnr $(PNR_LIST) $(SYN_SDC) $(@D) $(SYN_THREADS) \
	  $(SYN_LIBS) 2>&1 | tee $(@D)/synth.log | $(SYN_SUMMARY); \
	echo "synth: $$((SECONDS - start)) s, log in $(@D)/synth.log"

# Place and route the reduced build in the stock flow, then check the figures
pnr: $(PNR_NETLIST)
	@rm -rf $(PNR_DIR)/flow; mkdir -p $(PNR_DIR)/flow
	@start=$$SECONDS; echo "pnr: layout running, log in $(PNR_DIR)/flow/flow.log"; \
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/flow) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) SYNTH_NETLIST_FILES=$(abspath $<) \
	  finish >$(PNR_DIR)/flow/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/flow/flow.log; \
	  echo "pnr: layout failed after $$((SECONDS - start)) s" >&2; exit 1; }; \
	echo "pnr: layout took $$((SECONDS - start)) s"
	@python3 syn/layout_figures.py $(PNR_REPORTS)/6_layout.rpt

# Prove the routed netlist, or the synthesized one before layout, equal to the RTL
eq: $(PNR_NETLIST)
	@netlist=$(PNR_RESULTS)/6_final.v; \
	if [[ ! $$netlist -nt $< ]]; then \
	  echo "eq: no routed netlist of this synthesis, taking the synthesized one"; netlist=$<; \
	fi; \
	GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) tools/eq.sh ym_top_pnr $(PNR_LIST) $$netlist \
	  $(<D)/stages $(abspath $(EQ_DIR)) $(SYN_LIBS)

# Run one top-level test on the synthesized reduced netlist from unknown values
gls: $(PNR_NETLIST)
	@mkdir -p $(GLS_DIR)
	@log=$(GLS_DIR)/$(GLS_TEST).log; dump=$(GLS_DIR)/$(GLS_TEST).rec; rm -f $$dump; \
	{ echo rtl/ym_pkg.sv; printf '%s\n' $(GLS_CELLS) $(MACRO_MODELS) $< tools/netlist_top.sv \
	  $(TOP_REDUCED_DV_FILES); } >$(GLS_DIR)/files.f; \
	echo "gls: top-level test $(GLS_TEST) on $<"; start=$$SECONDS; status=0; \
	$(GLS_SIM) -f $(GLS_DIR)/files.f --top tb_top_reduced +test=$(GLS_TEST) +dump=$$dump \
	  >$$log 2>&1 || status=$$?; \
	grep -E '^(netlist:|tb_top: [0-9]+ records|PASS|FAIL|Error|ERROR)' $$log | head -n 20; \
	if [[ $$status -eq 0 ]] && grep -qE '^PASS tb_top $(GLS_TEST)\s*$$' $$log \
	  && grep -q '^netlist: .* 0 with an unknown control output' $$log \
	  && python3 dv/tests/check_records.py $$dump >>$$log 2>&1; then \
	  tail -n 1 $$log; echo "PASS  gls $(GLS_TEST) $$((SECONDS - start)) s"; \
	else \
	  echo "FAIL  gls $(GLS_TEST) $$((SECONDS - start)) s (log $$log)"; exit 1; \
	fi
