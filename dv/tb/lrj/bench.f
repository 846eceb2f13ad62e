dv/checkers/amu_lrj_chk.sv
dv/checkers/amu_lrj_bind.sv
dv/tb/lrj/lrj_ref_pkg.sv
dv/tb/lrj/tb_lrj.sv
