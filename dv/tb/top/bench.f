dv/checkers/amu_cal_chk.sv
dv/checkers/amu_cal_bind.sv
dv/checkers/amu_cfg_chk.sv
dv/checkers/amu_cfg_bind.sv
dv/checkers/amu_cover_cfg.sv
dv/checkers/amu_cover_ecc.sv
dv/checkers/amu_cover_bind.sv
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
dv/checkers/amu_tau_chk.sv
dv/checkers/amu_tau_bind.sv
dv/checkers/amu_lrj_chk.sv
dv/checkers/amu_lrj_bind.sv
dv/checkers/amu_dbg_access_chk.sv
dv/checkers/amu_dbg_access_bind.sv
dv/checkers/amu_dbg_chk.sv
dv/checkers/amu_dbg_axi_chk.sv
dv/checkers/amu_dbg_port_chk.sv
dv/checkers/amu_dbg_spy_chk.sv
dv/checkers/amu_dbg_bind.sv
dv/checkers/amu_cfg_port_chk.sv
dv/checkers/amu_cfg_port_bind.sv
dv/checkers/amu_ecc_ram_chk.sv
dv/checkers/amu_ecc_ram_bind.sv
+incdir+dv/tb/top
+incdir+dv/model
+incdir+dv/tb/common_tb
dv/model/amu_model_pkg.sv
dv/tb/top/amu_regs_pkg.sv
dv/tb/top/amu_dbg_if.sv
dv/tb/top/amu_dbg_tb_pkg.sv
dv/checkers/amu_table_mon.sv
dv/checkers/amu_table_mon_bind.sv
dv/tb/common_tb/amu_ram_backdoor.sv
dv/tb/top/tb_dbg_models.sv
dv/tb/top/tb_top.sv
