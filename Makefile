# yurt-met

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

# Time every recipe into the table that PROFILE names (scripts/profile_checks.sh)
ifdef PROFILE
SHELL := $(CURDIR)/scripts/profile_recipe.sh
.SHELLFLAGS = $@ -eu -o pipefail -c
endif

.DEFAULT_GOAL := help

BUILD := build

# Shipped builds
SIM_LIST := rtl/ym_sim.f
SYN_LIST := rtl/ym_syn.f
PNR_LIST := rtl/ym_pnr.f
WAIVERS := rtl/lint_waivers.vlt
MACRO_MODELS := $(sort $(wildcard rtl/macros/*.sv))
MACROS := $(notdir $(MACRO_MODELS:.sv=))

# Tests
UNITS := $(patsubst dv/units/%/,%,$(sort $(wildcard dv/units/*/)))
SIMULATORS := verilator sim4

# Units whose Verilator builds take longest, to start first
SLOW_UNITS := ym_sum_tree ym_top_regs ym_obj_store ym_out_pack ym_bitonic_sorter ym_ctrl
UNIT_ORDER := $(filter $(UNITS),$(SLOW_UNITS)) $(filter-out $(SLOW_UNITS),$(UNITS))
UNIT_RESULTS := $(foreach sim,$(SIMULATORS),$(UNIT_ORDER:%=$(BUILD)/results/unit.%.$(sim)))

# Every unit test draws random stimulus, so each also runs from seed 2. The
# four-state simulator runs it, because a unit test takes it seconds, while the
# Verilator run alone, with the model of seed 1 reused, takes up to minutes.
UNIT_SEED2_RESULTS := $(UNIT_ORDER:%=$(BUILD)/results/unit.%.sim4.s2)

# Verilator build jobs of a bench built outside make -j, 0 for one per core.
# Under make -j the builds share make's job slots instead.
export BUILD_JOBS ?= 0
BENCH_BUILD := dv/build_bench.sh dv/scripts/coverage.vlt

# Compiler cache of the Verilator builds, in the build folder. The mutants'
# copies of the design below it hit the entries of the original.
export CCACHE_DIR := $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)

# Wall-clock guard of each test run, in seconds. The testbenches end every run
# by their own cycle watchdogs, so the guard only catches a hang and is set
# far above the longest run on a loaded machine.
export TEST_TIME_LIMIT ?= 3600

SV_SOURCES = $(shell find rtl dv -name '*.sv' | sort)
FORMAT := verible-verilog-format --flagfile=.verible-format

.PHONY: help check-tools lint lint-sim lint-pnr lint-waivers test format format-check clean \
	coverage formal mutants mutant-proofs checks throughput FORCE

help:
	@echo "Targets: lint test checks elab sim4 UNIT=name formal coverage mutants mutant-proofs throughput synth pnr eq gls format format-check check-tools clean"

include tools/tools.mk
include dv/top/tests.mk
include dv/chain/chain.mk

