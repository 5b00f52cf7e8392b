#!/usr/bin/env bash
# Equivalence of a netlist with its RTL
#
# Usage: tools/eq.sh TOP FILE_LIST NETLIST STAGES WORK_DIR LIBERTY..
# eqcheck refuses inputs in its working folder, so they are copied one
# folder below it. Only exit 0 counts as a pass.

set -euo pipefail

top=${1:?top}
file_list=${2:?file list}
netlist=${3:?netlist}
stages=${4:?stages folder}
work=${5:?work folder}
shift 5
libraries=("$@")
gatesyn=${GATESYN:-gatesyn}
eqcheck=${EQCHECK:-eqcheck}

# Copy the inputs
echo "eq: $netlist against $file_list, top $top"
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# Write the reference from the RTL
lib_args=()
for library in "${libraries[@]}"; do
  lib_args+=(--lib "$library")
done
echo "eq: writing the reference"
"$gatesyn" ref --top "$top" "${lib_args[@]}" -D SYNTHESIS \
  --findings "$work/in/ref.found" -o "$work/in/ref.v" -f "$file_list" \
  >"$work/ref.log" 2>&1 || { cat "$work/ref.log"; exit 1; }

# Write the job
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  separator=""
  for library in "${libraries[@]}"; do
    printf "%s'%s'" "$separator" "$library"
    separator=", "
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "reset: {rst_ni: 0}"
  echo "reset_cycles: 4"
  # The asynchronous clears come from the last flop of the reset synchronizer,
  # which the pulse rule cannot pair with a register of the reference, so the
  # rule is turned off. Glitches on clocks and clears are then not looked for.
  echo "control_rule: off"
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "budget_wall_s: ${EQ_BUDGET_S:-3600}"
  echo "threads: ${EQ_THREADS:-$(nproc)}"
} >"$work/job.yaml"

# Prove
echo "eq: proving, log in $work/eqcheck.log"
start=$SECONDS
status=0
(cd "$work" && "$eqcheck" --config job.yaml) >"$work/eq.out" 2>&1 || status=$?
grep -v "the search is at work" "$work/eq.out" | tail -n 20
case $status in
  0) verdict="equivalent" ;;
  1) verdict="not equivalent" ;;
  2) verdict="no answer" ;;
  *) verdict="not checked (exit $status)" ;;
esac
echo "eq: $verdict after $((SECONDS - start)) s"
exit "$status"
