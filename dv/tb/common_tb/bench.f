dv/common/amu_dpi.c
dv/tb/common_tb/amu_ram_checks.sv
dv/tb/common_tb/ram_sp_harness.sv
dv/tb/common_tb/ram_1r1w_harness.sv
dv/tb/common_tb/tb_ram.sv
dv/tb/common_tb/tb_crc32.sv
dv/tb/common_tb/tb_sync.sv
