#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the design at the ports of MODULE.
# Usage: dv/mutants/prove.sh ID MODULE METHOD   (after run.sh has made its copy)
# Method match pairs the two flattened netlists signal by signal and proves
# the pairs that differ by bounded and inductive steps. Method induct proves a
# miter of the two at the ports by temporal induction from an all-zero start,
# which every register reaches after reset.
set -euo pipefail
cd "$(dirname "$0")/../.."
id=${1:?id}
module=${2:?module}
method=${3:?method}
folder=build/mutants/$id
[ -d "$folder/rtl" ] || { echo "prove: $folder/rtl missing, run dv/mutants/run.sh $id first"; exit 1; }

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
read_verilog $options $macros $gold
hierarchy -top $module
proc
flatten
async2sync
memory
opt_clean
rename $module gold
design -stash gold
read_verilog $options $macros $gate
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
