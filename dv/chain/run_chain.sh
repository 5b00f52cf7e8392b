#!/usr/bin/env bash
# Run one chain test and check its record dump
#
# SIM4 holds the four-state simulator's command, with {files} and {top} in
# place of the file list and the top module, and SIM4_SEED its seed option.

set -uo pipefail

test_name=${1:?test name}
simulator=${2:?simulator}
seed=${3:?seed}
result=${4:?result file}

work_dir=build/chain/$simulator
log=$work_dir/$test_name.log
dump=$work_dir/$test_name.rec
time_limit=${TEST_TIME_LIMIT:-900}
start=$SECONDS

mkdir -p "$work_dir" "$(dirname "$result")"
rm -f "$result" "$dump"
: >"$log"

finish() {
  local outcome=$1
  local reason=${2:-}
  echo "$outcome" >"$result"
  if [[ $outcome == PASS ]]; then
    printf 'PASS  chain %-16s %-9s %4ds\n' "$test_name" "$simulator" $((SECONDS - start))
  else
    printf 'FAIL  chain %-16s %-9s %4ds  %s (log %s)\n' "$test_name" "$simulator" \
      $((SECONDS - start)) "$reason" "$log"
    tail -n 20 "$log" | sed 's/^/      | /'
  fi
  exit 0
}

# The testbench draws its stimulus from +seed, so both simulators see the same traffic
plusargs=("+test=$test_name" "+seed=$seed" "+dump=$dump")
case $simulator in
  verilator)
    timeout "$time_limit" build/chain/obj/Vtb_chain "+verilator+seed+$seed" "${plusargs[@]}" \
      >>"$log" 2>&1 || finish FAIL "run exited with $?"
    ;;
  sim4)
    [[ -n ${SIM4:-} ]] || finish FAIL "SIM4 names no four-state simulator"
    files=$work_dir/$test_name.files.f
    {
      cat rtl/ym_sim.f
      printf '%s\n' dv/tlm/ym_model_pkg.sv dv/top/ym_env_pkg.sv dv/chain/ym_chain_pkg.sv \
        dv/chain/ym_chain_member.sv dv/chain/tb_chain.sv
    } >"$files"
    command=${SIM4//\{files\}/$files}
    command=${command//\{top\}/tb_chain}
    command="$command ${SIM4_SEED//\{seed\}/$seed}"
    # shellcheck disable=SC2086
    timeout "$time_limit" $command "${plusargs[@]}" >>"$log" 2>&1 ||
      finish FAIL "run exited with $?"
    ;;
  *)
    finish FAIL "unknown simulator $simulator"
    ;;
esac

grep -qE "^PASS tb_chain $test_name\s*$" "$log" || finish FAIL "no PASS tb_chain $test_name line"
python3 dv/tests/check_records.py "$dump" >>"$log" 2>&1 || finish FAIL "record check failed"
finish PASS
