[tasks]
writes write_env ci
lines line_env ci
reads read_env ci
reset ci
cover_lines deep
cover_reads deep
writes_deep write_env deep
lines_deep line_env deep
reads_deep read_env deep

[options]
mode bmc
writes: depth 7
lines: depth 16
reads: depth 9
reset: depth 6
cover_lines: mode cover
cover_lines: depth 16
cover_reads: mode cover
cover_reads: depth 12
writes_deep: depth 13
lines_deep: depth 18
reads_deep: depth 11
ci: timeout 600
deep: timeout 14400
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
write_env: read_slang --top cpo_gate_formal -G CHECK_READ=0 -f rtl/cpo_top.f cpo_gate_formal.sv
line_env: read_slang --top cpo_gate_formal -G CHECK_READ=0 -G CHECK_DATA=0 -G READS_ON=0 -f rtl/cpo_top.f cpo_gate_formal.sv
read_env: read_slang --top cpo_gate_formal -G CHECK_EARLY=0 -G CHECK_ONCE=0 -G TAG_DATA=1 -f rtl/cpo_top.f cpo_gate_formal.sv
cover_lines: read_slang --top cpo_gate_formal -G CHECK_EARLY=0 -G CHECK_ONCE=0 -G CHECK_READ=0 -G CHECK_DATA=0 -G READS_ON=0 -G COVER=1 -f rtl/cpo_top.f cpo_gate_formal.sv
cover_reads: read_slang --top cpo_gate_formal -G CHECK_EARLY=0 -G CHECK_ONCE=0 -G CHECK_READ=0 -G TAG_DATA=1 -G COVER=1 -f rtl/cpo_top.f cpo_gate_formal.sv
reset: read_slang --top cpo_gate_formal -G CHECK_EARLY=0 -G CHECK_ONCE=0 -G CHECK_READ=0 -G CHECK_RESET=1 -f rtl/cpo_top.f cpo_gate_formal.sv
prep -top cpo_gate_formal
memory_map -rom-only
opt_clean

[files]
rtl ../rtl
cpo_gate_formal.sv
