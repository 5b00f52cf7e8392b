#!/usr/bin/env bash
# Recipe timer

# Run a $(shell ...) call, which has no target, untimed
if [[ $1 == -* ]]; then
  exec bash "$@"
fi

# Run the recipe in bash and append its target, start, end and duration to the
# table that PROFILE names. The row is written under a lock, because make -j
# runs recipes side by side.
target=$1
shift
start=$(date +%s.%N)
status=0
bash "$@" || status=$?
end=$(date +%s.%N)

# Name the kind of check from the target
case $target in
  */results/formal.*) kind=proof ;;
  */results/*) kind=test ;;
  */mutants/mutant.*) kind=mutant ;;
  */mutants/base.*) kind=mutant_base ;;
  */mutant_proofs/*) kind=mutant_proof ;;
  */obj/V*) kind=build ;;
  *) kind=other ;;
esac

{
  flock 9
  awk -v target="$target" -v kind="$kind" -v start="$start" -v end="$end" \
    -v status=$status 'BEGIN { printf "%s\t%s\t%.2f\t%.2f\t%.2f\t%d\n", target, kind, start, end, end - start, status }' >&9
} 9>>"$PROFILE"
exit $status
