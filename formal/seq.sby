[tasks]
phase_time
phase_count count_env
phase_count_deep count_env
offline

[options]
mode prove
phase_time: depth 4
offline: depth 4
offline: timeout 600
phase_time: timeout 600
phase_count: timeout 600
phase_count_deep: timeout 3600
vcd_sim on

[engines]
phase_time: smtbmc yices
offline: smtbmc yices
count_env: abc pdr

[script]
phase_time: read_slang --top cpo_seq_formal -G CHECK_PHASE_COUNT=0 -f rtl/cpo_top.f cpo_seq_formal.sv
phase_count: read_slang --top cpo_seq_formal -G CHECK_PHASE_TIME=0 -G RETRY_MAX=3 -f rtl/cpo_top.f cpo_seq_formal.sv
phase_count_deep: read_slang --top cpo_seq_formal -G CHECK_PHASE_TIME=0 -f rtl/cpo_top.f cpo_seq_formal.sv
offline: read_slang --top cpo_seq_formal -G CHECK_PHASE_TIME=0 -G CHECK_PHASE_COUNT=0 -G CHECK_OFFLINE=1 -f rtl/cpo_top.f cpo_seq_formal.sv
prep -top cpo_seq_formal
phase_count: flatten
phase_count: cutpoint w:dut.tmo_count_reg
memory_map -rom-only
opt_clean

[files]
rtl ../rtl
cpo_seq_formal.sv
