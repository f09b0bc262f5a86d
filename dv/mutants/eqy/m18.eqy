# Planted fault 18: the owner loop runs one job past the table
# Run from the repository root after the mutant runner has made build/mutants/m18.

[gold]
read_verilog -sv -Irtl rtl/cpo_fifo.v rtl/cpo_pick_lowest.v rtl/cpo_gate_fwd.v
hierarchy -top cpo_gate_fwd -chparam LINES 8
prep -top cpo_gate_fwd
flatten
memory_map
opt_clean

[gate]
read_verilog -sv -Irtl rtl/cpo_fifo.v rtl/cpo_pick_lowest.v build/mutants/m18/rtl/cpo_gate_fwd.v
hierarchy -top cpo_gate_fwd -chparam LINES 8
prep -top cpo_gate_fwd
flatten
memory_map
opt_clean

[strategy sat]
use sat
depth 5
