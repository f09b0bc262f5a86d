+incdir+dv/tb
dv/tb/tb_core.sv
dv/tb/tb_offline.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_ref.sv
dv/tb/tb_cov.sv
dv/tb/tb_top.sv
