#!/usr/bin/env bash
# Lint of the three builds with Verilator and slang, and a Verilator read of every testbench.
# Usage: scripts/lint.sh "SHAPES" [BENCH...]   (from the repository root)
set -euo pipefail

shapes=${1:-}
shift || true
benches=("$@")
builds=(large small layout)
failures=0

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

check() {
  local what=$1
  shift
  local output
  if output=$("$@" 2>&1); then
    echo "ok     $what"
  else
    echo "FAIL   $what"
    echo "$output" | grep -v '^- ' | head -40
    failures=$((failures + 1))
  fi
}

for build in "${builds[@]}"; do
  list=rtl/amu_$build.f
  tops=$(list_tops "$list")
  if [ -z "$tops" ]; then
    echo "FAIL   $list holds no module"
    failures=$((failures + 1))
  fi

  # RTL
  for top in $tops; do
    check "verilator $build $top" verilator --lint-only -Wall -f "$list" -f dv/models/macros.f \
      --top-module "$top"
    check "slang $build $top" slang --quiet -Werror -f "$list" -f dv/models/macros.f --top "$top"
  done

  # WRAPPER SHAPES
  for shape in $shapes; do
    IFS=: read -r top depth width <<<"$shape"
    check "verilator $build $top ${depth}x$width" verilator --lint-only -Wall -f "$list" \
      -f dv/models/macros.f --top-module "$top" -GDEPTH="$depth" -GWIDTH="$width"
    check "slang $build $top ${depth}x$width" slang --quiet -Werror -f "$list" -f dv/models/macros.f \
      --top "$top" -GDEPTH="$depth" -GWIDTH="$width"
  done

  # TESTBENCHES
  # Verilator runs the benches later for coverage, so it must accept them now.
  # Style and width warnings of testbench code are not a failure here. The
  # layout build is never simulated, so no bench is read for it.
  if [ "$build" = layout ]; then
    continue
  fi
  if [ ${#benches[@]} -gt 0 ]; then
    bench_tests=()
    for bench in "${benches[@]}"; do
      bench_tests+=("dv/tb/$bench/tests")
    done
  else
    bench_tests=(dv/tb/*/tests)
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
      check "verilator $build $(basename "$bench_dir")/$top" verilator --lint-only --timing --timescale 1ns/1ps \
        -Wno-fatal -Wno-lint -Wno-style -f "$list" -f dv/models/macros.f dv/common/amu_dpi_pkg.sv -f "$bench_dir/bench.f" \
        --top-module "$top"
    done
  done
done

if [ $failures -gt 0 ]; then
  echo "lint: $failures checks failed"
  exit 1
fi
echo "lint: all checks passed"
