# =============================================================================
# bcode_pack.sby  Bit packer conservation and order proof
# =============================================================================
# Unbounded proof by k-induction (depth 2) in three tasks. conserve proves
# the conservation invariant of a_pack_conserves, the fill bound and the zero
# bits below the fill. place and leave assume the last two and prove that any
# accepted bit reaches its place in the accumulator, and that any held bit is
# written in the word and at the bit that its place gives.

[tasks]
conserve
place
leave

[options]
mode prove
depth 2

[engines]
conserve: smtbmc bitwuzla
place: smtbmc bitwuzla
leave: smtbmc bitwuzla

[script]
conserve: read_slang -DFORMAL rtl/pag_pkg.sv -f rtl/common/pag_common.f -f rtl/bcode/pag_bcode.f formal/bcode_pack_env.sv --top bcode_pack_env -G PART=0
place: read_slang -DFORMAL rtl/pag_pkg.sv -f rtl/common/pag_common.f -f rtl/bcode/pag_bcode.f formal/bcode_pack_env.sv --top bcode_pack_env -G PART=1
leave: read_slang -DFORMAL rtl/pag_pkg.sv -f rtl/common/pag_common.f -f rtl/bcode/pag_bcode.f formal/bcode_pack_env.sv --top bcode_pack_env -G PART=2
prep -top bcode_pack_env
async2sync

[files]
rtl
formal/bcode_pack_env.sv formal/bcode_pack_env.sv
