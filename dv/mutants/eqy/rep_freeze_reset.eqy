# Replication unit frozen level reset value

# The sequencer drives irq_freeze from irq_freeze_reg, which resets low with the
# same reset, so the wrapper does the same. frozen_irq_reg is then reloaded in the
# first cycle after reset, before any cycle selects it.

# The units inside cpo_rep are the same in both copies, so they are cut out: their
# inputs are compared and their outputs are shared. Outputs outside the fan-out of
# frozen_irq_reg are driven by the same logic in both copies, so only the outputs
# in its fan-out are compared.
[gold]
read_verilog -I@GOLD@ @GOLD@/cpo_ram_1r1w.v @GOLD@/cpo_delay_line.v @GOLD@/cpo_fifo.v @GOLD@/cpo_axi_slice.v @GOLD@/cpo_chk_responder.v @GOLD@/cpo_pick_lowest.v @GOLD@/cpo_ret_sig.v @GOLD@/cpo_rep.v @HERE@/rep_env.v
prep -top eqy_rep_env
setattr -mod -set keep_hierarchy 1 *cpo_delay_line *cpo_axi_slice* *cpo_chk_responder cpo_ret_sig
flatten
expose -evert eqy_rep_env/t:*cpo_delay_line eqy_rep_env/t:*cpo_axi_slice* eqy_rep_env/t:*cpo_chk_responder eqy_rep_env/t:cpo_ret_sig
hierarchy -top eqy_rep_env
splitnets -ports
select -set cone eqy_rep_env/w:u_rep.frozen_irq_reg* %co*
delete -output eqy_rep_env/o:* @cone %d
select -assert-min 8 eqy_rep_env/o:*
opt_clean -purge

[gate]
read_verilog -I@GATE@ @GATE@/cpo_ram_1r1w.v @GATE@/cpo_delay_line.v @GATE@/cpo_fifo.v @GATE@/cpo_axi_slice.v @GATE@/cpo_chk_responder.v @GATE@/cpo_pick_lowest.v @GATE@/cpo_ret_sig.v @GATE@/cpo_rep.v @HERE@/rep_env.v
prep -top eqy_rep_env
setattr -mod -set keep_hierarchy 1 *cpo_delay_line *cpo_axi_slice* *cpo_chk_responder cpo_ret_sig
flatten
expose -evert eqy_rep_env/t:*cpo_delay_line eqy_rep_env/t:*cpo_axi_slice* eqy_rep_env/t:*cpo_chk_responder eqy_rep_env/t:cpo_ret_sig
hierarchy -top eqy_rep_env
splitnets -ports
select -set cone eqy_rep_env/w:u_rep.frozen_irq_reg* %co*
delete -output eqy_rep_env/o:* @cone %d
select -assert-min 8 eqy_rep_env/o:*
opt_clean -purge

# Keep the freeze register and the level selects in one partition
[match eqy_rep_env]
gold-nomatch irq_freeze
gold-nomatch u_rep.irq_freeze
gold-nomatch u_rep.frozen_irq_reg*
gold-nomatch u_rep.frozen_irq_next*
gold-nomatch u_rep.primary_irq*
gold-nomatch u_rep.checker_irq*

[strategy sat]
use sat
depth 2

# Use an unbounded engine where induction alone can't close
[strategy pdr]
use sby
engine abc pdr
