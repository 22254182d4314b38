rtl/pag_pkg.sv
-f rtl/common/pag_common.f
-f rtl/link/pag_link.f
rtl/link/pag_link_assert.sv
dv/unit/link/tb_link.sv
