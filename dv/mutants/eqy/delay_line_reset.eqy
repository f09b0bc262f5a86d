# Delay line skew select reset value

# The sequencer drives the record request from rep_record_reg, which resets low
# with the same reset, so the wrapper does the same. The skew selects are then
# reloaded in the first cycle after reset, while the fill count masks the output.
[gold]
read_verilog -I@GOLD@ @GOLD@/cpo_ram_1r1w.v @GOLD@/cpo_delay_line.v @HERE@/delay_line_env.v
prep -top eqy_delay_line_env
flatten

[gate]
read_verilog -I@GATE@ @GATE@/cpo_ram_1r1w.v @GATE@/cpo_delay_line.v @HERE@/delay_line_env.v
prep -top eqy_delay_line_env
flatten

# Keep the record request, skew selects and fill compare in one partition
[match eqy_delay_line_env]
gold-nomatch record_reg
gold-nomatch u_line.record
gold-nomatch u_line.u_ram.wr_en
gold-nomatch u_line.u_ram.rd_en
gold-nomatch u_line.skew_reg
gold-nomatch u_line.skew_one_reg
gold-nomatch u_line.skew_two_reg
gold-nomatch u_line.fill_next
gold-nomatch u_line.filled_next
gold-nomatch u_line.out_next

# Use an unbounded engine, because the skew registers hold while recording
[strategy pdr]
use sby
engine abc pdr
