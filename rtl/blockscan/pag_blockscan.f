rtl/blockscan/pag_blockscan.sv
