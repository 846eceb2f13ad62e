#!/usr/bin/env bash
# Lint of the three builds with Verilator and slang, and a Verilator read of every testbench.
# Usage: scripts/lint.sh [-j JOBS] "SHAPES" [BENCH...]   (from the repository root)
set -euo pipefail

jobs=1
if [ "${1:-}" = -j ]; then
  jobs=${2:?lint: -j needs a count}
  shift 2
fi
shapes=${1:-}
shift || true
benches=("$@")
builds=(large small layout)
failures=0
out=build/lint
rm -rf "$out"
mkdir -p "$out"

# Source files of a list, without options and comments
list_files() {
  sed -e 's://.*$::' -e '/^[[:space:]]*[-+]/d' -e '/^[[:space:]]*$/d' "$1"
}

# amu_top once it exists, else every module of the list as its own top
list_tops() {
  local files
  files=$(list_files "$1")
  if grep -qE '^[[:space:]]*module[[:space:]]+amu_top\b' $files /dev/null; then
    echo amu_top
  else
    sed -nE 's/^[[:space:]]*module[[:space:]]+([A-Za-z_][A-Za-z0-9_$]*).*/\1/p' $files
  fi
}

# CHECK LIST
# Each check is a label and a command, kept as files so that xargs can run them.
first=()
slow=()
fast=()
count=0
add() {
  local queue=$1 label=$2
  shift 2
  count=$((count + 1))
  printf '%s\n' "$label" >"$out/$count.label"
  printf '%q ' "$@" >"$out/$count.command"
  case $queue in
    first) first+=("$count") ;;
    slow) slow+=("$count") ;;
    *) fast+=("$count") ;;
  esac
}

if [ ${#benches[@]} -gt 0 ]; then
  bench_tests=()
  for bench in "${benches[@]}"; do
    bench_tests+=("dv/tb/$bench/tests")
  done
else
  bench_tests=(dv/tb/*/tests)
fi

for build in "${builds[@]}"; do
  list=rtl/amu_$build.f
  tops=$(list_tops "$list")
  if [ -z "$tops" ]; then
    echo "FAIL   $list holds no module"
    failures=$((failures + 1))
  fi

  # RTL
  for top in $tops; do
    add slow "verilator $build $top" verilator --lint-only -Wall -f "$list" -f dv/models/macros.f \
      --top-module "$top"
    add fast "slang $build $top" slang --quiet -Werror -f "$list" -f dv/models/macros.f --top "$top"
  done

  # WRAPPER SHAPES
  # The wrappers read no build define, so their shapes are read with the
  # first build's list alone.
  if [ "$build" = "${builds[0]}" ]; then
    for shape in $shapes; do
      IFS=: read -r top depth width <<<"$shape"
      add fast "verilator $build $top ${depth}x$width" verilator --lint-only -Wall -f "$list" \
        -f dv/models/macros.f --top-module "$top" -GDEPTH="$depth" -GWIDTH="$width"
      add fast "slang $build $top ${depth}x$width" slang --quiet -Werror -f "$list" -f dv/models/macros.f \
        --top "$top" -GDEPTH="$depth" -GWIDTH="$width"
    done
  fi

  # TESTBENCHES
  # Verilator runs the benches later for coverage, so it must accept them now.
  # Style and width warnings of testbench code are not a failure here. The
  # dead-assignment passes (life) are turned off because they took half of
  # the read of the top-level bench and can neither warn nor fail. The
  # layout build is never simulated, so no bench is read for it.
  if [ "$build" = layout ]; then
    continue
  fi
  for tests in "${bench_tests[@]}"; do
    if [ ! -f "$tests" ]; then
      echo "FAIL   $tests missing"
      failures=$((failures + 1))
      continue
    fi
    bench_dir=$(dirname "$tests")
    for top in $(sed -e 's/#.*//' "$tests" | awk -v build="$build" \
      'NF >= 4 && ($2 == build || $2 == "both") { print $4 }' | sort -u); do
      queue=slow
      [ "$bench_dir" = dv/tb/top ] && queue=first
      add "$queue" "verilator $build $(basename "$bench_dir")/$top" verilator --lint-only --timing \
        --timescale 1ns/1ps -fno-life -fno-life-post -Wno-fatal -Wno-lint -Wno-style \
        -f "$list" -f dv/models/macros.f dv/common/amu_dpi_pkg.sv -f "$bench_dir/bench.f" \
        --top-module "$top"
    done
  done
done

# RUN
# The slow checks start first, the top-level bench ahead of all, so that the
# run does not end on one of them.
run_check() {
  local index=$1
  if bash "$out/$index.command" >"$out/$index.log" 2>&1; then
    echo "ok     $(cat "$out/$index.label")"
  else
    echo "FAIL   $(cat "$out/$index.label")"
    touch "$out/$index.failed"
  fi
  touch "$out/$index.done"
}
export -f run_check
export out

printf '%s\n' "${first[@]}" "${slow[@]}" "${fast[@]}" | xargs -P "$jobs" -I{} bash -c 'run_check {}' || true

for index in $(seq 1 "$count"); do
  if [ ! -f "$out/$index.done" ]; then
    echo "FAIL   $(cat "$out/$index.label") (not run)"
    failures=$((failures + 1))
  elif [ -f "$out/$index.failed" ]; then
    echo "--- $(cat "$out/$index.label") ($out/$index.log)"
    grep -v '^- ' "$out/$index.log" | head -40
    failures=$((failures + 1))
  fi
done

if [ $failures -gt 0 ]; then
  echo "lint: $failures checks failed"
  exit 1
fi
echo "lint: all checks passed"
