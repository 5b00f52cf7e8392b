# Chain tests

CHAIN_BUILD ?= build/chain
CHAIN_OBJ := $(CHAIN_BUILD)/obj
CHAIN_BIN := $(CHAIN_OBJ)/Vtb_chain
CHAIN_DV_FILES := dv/tlm/ym_model_iso_pkg.sv dv/tlm/ym_model_pkg.sv dv/top/ym_env_pkg.sv dv/chain/ym_chain_pkg.sv \
  dv/chain/ym_chain_member.sv dv/chain/tb_chain.sv

CHAIN_TESTS := chain_clean chain_saturated chain_faults chain_latency chain_mixed_latency \
  chain_vtx_missing chain_topn_stall

# Fixed seed per test
CHAIN_SEED_chain_clean := 201
CHAIN_SEED_chain_saturated := 202
CHAIN_SEED_chain_faults := 203
CHAIN_SEED_chain_latency := 204
CHAIN_SEED_chain_mixed_latency := 205
CHAIN_SEED_chain_vtx_missing := 206
CHAIN_SEED_chain_topn_stall := 207

.PHONY: chain-build $(addprefix chain-,$(CHAIN_TESTS))

chain-build: $(CHAIN_BIN)

# The members share one hierarchical block, so the design is compiled once, not eight times. The
# simulator's generated makefile converts a block twice when it runs in parallel, and the second
# copy can leave the top older than the block, which then rebuilds without end. So the conversion
# runs as one serial step on a fresh folder, without the outer make's jobs, and only the C++
# compile runs in parallel, in the outer make's job slots when it has them. A lock keeps a second
# make from clearing the folder during a build. The bench has its own main loop, which writes the
# coverage data before the members' final processes delete their models.
CHAIN_MAIN := dv/chain/tb_chain_main.cpp
CHAIN_COVERAGE := --coverage-line --coverage-user dv/scripts/coverage.vlt
CHAIN_JOBS = $(if $(filter 0,$(BUILD_JOBS)),$(shell nproc),$(BUILD_JOBS))
CHAIN_SERIAL = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL

$(CHAIN_BIN): $(filter %.sv,$(shell cat rtl/ym_sim.f)) rtl/ym_sim.f $(CHAIN_DV_FILES) \
  dv/chain/tb_chain.vlt $(CHAIN_MAIN) dv/scripts/coverage.vlt
	@mkdir -p $(CHAIN_BUILD); exec 9>$(CHAIN_OBJ).lock; flock 9; \
	rm -rf $(CHAIN_OBJ); echo "BUILD tb_chain"; \
	flags=$${MAKEFLAGS:-}; jobs="-j $(CHAIN_JOBS)"; \
	if [[ $$flags == *jobserver-auth* ]]; then jobs=; fi; \
	{ $(CHAIN_SERIAL) verilator --cc --exe $(abspath $(CHAIN_MAIN)) --hierarchical --timing --assert \
	    -Wno-fatal -Wno-lint -Wno-style $(CHAIN_COVERAGE) --top-module tb_chain \
	    dv/chain/tb_chain.vlt -f rtl/ym_sim.f \
	    $(CHAIN_DV_FILES) -Mdir $(CHAIN_OBJ) && \
	  MAKEFLAGS="$${flags%% -- *}" make -C $(CHAIN_OBJ) -f Vtb_chain.mk $$jobs OPT_FAST=-O1; } \
	  >$(CHAIN_BUILD)/build.log 2>&1 || { tail -n 30 $(CHAIN_BUILD)/build.log; exit 1; }

# Rebuild when a part the model includes changes
$(CHAIN_BIN): $(wildcard dv/tlm/*.svh dv/top/ym_*.svh)

# One result per test and simulator, counted by make test with the top-level tests
CHAIN_RESULTS := $(foreach sim,$(TOP_SIMULATORS),$(CHAIN_TESTS:%=$(BUILD)/results/chain.%.$(sim)))
TOP_RESULTS += $(CHAIN_RESULTS)

$(BUILD)/results/chain.%.verilator: $(CHAIN_BIN) $(TOP_CASES) FORCE
	@dv/top/run_top.sh $* verilator $(CHAIN_SEED_$*) $@

$(BUILD)/results/chain.%.sim4: $(TOP_CASES) FORCE
	@dv/top/run_top.sh $* sim4 $(CHAIN_SEED_$*) $@

# Run one test by hand: make chain-chain_clean
$(addprefix chain-,$(CHAIN_TESTS)): chain-%: $(BUILD)/results/chain.%.verilator
	@grep -qx PASS $<
