+incdir+dv/tb
+incdir+dv/bist
+incdir+dv/cluster
dv/tb/tb_core.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_ref.sv
dv/bist/tb_bist_core.sv
dv/bist/tb_bist_mem.sv
dv/bist/tb_bist_ref.sv
dv/cluster/tb_cluster_apb.sv
dv/cluster/tb_cluster_cov.sv
dv/cluster/tb_cluster_top.sv
