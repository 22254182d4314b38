# =============================================================================
# Makefile  Lint, elaboration, test, synthesis, formal and mutant targets
# =============================================================================

BUILD_DIR      ?= build
PYTHON         ?= python3
VERILATOR      ?= verilator
SLANG          ?= slang
VERIBLE_FORMAT ?= verible-verilog-format

TOP := pag_top

# -----------------------------------------------------------------------------
# Shipped builds
# -----------------------------------------------------------------------------
# A build is named <variant>_<hardening>. The variant picks the file list
# rtl/pag_<variant>.f and LATENT, the hardening picks RAD_HARD.
BUILDS ?= full_rh full_nr lite_rh lite_nr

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

.PHONY: all lint elab test synth formal mutants coverage
all: lint elab test

include dv/tests.mk
include tools/flow.mk
include tools/pnr.mk
include tools/netlist.mk

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
LINT_TARGETS := $(addprefix lint-,$(BUILDS))
RTL_SOURCES  := $(sort $(shell find rtl -name '*.sv'))

.PHONY: $(LINT_TARGETS) lint-format
lint: lint-format $(LINT_TARGETS)

# The formatter exits with 0 on a file it cannot read or parse, so a file
# passes only with a zero exit and nothing on standard error.
lint-format:
	@echo "lint format"
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "error: $(VERIBLE_FORMAT) is not on PATH; lint needs it" >&2; exit 1; }
	@[ -n "$(RTL_SOURCES)" ] || { echo "error: no RTL source found under rtl/" >&2; exit 1; }
	@failed=0; \
	for file in $(RTL_SOURCES); do \
	  output=$$($(VERIBLE_FORMAT) --verify $$file 2>&1 > /dev/null && echo passed); \
	  if [ "$$output" != passed ]; then \
	    echo "error: $${output:-$$file: the formatter failed}" | head -n 1 >&2; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "format: $(words $(RTL_SOURCES)) files, $$failed failed"; \
	[ $$failed -eq 0 ]

$(LINT_TARGETS): lint-%:
	@echo "lint $*"
	$(VERILATOR) --lint-only -Wall --quiet --top-module $(TOP) \
	  $(addprefix -G,$(call build_params,$*)) \
	  rtl/lint_waivers.vlt -f $(call build_files,$*)
	$(SLANG) --quiet --top $(TOP) -Werror \
	  $(addprefix -G ,$(call build_params,$*)) \
	  -f $(call build_files,$*)

