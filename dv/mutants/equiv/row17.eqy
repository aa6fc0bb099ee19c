[gold]
read_slang -D SYNTHESIS -I gold gold/alc_pkg.sv gold/alc_fifo.sv gold/alc_ram_1r1w.sv gold/alc_derm.sv --top alc_derm
prep -top alc_derm
memory_map

[gate]
read_slang -D SYNTHESIS -I gate gate/alc_pkg.sv gate/alc_fifo.sv gate/alc_ram_1r1w.sv gate/alc_derm.sv --top alc_derm
prep -top alc_derm
memory_map

# The mutated register is the only one left unmatched.
[match alc_derm]
gold-nomatch quot_q
gate-nomatch quot_q

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
engine abc pdr
xprop off
