# =============================================================================
# tests.mk  Registry of unit and top-level tests
# =============================================================================
# Every test runs on each simulator with +test=<name> +seed=<seed> and passes
# when the run ends cleanly and prints the line PASS <name>. A unit testbench
# may print its top's name in place of <name>. Seeds start at 1.
#
# Unit test
#   UNIT_TESTS                += common_secded
#   common_secded.files       := dv/unit/common/tb_secded.f
#   common_secded.top         := tb_secded
#   common_secded.c           := dv/unit/common/secded_ref.c
#
# Unit test with defines and library options, which both simulators take
#   UNIT_TESTS                += common_ram_macros
#   common_ram_macros.files   := dv/unit/common/tb_ram.f
#   common_ram_macros.top     := tb_ram
#   common_ram_macros.defines := PAG_SRAM_MACROS FUNCTIONAL
#   common_ram_macros.options := -y $(SRAM_MODELS) +libext+.v
#
# Top-level test on tb_top, with the C model of dv/model compiled in
#   TOP_TESTS                 += smoke
#   smoke.seed                := 7
#   smoke.plusargs            := +frames=4
#   smoke.params              := RAD_HARD=0
#   smoke.timeout             := 900
#
# Known failure, which still runs but does not fail the target
#   KNOWN_FAILING             += smoke  # reason

# -----------------------------------------------------------------------------
# Unit tests
# -----------------------------------------------------------------------------
UNIT_TESTS :=

SRAM_MODELS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

UNIT_TESTS                += common_secded
common_secded.files       := dv/unit/common/tb_secded.f
common_secded.top         := tb_secded

UNIT_TESTS                += common_tmr
common_tmr.files          := dv/unit/common/tb_tmr.f
common_tmr.top            := tb_tmr

UNIT_TESTS                += common_rst_sync
common_rst_sync.files     := dv/unit/common/tb_rst_sync.f
common_rst_sync.top       := tb_rst_sync

UNIT_TESTS                += common_crc32
common_crc32.files        := dv/unit/common/tb_crc32.f
common_crc32.top          := tb_crc32

UNIT_TESTS                += common_ram
common_ram.files          := dv/unit/common/tb_ram.f
common_ram.top            := tb_ram

# the same test on the PDK's SRAM macro models behind the wrapper
UNIT_TESTS                += common_ram_macros
common_ram_macros.files   := dv/unit/common/tb_ram.f
common_ram_macros.top     := tb_ram
common_ram_macros.defines := PAG_SRAM_MACROS FUNCTIONAL
common_ram_macros.options := -v $(SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v -v $(SRAM_MODELS)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v -y $(SRAM_MODELS) +libext+.v

UNIT_TESTS                += mon
mon.files                 := dv/unit/mon/tb_mon.f
mon.top                   := tb_mon

# the same test on the RAD_HARD=0 build, with parity in place of voting
UNIT_TESTS                += mon_rh0
mon_rh0.files             := dv/unit/mon/tb_mon.f
mon_rh0.top               := tb_mon
mon_rh0.params            := RAD_HARD=0

UNIT_TESTS                += refstore
refstore.files            := dv/unit/refstore/tb_refstore.f
refstore.top              := tb_refstore

UNIT_TESTS                += refstore_rh0
refstore_rh0.files        := dv/unit/refstore/tb_refstore.f
refstore_rh0.top          := tb_refstore
refstore_rh0.params       := RAD_HARD=0

UNIT_TESTS                += seq
seq.files                 := dv/unit/seq/tb_seq.f
seq.top                   := tb_seq

UNIT_TESTS                += seq_rh0
seq_rh0.files             := dv/unit/seq/tb_seq.f
seq_rh0.top               := tb_seq
seq_rh0.params            := RAD_HARD=0

UNIT_TESTS                += bcode
bcode.files               := dv/unit/bcode/tb_bcode.f
bcode.top                 := tb_bcode

UNIT_TESTS                += bcode_rh0
bcode_rh0.files           := dv/unit/bcode/tb_bcode.f
bcode_rh0.top             := tb_bcode
bcode_rh0.params          := RAD_HARD=0

UNIT_TESTS                += mode
mode.files                := dv/unit/mode/tb_mode.f
mode.top                  := tb_mode

UNIT_TESTS                += mode_rh0
mode_rh0.files            := dv/unit/mode/tb_mode.f
mode_rh0.top              := tb_mode
mode_rh0.params           := RAD_HARD=0

UNIT_TESTS                += link
link.files                := dv/unit/link/tb_link.f
link.top                  := tb_link

UNIT_TESTS                += link_rh0
link_rh0.files            := dv/unit/link/tb_link.f
link_rh0.top              := tb_link
link_rh0.params           := RAD_HARD=0

UNIT_TESTS                += wstore
wstore.files              := dv/unit/wstore/tb_wstore.f
wstore.top                := tb_wstore
wstore.params             := LATENT=0

UNIT_TESTS                += wstore_rh0
wstore_rh0.files          := dv/unit/wstore/tb_wstore.f
wstore_rh0.top            := tb_wstore
wstore_rh0.params         := LATENT=0 RAD_HARD=0

UNIT_TESTS                += ingest_blockscan
ingest_blockscan.files    := dv/unit/ingest/tb_ingest_blockscan.f
ingest_blockscan.top      := tb_ingest_blockscan

UNIT_TESTS                += ingest_blockscan_rh0
ingest_blockscan_rh0.files  := dv/unit/ingest/tb_ingest_blockscan.f
ingest_blockscan_rh0.top    := tb_ingest_blockscan
ingest_blockscan_rh0.params := RAD_HARD=0

# -----------------------------------------------------------------------------
# Top-level tests
# -----------------------------------------------------------------------------
TOP_TESTS :=

# -----------------------------------------------------------------------------
# Known failures
# -----------------------------------------------------------------------------
KNOWN_FAILING :=
