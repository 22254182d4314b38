-f rtl/common/pag_common.f
dv/unit/common/tb_tmr.sv
