dv/checkers/amu_dbg_chk.sv
dv/checkers/amu_dbg_axi_chk.sv
dv/checkers/amu_dbg_port_chk.sv
dv/checkers/amu_dbg_spy_chk.sv
dv/checkers/amu_dbg_bind.sv
dv/tb/spy/tb_spy.sv
