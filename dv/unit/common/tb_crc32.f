-f rtl/common/pag_common.f
dv/unit/common/tb_crc32.sv