check-tools:
	@for tool in verilator verilator_coverage slang verible-verilog-format yosys sby yices-smt2 boolector bitwuzla btormc yosys-abc python3 $(SITE_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done
	@echo "all tools found"

# Lint each shipped build with both front ends
lint: lint-sim lint-pnr format-check lint-waivers

lint-waivers:
	python3 dv/scripts/coverage.py --waivers-only

lint-sim:
	status=0; \
	verilator --lint-only -Wall $(WAIVERS) --top-module ym_top -f $(SIM_LIST) || status=1; \
	slang --top ym_top -f $(SIM_LIST) || status=1; \
	exit $$status

lint-pnr:
	status=0; \
	verilator --lint-only -Wall $(WAIVERS) --top-module ym_top_pnr -f $(PNR_LIST) \
	  -y rtl/macros +libext+.sv || status=1; \
	slang --top ym_top_pnr -f $(PNR_LIST) -y rtl/macros --libext .sv || status=1; \
	exit $$status

# Every unit, top-level, reduced and chain test in each simulator. Make starts
# the prerequisites in this order, so the large benches go first, then the two
# runs that take minutes as soon as their bench is built, then the unit tests
# with the longest builds. The short four-state runs fill in behind them.
TEST_BENCHES := $(if $(filter verilator,$(TOP_SIMULATORS)),$(TOP_BIN) $(CHAIN_BIN) $(TOP_REDUCED_BIN))
SLOW_RUNS := $(filter %/top.throughput.verilator %/chain.chain_clean.verilator,$(TOP_RESULTS))
TEST_RESULTS := $(SLOW_RUNS) \
	$(filter-out $(SLOW_RUNS),$(filter %.verilator,$(UNIT_RESULTS) $(TOP_RESULTS))) \
	$(filter %.sim4,$(TOP_RESULTS) $(UNIT_RESULTS)) $(UNIT_SEED2_RESULTS)

test: $(TEST_BENCHES) $(TEST_RESULTS)
	@$(if $(TEST_RESULTS),,echo "no tests found" >&2;) \
	passed=$$(cat /dev/null $(TEST_RESULTS) | grep -cx PASS || true); \
	failed=$$(($(words $(TEST_RESULTS)) - passed)); \
	echo "$$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 && $$passed -gt 0 ]]

$(BUILD)/results/unit.%.verilator: FORCE
	@dv/run_unit.sh $* verilator $@

$(BUILD)/results/unit.%.sim4: FORCE
	@dv/run_unit.sh $* sim4 $@

$(BUILD)/results/unit.%.verilator.s2: FORCE
	@dv/run_unit.sh $* verilator $@ 2

$(BUILD)/results/unit.%.sim4.s2: FORCE
	@dv/run_unit.sh $* sim4 $@ 2


format:
	$(FORMAT) --inplace $(SV_SOURCES)

format-check:
	@status=0; \
	for file in $(SV_SOURCES); do \
	  $(FORMAT) --verify $$file >/dev/null 2>&1 || { echo "needs formatting: $$file"; status=1; }; \
	done; \
	exit $$status

# Run the planted faults of dv/mutants.tsv, each in its own copy of the design
# and each as a make job, so that the runs share the job slots of make test
# and make formal. The mutants of the slowest unit tests start first. Each
# mutant waits for its unmutated test, whose build fills the compiler cache
# that the mutant's build reads.
MUTANT_DIR ?= $(BUILD)/mutants
MUTANT_TABLE := dv/mutants.tsv
MUTANT_ROWS := $(shell awk -F '\t' '!/^\#/ && NF == 7 && $$1 != "id" { print $$1 ":" $$7 }' \
	$(MUTANT_TABLE))
MUTANT_SLOW := ym_ctrl ym_topn ym_jet_cluster ym_sum_tree ym_out_pack
MUTANT_IDS ?= $(foreach test,$(MUTANT_SLOW),$(patsubst %:$(test),%,$(filter %:$(test),$(MUTANT_ROWS)))) \
	$(foreach row,$(MUTANT_ROWS),$(if $(filter $(MUTANT_SLOW),$(lastword $(subst :, ,$(row)))),,$(firstword $(subst :, ,$(row)))))
MUTANT_TESTS := $(sort $(foreach id,$(MUTANT_IDS),$(lastword $(subst :, ,$(filter $(id):%,$(MUTANT_ROWS))))))
MUTANT_RUN := scripts/mutants/run.py --table $(MUTANT_TABLE) --work $(MUTANT_DIR)

mutants: $(MUTANT_IDS:%=$(MUTANT_DIR)/mutant.%.outcome) $(MUTANT_TESTS:%=$(MUTANT_DIR)/base.%.outcome)
	@$(if $(MUTANT_IDS),,echo "no mutants found" >&2; exit 1;) \
	$(MUTANT_RUN) report \
	  $(if $(filter command line,$(origin MUTANT_IDS)),--results $(MUTANT_DIR)/results.tsv $(MUTANT_IDS), \
	  --results dv/mutants_results.tsv)

$(MUTANT_DIR)/mutant.%.outcome: FORCE
	@$(MUTANT_RUN) mutant $*

$(foreach row,$(MUTANT_ROWS),$(eval $(MUTANT_DIR)/mutant.$(firstword $(subst :, ,$(row))).outcome: \
  | $(MUTANT_DIR)/base.$(lastword $(subst :, ,$(row))).outcome))

# The unmutated test is judged from its run in make test, on the same seed and
# inputs, so under make test mutants or make checks it waits for that run
$(MUTANT_DIR)/base.%.outcome: FORCE | $(if $(filter test checks,$(MAKECMDGOALS)),$(BUILD)/results/unit.%.verilator)
	@$(MUTANT_RUN) baseline $* --reuse $(BUILD)/results/unit.$*.verilator

# Equivalence proofs of surviving mutants, run by hand and not in CI. Each
# folder of formal/mutants is named after its row of the mutant table, and its
# proof reads the mutated file from the folder below, which it names.
MUTANT_PROOFS := $(notdir $(wildcard formal/mutants/*))
MUTANT_PROOF_DIR := build/mutant_proofs

mutant-proofs: $(MUTANT_PROOFS:%=$(MUTANT_PROOF_DIR)/%.result)
	@$(if $^,,echo "no mutant proofs found" >&2;) \
	passed=$$(cat /dev/null $^ | grep -cx PASS || true); \
	failed=$$(($(words $^) - passed)); \
	echo "mutant-proofs: $$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 && $$passed -gt 0 ]]

$(MUTANT_PROOF_DIR)/%.result: FORCE
	@mkdir -p $(MUTANT_PROOF_DIR); \
	name=$*; $(MUTANT_RUN) plant $${name^^} --out $(MUTANT_PROOF_DIR)/$*; \
	start=$$SECONDS; log=$(MUTANT_PROOF_DIR)/$*.log; \
	if sby -f --prefix $(MUTANT_PROOF_DIR)/$*/proof formal/mutants/$*/$*.sby >$$log 2>&1; \
	then result=PASS; else result=FAIL; fi; \
	echo $$result >$@; \
	printf '%s  mutant proof %s %4ds  (log %s)\n' $$result $${name^^} $$((SECONDS - start)) $$log; \
	grep -E 'summary: |ERROR' $$log | tail -n 8 | sed 's/^/      | /'

# Line, branch and cover point coverage of every unit, top-level, reduced and chain test
coverage:
	python3 dv/scripts/coverage.py --build $(BUILD)/coverage --tests $(BUILD)

# Every task of every proof of formal/, each its own make job, then a count.
# make formal PROOFS="jet_iso topn" runs a few proofs. A proof file without
# tasks runs whole, as one job named after the proof.
PROOFS ?= $(notdir $(basename $(sort $(wildcard formal/*/*.sby))))
FORMAL_TASKS := $(shell awk 'FNR == 1 { proof = FILENAME; sub(/.*\//, "", proof); \
	sub(/\.sby$$/, "", proof); order[++files] = proof; listing = 0 } \
	/^\[/ { listing = ($$1 == "[tasks]"); next } \
	listing && NF && $$1 !~ /^\#/ { print proof "." $$1; tasks[proof]++ } \
	END { for (i = 1; i <= files; i++) if (!tasks[order[i]]) print order[i] }' \
	$(foreach proof,$(PROOFS),formal/$(proof)/$(proof).sby))

# The tasks that take longest, to start first
FORMAL_SLOW := jet_iso.cover jet_iso.cover_tau_photon jet_iso.cover_tau_prongs jet_iso.prove \
	topn.cover_record out_pack.cover
FORMAL_ORDER := $(foreach task,$(FORMAL_SLOW),$(filter $(task),$(FORMAL_TASKS))) \
	$(filter-out $(FORMAL_SLOW),$(FORMAL_TASKS))
FORMAL_RESULTS := $(FORMAL_ORDER:%=$(BUILD)/results/formal.%)

# Count the tasks, and fail when one that SymbiYosys lists has no result
formal: $(FORMAL_RESULTS)
	@$(if $^,,echo "no proofs found" >&2;) \
	passed=$$(cat /dev/null $^ | grep -cx PASS || true); \
	failed=$$(($(words $^) - passed)); \
	for proof in $(PROOFS); do \
	  for task in $$(sby --dumptasks formal/$$proof/$$proof.sby); do \
	    [[ " $(FORMAL_TASKS) " == *" $$proof.$$task "* ]] || \
	      { echo "formal: task $$task of $$proof was not run"; failed=$$((failed + 1)); }; \
	  done; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 && $$passed -gt 0 ]]

# One task of a proof, or a whole proof without tasks. Each task gets a work
# folder of its own through -d, because the tasks of one file started with one
# prefix share a status database, and its reset by -f fails under a parallel run.
$(BUILD)/results/formal.%: FORCE
	@mkdir -p $(@D) $(BUILD)/formal; \
	name=$*; proof=$${name%%.*}; task=$${name#"$$proof"}; task=$${task#.}; \
	start=$$SECONDS; log=$(BUILD)/formal/$*.log; \
	if sby -f -d $(BUILD)/formal/$$proof$${task:+_$$task} formal/$$proof/$$proof.sby $$task \
	  >$$log 2>&1; then result=PASS; else result=FAIL; fi; \
	echo $$result >$@; \
	printf '%s  formal %-24s %4ds  (log %s)\n' $$result $* $$((SECONDS - start)) $$log; \
	if [[ $$result == FAIL ]]; then grep -E 'summary: |ERROR' $$log | tail -n 8 | sed 's/^/      | /' || true; fi

# The tests, the proofs and the mutants under one job server, so that every
# Verilator build, proof task and run takes its slots from the same -j. The
# benches, the longest runs and the proof tasks start first, and the mutants
# follow their unit tests.
CHECKS_FIRST = $(TEST_BENCHES) $(SLOW_RUNS) $(FORMAL_RESULTS)

checks: $(CHECKS_FIRST) test formal mutants
	@echo "checks: make test, formal and mutants ended"

# Hold the other runs until the benches are built. Make starts its jobs in the
# order of one pass over the prerequisites and takes up a target whose
# prerequisites were still building only on its next pass, so without the hold
# the two longest runs started behind all the other tests.
ifneq ($(filter checks,$(MAKECMDGOALS)),)
$(filter-out $(SLOW_RUNS),$(TEST_RESULTS)): | $(TEST_BENCHES)
endif

clean:
	rm -rf $(BUILD)

FORCE:
