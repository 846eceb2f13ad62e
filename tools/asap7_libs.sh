# shellcheck shell=bash
# ASAP7 RVT cells of the slow corner and the macros of dv/models/macros.f.
# Sourced from the repository root. Sets platform, lib_dir, cell_libs,
# macro_models, macro_libs, and missing_libs with every file not found.

platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
lib_dir=$platform/lib/NLDM
cell_libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
mapfile -t macro_models < <(sed -n 's:^dv/models/\(fake[a-z0-9_]*\)\.v$:\1:p' dv/models/macros.f)
macro_libs=()
for model in "${macro_models[@]}"; do
  macro_libs+=("$lib_dir/$model.lib")
done
missing_libs=()
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  [ -f "$lib" ] || missing_libs+=("$lib")
done
