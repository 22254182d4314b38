rtl/enc/pag_enc.sv
