[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -I . alc_pkg.sv alc_fifo.sv alc_ram_1r1w.sv alc_derm_ctrl.sv alc_derm_unpack.sv alc_derm_sum.sv alc_derm_depuncture.sv alc_derm.sv row17_written.sv --top row17_written
cover: read_slang -D SYNTHESIS -D ROW17_COVER -I . alc_pkg.sv alc_fifo.sv alc_ram_1r1w.sv alc_derm_ctrl.sv alc_derm_unpack.sv alc_derm_sum.sv alc_derm_depuncture.sv alc_derm.sv row17_written.sv --top row17_written
prep -top row17_written
async2sync

[files]
gold/alc_pkg.sv
gold/alc_fifo.sv
gold/alc_ram_1r1w.sv
gold/alc_derm_ctrl.sv
gold/alc_derm_unpack.sv
gold/alc_derm_sum.sv
gold/alc_derm_depuncture.sv
gold/alc_derm.sv
gold/alc_assert.svh
row17_written.sv
