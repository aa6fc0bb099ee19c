[gold]
read_slang -D SYNTHESIS -I gold gold/alc_pkg.sv gold/alc_fifo.sv gold/alc_ram_1r1w.sv gold/alc_derm_ctrl.sv gold/alc_derm_unpack.sv gold/alc_derm_sum.sv gold/alc_derm_depuncture.sv gold/alc_derm.sv --top alc_derm
prep -top alc_derm
memory_map

[gate]
read_slang -D SYNTHESIS -I gate gate/alc_pkg.sv gate/alc_fifo.sv gate/alc_ram_1r1w.sv gate/alc_derm_ctrl.sv gate/alc_derm_unpack.sv gate/alc_derm_sum.sv gate/alc_derm_depuncture.sv gate/alc_derm.sv --top alc_derm
prep -top alc_derm
memory_map

# The mutated register is the only one left unmatched. The children of
# alc_derm are flattened into it, so the register keeps its instance path.
[match alc_derm]
gold-nomatch u_ctrl.quot_q
gate-nomatch u_ctrl.quot_q

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
engine abc pdr
xprop off
