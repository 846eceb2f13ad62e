+incdir+dv/tb/lnk
dv/common/amu_dpi.c
dv/checkers/amu_lnk_chk.sv
dv/checkers/amu_lnk_bind.sv
dv/checkers/amu_cfg_port_chk.sv
dv/checkers/amu_cfg_port_bind.sv
dv/tb/lnk/lnk_regs_dpi.c
dv/tb/lnk/tb_lnk.sv
