#!/usr/bin/env bash
# Run one unit test
#
# SIM4 holds the four-state simulator's command, with {files} and {top} in
# place of the file list and the top module, and SIM4_SEED its seed option.
# A seed other than 1 keeps its log, cases and coverage data apart, so that
# both seeds of a unit can run at once.

set -uo pipefail

# Print a digest of what a run reads: the RTL, the unit's own folder, the
# parts that the unit tests share, these scripts and the seed. A result whose
# digest matches can stand for a new run.
inputs() {
  local unit=$1
  local seed=$2
  {
    echo "seed $seed"
    {
      find rtl "dv/units/$unit" -type f ! -path '*/__pycache__/*' -print0
      find dv/units -maxdepth 1 -type f -print0
    } | sort -z | xargs -0 sha256sum
    sha256sum dv/run_unit.sh dv/build_bench.sh dv/scripts/coverage.vlt
  } | sha256sum | cut -d ' ' -f 1
}

if [[ ${1:-} == --inputs ]]; then
  [[ -d dv/units/${2:?unit name} ]] || { echo "no unit ${2}" >&2; exit 1; }
  inputs "$2" "${3:-1}"
  exit 0
fi

unit=${1:?unit name}
simulator=${2:?simulator}
result=${3:?result file}
seed=${4:-1}

test_dir=dv/units/$unit
work_dir=build/units/$unit
top=tb_$unit
suffix=
if [[ $seed != 1 ]]; then
  suffix=.s$seed
fi
label=$simulator$suffix
log=$work_dir/$label.log
time_limit=${TEST_TIME_LIMIT:-3600}
start=$SECONDS

mkdir -p "$work_dir" "$(dirname "$result")"
rm -f "$result" "$result.inputs"
inputs "$unit" "$seed" >"$result.inputs.new"
: >"$log"

# Report the outcome and keep it for the summary. Exit 0 even on a failure so
# that make goes on to the other tests.
finish() {
  local outcome=$1
  local reason=${2:-}
  local seconds=$((SECONDS - start))
  echo "$outcome" >"$result"
  mv -f "$result.inputs.new" "$result.inputs"
  if [[ $outcome == PASS ]]; then
    printf 'PASS  %-22s %-12s %4ds\n' "$unit" "$label" "$seconds"
  else
    printf 'FAIL  %-22s %-12s %4ds  %s (log %s)\n' "$unit" "$label" "$seconds" "$reason" "$log"
    tail -n 20 "$log" | sed 's/^/      | /'
  fi
  exit 0
}

[[ -f $test_dir/files.f ]] || finish FAIL "no $test_dir/files.f"

# Generate the cases, one folder per simulator and seed when they run at once.
# The testbenches that seed their own generators take the seed from +seed.
plusargs=("+seed=$seed")
if [[ -f $test_dir/gen.py ]]; then
  if [[ $simulator == verilator ]]; then
    cases=$work_dir/cases$suffix
  else
    cases=$work_dir/$simulator/cases$suffix
  fi
  rm -rf "$cases"
  python3 "$test_dir/gen.py" "$cases" "$seed" >>"$log" 2>&1 || finish FAIL "gen.py failed"
  plusargs+=("+cases=$cases")
fi

# Build and run
case $simulator in
  verilator)
    obj=$work_dir/obj
    data=$work_dir/coverage$suffix.dat
    rm -f "$data"
    dv/build_bench.sh --coverage "$top" "$obj" "$log" -Werror-USERERROR -Werror-USERFATAL \
      -f "$test_dir/files.f" || finish FAIL "build failed"
    timeout "$time_limit" "$obj/V$top" "+verilator+seed+$seed" "${plusargs[@]}" \
      "+verilator+coverage+file+$data" >>"$log" 2>&1 || finish FAIL "run exited with $?"
    ;;
  sim4)
    [[ -n ${SIM4:-} ]] || finish FAIL "SIM4 names no four-state simulator"
    command=${SIM4//\{files\}/$test_dir/files.f}
    command=${command//\{top\}/$top}
    command="$command ${SIM4_SEED//\{seed\}/$seed}"
    # shellcheck disable=SC2086
    timeout "$time_limit" $command "${plusargs[@]}" >>"$log" 2>&1 ||
      finish FAIL "run exited with $?"
    ;;
  *)
    finish FAIL "unknown simulator $simulator"
    ;;
esac

grep -qE "^PASS $top\s*$" "$log" || finish FAIL "no PASS $top line"
finish PASS
