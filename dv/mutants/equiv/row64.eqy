[gold]
read_slang -D SYNTHESIS -I gold gold/alc_pkg.sv gold/alc_fifo.sv gold/alc_ram_1r1w.sv gold/alc_derm_sum.sv --top alc_derm_sum
prep -top alc_derm_sum
memory_map

[gate]
read_slang -D SYNTHESIS -I gate gate/alc_pkg.sv gate/alc_fifo.sv gate/alc_ram_1r1w.sv gate/alc_derm_sum.sv --top alc_derm_sum
prep -top alc_derm_sum
memory_map

# The read enable and the read data register are the nets that differ, so
# they are left unmatched.
[match alc_derm_sum]
gold-nomatch u_acc_ram.re_i
gate-nomatch u_acc_ram.re_i
gold-nomatch u_acc_ram.g_flops.rdata_q
gate-nomatch u_acc_ram.g_flops.rdata_q
gold-nomatch u_acc_ram.rdata_o
gate-nomatch u_acc_ram.rdata_o
gold-nomatch acc_rdata
gate-nomatch acc_rdata

[strategy sat]
use sat
depth 5
