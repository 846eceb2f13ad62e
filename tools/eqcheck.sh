#!/usr/bin/env bash
# Equivalence of a unit's netlist (synthesized or routed) with its RTL.
# Usage: tools/eqcheck.sh UNIT BUILD "PARAM=VALUE ..." NETLIST WORK_DIR
set -euo pipefail

unit=${1:?unit}
build=${2:?build}
params=${3:-}
netlist=${4:?netlist}
work=${5:?work dir}
threads=${EQ_THREADS:-2}
budget=${EQ_BUDGET_S:-3600}
stages=${EQ_STAGES:-}
golden_x_choice=${EQ_GOLDEN_X:-auto}

fail() {
  echo "eqcheck.sh: $*" >&2
  echo "equivalence $unit $build: ERROR 0 s"
  exit 1
}

# PATHS
for tool in gatesyn eqcheck python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
case $golden_x_choice in
  auto | free) ;;
  *) fail "EQ_GOLDEN_X must be auto or free, not $golden_x_choice" ;;
esac

# Arguments are taken from the caller's folder. The RTL, the macro list and
# the unit constraints come from this repository or from EQ_RTL_ROOT.
[ -f "$netlist" ] || fail "no netlist $netlist"
netlist=$(cd "$(dirname "$netlist")" && pwd -P)/$(basename "$netlist")

# A layout run keeps its synthesis beside the flow's results, a few folders
# above the routed netlist, so the stages are looked for there first.
if [ -z "$stages" ]; then
  folder=$(dirname "$netlist")
  for _ in 1 2 3 4 5 6; do
    for candidate in "$folder/stages" "$folder/synth/stages"; do
      if [ -z "$stages" ] && [ -f "$candidate/ladder.txt" ]; then
        stages=$candidate
      fi
    done
    folder=$(dirname "$folder")
  done
fi
if [ -n "$stages" ]; then
  [ -f "$stages/ladder.txt" ] || fail "EQ_STAGES=$stages holds no ladder.txt"
  stages=$(cd "$stages" && pwd -P)
fi
mkdir -p "$work"
work=$(cd "$work" && pwd -P)
tools_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd -P)
root=${EQ_RTL_ROOT:-$tools_dir/..}
[ -d "$root/rtl" ] || fail "no rtl folder in $root"
root=$(cd "$root" && pwd -P)
cd "$root"
list=rtl/amu_$build.f
[ -f "$list" ] || fail "no file list $list"

