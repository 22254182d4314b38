rtl/pag_pkg.sv
-f rtl/common/pag_common.f
-f rtl/wstore/pag_wstore.f
rtl/wstore/pag_wstore_assert.sv
dv/unit/wstore/tb_wstore.sv
