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

# -----------------------------------------------------------------------------
# Top-level tests
# -----------------------------------------------------------------------------
TOP_TESTS :=

# -----------------------------------------------------------------------------
# Known failures
# -----------------------------------------------------------------------------
KNOWN_FAILING :=
