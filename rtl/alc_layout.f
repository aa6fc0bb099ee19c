-F alc.f
-GNUM_CORES=2
-GMAX_COUPLES=512
+define+ALC_ASAP7_MACROS
alc_ram_1rw_macro.sv
alc_ram_1r1w_macro.sv
../dv/ram/alc_fakeram_model.sv
../dv/ram/alc_fakeregfile_model.sv
