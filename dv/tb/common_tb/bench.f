dv/common/amu_dpi.c
dv/tb/common_tb/amu_ram_checks.sv
dv/tb/common_tb/ram_sp_harness.sv
dv/tb/common_tb/ram_1r1w_harness.sv
dv/tb/common_tb/tb_ram.sv
dv/formal/amu_crc32_serial.v
dv/tb/common_tb/crc32_serial_chk.sv
dv/tb/common_tb/tb_crc32.sv
dv/tb/common_tb/tb_sync.sv
