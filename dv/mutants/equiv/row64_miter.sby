[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc boolector
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -I . alc_pkg.sv alc_fifo.sv alc_ram_1r1w.sv alc_derm_sum.sv alc_derm_sum_gate.sv row64_miter.sv --top row64_miter
cover: read_slang -D SYNTHESIS -D ROW64_COVER -I . alc_pkg.sv alc_fifo.sv alc_ram_1r1w.sv alc_derm_sum.sv alc_derm_sum_gate.sv row64_miter.sv --top row64_miter
prep -top row64_miter
memory_map
async2sync

[files]
gold/alc_pkg.sv
gold/alc_fifo.sv
gold/alc_ram_1r1w.sv
gold/alc_derm_sum.sv
gold/alc_assert.svh
alc_derm_sum_gate.sv
row64_miter.sv