# -----------------------------------------------------------------------------
# Formal
# -----------------------------------------------------------------------------
# One proof per .sby file in formal/, run from the repository root. A proof
# passes only when sby exits with 0, so a failed, undecided or timed-out proof
# counts as failed. abc can hang where TERM is unset and TMPDIR is long, so
# the proofs run with TMPDIR=/tmp.
SBY            ?= sby
SBY_JOBS       ?= 2
FORMAL_TIMEOUT ?= 400
FORMAL_DIR     := $(BUILD_DIR)/formal
FORMAL_PROOFS  := $(sort $(basename $(notdir $(wildcard formal/*.sby))))
FORMAL_RUNS    := $(addprefix formal-,$(FORMAL_PROOFS))

.PHONY: $(FORMAL_RUNS)
formal: $(FORMAL_RUNS)
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if [ "$$(cat $(FORMAL_DIR)/$$proof.result 2>/dev/null)" = PASS ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

$(FORMAL_RUNS): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/$*.result
	@start=$$(date +%s); \
	if TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -j $(SBY_JOBS) \
	    --prefix $(FORMAL_DIR)/$* formal/$*.sby > $(FORMAL_DIR)/$*.log 2>&1; then \
	  result=PASS; \
	else \
	  result=FAIL; \
	fi; \
	echo $$result > $(FORMAL_DIR)/$*.result; \
	echo "$$result formal $* in $$(( $$(date +%s) - start )) s, log $(FORMAL_DIR)/$*.log"

# -----------------------------------------------------------------------------
# Elaboration, tests and mutants
# -----------------------------------------------------------------------------
elab: $(ELAB_TARGETS)

# The longest jobs start first, so that a run on few cores does not end
# on one of them. A parallel make passes over a run whose image or model
# library is still being built and comes back to it only at the end, so every
# image is started ahead of the runs. The full build's testbench image goes
# first. The unit images, the upset tests and other long runs on the team's
# simulator keep the other cores busy while it builds, and the other
# top-level images come last, so that they do not wait for a build slot while
# holding a job of make.
TEST_FIRST := $(filter $(VL_TEST_IMAGES) $(TEST_RUNS), \
  vl-image-_top vl-image-wstore vl-image-wstore_rh0 vl-image-wstore_latent \
  vl-image-wstore_latent_rh0 $(filter-out vl-image-_top% vl-image-wstore%,$(VL_TEST_IMAGES)) \
  $(addprefix run-,$(addsuffix .poppy,upset_campaign_0 upset_campaign_1 \
    upset_campaign_2 upset_campaign_3 upset_unprotected upset_unprotected_latent \
    workload_200 wdog_reset_recovery cf_credit_transient probe_backpressure_long \
    probe_restart_phases upset_hang_recovery)) \
  vl-image-_topRAD_HARD0 vl-image-_topLATENT0 vl-image-_topLATENT0_RAD_HARD0)

test: $(POPPY_MODEL_LIB) model-test $(TEST_FIRST) $(TEST_RUNS)
	@$(call test_summary,$(TEST_RUN_NAMES),$(TEST_DIR)/summary.txt)

# The reference model's own self-test, built without the simulator interface
CC         ?= cc
MODEL_TEST := $(BUILD_DIR)/model/test_model

.PHONY: model-test
model-test:
	@mkdir -p $(dir $(MODEL_TEST))
	$(CC) -O2 -std=c11 -Wall -Wextra -Werror -DPAG_MODEL_SELFTEST -o $(MODEL_TEST) $(TB_MODEL_C)
	$(MODEL_TEST)

# The mutant copies take MUTANT_JOBS test runs at once.
MUTANT_JOBS ?= $(shell nproc)

# A test must pass on the design before it can kill a mutant. The runs of
# make test are those same runs, so the runner takes their verdicts and does
# not repeat them.
MUTANT_BASELINES = $(addprefix run-,$(addsuffix .$(MUTANT_SIMULATOR),$(shell $(PYTHON) scripts/mutants.py tests)))

mutants: $$(MUTANT_BASELINES)
	$(PYTHON) scripts/mutants.py run --build-dir $(BUILD_DIR) --jobs $(MUTANT_JOBS) \
	  --baseline-dir $(TEST_DIR) --baseline-simulator $(MUTANT_SIMULATOR)

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Line, branch and cover-point coverage from the Verilator runs of make test,
# whose images are built with VL_COVERAGE_FLAGS and the exclusions of
# dv/coverage.vlt. Each run leaves build/tests/<test>.coverage.dat.
# verilator_coverage merges them and writes lcov data, lines from the line
# and branch points and branches from the branch points, and lcov prints the
# totals of each unit and of rtl/. coverage-report reads the data that is
# there without running the tests again.
VL_COVERAGE    ?= verilator_coverage
LCOV           ?= lcov
COVERAGE_LIMIT ?= 90
COVERAGE_TESTS ?= $(VERILATOR_TESTS)
COVERAGE_DIR   := $(BUILD_DIR)/coverage
COVERAGE_DATA   = $(foreach t,$(COVERAGE_TESTS),$(TEST_DIR)/$t.coverage.dat)
COVERAGE_UNITS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard rtl/*/*.sv)))))

.PHONY: coverage-report
coverage: $(addprefix run-,$(addsuffix .verilator,$(COVERAGE_TESTS)))
	@$(MAKE) --no-print-directory coverage-report

# Data files
# verilator_coverage reads an empty or garbled file without a word, so each
# file must hold the format's header and nothing but point records.
coverage-report:
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	@for file in $(COVERAGE_DATA); do \
	  if [ ! -s $$file ] || ! head -n 1 $$file | grep -qx '# SystemC::Coverage-3' \
	      || grep -qv -e '^# SystemC::Coverage-3$$' -e "^C '.*' [0-9][0-9]*$$" $$file; then \
	    echo "FAIL coverage data $$file is missing, empty or garbled"; exit 1; \
	  fi; \
	done

