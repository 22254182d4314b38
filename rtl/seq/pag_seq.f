rtl/seq/pag_seq_desc.sv
rtl/seq/pag_seq.sv
