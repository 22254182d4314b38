rtl/pag_pkg.sv
-f rtl/common/pag_common.f
-f rtl/seq/pag_seq.f
rtl/seq/pag_seq_assert.sv
dv/unit/seq/tb_seq.sv
