+incdir+dv/bist
dv/bist/tb_bist_core.sv
dv/bist/tb_bist_offline.sv
dv/bist/tb_bist_mem.sv
dv/bist/tb_bist_ref.sv
dv/bist/tb_bist_top.sv
