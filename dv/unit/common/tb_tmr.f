-f rtl/common/pag_common.f
dv/unit/common/tb_tmr.sv
rtl/common/pag_tmr_assert.sv
dv/unit/common/tmr_bind.sv
