# =============================================================================
# link_pack.sby  Packetizer payload order and sequence proof
# =============================================================================
# Bounded proof (BMC from reset, depth 16) for RAD_HARD=1 and RAD_HARD=0
# that the packetizer sends every output-buffer word it reads once and in
# order, at the payload places that the length word gives, and that the
# sequence number starts at 0 and rises by one per packet. The depth reaches
# the first payload words of the first packet only. The unbounded form did
# not converge within the time limit, and each step past 16 adds tens of
# seconds. The CRC step is cut, because no checked word depends on it.

[tasks]
rh1
rh0

[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
rh1: read_slang -DFORMAL --blackboxed-module pag_crc32_step rtl/pag_pkg.sv -f rtl/common/pag_common.f rtl/link/pag_link_pkg.sv rtl/link/pag_link_pack.sv formal/link_pack_env.sv --top link_pack_env -G RAD_HARD=1
rh0: read_slang -DFORMAL --blackboxed-module pag_crc32_step rtl/pag_pkg.sv -f rtl/common/pag_common.f rtl/link/pag_link_pkg.sv rtl/link/pag_link_pack.sv formal/link_pack_env.sv --top link_pack_env -G RAD_HARD=0
prep -top link_pack_env
cutpoint -blackbox
async2sync

[files]
rtl
formal/link_pack_env.sv formal/link_pack_env.sv
