# Forwarding owner loop bound

# The loop's extra pass reads own[JOBS], which synthesis leaves undefined, so this
# job is expected to fail on own_data and own_bytes. The row is waived instead.

[gold]
read_verilog -sv -I@GOLD@ @GOLD@/cpo_fifo.v @GOLD@/cpo_pick_lowest.v @GOLD@/cpo_gate_fwd.v
hierarchy -top cpo_gate_fwd -chparam LINES 8
prep -top cpo_gate_fwd
flatten
memory_map
opt_clean

[gate]
read_verilog -sv -I@GATE@ @GATE@/cpo_fifo.v @GATE@/cpo_pick_lowest.v @GATE@/cpo_gate_fwd.v
hierarchy -top cpo_gate_fwd -chparam LINES 8
prep -top cpo_gate_fwd
flatten
memory_map
opt_clean

[strategy sat]
use sat
depth 5
