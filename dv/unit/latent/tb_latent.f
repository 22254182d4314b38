rtl/pag_pkg.sv
-f rtl/common/pag_common.f
-f rtl/enc/pag_enc.f
-f rtl/dec/pag_dec.f
rtl/enc/pag_enc_assert.sv
rtl/dec/pag_dec_assert.sv
dv/unit/latent/tb_latent.sv
