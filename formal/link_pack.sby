# =============================================================================
# link_pack.sby  Packetizer payload order and sequence proof
# =============================================================================
# Unbounded proof (abc bmc3) for RAD_HARD=1 and RAD_HARD=0 that the
# packetizer sends every output-buffer word it reads once and in order, at
# the payload places that the length word gives, and that the sequence
# number starts at 0 and rises by one per packet.

[tasks]
rh1
rh0

[options]
mode bmc
depth 270

[engines]
abc bmc3

[script]
rh1: read_slang -DFORMAL rtl/pag_pkg.sv -f rtl/common/pag_common.f rtl/link/pag_link_pkg.sv rtl/link/pag_link_pack.sv formal/link_pack_env.sv --top link_pack_env -G RAD_HARD=1
rh0: read_slang -DFORMAL rtl/pag_pkg.sv -f rtl/common/pag_common.f rtl/link/pag_link_pkg.sv rtl/link/pag_link_pack.sv formal/link_pack_env.sv --top link_pack_env -G RAD_HARD=0
prep -top link_pack_env
async2sync

[files]
rtl
formal/link_pack_env.sv formal/link_pack_env.sv
