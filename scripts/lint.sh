#!/usr/bin/env bash
# Lint of the three builds with Verilator and slang, and a Verilator read of every testbench.
# Usage: scripts/lint.sh [-j JOBS] [--extra | --all] "SHAPES" [BENCH...]   (from the repository root)
# Without an option the checks of make lint run, with --extra the checks left
# to make test-full, and with --all both.
set -euo pipefail

jobs=1
checks=ci
while [ $# -gt 0 ]; do
  case $1 in
    -j)
      jobs=${2:?lint: -j needs a count}
      shift 2
      ;;
    --extra) checks=extra; shift ;;
    --all) checks=all; shift ;;
    *) break ;;
  esac
done
shapes=${1:-}
shift || true
benches=("$@")
builds=(large small layout)
failures=0
out=build/lint
[ $checks = extra ] && out=build/lint-extra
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
  local set=$1 queue=$2 label=$3
  shift 3
  if [ "$checks" != all ] && [ "$checks" != "$set" ]; then
    return
  fi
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
    add ci slow "verilator $build $top" verilator --lint-only -Wall -f "$list" -f dv/models/macros.f \
      --top-module "$top"
    add ci fast "slang $build $top" slang --quiet -Werror -f "$list" -f dv/models/macros.f --top "$top"
  done

  # WRAPPER SHAPES
  # The wrappers read no build define, so their shapes are read with the
  # first build's list alone.
  if [ "$build" = "${builds[0]}" ]; then
    for shape in $shapes; do
      IFS=: read -r top depth width <<<"$shape"
      add ci fast "verilator $build $top ${depth}x$width" verilator --lint-only -Wall -f "$list" \
        -f dv/models/macros.f --top-module "$top" -GDEPTH="$depth" -GWIDTH="$width"
      add ci fast "slang $build $top ${depth}x$width" slang --quiet -Werror -f "$list" -f dv/models/macros.f \
        --top "$top" -GDEPTH="$depth" -GWIDTH="$width"
    done
  fi

  # TESTBENCHES
  # Verilator runs the benches for coverage and in make test-verilator, so it
  # must accept them. The reads take five sixths of the lint time and are
  # left to make test-full, because make coverage builds the benches it runs.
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
      add extra "$queue" "verilator $build $(basename "$bench_dir")/$top" verilator --lint-only --timing \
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
  local index=$1 verdict=ok
  if ! bash "$out/$index.command" >"$out/$index.log" 2>&1; then
    verdict=FAIL
    touch "$out/$index.failed"
  fi
  # times counts this shell and the check it waited for.
  times >"$out/$index.times"
  printf '%-6s %s (%s s CPU)\n' "$verdict" "$(cat "$out/$index.label")" \
    "$(awk '{ for (i = 1; i <= 2; i++) { split($i, part, "m"); sum += part[1] * 60 + part[2] } }
      END { printf "%.1f", sum }' "$out/$index.times")"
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
