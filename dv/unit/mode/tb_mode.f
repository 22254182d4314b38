rtl/pag_pkg.sv
-f rtl/common/pag_common.f
-f rtl/mode/pag_mode.f
rtl/mode/pag_mode_assert.sv
dv/unit/mode/tb_mode.sv
