# The SRAM takes its write data only while it is enabled and written, and
# it is written only in the two write states, which set the data
# themselves. The write data and the SRAM enables are left unmatched, so
# each word partition decodes all three from the same state. The memory is
# mapped to words to make every word a match point.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_ram_sp.sv gold/thn_fsp.sv --top thn_fsp
prep -top thn_fsp
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_ram_sp.sv gate/thn_fsp.sv --top thn_fsp
prep -top thn_fsp
memory_map
opt_clean

[match thn_fsp]
gold-nomatch ram_wdata
gold-nomatch ram_we
gold-nomatch ram_ce
gold-nomatch u_ram.i_wdata
gold-nomatch u_ram.i_we
gold-nomatch u_ram.i_ce

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
