rtl/pag_pkg.sv
-f rtl/common/pag_common.f
-f rtl/bcode/pag_bcode.f
rtl/bcode/pag_bcode_assert.sv
dv/unit/bcode/tb_bcode.sv
