[tasks]
data32
data64

[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
data32: read_slang --top amu_crc32_formal -G DATA_W=32 amu_crc32_formal.sv amu_crc32.v amu_crc32_serial.v
data64: read_slang --top amu_crc32_formal -G DATA_W=64 amu_crc32_formal.sv amu_crc32.v amu_crc32_serial.v
prep -flatten -top amu_crc32_formal
techmap
opt -fast
abc -script +strash;collapse;strash;map
opt_clean

[files]
amu_crc32_formal.sv
amu_crc32_serial.v
../../rtl/common/amu_crc32.v
