# Site tools

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck
SITE_TOOLS := $(GATESYN) $(POPPY)

# Four-state simulator command for one test, as dv/run_unit.sh expects it
export SIM4 := $(POPPY) sim -f {files} --top {top} --seed 1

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

synth pnr:
	@echo "make $@: not built yet" >&2; exit 1
