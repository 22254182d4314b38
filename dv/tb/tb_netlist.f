rtl/pag_pkg.sv
+incdir+dv/tb
dv/tb/pag_model_dpi.sv
dv/tb/tb_pkg.sv
dv/tb/tb_source.sv
dv/tb/tb_sink.sv
dv/tb/tb_apb.sv
dv/tb/pag_binds.sv
dv/tb/tb_upset_binds.sv
dv/tb/tb_top.sv
