-GNUM_CORES=2
-GMAX_COUPLES=512
+define+ALC_ASAP7_MACROS
+incdir+.
alc_pkg.sv
alc_fifo.sv
alc_rr_arb.sv
alc_rst_sync.sv
alc_crc.sv
alc_ram_1rw.sv
alc_ram_1r1w.sv
alc_ram_1rw_macro.sv
alc_ram_1r1w_macro.sv
../dv/ram/alc_fakeram_model.sv
../dv/ram/alc_fakeregfile_model.sv
alc_acs.sv
alc_core.sv
alc_core_crc.sv
alc_core_ctrl.sv
alc_core_fetch.sv
alc_csr.sv
alc_derm.sv
alc_dma.sv
alc_dma_rd.sv
alc_dma_wr.sv
alc_enc.sv
alc_enc_acc.sv
alc_ext.sv
alc_gcd.sv
alc_jobq.sv
alc_jobq_cmpl.sv
alc_jobq_fetch.sv
alc_jobq_valid.sv
alc_out.sv
alc_perm.sv
alc_rem.sv
alc_siso.sv
alc_slice.sv
alc_top.sv
