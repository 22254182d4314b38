rtl/pag_pkg.sv
-f rtl/common/pag_common.f
-f rtl/ingest/pag_ingest.f
-f rtl/blockscan/pag_blockscan.f
-f rtl/seq/pag_seq.f
-f rtl/refstore/pag_refstore.f
-f rtl/mode/pag_mode.f
-f rtl/bcode/pag_bcode.f
-f rtl/link/pag_link.f
-f rtl/wstore/pag_wstore.f
-f rtl/mon/pag_mon.f
rtl/pag_top.sv
