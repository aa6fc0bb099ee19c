+incdir+.
alc_pkg.sv
alc_rst_sync.sv
alc_fifo.sv
alc_skid.sv
alc_rr_arb.sv
alc_ram_1rw.sv
alc_ram_1r1w.sv
alc_crc.sv
alc_gcd.sv
alc_rem.sv
alc_csr_prof.sv
alc_csr_ring.sv
alc_csr.sv
alc_jobq_fetch.sv
alc_jobq_valid_ends.sv
alc_jobq_valid.sv
alc_jobq_cmpl.sv
alc_jobq.sv
alc_dma_rd.sv
alc_dma_wr.sv
alc_dma.sv
alc_perm.sv
alc_acs.sv
alc_ext.sv
alc_siso_fwd.sv
alc_siso_acq.sv
alc_siso_bound.sv
alc_siso.sv
alc_core_crc.sv
alc_core_fetch.sv
alc_core_ctrl.sv
alc_core.sv
alc_derm_ctrl.sv
alc_derm_unpack.sv
alc_derm_sum.sv
alc_derm_depuncture.sv
alc_derm.sv
alc_enc_acc.sv
alc_enc.sv
alc_out.sv
alc_slice.sv
alc_shared_disp.sv
alc_shared.sv
alc_top.sv
