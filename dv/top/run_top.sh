#!/usr/bin/env bash
# Run one top-level or chain test and check its record dump
#
# SIM4 holds the four-state simulator's command, with {files} and {top} in
# place of the file list and the top module; SIM4_SEED and SIM4_RANDOM_INIT
# hold its seed option and its random-start options.

set -uo pipefail

test_name=${1:?test name}
simulator=${2:?simulator}
seed=${3:?seed}
result=${4:?result file}

# A reduced_ test runs the testbench of the reduced configuration and a chain_ test the chain of
# eight, each from its own folder
kind=top
top=tb_top
build_dir=build/top
tb_files=(dv/tlm/ym_model_iso_pkg.sv dv/tlm/ym_model_pkg.sv dv/top/ym_env_pkg.sv dv/top/tb_top.sv)
run_name=$test_name
pass_tag=tb_top
plusargs=()
if [[ $test_name == reduced_* ]]; then
  top=tb_top_reduced
  build_dir=build/top_reduced
  tb_files+=(dv/top/tb_top_reduced.sv)
  test_name=${test_name#reduced_}
elif [[ $test_name == chain_* ]]; then
  kind=chain
  top=tb_chain
  build_dir=build/chain
  pass_tag=tb_chain
  tb_files=(dv/tlm/ym_model_iso_pkg.sv dv/tlm/ym_model_pkg.sv dv/top/ym_env_pkg.sv
    dv/chain/ym_chain_pkg.sv dv/chain/ym_chain_member.sv dv/chain/tb_chain.sv)
  # The chain testbench draws its stimulus from +seed, so both simulators see the same traffic
  plusargs+=("+seed=$seed")
fi

work_dir=$build_dir/$simulator
log=$work_dir/$test_name.log
dump=$work_dir/$test_name.rec
data=$work_dir/$test_name.dat
time_limit=${TEST_TIME_LIMIT:-900}
# The run of 10,000 events, with every top-N record modelled, takes about 9 minutes of one core
if [[ $test_name == throughput ]]; then
  time_limit=$((time_limit * 2))
fi
start=$SECONDS

mkdir -p "$work_dir" "$(dirname "$result")"
rm -f "$result" "$dump" "$data"
: >"$log"

finish() {
  local outcome=$1
  local reason=${2:-}
  echo "$outcome" >"$result"
  if [[ $outcome == PASS ]]; then
    printf 'PASS  %-5s %-20s %-9s %4ds\n' "$kind" "$run_name" "$simulator" $((SECONDS - start))
  else
    printf 'FAIL  %-5s %-20s %-9s %4ds  %s (log %s)\n' "$kind" "$run_name" "$simulator" \
      $((SECONDS - start)) "$reason" "$log"
    tail -n 20 "$log" | sed 's/^/      | /'
  fi
  exit 0
}

# The top-N consumer draws its stalls from a seed of its own
plusargs+=("+test=$test_name" "+dump=$dump" "+topn_seed=$((seed + 1000))")
case $simulator in
  verilator)
    plusargs+=("+verilator+coverage+file+$data")
    if [[ $test_name == random_init ]]; then
      plusargs+=(+verilator+rand+reset+2)
    fi
    timeout "$time_limit" "$build_dir/obj/V$top" "+verilator+seed+$seed" "${plusargs[@]}" \
      >>"$log" 2>&1 || finish FAIL "run exited with $?"
    ;;
  sim4)
    [[ -n ${SIM4:-} ]] || finish FAIL "SIM4 names no four-state simulator"
    files=$work_dir/$test_name.files.f
    { cat rtl/ym_sim.f; printf '%s\n' "${tb_files[@]}"; } >"$files"
    command=${SIM4//\{files\}/$files}
    command=${command//\{top\}/$top}
    command="$command ${SIM4_SEED//\{seed\}/$seed}"
    if [[ $test_name == random_init ]]; then
      command="$command ${SIM4_RANDOM_INIT//\{seed\}/$seed}"
    fi
    # shellcheck disable=SC2086
    timeout "$time_limit" $command "${plusargs[@]}" >>"$log" 2>&1 ||
      finish FAIL "run exited with $?"
    ;;
  *)
    finish FAIL "unknown simulator $simulator"
    ;;
esac

grep -qE "^PASS $pass_tag $test_name\s*$" "$log" || finish FAIL "no PASS $pass_tag $test_name line"
python3 dv/tests/check_records.py "$dump" >>"$log" 2>&1 || finish FAIL "record check failed"
finish PASS
