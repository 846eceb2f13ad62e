#!/usr/bin/env bash
# Synthesis lint (gatesyn lint) of the three builds, macro models trusted.
# Usage: tools/elab.sh "SHAPES"   (from the repository root)
set -euo pipefail

shapes=${1:-}
builds=(large small layout)
failures=0
out=build/elab
mkdir -p $out

if ! command -v gatesyn >/dev/null; then
  echo "elab: gatesyn not found"
  exit 1
fi

ours=()
while read -r model; do
  [ -n "$model" ] && ours+=(--ours "$model")
done < <(sed -e 's://.*$::' -e '/^[[:space:]]*$/d' dv/models/macros.f)

list_files() {
  sed -e 's://.*$::' -e '/^[[:space:]]*[-+]/d' -e '/^[[:space:]]*$/d' "$1"
}

list_tops() {
  local files
  files=$(list_files "$1")
  if grep -qE '^[[:space:]]*module[[:space:]]+amu_top\b' $files /dev/null; then
    echo amu_top
  else
    sed -nE 's/^[[:space:]]*module[[:space:]]+([A-Za-z_][A-Za-z0-9_$]*).*/\1/p' $files
  fi
}

elab() {
  local build=$1 top=$2 label=$3
  shift 3
  local log=$out/$build.$label.log
  if gatesyn lint --top "$top" --rules chip --no-latches "${ours[@]}" "$@" \
    -f "rtl/amu_$build.f" >"$log" 2>&1; then
    echo "ok     gatesyn lint $build $label"
  else
    echo "FAIL   gatesyn lint $build $label (log $log)"
    grep -E '^(Error|Warning)' "$log" | head -20
    failures=$((failures + 1))
  fi
}

for build in "${builds[@]}"; do
  tops=$(list_tops "rtl/amu_$build.f")
  if [ -z "$tops" ]; then
    echo "FAIL   rtl/amu_$build.f holds no module"
    failures=$((failures + 1))
  fi
  for top in $tops; do
    elab "$build" "$top" "$top"
  done
  for shape in $shapes; do
    IFS=: read -r top depth width <<<"$shape"
    elab "$build" "$top" "$top.${depth}x$width" -G "DEPTH=$depth" -G "WIDTH=$width"
  done
done

if [ $failures -gt 0 ]; then
  echo "elab: $failures checks failed"
  exit 1
fi
echo "elab: all checks passed"
