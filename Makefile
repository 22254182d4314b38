# =============================================================================
# Makefile  Lint, elaboration, test, synthesis and mutant targets
# =============================================================================

BUILD_DIR ?= build
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang

TOP := pag_top

# -----------------------------------------------------------------------------
# Shipped builds
# -----------------------------------------------------------------------------
# A build is named <variant>_<hardening>. The variant picks the file list
# rtl/pag_<variant>.f and LATENT, the hardening picks RAD_HARD.
BUILDS ?= lite_rh lite_nr

latent.lite   := 0
latent.full   := 1
rad_hard.rh   := 1
rad_hard.nr   := 0

build_variant   = $(word 1,$(subst _, ,$1))
build_hardening = $(word 2,$(subst _, ,$1))
build_files     = rtl/pag_$(call build_variant,$1).f
build_params    = LATENT=$(latent.$(call build_variant,$1)) RAD_HARD=$(rad_hard.$(call build_hardening,$1))

# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
# File lists name every path from the repository root and nest with -f, and
# every tool runs from the root. The mutant runner relies on this to run a
# test against a copied rtl/ tree.
TB_TOP       := tb_top
TB_TOP_FILES := dv/tb/tb_top.f
TB_MODEL_C   := $(sort $(wildcard dv/model/*.c))
SEED         ?= 1
TEST_TIMEOUT ?= 600

.PHONY: all lint elab test synth mutants
all: lint elab test

include dv/tests.mk
include tools/flow.mk

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
LINT_TARGETS := $(addprefix lint-,$(BUILDS))

.PHONY: $(LINT_TARGETS)
lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%:
	@echo "lint $*"
	$(VERILATOR) --lint-only -Wall --quiet --top-module $(TOP) \
	  $(addprefix -G,$(call build_params,$*)) \
	  rtl/lint_waivers.vlt -f $(call build_files,$*)
	$(SLANG) --quiet --top $(TOP) -Werror \
	  $(addprefix -G ,$(call build_params,$*)) \
	  -f $(call build_files,$*)

# -----------------------------------------------------------------------------
# Elaboration, tests and mutants
# -----------------------------------------------------------------------------
elab: $(ELAB_TARGETS)

test: model-test $(TEST_RUNS)
	@$(call test_summary,$(TEST_RUN_NAMES)) --write $(TEST_DIR)/summary.txt

# The reference model's own self-test, built without the simulator interface
CC         ?= cc
MODEL_TEST := $(BUILD_DIR)/model/test_model

.PHONY: model-test
model-test:
	@mkdir -p $(dir $(MODEL_TEST))
	$(CC) -O2 -std=c11 -Wall -Wextra -Werror -DPAG_MODEL_SELFTEST -o $(MODEL_TEST) $(TB_MODEL_C)
	$(MODEL_TEST)

mutants:
	$(PYTHON) scripts/mutants.py run --build-dir $(BUILD_DIR)

# Every shipped build at the slow corner, outside CI
synth: $(SYNTH_RUNS)
	@$(call synth_summary,$(BUILDS))
