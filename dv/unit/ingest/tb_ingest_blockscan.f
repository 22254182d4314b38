rtl/pag_pkg.sv
-f rtl/common/pag_common.f
-f rtl/ingest/pag_ingest.f
-f rtl/blockscan/pag_blockscan.f
rtl/ingest/pag_ingest_assert.sv
rtl/blockscan/pag_blockscan_assert.sv
dv/unit/ingest/tb_ingest_blockscan.sv
