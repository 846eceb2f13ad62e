#!/usr/bin/env bash
# Whole-design synthesis at 400 MHz, ASAP7 slow corner (SS), RVT cells.
# Usage: tools/synth.sh BUILD   (from the repository root)
set -euo pipefail

build=${1:-large}
top=amu_top
sdc=syn/amu_top.sdc
clocks="clk_i jtag_tck_i"
threads=${SYNTH_THREADS:-$(nproc)}
out=build/synth/$top/$build

fail() {
  echo "synth: $*" >&2
  exit 1
}

command -v gatesyn >/dev/null || fail "gatesyn not found"
[ -f "rtl/amu_$build.f" ] || fail "no file list rtl/amu_$build.f"
[ -f "$sdc" ] || fail "no constraints $sdc"
rm -rf "$out"
mkdir -p "$out"

# shellcheck source=tools/asap7_libs.sh
. tools/asap7_libs.sh
[ ${#missing_libs[@]} -eq 0 ] || fail "missing ${missing_libs[*]}"

# SYNTHESIS
export TMPDIR=/tmp
start=$(date +%s)
if ! gatesyn tools/synth.tcl "$top" "rtl/amu_$build.f" "$sdc" "$out" "$threads" "$clocks" \
  "${cell_libs[@]}" -- "${macro_libs[@]}" >"$out/gatesyn.log" 2>&1; then
  tail -30 "$out/gatesyn.log"
  fail "synthesis of $top failed (log $out/gatesyn.log)"
fi
elapsed=$(($(date +%s) - start))

for report in figures.txt units.txt results.txt estimate.txt worst_endpoints.txt worst_paths.txt cells.txt netlist.v; do
  [ -s "$out/$report" ] || fail "$out/$report missing"
done

# A constraint that was dropped leaves paths untimed
if grep -E '\[SDC-00[2-7]\]' "$out/gatesyn.log" >"$out/sdc_notes.txt"; then
  cat "$out/sdc_notes.txt" >&2
  fail "the constraints were not read in full (log $out/gatesyn.log)"
fi

# SUMMARY
estimate=$(grep -m1 '\[FLOW-040\]' "$out/gatesyn.log" || true)
[ -n "$estimate" ] || fail "no FLOW-040 note in $out/gatesyn.log"
reach=$(grep -m1 '\[FLOW-042\]' "$out/gatesyn.log" || true)
latest=$(grep -m1 '\[FLOW-046\]' "$out/gatesyn.log" || true)

summary=$out/summary.txt
{
  echo "design $top"
  echo "build $build"
  echo "constraints $sdc"
  echo "revision $(git rev-parse --short HEAD)$(git diff --quiet HEAD -- rtl syn || echo ' with changes')"
  grep -E '^(cells|registers) ' "$out/figures.txt"
  for clock in $clocks; do
    report=$out/clock.$clock.txt
    [ -s "$report" ] || fail "$report missing"
    if grep -q '^no path is found' "$report"; then
      echo "clock $clock worst_setup_slack_ps none (no path is timed on this clock)"
    else
      slack=$(sed -nE '0,/^Endpoint /s/^Endpoint (.*), slack (-?[0-9.]+).*/\2 at \1/p' "$report")
      [ -n "$slack" ] || fail "no slack for $clock in $report"
      echo "clock $clock worst_setup_slack_ps $slack"
    fi
  done
  echo "hold not timed by synthesis"
  echo "layout_estimate ${estimate#*] }"
  [ -z "$reach" ] || echo "clock_out_of_reach ${reach#*] }"
  [ -z "$latest" ] || echo "layout_estimate_path ${latest#*] }"
  echo "cpu_wall_s $elapsed"
  echo "units (instance, register input bits, worst setup slack in ps)"
  sed 's/^/  /' "$out/units.txt"
  echo "worst_endpoints"
  grep -m 20 '^Endpoint ' "$out/worst_endpoints.txt" || fail "no endpoints in $out/worst_endpoints.txt"
} >"$summary"
cat "$summary"

# A missed clock fails the target, after the summary is shown
while read -r _ clock _ slack _; do
  case $slack in
    none) ;;
    -*) fail "clock $clock is missed, worst setup slack $slack ps" ;;
  esac
done < <(grep '^clock ' "$summary")
