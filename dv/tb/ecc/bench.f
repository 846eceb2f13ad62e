+incdir+dv/tb/ecc
dv/tb/ecc/ecc_ref_pkg.sv
dv/checkers/amu_ecc_ram_port_chk.sv
dv/checkers/amu_ecc_ram_port_bind.sv
dv/tb/common_tb/amu_ram_backdoor.sv
dv/tb/ecc/ecc_codec_harness.sv
dv/tb/ecc/tb_ecc_codec.sv
dv/tb/ecc/ecc_ram_harness.sv
dv/tb/ecc/tb_ecc_ram.sv
