rtl/common/pag_secded_pkg.sv
rtl/common/pag_secded_enc.sv
rtl/common/pag_secded_dec.sv
rtl/common/pag_tmr_vote.sv
rtl/common/pag_tmr_reg.sv
rtl/common/pag_tmr_loop.sv
rtl/common/pag_rst_sync.sv
rtl/common/pag_crc32_step.sv
rtl/common/pag_ram_sp.sv
rtl/common/pag_ram_tp.sv
rtl/common/pag_ecc_enc.sv
rtl/common/pag_ecc_dec.sv
