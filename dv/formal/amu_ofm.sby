[tasks]
queue

[options]
timeout 600
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -D AMU_BUILD_SMALL -I . --top amu_ofm_formal amu_ofm_formal.sv amu_ofm.v amu_crc32.v
prep -flatten -top amu_ofm_formal
cutpoint w:u_dut.crc_now
memory_map
opt -fast

[files]
amu_ofm_formal.sv
../../rtl/units/amu_ofm.v
../../rtl/common/amu_crc32.v
../../rtl/include/amu_defs.vh
../../rtl/include/amu_build_small.vh
