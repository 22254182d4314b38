rtl/ingest/pag_ingest_assert.sv
rtl/blockscan/pag_blockscan_assert.sv
rtl/seq/pag_seq_assert.sv
rtl/refstore/pag_refstore_assert.sv
rtl/mode/pag_mode_assert.sv
rtl/bcode/pag_bcode_assert.sv
rtl/link/pag_link_assert.sv
rtl/wstore/pag_wstore_assert.sv
rtl/mon/pag_mon_assert.sv
rtl/enc/pag_enc_assert.sv
rtl/dec/pag_dec_assert.sv
rtl/common/pag_tmr_assert.sv
rtl/common/pag_tmr_loop_assert.sv
dv/tb/pag_binds.sv
