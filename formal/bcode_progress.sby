# =============================================================================
# bcode_progress.sby  Packer progress proof with a ready link
# =============================================================================
# Unbounded proof (abc pdr) for RAD_HARD=1 and RAD_HARD=0 that, while the
# output buffer keeps 12 free words, the packer refuses a segment for at
# most 2 cycles in a row, writes every complete word at most 2 cycles after
# it is complete, and retires a frame at most 4 cycles after its end-of-frame
# segment is accepted (the bounds of bcode_progress_env.sv).

[tasks]
rh1
rh0

[options]
mode prove

[engines]
abc pdr

[script]
rh1: read_slang -DFORMAL rtl/pag_pkg.sv -f rtl/common/pag_common.f -f rtl/bcode/pag_bcode.f formal/bcode_progress_env.sv --top bcode_progress_env -G RAD_HARD=1
rh0: read_slang -DFORMAL rtl/pag_pkg.sv -f rtl/common/pag_common.f -f rtl/bcode/pag_bcode.f formal/bcode_progress_env.sv --top bcode_progress_env -G RAD_HARD=0
prep -top bcode_progress_env
async2sync

[files]
rtl
formal/bcode_progress_env.sv formal/bcode_progress_env.sv
