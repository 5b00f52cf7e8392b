#!/usr/bin/env bash
# Check profile

# Run make with the given arguments and every recipe timed, then list the ten
# longest. Example: scripts/profile_checks.sh -j8 checks
set -uo pipefail
cd "$(dirname "$0")/.."

build=build
for argument in "$@"; do
  [[ $argument == BUILD=* ]] && build=${argument#BUILD=}
done
mkdir -p "$build"
table=$(realpath "$build")/profile.tsv
printf 'target\tkind\tstart\tend\tseconds\tstatus\n' >"$table"
echo "profile: timing every recipe into $table"

# Time the recipes, and keep the status of make
make PROFILE="$table" "$@"
status=$?

# List the ten longest recipes
echo "profile: ten longest recipes"
tail -n +2 "$table" | sort -t$'\t' -k5,5 -g -r | head -n 10 |
  awk -F'\t' '{ printf "%8.1f s  %-12s %s%s\n", $5, $2, $1, ($6 == 0 ? "" : "  (status " $6 ")") }'
exit $status
