# The low full flag is read only while the counter is armed, and arming
# clears it. The flag, the armed bit and the logic between them are left
# unmatched, so they are proved as one sequential partition. Both designs
# start from their reset state, written back as init values by sim,
# because the solver does not close the proof from an x start.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_regs_file.sv --top thn_regs_file
prep -top thn_regs_file
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_regs_file.sv --top thn_regs_file
prep -top thn_regs_file
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[match thn_regs_file]
gold-nomatch cycles_lo_full_r
gold-nomatch cycles_armed_r
gold-nomatch cycles_armed_nxt
gold-nomatch start_accepted
gold-nomatch cycles_inc

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
