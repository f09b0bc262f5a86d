# Forwarding job ready bits reset value

# Reset clears job_valid_reg with job_ready_reg, and a job's ready bit is cleared
# again when the job is allocated. A ready bit of a free job is masked by own[],
# which needs job_valid_reg, so the reset value is never seen. The ready and valid
# bits and the owner match are kept in one partition, so that the proof can carry
# that invariant from reset. The gold copy starts undefined and is compared only
# once reset has defined it.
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

# Keep the ready and valid bits and the owner match in one partition
[match cpo_gate_fwd]
gold-nomatch job_ready_reg
gold-nomatch job_valid_reg
gold-nomatch own
gold-nomatch own_any
gold-nomatch own_ready

# Merge the wide data paths into one partition each to keep the job count down
[partition cpo_gate_fwd]
merge job_beat_data*
merge job_beat_bytes*
merge id_count_reg*
merge g_id.*

[strategy sat]
use sat
depth 5

# Use an unbounded engine where induction alone can't close
[strategy pdr]
use sby
engine abc pdr
