[tasks]
commit rules_env ci
commit_words words_env ci
commit_words_4 words_env ci
commit_words_deep words_env deep
cover_commit cover_env deep

[options]
rules_env: mode prove
words_env: mode bmc
commit_words: depth 22
commit_words_4: depth 23
commit_words_deep: depth 26
cover_env: mode cover
cover_env: depth 30
ci: timeout 600
deep: timeout 3600
vcd_sim on

[engines]
rules_env: abc pdr
words_env: smtbmc yices
cover_env: smtbmc yices

[script]
rules_env: read_slang --top cpo_commit_formal -G CHECK_WORDS=0 -f rtl/cpo_top.f cpo_commit_formal.sv
commit_words: read_slang --top cpo_commit_formal -G CHECK_COMMIT=0 -G CHECK_RULES=0 -G WORDS_MAX=3 -f rtl/cpo_top.f cpo_commit_formal.sv
commit_words_4: read_slang --top cpo_commit_formal -G CHECK_COMMIT=0 -G CHECK_RULES=0 -G WORDS_MIN=4 -f rtl/cpo_top.f cpo_commit_formal.sv
commit_words_deep: read_slang --top cpo_commit_formal -G CHECK_COMMIT=0 -G CHECK_RULES=0 -f rtl/cpo_top.f cpo_commit_formal.sv
cover_env: read_slang --top cpo_commit_formal -G CHECK_COMMIT=0 -G CHECK_WORDS=0 -G CHECK_RULES=0 -G COVER=1 -f rtl/cpo_top.f cpo_commit_formal.sv
prep -top cpo_commit_formal
flatten
cutpoint w:u_seq.tmo_count_reg
memory_map -rom-only
opt_clean

[files]
rtl ../rtl
cpo_commit_formal.sv
