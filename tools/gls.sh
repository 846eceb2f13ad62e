#!/usr/bin/env bash
# Whole-design netlist in Poppy from X, ASAP7 cell models, no timing.
# Usage: tools/gls.sh [BUILD]   (from the repository root, small by default)
set -euo pipefail

build=${1:-small}
top=amu_top
synth_out=build/synth/$top/$build
netlist=$synth_out/netlist.v
out=build/gls/$build
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
timeout=${GLS_TIMEOUT:-2400}
threads=${GLS_THREADS:-2}

fail() {
  echo "gls: $*" >&2
  exit 1
}

command -v poppy >/dev/null || fail "poppy not found"
[ -f "rtl/amu_$build.f" ] || fail "no file list rtl/amu_$build.f"
zlib=$(gcc -print-file-name=libz.so)
[ -f "$zlib" ] || fail "libz.so not found (install zlib1g-dev)"
zlib=${zlib%.so}

# NETLIST
# Synthesize when the netlist is missing or older than a source of it.
mkdir -p "$out"
reason=""
if [ ! -s "$netlist" ]; then
  reason="is missing"
else
  newer=$(find rtl syn/amu_top.sdc tools/synth.sh tools/synth.tcl -type f -newer "$netlist" | head -n 1)
  [ -z "$newer" ] || reason="is older than $newer"
fi
if [ -n "$reason" ]; then
  echo "gls: $netlist $reason, synthesizing the $build build"
  tools/synth.sh "$build" >"$out/synth.log" 2>&1 || fail "synthesis failed (log $out/synth.log)"
fi
[ -s "$netlist" ] || fail "no netlist $netlist"
grep -q "^module $top(" "$netlist" || fail "$netlist defines no module $top"

# The shim in dv/tb/gls takes the name amu_top, so the netlist's top is renamed
sed "0,/^module $top(/s//module ${top}_gates(/" "$netlist" >"$out/netlist.v"

models=("$cells"/*RVT*.v "$cells/empty.v")
[ "${#models[@]}" -ge 6 ] || fail "cell models missing in $cells"
for model in "${models[@]}"; do
  [ -f "$model" ] || fail "missing $model"
done

# The build's defines and include folders, without its RTL
build_options=()
while read -r line; do
  build_options+=("$line")
done < <(sed -n 's:^[[:space:]]*\(+\(incdir\|define\)+[^[:space:]]*\).*:\1:p' "rtl/amu_$build.f")

# AMU_GLS leaves out the bench's backdoor into the RAM wrappers, which the
# netlist does not keep
common=(
  poppy sim
  "${build_options[@]}"
  +define+AMU_GLS
  "$out/netlist.v" dv/tb/gls/amu_top_gls.sv
  "${models[@]}"
  -f dv/models/macros.f
  -nospecify
  --timescale 1ns/1ps
  --threads "$threads" --build-threads "$threads"
)

# A test passes only on exit 0 with a line TEST PASSED, within the time-out
run_test() {
  local name=$1
  shift
  local log=$out/$name.log
  local status_file=$out/$name.status
  local command=("$@" --status "$status_file" --status-ended)
  local start code wall cpu finish
  echo "${command[*]}" >"$log"
  rm -f "$status_file"
  start=$(date +%s)
  code=0
  /usr/bin/time -f "%U %S" -o "$out/$name.time" timeout "$timeout" "${command[@]}" >>"$log" 2>&1 ||
    code=$?
  wall=$(($(date +%s) - start))
  cpu=$(tail -n 1 "$out/$name.time" | awk '{printf "%.0f", $1 + $2}')
  if [ "$code" -eq 124 ]; then
    echo "FAIL $name (time-out after $timeout s, log $log)"
    return 1
  fi
  if [ "$code" -ne 0 ] || ! grep -q '^[[:space:]]*TEST PASSED[[:space:]]*$' "$log"; then
    echo "FAIL $name (exit $code, $wall s, $cpu s CPU, log $log)"
    grep -m 10 -E 'ERROR|error' "$log" || true
    return 1
  fi
  echo "PASS $name ($wall s, $cpu s CPU)"
  grep -E '^(frames checked|unknown before reset|cycles )' "$log" | sed 's/^/  /' || true

  # The status file gives the end in ps, and the benches clock every 4 ns
  finish=$(sed -n 's/^finish \([0-9]*\)$/\1/p' "$status_file" 2>/dev/null || true)
  [ -z "$finish" ] || echo "  simulated $((finish / 1000)) ns, $((finish / 4000)) clocks"
}

# TOP-LEVEL TEST
# The gate-level list must be the top bench's own less its bound checkers
if ! diff <(grep -v '^dv/checkers/' dv/tb/top/bench.f | sort) <(sort dv/tb/gls/bench.f) >/dev/null; then
  fail "dv/tb/gls/bench.f differs from dv/tb/top/bench.f without dv/checkers/"
fi

# The smoke line of the top bench, with its seed and plusargs
read -r _ _ seed bench_top plusargs < <(awk '$1 == "smoke"' dv/tb/top/tests) ||
  fail "no smoke line in dv/tb/top/tests"
# The CI marking is for the runner, not the simulator
plusargs=$(printf '%s\n' $plusargs | grep -v -E '^ci(=[a-z]+)?$' | tr '\n' ' ')
status=0
run_test gls_smoke "${common[@]}" dv/common/amu_dpi_pkg.sv -f dv/tb/gls/bench.f dv/common/amu_dpi.c \
  -sv_lib "$zlib" --top "$bench_top" --seed "$seed" $plusargs || status=1

# X START
run_test gls_xstart "${common[@]}" dv/tb/gls/tb_gls_xstart.sv --top tb_gls_xstart --seed 1 || status=1

exit $status
