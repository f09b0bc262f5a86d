+incdir+rtl
rtl/cpo_bist_regs.v
rtl/cpo_bist_seq.v
rtl/cpo_bist_occ.v
rtl/cpo_bist_stim.v
rtl/cpo_bist_resp.v
rtl/cpo_bist_fetch.v
rtl/cpo_bist_port.v
rtl/cpo_bist_top.v
