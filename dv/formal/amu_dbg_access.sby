[tasks]
cross crossing
cross_bound crossing
cross_cover crossing
arb arbiter
arb_bound arbiter

[options]
timeout 600
crossing: multiclock on
cross: mode bmc
cross: depth 48
cross_bound: mode bmc
cross_bound: depth 48
cross_cover: mode cover
cross_cover: depth 90
arb: mode prove
arb: depth 10
arb_bound: mode prove
arb_bound: depth 20

[engines]
smtbmc yices

[script]
crossing: read_verilog -formal amu_dbg_access_step.v
cross: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_cross_formal -G RATIO=2 amu_dbg_access_cross_formal.sv amu_dbg_bridge_tck.v amu_dbg_bridge_core.v amu_dbg_cdc.v amu_sync.v amu_reset_sync.v
cross_cover: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_cross_formal -G RATIO=2 amu_dbg_access_cross_formal.sv amu_dbg_bridge_tck.v amu_dbg_bridge_core.v amu_dbg_cdc.v amu_sync.v amu_reset_sync.v
cross_bound: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_cross_formal -G RATIO=2 -G BOUNDED=1 amu_dbg_access_cross_formal.sv amu_dbg_bridge_tck.v amu_dbg_bridge_core.v amu_dbg_cdc.v amu_sync.v amu_reset_sync.v
crossing: prep -flatten -top amu_dbg_access_cross_formal
crossing: cutpoint w:u_bridge_tck.access_shift_q
arb: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_arb_formal amu_dbg_access_arb_formal.sv amu_dbg_arb.v
arb_bound: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_arb_formal -G BOUNDED=1 -G GRANT_WAIT=16 amu_dbg_access_arb_formal.sv amu_dbg_arb.v
arbiter: prep -flatten -top amu_dbg_access_arb_formal
opt_clean

[files]
amu_dbg_access_step.v
amu_dbg_access_cross_formal.sv
amu_dbg_access_arb_formal.sv
../../rtl/units/amu_dbg_bridge_tck.v
../../rtl/units/amu_dbg_bridge_core.v
../../rtl/units/amu_dbg_cdc.v
../../rtl/units/amu_dbg_arb.v
../../rtl/common/amu_sync.v
../../rtl/common/amu_reset_sync.v
../../rtl/include/amu_defs.vh
../../rtl/include/amu_build_small.vh
