[tasks]
handshake pdr
exit_reset pdr
clamp pdr
progress kind
cover_release cover

[options]
pdr: mode prove
kind: mode prove
kind: depth 3
cover: mode cover
cover: depth 100
timeout 240
vcd_sim on

[engines]
pdr: abc pdr
kind: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
handshake: read_slang --top cpo_bist_formal -G CHECK_EXIT=0 -G CHECK_CLAMP=0 -f rtl/cpo_bist_top.f cpo_bist_formal.sv
exit_reset: read_slang --top cpo_bist_formal -G CHECK_HANDSHAKE=0 -G CHECK_CLAMP=0 -f rtl/cpo_bist_top.f cpo_bist_formal.sv
clamp: read_slang --top cpo_bist_formal -G CHECK_HANDSHAKE=0 -G CHECK_EXIT=0 -f rtl/cpo_bist_top.f cpo_bist_formal.sv
cover_release: read_slang --top cpo_bist_formal -G CHECK_HANDSHAKE=0 -G CHECK_EXIT=0 -G CHECK_CLAMP=0 -G COVER=1 -f rtl/cpo_bist_top.f cpo_bist_formal.sv
progress: read_slang --top cpo_bist_formal -G CHECK_HANDSHAKE=0 -G CHECK_EXIT=0 -G CHECK_CLAMP=0 -G CHECK_PROGRESS=1 -G SMALL_SETTINGS=1 -f rtl/cpo_bist_top.f cpo_bist_formal.sv
prep -top cpo_bist_formal
flatten
memory_map
opt -fast
opt_clean

[files]
rtl ../rtl
cpo_bist_formal.sv
