# The fault resets the rank of the MRR value to ones instead of zeros. The
# rank is loaded in every cycle that raises the valid pulse, and thn_drift
# compares it only with that pulse, so the proof takes the capture inside a
# view that shows the rank only with the pulse. The rank and valid
# registers and the rank output are left unmatched, and the valid output
# is amended into the partitions that read it, so the rank is proved
# together with the register that qualifies it. Both designs start from
# their reset state, written back as init values by sim.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_seq_mrr.sv thn_seq_mrr_value_view.sv --top thn_seq_mrr_value_view
prep -top thn_seq_mrr_value_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_seq_mrr.sv thn_seq_mrr_value_view.sv --top thn_seq_mrr_value_view
prep -top thn_seq_mrr_value_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[match thn_seq_mrr_value_view]
gold-nomatch mrr_valid
gold-nomatch mrr_rank
gold-nomatch u_mrr.mrr_valid_r
gold-nomatch u_mrr.mrr_rank_r
gold-nomatch u_mrr.o_mrr_valid
gold-nomatch u_mrr.o_mrr_rank

[partition thn_seq_mrr_value_view]
amend o_mrr_valid

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
