# =============================================================================
# link_pack.sby  Packetizer payload order and sequence proof
# =============================================================================
# Unbounded proof by k-induction (depth 2) for RAD_HARD=1 and RAD_HARD=0 at
# the product's packet of 256 words. The packetizer sends every output-buffer
# word it reads once and in order, at the payload places that the length
# word gives, with zero padding after them, tlast on word 255 only and only
# sync and idle words between packets, and the sequence number starts at 0
# and rises by one per packet. The environment gives each packet's first
# buffer word as the one after the payload of the packet before, as the
# write side counts it. The helping invariants of the environment tie the
# generator, the FIFO, the read pointer and the output register to the
# receiver's count. The CRC step is cut, because no checked word depends on it.

[tasks]
rh1
rh0

[options]
mode prove
depth 2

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
