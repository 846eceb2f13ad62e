+incdir+dv/tb/top
dv/model/amu_model_pkg.sv
dv/tb/top/amu_regs_dpi.c
dv/tb/top/tb_top.sv
