rtl/bcode/pag_bcode_pkg.sv
rtl/bcode/pag_bcode_fifo.sv
rtl/bcode/pag_bcode_walk.sv
rtl/bcode/pag_bcode_words.sv
rtl/bcode/pag_bcode_concat.sv
rtl/bcode/pag_bcode_pack.sv
rtl/bcode/pag_bcode.sv
