dv/common/amu_dpi.c
dv/checkers/amu_cfg_chk.sv
dv/checkers/amu_cfg_bind.sv
dv/checkers/amu_cover_cfg.sv
dv/checkers/amu_cover_ecc.sv
dv/checkers/amu_cover_bind.sv
dv/tb/cfg/cfg_regs_dpi.c
dv/tb/cfg/tb_cfg.sv
