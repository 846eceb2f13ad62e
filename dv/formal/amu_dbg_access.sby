[tasks]
cross crossing unbounded
cross_payload crossing unbounded
cross_outcome crossing plain
cross_held crossing unbounded
cross_settle crossing unbounded
cross_agree crossing unbounded
cross_cover crossing covers
cross_cover_late crossing covers
arb arbiter
arb_bound arbiter
sync_model model
sync_model_cover model

[options]
arbiter: timeout 600
model: timeout 600
crossing: timeout 3600
crossing: multiclock on
unbounded: mode prove
plain: mode prove
covers: mode cover
cross_cover: depth 50
cross_cover_late: depth 70
arb: mode prove
arb: depth 10
arb_bound: mode prove
arb_bound: depth 20
sync_model: mode prove
sync_model_cover: mode cover
sync_model_cover: depth 20
model: multiclock on

[engines]
unbounded: abc scorr; dc2; pdr
plain: abc pdr
covers: smtbmc yices
arbiter: smtbmc yices
sync_model: abc pdr
sync_model_cover: smtbmc yices

[script]
crossing: read_verilog -formal amu_dbg_access_step.v
model: read_verilog -formal amu_dbg_access_step.v
cross: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_cross_formal -G RATIO=2 -G CHECK=1 amu_dbg_access_cross_formal.sv amu_dbg_bridge_tck.v amu_dbg_bridge_core.v amu_dbg_cdc.v amu_sync.v amu_reset_sync.v
cross_payload: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_cross_formal -G RATIO=2 -G CHECK=2 amu_dbg_access_cross_formal.sv amu_dbg_bridge_tck.v amu_dbg_bridge_core.v amu_dbg_cdc.v amu_sync.v amu_reset_sync.v
cross_outcome: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_cross_formal -G RATIO=2 -G CHECK=4 amu_dbg_access_cross_formal.sv amu_dbg_bridge_tck.v amu_dbg_bridge_core.v amu_dbg_cdc.v amu_sync.v amu_reset_sync.v
cross_held: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_cross_formal -G RATIO=2 -G CHECK=8 amu_dbg_access_cross_formal.sv amu_dbg_bridge_tck.v amu_dbg_bridge_core.v amu_dbg_cdc.v amu_sync.v amu_reset_sync.v
cross_settle: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_cross_formal -G RATIO=2 -G CHECK=16 -G BOUNDED=1 amu_dbg_access_cross_formal.sv amu_dbg_bridge_tck.v amu_dbg_bridge_core.v amu_dbg_cdc.v amu_sync.v amu_reset_sync.v
cross_agree: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_cross_formal -G RATIO=2 -G CHECK=32 -G BOUNDED=1 amu_dbg_access_cross_formal.sv amu_dbg_bridge_tck.v amu_dbg_bridge_core.v amu_dbg_cdc.v amu_sync.v amu_reset_sync.v
cross_cover: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_cross_formal -G RATIO=2 -G CHECK=0 amu_dbg_access_cross_formal.sv amu_dbg_bridge_tck.v amu_dbg_bridge_core.v amu_dbg_cdc.v amu_sync.v amu_reset_sync.v
cross_cover_late: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_cross_formal -G RATIO=2 -G CHECK=0 -G LATE_COVERS=1 amu_dbg_access_cross_formal.sv amu_dbg_bridge_tck.v amu_dbg_bridge_core.v amu_dbg_cdc.v amu_sync.v amu_reset_sync.v
crossing: prep -flatten -top amu_dbg_access_cross_formal
crossing: cutpoint w:u_bridge_tck.access_shift_q
crossing: cutpoint w:*.resolved
arb: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_arb_formal amu_dbg_access_arb_formal.sv amu_dbg_arb.v
arb_bound: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_access_arb_formal -G BOUNDED=1 -G GRANT_WAIT=16 amu_dbg_access_arb_formal.sv amu_dbg_arb.v
arbiter: prep -flatten -top amu_dbg_access_arb_formal
model: read_slang --top amu_sync_model_formal amu_sync_model_formal.sv amu_sync.v
model: prep -flatten -top amu_sync_model_formal
model: cutpoint w:*.resolved
opt_clean

[files]
amu_dbg_access_step.v
amu_dbg_access_cross_formal.sv
amu_dbg_access_arb_formal.sv
amu_sync_model_formal.sv
../../rtl/units/amu_dbg_bridge_tck.v
../../rtl/units/amu_dbg_bridge_core.v
../../rtl/units/amu_dbg_cdc.v
../../rtl/units/amu_dbg_arb.v
amu_sync.v
amu_reset_sync.v
../../rtl/include/amu_defs.vh
../../rtl/include/amu_build_small.vh
