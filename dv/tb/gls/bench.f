+incdir+dv/tb/top
+incdir+dv/model
+incdir+dv/tb/common_tb
dv/model/amu_model_pkg.sv
dv/tb/top/amu_regs_pkg.sv
dv/tb/top/amu_dbg_if.sv
dv/tb/top/amu_dbg_tb_pkg.sv
dv/tb/common_tb/amu_ram_backdoor.sv
dv/tb/top/tb_dbg_models.sv
dv/tb/top/tb_top.sv
