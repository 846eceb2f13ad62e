#!/usr/bin/env bash
# Layout of one run of syn/pnr/runs, ASAP7, with its checks.
# Usage: tools/pnr.sh RUN [recheck]   (from the repository root)
set -euo pipefail

run=${1:?run}
mode=${2:-all}
run_list=syn/pnr/runs
config=$PWD/syn/pnr/config.mk
sdc=syn/pnr/amu_pnr.sdc
cores=${PNR_CORES:-2}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
platform=$flow_home/platforms/asap7
lib_dir=$platform/lib/NLDM
out=$PWD/build/pnr/$run
results=$out/results/asap7/$run/base

fail() {
  echo "pnr $run: $*" >&2
  exit 1
}

synthesize() {
  local lefs model
  # shellcheck source=tools/asap7_libs.sh
  . tools/asap7_libs.sh
  lefs=("$platform/lef/asap7_tech_1x_201209.lef" "$platform/lef/asap7sc7p5t_28_R_1x_220121a.lef")
  for model in "${macro_models[@]}"; do
    lefs+=("$platform/lef/$model.lef")
  done
  for model in "${lefs[@]}"; do
    [ -f "$model" ] || missing_libs+=("$model")
  done
  [ ${#missing_libs[@]} -eq 0 ] || fail "missing ${missing_libs[*]}"

  # shellcheck disable=SC2086
  if ! gatesyn tools/pnr_synth.tcl "$unit" "rtl/amu_$build.f" "$sdc" "$out/synth" "$cores" \
    "${lefs[@]}" -- "${cell_libs[@]}" -- "${macro_libs[@]}" -- $params >"$out/synth/gatesyn.log" 2>&1; then
    tail -30 "$out/synth/gatesyn.log"
    fail "synthesis failed (log $out/synth/gatesyn.log)"
  fi
  [ -s "$out/synth/netlist.v" ] || fail "no netlist from synthesis"
  if grep -E '\[SDC-00[2-7]\]' "$out/synth/gatesyn.log" >"$out/synth/sdc_notes.txt"; then
    cat "$out/synth/sdc_notes.txt" >&2
    fail "synthesis did not read the constraints in full"
  fi
}

# The netlist and constraints stand in the flow's results as its own
# synthesis would leave them, and -o keeps make from rebuilding them. The
# flow erases variables that it does not know before each step, so the
# virtual clocks are set to follow the tree by a hook after the floorplan,
# which the design keeps.
lay_out() {
  local flow_vars setting
  mkdir -p "$results"
  cp "$out/synth/netlist.v" "$results/1_2_yosys.v"
  cp "$sdc" "$results/1_2_yosys.sdc"
  flow_vars=(
    "DESIGN_CONFIG=$config"
    "DESIGN_NAME=$unit"
    "DESIGN_NICKNAME=$run"
    "WORK_HOME=$out"
    "SYNTH_NETLIST_FILES=$out/synth/netlist.v"
    "OPENROAD_EXE=$laypnr"
    "NUM_CORES=$cores"
    "POST_FLOORPLAN_TCL=$PWD/tools/pnr_follow_tree.tcl"
  )
  for setting in $settings; do
    flow_vars+=("$setting")
  done
  echo "${flow_vars[*]}" >"$out/flow_settings.txt"

  # The flow's steps leave files that later steps need, so it runs serially
  # whatever make flags the caller passes down.
  if ! MAKEFLAGS='' MAKELEVEL='' make -j1 -f "$flow_home/Makefile" "${flow_vars[@]}" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish >"$out/flow.log" 2>&1; then
    tail -30 "$out/flow.log"
    return 1
  fi
}

# Only exit 0 of the check is a proof. The stages of the synthesis guide it.
check_equivalence() {
  if [ ! -x tools/eqcheck.sh ]; then
    echo "not run: tools/eqcheck.sh missing" >"$out/equivalence.txt"
  elif EQ_STAGES=$out/synth/stages EQ_THREADS=$cores \
    tools/eqcheck.sh "$unit" "$build" "$params" "$results/6_final.v" "$out/eq" >"$out/eq.log" 2>&1; then
    echo "proved" >"$out/equivalence.txt"
  else
    echo "not proved, exit $?" >"$out/equivalence.txt"
  fi
}

main() {
  local line start flow_status
  line=$(sed -e 's/#.*//' "$run_list" | awk -v run="$run" '$1 == run')
  [ -n "$line" ] || fail "no run $run in $run_list"
  read -r _ unit build params settings <<<"$line"
  [ "$params" = "-" ] && params=""
  [ "$settings" = "-" ] && settings=""
  params=${params//,/ }
  settings=${settings//,/ }

  command -v gatesyn >/dev/null || fail "gatesyn not found"
  laypnr=$(command -v laypnr) || fail "laypnr not found"
  [ -f "rtl/amu_$build.f" ] || fail "no file list rtl/amu_$build.f"
  [ -f "$flow_home/Makefile" ] || fail "no flow in $flow_home"
  export TMPDIR=/tmp

  case $mode in
    all)
      rm -rf "$out"
      mkdir -p "$out/synth"
      echo "run $run unit $unit build $build parameters ${params:--}" >"$out/run.txt"
      start=$(date +%s)
      synthesize
      echo "$(($(date +%s) - start))" >"$out/synth_seconds.txt"
      flow_status=ok
      lay_out || flow_status="the flow failed (log $out/flow.log)"
      echo "$(($(date +%s) - start))" >"$out/layout_seconds.txt"
      ;;
    recheck)
      # Equivalence and figures again, on the layout that is there
      [ -s "$results/6_final.v" ] || fail "no routed netlist in $results"
      start=$(($(date +%s) - $(cat "$out/layout_seconds.txt")))
      flow_status=ok
      ;;
    *)
      fail "unknown mode $mode"
      ;;
  esac

  if [ "$flow_status" = ok ]; then
    check_equivalence
  else
    echo "not run: no routed netlist" >"$out/equivalence.txt"
  fi
  echo "$(($(date +%s) - start))" >"$out/run_seconds.txt"

  [ "$flow_status" = ok ] || fail "$flow_status"
  scripts/pnr_report.py --check "$out" || fail "layout checks failed"
}

# Called last, so that the whole script is read before it runs and can be
# edited while runs are under way.
main
