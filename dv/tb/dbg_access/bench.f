+incdir+dv/tb/top
+incdir+dv/tb/dbg_access
dv/tb/top/amu_regs_pkg.sv
dv/tb/top/amu_dbg_if.sv
dv/tb/top/amu_dbg_tb_pkg.sv
dv/checkers/amu_dbg_access_chk.sv
dv/checkers/amu_dbg_access_bind.sv
dv/tb/dbg_access/tb_dbg_access.sv
