#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the design at the ports of MODULE.
# Usage: dv/mutants/prove.sh ID MODULE METHOD   (after run.sh has made its copy)
# Method match pairs the two flattened netlists signal by signal and proves
# the pairs that differ by bounded and inductive steps. Method induct proves a
# miter of the two at the ports by temporal induction from an all-zero start,
# which every register reaches after reset. Method crossing, for the bridge's
# core side, runs the copy in lockstep with the design inside the crossing
# harness of dv/formal and proves that their outputs never differ.
set -euo pipefail
cd "$(dirname "$0")/../.."
id=${1:?id}
module=${2:?module}
method=${3:?method}
folder=build/mutants/$id
[ -d "$folder/rtl" ] || { echo "prove: $folder/rtl missing, run dv/mutants/run.sh $id first"; exit 1; }

# CROSSING
# The bridge's core side is only ever driven through the crossing, so a
# mutant of it is compared there: the copy runs in lockstep with the
# design's own core side inside the crossing harness, on the synchronizer
# model of dv/formal.
if [ "$method" = crossing ]; then
  [ "$module" = amu_dbg_bridge_core ] || { echo "prove: method crossing takes amu_dbg_bridge_core only"; exit 1; }
  run=$folder/crossing
  rm -rf "$run"
  mkdir -p "$run"
  sed 's/^module amu_dbg_bridge_core\b/module amu_dbg_bridge_core_twin/' \
    "$folder/rtl/units/amu_dbg_bridge_core.v" >"$run/amu_dbg_bridge_core_twin.v"
  grep -q '^module amu_dbg_bridge_core_twin' "$run/amu_dbg_bridge_core_twin.v" \
    || { echo "prove: no module amu_dbg_bridge_core in the copy"; exit 1; }
  here=$PWD
  cat >"$run/twin.sby" <<SBY
[options]
mode prove
multiclock on
timeout 3600

[engines]
abc pdr

[script]
read_verilog -formal amu_dbg_access_step.v
read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_cross_formal -G RATIO=2 -G CHECK=0 -G TWIN=1 amu_dbg_access_cross_formal.sv amu_dbg_bridge_tck.v amu_dbg_bridge_core.v amu_dbg_bridge_core_twin.v amu_dbg_cdc.v amu_sync.v amu_reset_sync.v
prep -flatten -top amu_dbg_access_cross_formal
cutpoint w:u_bridge_tck.access_shift_q
cutpoint w:*.resolved

[files]
$here/dv/formal/amu_dbg_access_step.v
$here/dv/formal/amu_dbg_access_cross_formal.sv
$here/dv/formal/amu_sync.v
$here/dv/formal/amu_reset_sync.v
$here/rtl/units/amu_dbg_bridge_tck.v
$here/rtl/units/amu_dbg_bridge_core.v
$here/rtl/units/amu_dbg_cdc.v
$here/rtl/include/amu_defs.vh
$here/rtl/include/amu_build_small.vh
$here/$run/amu_dbg_bridge_core_twin.v
SBY
  if (cd "$run" && TMPDIR=/tmp sby -f twin.sby) >"$folder/prove.log" 2>&1 \
    && grep -q 'DONE (PASS, rc=0)' "$folder/prove.log"; then
    echo "EQUIV    $id proved in the crossing harness against $module (crossing)"
  else
    echo "UNPROVED $id in the crossing harness (log $folder/prove.log)"
    exit 1
  fi
  exit 0
fi

files() {
  sed -e 's://.*$::' -e '/^[[:space:]]*[-+]/d' -e '/^[[:space:]]*$/d' "$1" | tr '\n' ' '
}
gold=$(files rtl/amu_large.f)
gate=$(files "$folder/amu_large.f")
options="-sv -Irtl/include -DAMU_BUILD_LARGE"
macros=$(files dv/models/macros.f)

case $method in
  match)
    proof="opt -purge
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_induct -seq 4
tee -o $folder/prove.txt equiv_status -assert"
    success="Equivalence successfully proven"
    ;;
  induct)
    proof="miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter
hierarchy -top miter
opt
tee -o $folder/prove.txt sat -verify -tempinduct -prove trigger 0 -set-init-zero -seq 1 -maxsteps 12 miter"
    success="Induction step proven: SUCCESS"
    ;;
  *)
    echo "prove: unknown method $method"
    exit 1
    ;;
esac

cat >"$folder/prove.ys" <<YS
read_verilog -defer $options $macros $gold
hierarchy -top $module
proc
flatten
async2sync
memory
opt_clean
rename $module gold
design -stash gold
read_verilog -defer $options $macros $gate
hierarchy -top $module
proc
flatten
async2sync
memory
opt_clean
rename $module gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
$proof
YS
if timeout 900 yosys -q "$folder/prove.ys" >"$folder/prove.log" 2>&1 \
  && grep -q "$success" "$folder/prove.txt"; then
  echo "EQUIV    $id proved at the ports of $module ($method)"
else
  echo "UNPROVED $id at the ports of $module (log $folder/prove.log)"
  exit 1
fi
