rtl/refstore/pag_refstore.sv
