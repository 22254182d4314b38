-f rtl/pag_full.f
-f dv/tb/pag_assert.f
+incdir+dv/tb
dv/tb/pag_model_dpi.sv
dv/tb/tb_pkg.sv
dv/tb/tb_source.sv
dv/tb/tb_sink.sv
dv/tb/tb_apb.sv
dv/tb/tb_top.sv
