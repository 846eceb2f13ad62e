dv/tb/lrj/lrj_ref_pkg.sv
dv/tb/lrj/tb_lrj.sv
