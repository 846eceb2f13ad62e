#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the design at the ports of MODULE.
# Usage: dv/mutants/prove.sh ID MODULE METHOD[:BUILD,...]   (after run.sh has made its copy)
# Method match pairs the two flattened netlists signal by signal and proves
# the pairs that differ by bounded and inductive steps. Method induct proves a
# miter of the two at the ports by temporal induction from an all-zero start,
# which every register reaches after reset. Method crossing, for the bridge's
# core side, runs the copy in lockstep with the design inside the crossing
# harness of dv/formal and proves that their outputs never differ. Method
# elaborated elaborates MODULE from the design and from the copy in each
# named build and compares the two netlists as text. Method scorr proves a
# miter of the two at the ports in the one named build with abc, by signal
# correspondence and then pdr.
# Methods match and induct run on the large build, crossing on the small.
set -euo pipefail
cd "$(dirname "$0")/../.."
id=${1:?id}
module=${2:?module}
method=${3:?method}
builds=
if [[ $method == *:* ]]; then
  builds=${method#*:}
  builds=${builds//,/ }
  method=${method%%:*}
fi
folder=build/mutants/$id
[ -d "$folder/rtl" ] || { echo "prove: $folder/rtl missing, run dv/mutants/run.sh $id first"; exit 1; }

# The copy's file list of a build, made here for the layout build, which
# run.sh does not list.
copy_list() {
  local build=$1
  [ -f "rtl/amu_$build.f" ] || { echo "prove: no build $build"; return 1; }
  sed -E "s#^(\+incdir\+)?rtl/#\1$folder/rtl/#" "rtl/amu_$build.f" >"$folder/amu_$build.f"
}

# ELABORATED
# read_slang inlines the submodules of MODULE by default. Only the source
# attributes are dropped, because they hold the copy's path.
if [ "$method" = elaborated ]; then
  [ -n "$builds" ] || { echo "prove: method elaborated needs builds, as elaborated:large,small"; exit 1; }
  run=$folder/elaborated
  rm -rf "$run"
  mkdir -p "$run"
  same=()
  for build in $builds; do
    copy_list "$build"
    for side in design copy; do
      list=rtl/amu_$build.f
      [ $side = copy ] && list=$folder/amu_$build.f
      if ! yosys -q -l "$run/$build-$side.log" -p "read_slang -f $list -f dv/models/macros.f --top $module
hierarchy -check -top $module
proc
opt_clean
setattr -unset src
setattr -mod -unset src
write_rtlil $run/$build-$side.il" >/dev/null 2>&1 \
        || ! grep -q -x -F "module \\$module" "$run/$build-$side.il"; then
        echo "UNPROVED $id, $module does not elaborate from the $side in the $build build (log $run/$build-$side.log)"
        exit 1
      fi
    done
    if ! cmp -s "$run/$build-design.il" "$run/$build-copy.il"; then
      echo "UNPROVED $id, $module elaborates differently in the $build build ($run/$build-*.il)"
      exit 1
    fi
    same+=("$build")
  done
  echo "EQUIV    $id elaborates as the design in the ${same[*]} builds at $module (elaborated)"
  exit 0
fi

# SCORR
# Both copies start from the all-zero state, with reset and every other port
# free, and undefined bits are tied low in both alike. The miter output
# rises where any output differs. abc first merges the signals that it
# proves equal in every reachable state, by induction over candidate classes
# from that start (scorr). The output is proved low if it is then constant,
# or else by pdr on what is left.
if [ "$method" = scorr ]; then
  [ "$(wc -w <<<"$builds")" = 1 ] || { echo "prove: method scorr needs one build, as scorr:layout"; exit 1; }
  build=$builds
  copy_list "$build"
  run=$folder/scorr
  rm -rf "$run"
  mkdir -p "$run"
  for side in design copy; do
    list=rtl/amu_$build.f
    name=gold
    if [ $side = copy ]; then
      list=$folder/amu_$build.f
      name=gate
    fi
    cat >>"$run/miter.ys" <<YS
read_slang -f $list -f dv/models/macros.f --top $module
hierarchy -check -top $module
proc
flatten
async2sync
memory
opt_clean
setundef -undriven -zero
setundef -zero
rename $module $name
design -stash $name
YS
  done
  cat >>"$run/miter.ys" <<YS
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
hierarchy -top miter
opt
setundef -init -zero
techmap
setundef -zero
dffunmap
opt_clean
aigmap
write_aiger -zinit $run/miter.aig
YS
  if ! yosys -q -l "$run/miter.log" "$run/miter.ys" >/dev/null 2>&1; then
    echo "UNPROVED $id, no miter of $module in the $build build (log $run/miter.log)"
    exit 1
  fi
  TMPDIR=/tmp timeout 1800 yosys-abc -c "read_aiger $run/miter.aig; strash; scorr; print_stats; write_aiger $run/reduced.aig" \
    >"$folder/prove.log" 2>&1 || true
  latches=$(head -n 1 "$run/reduced.aig" 2>/dev/null | cut -d' ' -f4)
  if [ "$latches" = 0 ]; then
    TMPDIR=/tmp timeout 600 yosys-abc -c "read_aiger $run/reduced.aig; strash; iprove" >>"$folder/prove.log" 2>&1 || true
    success="^UNSATISFIABLE"
  elif [ -n "$latches" ]; then
    TMPDIR=/tmp timeout 1800 yosys-abc -c "read_aiger $run/reduced.aig; strash; pdr" >>"$folder/prove.log" 2>&1 || true
    success="^Property proved"
  fi
  if [ -n "$latches" ] && grep -q "$success" "$folder/prove.log"; then
    echo "EQUIV    $id proved at the ports of $module in the $build build (scorr)"
  else
    echo "UNPROVED $id at the ports of $module in the $build build (log $folder/prove.log)"
    exit 1
  fi
  exit 0
fi

# CROSSING
# The bridge's core side is only ever driven through the crossing, so a
# mutant of it is compared there: the copy runs in lockstep with the
# design's own core side inside the crossing harness, on the synchronizer
# model of dv/formal.
if [ "$method" = crossing ]; then
  [ "$module" = amu_dbg_bridge_core ] || { echo "prove: method crossing takes amu_dbg_bridge_core only"; exit 1; }
  [ -z "$builds" ] || { echo "prove: method crossing runs on the small build only"; exit 1; }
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

[ -z "$builds" ] || [ "$builds" = large ] || { echo "prove: method $method runs on the large build only"; exit 1; }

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
