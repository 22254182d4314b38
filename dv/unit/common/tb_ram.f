-f rtl/common/pag_common.f
dv/unit/common/tb_ram.sv
