dv/checkers/amu_srt_chk.sv
dv/checkers/amu_srt_bind.sv
dv/tb/srt/srt_env.sv
dv/tb/srt/tb_srt.sv
