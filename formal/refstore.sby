# =============================================================================
# refstore.sby  Reference store bank schedule proof
# =============================================================================
# Unbounded proof (abc pdr) of a_bank_exclusive_formal for RAD_HARD=1 and
# RAD_HARD=0: no cycle has an SRAM read and an SRAM write in one bank. The
# banks are cut, since only their enables take part. The SECDED decoder is
# cut as well, because the reader does not take its $onehot, and it drives
# no bank enable.

[tasks]
rh1
rh0

[options]
mode prove

[engines]
abc pdr

[script]
rh1: read_slang -DFORMAL --blackboxed-module pag_ram_sp --blackboxed-module pag_secded_dec rtl/pag_pkg.sv -f rtl/common/pag_common.f -f rtl/refstore/pag_refstore.f rtl/refstore/pag_refstore_assert.sv formal/refstore_env.sv --top refstore_env -G RAD_HARD=1
rh0: read_slang -DFORMAL --blackboxed-module pag_ram_sp --blackboxed-module pag_secded_dec rtl/pag_pkg.sv -f rtl/common/pag_common.f -f rtl/refstore/pag_refstore.f rtl/refstore/pag_refstore_assert.sv formal/refstore_env.sv --top refstore_env -G RAD_HARD=0
prep -top refstore_env
cutpoint -blackbox
async2sync

[files]
rtl
formal/refstore_env.sv formal/refstore_env.sv
