dv/checkers/amu_cal_chk.sv
dv/checkers/amu_cal_bind.sv
dv/checkers/amu_cfg_chk.sv
dv/checkers/amu_cfg_bind.sv
dv/checkers/amu_eg_chk.sv
dv/checkers/amu_eg_bind.sv
dv/checkers/amu_jet_chk.sv
dv/checkers/amu_jet_bind.sv
dv/checkers/amu_lbf_chk.sv
dv/checkers/amu_lbf_bind.sv
dv/checkers/amu_lnk_chk.sv
dv/checkers/amu_lnk_bind.sv
dv/checkers/amu_ofm_chk.sv
dv/checkers/amu_ofm_bind.sv
dv/checkers/amu_pus_chk.sv
dv/checkers/amu_pus_bind.sv
dv/checkers/amu_srt_chk.sv
dv/checkers/amu_srt_bind.sv
dv/checkers/amu_sum_chk.sv
dv/checkers/amu_sum_bind.sv
+incdir+dv/tb/top
dv/model/amu_model_pkg.sv
dv/tb/top/amu_regs_dpi.c
dv/tb/top/tb_top.sv
