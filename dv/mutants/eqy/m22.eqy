# Planted fault 22: the free-job default when every job is busy
# Run from the repository root after the mutant runner has made build/mutants/m22.

[gold]
read_verilog -sv -Irtl rtl/cpo_fifo.v rtl/cpo_pick_lowest.v rtl/cpo_gate_fwd.v dv/mutants/eqy/cpo_gate_fwd_env.v
hierarchy -top cpo_gate_fwd_env
prep -top cpo_gate_fwd_env
flatten
memory_map
opt_clean

[gate]
read_verilog -sv -Irtl rtl/cpo_fifo.v rtl/cpo_pick_lowest.v build/mutants/m22/rtl/cpo_gate_fwd.v dv/mutants/eqy/cpo_gate_fwd_env.v
hierarchy -top cpo_gate_fwd_env
prep -top cpo_gate_fwd_env
flatten
memory_map
opt_clean

[match *]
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

[strategy sat]
use sat
depth 5
