dv/tb/top/amu_regs_pkg.sv
dv/tb/regs/amu_regs_dpi.c
dv/tb/regs/tb_regs.sv
