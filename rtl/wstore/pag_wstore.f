rtl/wstore/pag_weights_pkg.sv
rtl/wstore/pag_wstore_pkg.sv
rtl/wstore/pag_wstore_bank.sv
rtl/wstore/pag_wstore_crc.sv
rtl/wstore/pag_wstore_cfg.sv
rtl/wstore/pag_wstore_snap.sv
rtl/wstore/pag_wstore.sv
