+incdir+dv/model
dv/model/amu_model_pkg.sv
dv/checkers/amu_sum_chk.sv
dv/checkers/amu_sum_bind.sv
dv/tb/sum/tb_sum.sv
