[tasks]
ctl
ctl_large
reach

[options]
timeout 600
ctl: mode prove
ctl: depth 8
ctl_large: mode prove
ctl_large: depth 8
reach: mode cover
reach: depth 20

[engines]
smtbmc yices

[script]
~ctl_large: read_slang -D AMU_BUILD_SMALL -I . --top amu_dbg_spy_formal amu_dbg_spy_formal.sv amu_dbg_spy_ctl.v amu_dbg_axi.v
ctl_large: read_slang -D AMU_BUILD_LARGE -I . --top amu_dbg_spy_formal amu_dbg_spy_formal.sv amu_dbg_spy_ctl.v amu_dbg_axi.v
prep -flatten -top amu_dbg_spy_formal
memory_map
opt -fast

[files]
amu_dbg_spy_formal.sv
../../rtl/units/amu_dbg_spy_ctl.v
../../rtl/units/amu_dbg_axi.v
../../rtl/include/amu_defs.vh
../../rtl/include/amu_build_small.vh
../../rtl/include/amu_build_large.vh
