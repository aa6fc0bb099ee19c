-F alc.f
-GNUM_CORES=16
-GMAX_COUPLES=2048
