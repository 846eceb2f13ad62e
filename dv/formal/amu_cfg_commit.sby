[tasks]
wrap
zero

[options]
timeout 600
mode prove
depth 8

[engines]
smtbmc yices

[script]
wrap: read_slang -D AMU_BUILD_SMALL -I . --top amu_cfg_commit_formal -G NUMBER_BASE=32'hFFFFFFF0 amu_cfg_commit_formal.sv amu_cfg_commit.v amu_crc32.v
zero: read_slang -D AMU_BUILD_SMALL -I . --top amu_cfg_commit_formal -G NUMBER_BASE=0 amu_cfg_commit_formal.sv amu_cfg_commit.v amu_crc32.v
prep -flatten -top amu_cfg_commit_formal
cutpoint w:u_dut.crc_bad
opt_clean

[files]
amu_cfg_commit_formal.sv
../../rtl/units/amu_cfg_commit.v
../../rtl/common/amu_crc32.v
../../rtl/include/amu_defs.vh
../../rtl/include/amu_build_small.vh
