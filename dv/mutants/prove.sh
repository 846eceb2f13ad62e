#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the design at the ports of MODULE.
# Usage: dv/mutants/prove.sh ID MODULE   (after run.sh has made its copy)
# A miter of the two flattened modules is proved by temporal induction from
# an all-zero start, which every register reaches after reset.
set -euo pipefail
cd "$(dirname "$0")/../.."
id=${1:?id}
module=${2:?module}
folder=build/mutants/$id
[ -d "$folder/rtl" ] || { echo "prove: $folder/rtl missing, run dv/mutants/run.sh $id first"; exit 1; }

files() {
  sed -e 's://.*$::' -e '/^[[:space:]]*[-+]/d' -e '/^[[:space:]]*$/d' "$1" | tr '\n' ' '
}
gold=$(files rtl/amu_large.f)
gate=$(files "$folder/amu_large.f")
options="-sv -Irtl/include -DAMU_BUILD_LARGE"
macros=$(files dv/models/macros.f)

cat >"$folder/prove.ys" <<YS
read_verilog $options $macros $gold
hierarchy -top $module
rename $module gold
design -stash gold
read_verilog $options $macros $gate
hierarchy -top $module
rename $module gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
proc
async2sync
memory
opt_clean
miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter
hierarchy -top miter
flatten
opt
tee -o $folder/prove.txt sat -verify -tempinduct -prove trigger 0 -set-init-zero -seq 1 -maxsteps 12 miter
YS
if timeout 900 yosys -q "$folder/prove.ys" >"$folder/prove.log" 2>&1 \
  && grep -q "Induction step proven: SUCCESS" "$folder/prove.txt"; then
  echo "EQUIV    $id proved at the ports of $module ($(grep -c 'Trying induction' "$folder/prove.txt") induction lengths)"
else
  echo "UNPROVED $id at the ports of $module (log $folder/prove.log)"
  exit 1
fi