# Exclusions
# Verilator takes a line range that holds no code without a word, so each
# range must lie inside its file and start on a line of code.
	@awk '$$1 == "coverage_off" && $$4 == "-lines" { \
	  file = $$3; gsub(/"/, "", file); split($$5, range, "-"); line = 0; text = ""; \
	  while ((getline source < file) > 0) if (++line == range[1]) text = source; \
	  close(file); \
	  if (text !~ /[A-Za-z]/ || line < range[range[2] ? 2 : 1]) { \
	    print "FAIL " FILENAME ": " file " lines " $$5 " are not lines of code"; bad = 1 } } \
	  END { exit bad }' dv/coverage.vlt dv/coverage_top.vlt

# Line and branch figures
	$(VL_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DATA)
	$(VL_COVERAGE) --filter-type line --write-info $(COVERAGE_DIR)/line.info $(COVERAGE_DIR)/merged.dat
	$(VL_COVERAGE) --filter-type branch --write-info $(COVERAGE_DIR)/branch.info $(COVERAGE_DIR)/merged.dat
	$(LCOV) --quiet --add-tracefile $(COVERAGE_DIR)/line.info \
	  --add-tracefile $(COVERAGE_DIR)/branch.info --output-file $(COVERAGE_DIR)/lines.info
	@printf '%-10s %-34s %s\n' Unit Lines Branches
	@cd $(COVERAGE_DIR) && for unit in $(COVERAGE_UNITS) total; do \
	  files="rtl/$$unit/*"; [ $$unit = total ] && files="rtl/*"; \
	  $(LCOV) --summary lines.info --include "$$files" > $$unit.lines 2>&1; \
	  $(LCOV) --summary branch.info --include "$$files" --branch-coverage > $$unit.branches 2>&1; \
	  printf '%-10s %-34s %s\n' $$unit "$$(grep -h 'lines\.\.\.' $$unit.lines | cut -d: -f2)" \
	    "$$(grep -h 'branches\.\.\.' $$unit.branches | cut -d: -f2)"; \
	done | tee figures.txt
	@awk -v limit=$(COVERAGE_LIMIT) 'NF != 11 || $$2 + 0 < limit || $$7 + 0 < limit { \
	  print "FAIL " $$1 ": lines or branches under " limit " % or without data" }' \
	  $(COVERAGE_DIR)/figures.txt > $(COVERAGE_DIR)/failures.txt

# Cover points
# Every legal bin of every covergroup named cp_* and every cover property
# named cp_* must be hit. The annotated sources list each point under its
# source line with its count, so illegal and ignored bins are told by the
# line above them.
	$(VL_COVERAGE) --annotate $(COVERAGE_DIR)/annotated --annotate-points --annotate-all \
	  $(COVERAGE_DIR)/merged.dat > /dev/null
	@find $(COVERAGE_DIR)/annotated -type f -exec cat {} + | awk ' \
	  !/ point: / { skip = /(illegal|ignore)_bins/; next } \
	  skip || !/ type=(covergroup|user) / || !/hier=[^ ]*cp_/ { next } \
	  { hier = $$NF; sub(/^hier=/, "", hier); point = hier; \
	    if (/ type=covergroup /) sub(/\.[^.]*$$/, "", point); \
	    count = $$1 < 0 ? -$$1 : $$1; hits[point] += count; bin[hier] += count; owner[hier] = point } \
	  END { for (b in bin) { bins[owner[b]]++; if (bin[b]) hit[owner[b]]++ } \
	    for (p in hits) printf "%-60s %12d  bins %d of %d\n", p, hits[p], hit[p], bins[p] }' \
	  | sort | tee $(COVERAGE_DIR)/points.txt
	@awk '$$4 != $$6 { print "FAIL cover point " $$1 ": " $$4 " of " $$6 " bins hit" } \
	  END { if (!NR) print "FAIL no cover point named cp_*" }' \
	  $(COVERAGE_DIR)/points.txt >> $(COVERAGE_DIR)/failures.txt
	@cat $(COVERAGE_DIR)/failures.txt; [ ! -s $(COVERAGE_DIR)/failures.txt ] && echo "PASS coverage"

# Every shipped build at the slow corner, outside CI
synth: $(SYNTH_RUNS)
	@$(call synth_summary,$(BUILDS))
