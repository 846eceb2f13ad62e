dv/common/amu_dpi.c
+incdir+dv/model
dv/model/amu_model_pkg.sv
dv/tb/model/tb_model.sv
