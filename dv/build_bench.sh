#!/usr/bin/env bash
# Build one Verilator testbench

set -uo pipefail

# Compile a unit bench at -O0, which halves its build. Unit tests run for
# seconds, so the slower model costs little.
coverage=()
optimize=(-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0)
while [[ ${1:-} == --* ]]; do
  case $1 in
    --coverage) coverage=(--coverage-line --coverage-user dv/scripts/coverage.vlt) ;;
    # Compile a top-level bench at -O1, because at -O0 its tests run five to
    # seven times slower and throughput would pass the time limit. Skip the
    # gate optimization, which takes four of the five minutes of the
    # conversion, while the model without it runs only about a tenth slower.
    --top-level) optimize=(-fno-gate -MAKEFLAGS OPT_FAST=-O1) ;;
    *)
      echo "build_bench.sh: unknown option $1" >&2
      exit 2
      ;;
  esac
  shift
done
top=${1:?top module}
obj=${2:?object folder}
log=${3:?log file}
shift 3

# Take job slots from the calling make when it shares them, else BUILD_JOBS.
# Drop the variables set on its command line, so that none of them reaches the
# model's makefile. Join the C++ files into one per core either way, which
# compiles in about two thirds of the time of one per file.
if [[ ${MAKEFLAGS:-} == *jobserver-auth* ]]; then
  export MAKEFLAGS=${MAKEFLAGS%% -- *}
  jobs=(--output-groups "$(nproc)")
else
  jobs=(-j "${BUILD_JOBS:-0}")
fi

# Compile through ccache when it is installed, so that mutant builds and unit
# benches share the objects of what they have in common. The cache stays in the
# build folder. Paths below CCACHE_BASEDIR are hashed as relative ones, so the
# mutants' copies of the design hit the entries of the original. Verilator
# writes the headers just before the compile, so their time stamps must not
# turn off the direct mode.
cache=()
if command -v ccache >/dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$PWD}
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  cache=(-MAKEFLAGS OBJCACHE=ccache)
else
  echo "build_bench: ccache not found, so $top is compiled without a cache" >&2
fi

# Wait for any other build of the same bench, because two compilers writing one
# folder can crash or leave a broken model.
mkdir -p "$(dirname "$obj")"
exec 9>"$obj.lock"
flock 9

verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style "${optimize[@]}" \
  "${coverage[@]}" "${jobs[@]}" "${cache[@]}" --top-module "$top" -Mdir "$obj" "$@" >>"$log" 2>&1
