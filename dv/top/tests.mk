# Top-level tests

TOP_BUILD ?= build/top
TOP_OBJ := $(TOP_BUILD)/obj
TOP_BIN := $(TOP_OBJ)/Vtb_top
TOP_VERILATOR_FLAGS ?=
TOP_DV_FILES := dv/tlm/ym_model_iso_pkg.sv dv/tlm/ym_model_pkg.sv dv/top/ym_env_pkg.sv dv/top/tb_top.sv

# Parts that the files above include, for the dependencies only
TOP_DV_INCLUDES := $(wildcard dv/tlm/*.svh dv/top/*.svh)
TOP_CASES := $(wildcard dv/tests/cases/*.txt dv/top/cases/*.txt)

TOP_TESTS := clean_full clean_random empty latency_min latency_max seam reset_mid \
  random_init fault_crc fault_short fault_lost_trailer fault_silent fault_skew \
  fault_duplicate fault_lock_majority fault_overcap fault_saturated cascade_chain \
  commit_slot backpressure_cut throughput watchdog_lost_token watchdog_extra_token \
  watchdog_extra_every watchdog_repeat watchdog_switch watchdog_backpressure regs_busy_edge status_stop \
  jets_random jets_seam jets_ties jets_saturated jets_settings ht_mht_random ht_mht_edges \
  ht_mht_switch backpressure_budget bank_switch_drop trkmet_random trkmet_pileup \
  trkmet_pv_switch trkmet_no_vertex iso_random iso_edges iso_seam iso_switch iso_watchdog \
  topn_random topn_ties topn_few topn_saturated topn_backpressure topn_watchdog topn_watchdog_late \
  stall_check_late topn_check_late watchdog_topn_token tau_random tau_edges tau_seam tau_switch \
  tau_watchdog tau_pileup jcal_random jcal_edges jcal_switch jcal_apb jcal_watchdog jcal_off \
  commit_timer_start sync_before_start counter_clear_edge \
  link_disable_owed cascade_pos_write reset_short_pulse

# Fixed seed per test
TOP_SEED_clean_full := 101
TOP_SEED_clean_random := 102
TOP_SEED_empty := 103
TOP_SEED_latency_min := 104
TOP_SEED_latency_max := 105
TOP_SEED_seam := 106
TOP_SEED_reset_mid := 107
TOP_SEED_random_init := 108
TOP_SEED_fault_crc := 109
TOP_SEED_fault_short := 110
TOP_SEED_fault_lost_trailer := 111
TOP_SEED_fault_silent := 112
TOP_SEED_fault_skew := 113
TOP_SEED_fault_duplicate := 114
TOP_SEED_fault_lock_majority := 115
TOP_SEED_fault_overcap := 116
TOP_SEED_fault_saturated := 117
TOP_SEED_cascade_chain := 118
TOP_SEED_commit_slot := 119
TOP_SEED_backpressure_cut := 120
TOP_SEED_throughput := 121
TOP_SEED_watchdog_lost_token := 122
TOP_SEED_watchdog_extra_token := 123
TOP_SEED_watchdog_extra_every := 141
TOP_SEED_watchdog_repeat := 124
TOP_SEED_watchdog_switch := 125
TOP_SEED_watchdog_backpressure := 126
TOP_SEED_regs_busy_edge := 129
TOP_SEED_status_stop := 130
TOP_SEED_jets_random := 151
TOP_SEED_jets_seam := 152
TOP_SEED_jets_ties := 153
TOP_SEED_jets_saturated := 154
TOP_SEED_jets_settings := 155
TOP_SEED_ht_mht_random := 161
TOP_SEED_ht_mht_edges := 162
TOP_SEED_ht_mht_switch := 163
TOP_SEED_backpressure_budget := 164
TOP_SEED_bank_switch_drop := 165
TOP_SEED_stall_check_late := 166
TOP_SEED_trkmet_random := 171
TOP_SEED_trkmet_pileup := 172
TOP_SEED_trkmet_pv_switch := 173
TOP_SEED_trkmet_no_vertex := 174
TOP_SEED_iso_random := 181
TOP_SEED_iso_edges := 182
TOP_SEED_iso_seam := 183
TOP_SEED_iso_switch := 184
TOP_SEED_iso_watchdog := 185
TOP_SEED_topn_random := 191
TOP_SEED_topn_ties := 192
TOP_SEED_topn_few := 193
TOP_SEED_topn_saturated := 194
TOP_SEED_topn_backpressure := 195
TOP_SEED_topn_watchdog := 196
TOP_SEED_topn_watchdog_late := 197
TOP_SEED_topn_check_late := 198
TOP_SEED_watchdog_topn_token := 199
TOP_SEED_tau_random := 201
TOP_SEED_tau_edges := 202
TOP_SEED_tau_seam := 203
TOP_SEED_tau_switch := 204
TOP_SEED_tau_watchdog := 205
TOP_SEED_tau_pileup := 206
TOP_SEED_jcal_random := 211
TOP_SEED_jcal_edges := 212
TOP_SEED_jcal_switch := 213
TOP_SEED_jcal_apb := 214
TOP_SEED_jcal_watchdog := 215
TOP_SEED_jcal_off := 216
TOP_SEED_commit_timer_start := 221
TOP_SEED_sync_before_start := 222
TOP_SEED_counter_clear_edge := 223
TOP_SEED_link_disable_owed := 231
TOP_SEED_cascade_pos_write := 232
TOP_SEED_reset_short_pulse := 233

.PHONY: top-build throughput $(addprefix top-,$(TOP_TESTS))

top-build: $(TOP_BIN)

$(TOP_BIN): $(filter %.sv,$(shell cat rtl/ym_sim.f)) rtl/ym_sim.f $(TOP_DV_FILES) $(TOP_DV_INCLUDES) \
  $(BENCH_BUILD)
	@mkdir -p $(TOP_BUILD); : >$(TOP_BUILD)/build.log
	@echo "BUILD tb_top"
	@dv/build_bench.sh --coverage --top-level tb_top $(TOP_OBJ) $(TOP_BUILD)/build.log \
	  $(TOP_VERILATOR_FLAGS) -f rtl/ym_sim.f $(TOP_DV_FILES) || \
	  { tail -n 30 $(TOP_BUILD)/build.log; exit 1; }

# One result per test and simulator for make test
TOP_SIMULATORS ?= verilator sim4
TOP_RESULTS := $(foreach sim,$(TOP_SIMULATORS),$(TOP_TESTS:%=$(BUILD)/results/top.%.$(sim)))

$(BUILD)/results/top.%.verilator: $(TOP_BIN) $(TOP_CASES) FORCE
	@dv/top/run_top.sh $* verilator $(TOP_SEED_$*) $@

$(BUILD)/results/top.%.sim4: $(TOP_CASES) FORCE
	@dv/top/run_top.sh $* sim4 $(TOP_SEED_$*) $@

# Reduced configuration, built apart from the full one
TOP_REDUCED_BUILD ?= build/top_reduced
TOP_REDUCED_OBJ := $(TOP_REDUCED_BUILD)/obj
TOP_REDUCED_BIN := $(TOP_REDUCED_OBJ)/Vtb_top_reduced
TOP_REDUCED_DV_FILES := $(TOP_DV_FILES) dv/top/tb_top_reduced.sv
TOP_REDUCED_TESTS := clean_random clean_full latency_min latency_max fault_crc fault_short \
  fault_overcap backpressure_cut topn_backpressure topn_watchdog tau_seam jcal

TOP_SEED_reduced_clean_random := 131
TOP_SEED_reduced_clean_full := 132
TOP_SEED_reduced_fault_crc := 133
TOP_SEED_reduced_fault_overcap := 134
TOP_SEED_reduced_backpressure_cut := 135
TOP_SEED_reduced_latency_min := 136
TOP_SEED_reduced_latency_max := 137
TOP_SEED_reduced_fault_short := 138
TOP_SEED_reduced_topn_backpressure := 139
TOP_SEED_reduced_topn_watchdog := 140
TOP_SEED_reduced_tau_seam := 141
TOP_SEED_reduced_jcal := 142

$(TOP_REDUCED_BIN): $(filter %.sv,$(shell cat rtl/ym_sim.f)) rtl/ym_sim.f $(TOP_REDUCED_DV_FILES) \
  $(TOP_DV_INCLUDES) $(BENCH_BUILD)
	@mkdir -p $(TOP_REDUCED_BUILD); : >$(TOP_REDUCED_BUILD)/build.log
	@echo "BUILD tb_top_reduced"
	@dv/build_bench.sh --coverage --top-level tb_top_reduced $(TOP_REDUCED_OBJ) $(TOP_REDUCED_BUILD)/build.log \
	  $(TOP_VERILATOR_FLAGS) -f rtl/ym_sim.f $(TOP_REDUCED_DV_FILES) || \
	  { tail -n 30 $(TOP_REDUCED_BUILD)/build.log; exit 1; }

TOP_RESULTS += $(foreach sim,$(TOP_SIMULATORS),$(TOP_REDUCED_TESTS:%=$(BUILD)/results/top.reduced_%.$(sim)))

$(BUILD)/results/top.reduced_%.verilator: $(TOP_REDUCED_BIN) $(TOP_CASES) FORCE
	@dv/top/run_top.sh reduced_$* verilator $(TOP_SEED_reduced_$*) $@

$(BUILD)/results/top.reduced_%.sim4: $(TOP_CASES) FORCE
	@dv/top/run_top.sh reduced_$* sim4 $(TOP_SEED_reduced_$*) $@

.PHONY: $(addprefix top-reduced_,$(TOP_REDUCED_TESTS))

# Run one reduced test by hand: make top-reduced_clean_random
$(addprefix top-reduced_,$(TOP_REDUCED_TESTS)): top-%: $(BUILD)/results/top.%.verilator
	@grep -qx PASS $<

# Run one test by hand: make top-clean_full
$(addprefix top-,$(TOP_TESTS)): top-%: $(BUILD)/results/top.%.verilator
	@grep -qx PASS $<

throughput: top-throughput
