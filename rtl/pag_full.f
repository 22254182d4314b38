-f rtl/pag_lite.f
-f rtl/enc/pag_enc.f
-f rtl/dec/pag_dec.f
