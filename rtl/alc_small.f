-F alc.f
-GNUM_CORES=4
-GMAX_COUPLES=512
