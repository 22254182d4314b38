rtl/dec/pag_dec_delay.sv
rtl/dec/pag_dec.sv
