rtl/link/pag_link_pkg.sv
rtl/link/pag_link_offset.sv
rtl/link/pag_link_pack.sv
rtl/link/pag_link.sv
