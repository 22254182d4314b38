rtl/pag_pkg.sv
-f rtl/common/pag_common.f
-f rtl/refstore/pag_refstore.f
rtl/refstore/pag_refstore_assert.sv
dv/unit/refstore/tb_refstore.sv
