#!/usr/bin/env bash
# Unit synthesis at 400 MHz, ASAP7 slow corner (SS), RVT cells.
# Usage: tools/synth_unit.sh UNIT BUILD "PARAM=VALUE ..."   (from the repository root)
set -euo pipefail

unit=${1:?unit}
build=${2:-large}
params=${3:-}
out=build/synth/$unit/$build
[ -f "rtl/amu_$build.f" ] || { echo "synth-unit: no file list rtl/amu_$build.f" >&2; exit 1; }
mkdir -p "$out"

# shellcheck source=tools/asap7_libs.sh
. tools/asap7_libs.sh
[ ${#missing_libs[@]} -eq 0 ] || { echo "synth-unit: missing ${missing_libs[*]}" >&2; exit 1; }

export TMPDIR=${TMPDIR:-/tmp}
# shellcheck disable=SC2086
gatesyn tools/synth_unit.tcl "$unit" "rtl/amu_$build.f" syn/amu_unit.sdc "$out" "$(nproc)" \
  "${cell_libs[@]}" -- "${macro_libs[@]}" -- $params >"$out/gatesyn.log" 2>&1 || {
  tail -30 "$out/gatesyn.log"
  echo "synth-unit: synthesis of $unit failed (log $out/gatesyn.log)" >&2
  exit 1
}
for report in summary.txt results.txt worst_path.txt cells.txt netlist.v; do
  [ -s "$out/$report" ] || { echo "synth-unit: $out/$report missing" >&2; exit 1; }
done
# FLOW-040 times with an estimate of the layout, report_results with ideal clocks.
# Other notes (FLOW-045) name FLOW-040 in their text, so match the tag alone.
estimate=$(grep -m1 '\[FLOW-040\]' "$out/gatesyn.log" || true)
if [ -z "$estimate" ]; then
  echo "synth-unit: no FLOW-040 note in $out/gatesyn.log" >&2
  exit 1
fi
echo "layout_estimate ${estimate#*] }" >>"$out/summary.txt"
cat "$out/summary.txt"