# shellcheck source=tools/asap7_libs.sh
. "$tools_dir/asap7_libs.sh"
[ ${#missing_libs[@]} -eq 0 ] || fail "missing ${missing_libs[*]}"

# eqcheck reads its inputs from one folder below the folder it runs in, and
# refuses any path that passes a symbolic link, so everything is copied.
rm -rf "$work/in" "$work/report.json" "$work/eqcheck.log"
mkdir -p "$work/in"
export TMPDIR=${TMPDIR:-/tmp}

# STAGES
# Without the stages of the run that made the netlist, the unit is
# synthesized again with the settings of the unit synthesis, which gives the
# same netlist and so the same stages.
if [ -z "$stages" ]; then
  synth=$work/synth
  rm -rf "$synth"
  mkdir -p "$synth"
  # shellcheck disable=SC2086
  SYNTH_STAGES=$synth/stages gatesyn "$tools_dir/synth_unit.tcl" "$unit" "$list" syn/amu_unit.sdc \
    "$synth" "$threads" \
    "${cell_libs[@]}" -- "${macro_libs[@]}" -- $params >"$synth/gatesyn.log" 2>&1 ||
    fail "synthesis of the stages failed (log $synth/gatesyn.log)"
  [ -f "$synth/stages/ladder.txt" ] || fail "synthesis wrote no stages to $synth/stages"
  stages=$synth/stages
fi
echo "stages $stages"
cp -r "$stages" "$work/in/stages"

# REFERENCE
# The macros are read from their Liberty files only, so they stay boxes and
# are compared at their pins.
ref_options=(--top "$unit" -o "$work/in/ref.v" --findings "$work/in/findings.txt" --threads "$threads")
for lib in "${macro_libs[@]}"; do
  ref_options+=(--lib "$lib")
done
for param in $params; do
  ref_options+=(-G "$param")
done
gatesyn ref "${ref_options[@]}" -f "$list" >"$work/ref.log" 2>&1 ||
  fail "the reference was not written (log $work/ref.log)"
[ -s "$work/in/ref.v" ] && [ -f "$work/in/ref.v.boxes" ] || fail "no reference in $work/in"
if grep -q '^stop' "$work/in/findings.txt"; then
  fail "the reference was stopped: $(grep '^stop' "$work/in/findings.txt" | head -1)"
fi

# NETLIST
# Tap, filler and decap cells have no logic and no Liberty view, so they are
# taken out of a copy. Every other cell stays, buffers and clock tree included.
# Where the layout's DEF lies beside the netlist, its other cells must be
# exactly those of the netlist.
layout_def=${netlist%.v}.def
[ -f "$layout_def" ] || layout_def=""
python3 - "$netlist" "$work/in/net.v" "$layout_def" >"$work/physical.txt" <<'EOF' ||
import re
import sys
from collections import Counter

physical_cell = r"(?:TAPCELL|FILLER|DECAP)\w*"
text = open(sys.argv[1]).read()
physical = re.compile(
    rf"^[ \t]*({physical_cell})[ \t]+(?:\\\S+|\w+)[ \t]*\([^;]*\)[ \t]*;[ \t]*\n",
    re.MULTILINE)
removed = Counter(match.group(1) for match in physical.finditer(text))
text = physical.sub("", text)
open(sys.argv[2], "w").write(text)
instances = re.findall(r"^[ \t]*([A-Za-z]\w*)[ \t]+(?:\\\S+|\w+)[ \t]*\(", text, re.MULTILINE)
cells = [cell for cell in instances if cell not in ("module", "input", "output", "wire")]
print(f"netlist_cells {len(cells)}")
for cell, count in sorted(removed.items()):
    print(f"removed {count} {cell}")
print(f"removed_total {sum(removed.values())}")
if sys.argv[3]:
    layout = open(sys.argv[3]).read()
    section = re.search(r"^COMPONENTS \d+ ;(.*?)^END COMPONENTS", layout, re.MULTILINE | re.DOTALL)
    placed = re.findall(r"^\s*-\s+\S+\s+(\S+)", section.group(1), re.MULTILINE)
    logic = [cell for cell in placed if not re.fullmatch(physical_cell, cell)]
    print(f"layout_cells {len(logic)} of {len(placed)} in {sys.argv[3]}")
    if len(logic) != len(cells):
        print(f"layout and netlist differ: {len(logic)} and {len(cells)} cells", file=sys.stderr)
        sys.exit(1)
EOF
  fail "the netlist could not be copied, or it differs from its DEF"

# CLOCKS
# Every input that clocks a register of the reference, directly or through
# plain assigns, is a clock of the job.
mapfile -t clocks < <(python3 - "$work/in/ref.v" <<'EOF'
import re
import sys

text = open(sys.argv[1]).read()
name = r"(\\\S+ |[A-Za-z_][\w$]*)"
inputs = {found.strip() for found in
          re.findall(rf"^\s*input\s+(?:wire\s+)?{name}\s*;", text, re.MULTILINE)}
assigns = {left.strip(): right.strip() for left, right in
           re.findall(rf"^\s*assign\s+{name}\s*=\s*{name}\s*;", text, re.MULTILINE)}
clocks = set()
for net in re.findall(rf"\.CLK\(\s*{name}\s*\)", text):
    net = net.strip()
    seen = set()
    while net in assigns and net not in seen:
        seen.add(net)
        net = assigns[net]
    clocks.add(net if net in inputs else "!" + net)
print("\n".join(sorted(clocks)))
EOF
)
[ "${#clocks[@]}" -gt 0 ] || fail "no clock found in the reference"
for clock in "${clocks[@]}"; do
  [ "${clock#!}" = "$clock" ] || fail "a register clock of $unit comes from no input (${clock#!})"
done

# JOB
write_job() {
  local golden_x=$1
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    printf "liberty_files: ["
    printf "'%s', " "${cell_libs[@]}" "${macro_libs[@]}" | sed 's/, $//'
    echo "]"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    printf "clock: ["
    printf "'%s', " "${clocks[@]}" | sed 's/, $//'
    echo "]"
    # Several clocks: the guard against pulses and crossings can't be kept,
    # so glitches and clock crossings are not checked.
    if [ "${#clocks[@]}" -gt 1 ]; then
      echo "control_rule: off"
    fi
    echo "hints: ['in/stages']"
    echo "threads: $threads"
    echo "budget_wall_s: $budget"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
  } >"$work/job.yaml"
}

run_check() {
  write_job "$1"
  local status=0
  (cd "$work" && eqcheck --config job.yaml >eqcheck.out 2>&1) || status=$?
  return "$status"
}

# CHECK
# Where the findings name an x of the RTL (a case without default, a read past
# the end of an array, an undriven net), synthesis may have given it any value,
# so such an x is a free choice (dont_care). Elsewhere the netlist has to agree
# for every value an x could hold (free). EQ_GOLDEN_X=free asks for free in
# any case, which is the stronger claim, so it can fail but never pass wrongly.
golden_x=free
if [ "$golden_x_choice" = auto ] && grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then
  golden_x=dont_care
fi
start=$(date +%s)
status=0
run_check "$golden_x" || status=$?
seconds=$(($(date +%s) - start))

# VERDICT
case $status in
  0) verdict=PROVED ;;
  1) verdict=FAILED ;;
  2) verdict=UNDECIDED ;;
  *) verdict=ERROR ;;
esac
if [ "$verdict" = PROVED ] && ! grep -q '"verdict": *"EQUIVALENT"' "$work/report.json" 2>/dev/null; then
  verdict=ERROR
fi
# What was compared, from the report
python3 - "$work" "$golden_x" "${clocks[@]}" >"$work/summary.txt" <<'EOF' || true
import json
import sys

work, golden_x, clocks = sys.argv[1], sys.argv[2], sys.argv[3:]
report = json.load(open(f"{work}/report.json"))
counted = report.get("counted", {})
stores = counted.get("stores", ["?", "?"])
print(f"eqcheck verdict {report.get('verdict')} exit {report.get('exit_code')}"
      f" wall {report['resources']['wall_s']:.1f} s cpu {report['resources']['cpu_s']:.1f} s"
      f" rss {report['resources']['peak_rss_mb']} MB")
print(f"compared outputs {counted.get('outputs_compared')} macro pins {counted.get('box_pins_compared')}"
      f" registers rtl {stores[0]} netlist {stores[1]}")
print(f"clocks {' '.join(clocks)} golden_x {golden_x}"
      f" control_rule {'off' if len(clocks) > 1 else 'on'}")
for assume in report.get("assumes", []):
    print(f"assumes {assume}")
for difference in report["comparison"].get("differences", [])[:8]:
    print(f"difference {json.dumps(difference)[:300]}")
if report.get("why"):
    print(f"why {report['why']}")
EOF
cat "$work/physical.txt" "$work/summary.txt"
tail -1 "$work/eqcheck.out" | sed 's/^.*Verdict: /eqcheck: /'
echo "equivalence $unit $build: $verdict $seconds s"
[ "$verdict" = PROVED ]
