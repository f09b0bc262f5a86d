# Forwarding free-job default

# The default only shows when every job is busy. The read pipeline allocates a job
# only while job_free is high (bound assertion a_alloc_free), and the wrapper gates
# job_alloc the same way. The allocation path is kept in one partition.

[gold]
read_verilog -sv -I@GOLD@ @GOLD@/cpo_fifo.v @GOLD@/cpo_pick_lowest.v @GOLD@/cpo_gate_fwd.v @HERE@/cpo_gate_fwd_env.v
hierarchy -top cpo_gate_fwd_env -chparam LINES 8
prep -top cpo_gate_fwd_env
flatten
memory_map
opt_clean

[gate]
read_verilog -sv -I@GATE@ @GATE@/cpo_fifo.v @GATE@/cpo_pick_lowest.v @GATE@/cpo_gate_fwd.v @HERE@/cpo_gate_fwd_env.v
hierarchy -top cpo_gate_fwd_env -chparam LINES 8
prep -top cpo_gate_fwd_env
flatten
memory_map
opt_clean

# Keep the free-job pick and the allocation path in one partition
[match cpo_gate_fwd_env]
gold-nomatch u_fwd.free_job
gold-nomatch u_fwd.u_order.in_data
gold-nomatch u_fwd.job_alloc
gold-nomatch u_fwd.u_order.in_valid
gold-nomatch u_fwd.u_order.push
gold-nomatch u_fwd.job_free
gold-nomatch job_free
gate-nomatch u_fwd.free_job
gate-nomatch u_fwd.u_order.in_data
gate-nomatch u_fwd.job_alloc
gate-nomatch u_fwd.u_order.in_valid
gate-nomatch u_fwd.u_order.push
gate-nomatch u_fwd.job_free
gate-nomatch job_free

# Merge the wide data paths into one partition each to keep the job count down
[partition cpo_gate_fwd_env]
merge u_fwd.job_beat_data*
merge u_fwd.job_beat_bytes*
merge u_fwd.id_count_reg*
merge u_fwd.g_id.*

[strategy sat]
use sat
depth 5
