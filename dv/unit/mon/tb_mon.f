rtl/pag_pkg.sv
-f rtl/common/pag_common.f
-f rtl/mon/pag_mon.f
rtl/mon/pag_mon_assert.sv
dv/unit/mon/tb_mon.sv
