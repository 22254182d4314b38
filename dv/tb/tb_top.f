-f rtl/pag_full.f
-f dv/tb/pag_assert.f
+incdir+dv/tb
dv/tb/pag_model_dpi.sv
dv/tb/tb_pkg.sv
dv/tb/tb_source.sv
dv/tb/tb_sink.sv
dv/tb/tb_apb.sv
dv/tb/tb_upset_pkg.sv
dv/tb/tb_upset_tmr.sv
dv/tb/tb_upset_tmr_loop.sv
dv/tb/tb_upset_rst_sync.sv
dv/tb/tb_upset_ram_sp.sv
dv/tb/tb_upset_ram_tp.sv
dv/tb/tb_upset_binds.sv
dv/tb/tb_top.sv
dv/tb/tb_cover.sv
