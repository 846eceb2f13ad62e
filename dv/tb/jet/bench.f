dv/checkers/amu_jet_chk.sv
dv/checkers/amu_jet_bind.sv
dv/tb/jet/jet_ref_pkg.sv
dv/tb/jet/tb_jet.sv
