# =============================================================================
# flow.mk  Tool commands for elaboration, synthesis and simulation
# =============================================================================

GATESYN ?= gatesyn
POPPY   ?= poppy
SYNTHREPORT := $(PYTHON) tools/synthreport.py

TEST_DIR := $(BUILD_DIR)/tests
VL_DIR   := $(BUILD_DIR)/sim/verilator

# -----------------------------------------------------------------------------
# Tool check
# -----------------------------------------------------------------------------
.PHONY: check-tools
check-tools:
	@missing=0; \
	for tool in $(GATESYN) $(POPPY) $(VERILATOR) $(SLANG) $(CC) $(CXX) timeout flock; do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH; the flow needs it" >&2; missing=1; }; \
	done; \
	exit $$missing

# -----------------------------------------------------------------------------
# Run records
# -----------------------------------------------------------------------------
# Every run leaves <dir>/<run>.status, a word (pass, fail, error, timeout)
# and its reason, and exits 0, so that make -k reaches the summary, which
# judges the records. A simulator may put the time in brackets ahead of its
# message.
BAD_LINE := ^(\[[^]]*\][[:space:]]*)?(FAIL|%?(Error|ERROR|error|Fatal|FATAL|fatal)\b)

# $(call run_start,dir,run,seed,files that must exist,testbench top)
run_start = log=$1/$2.log; status=$1/$2.status; rm -f $$log $$status; \
  start=$$(date +%s); word=; detail=; \
  case '$3' in ''|0*|*[!0-9]*) word=error; detail="seed $3 is not a whole number from 1";; esac; \
  [ -n '$5' ] || { word=error; detail="no testbench top is registered"; }; \
  for need in $4; do [ -f $$need ] || { word=error; detail="missing $$need"; break; }; done; \
  [ -z "$$word" ] || echo "$$detail" > $$log

# $(call run_judge,names that may follow PASS) after the simulator's exit
# code was left in code. A signal after a checker's message is the test
# failing; without one it is a crash of the simulator.
run_judge = bad=$$(grep -s -m 1 -E '$(BAD_LINE)' $$log); \
  if [ -n "$$word" ]; then :; \
  elif [ $$code -eq 124 ] || [ $$code -eq 137 ]; then \
    word=timeout; detail="wall-clock timeout after $$(( $$(date +%s) - start )) s"; \
  elif [ $$code -gt 128 ] && [ -z "$$bad" ]; then word=error; detail="killed by signal $$((code - 128))"; \
  elif [ $$code -ne 0 ]; then word=fail; detail="$${bad:-exit code $$code}"; \
  elif [ -n "$$bad" ]; then word=fail; detail="$$bad"; \
  elif ! grep -q -E '^PASS ($(subst $(space),|,$(strip $1)))([[:space:]]|$$)' $$log; then \
    word=fail; detail="no line PASS $(subst $(space), or ,$(strip $1))"; \
  else word=pass; fi

# $(call run_end,run)
run_end = echo "$$word $$detail" > $$status; \
  printf '%-10s %-32s %7s s%s\n' $$word $1 $$(( $$(date +%s) - start )) \
    "$$([ $$word = pass ] || echo "  $$detail, see $$log")"

# $(call run_summary,dir,known failures,registered tests,simulators,runs,file)
# A known failure still runs and is counted as skipped. An entry of
# KNOWN_FAILING is a test or one run of it.
run_summary = passed=0; failed=0; skipped=0; out=$(or $6,$1/summary.last); \
  mkdir -p $(dir $(or $6,$1/summary.last)); : > $$out; \
  for known in $2; do \
    case " $3 $(foreach t,$3,$(addprefix $t.,$4)) " in *" $$known "*) ;; \
    *) echo "error      KNOWN_FAILING names no registered test: $$known" >> $$out; \
       failed=$$((failed + 1));; esac; \
  done; \
  for run in $5; do \
    word=; detail=; [ -f $1/$$run.status ] && read -r word detail < $1/$$run.status; \
    case " $2 " in *" $${run%.*} "*|*" $$run "*) known=1;; *) known=0;; esac; \
    if [ "$$word" = pass ]; then passed=$$((passed + 1)); \
      [ $$known = 0 ] || echo "unexpected-pass $$run" >> $$out; \
    elif [ $$known = 1 ]; then skipped=$$((skipped + 1)); echo "known-fail $$run" >> $$out; \
    else failed=$$((failed + 1)); \
      printf '%-10s %s: %s\n' "$${word:-error}" $$run "$${detail:-no result}" >> $$out; fi; \
  done; \
  counts="$$passed passed, $$failed failed"; [ $$skipped = 0 ] || counts="$$counts, $$skipped skipped"; \
  echo "$$counts" >> $$out; cat $$out; \
  [ $$failed = 0 ]

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
# Clock gate and macro wrappers that must stay black boxes
ELAB_BLACKBOXES ?=

ELAB_TARGETS := $(addprefix elab-,$(BUILDS))

.PHONY: $(ELAB_TARGETS)
$(ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@log=$(BUILD_DIR)/elab/$*.log; \
	timeout 1800 $(GATESYN) --no-guess lint --top $(TOP) \
	  --rules chip --no-latches --portable \
	  $(addprefix -G ,$(call build_params,$*)) \
	  $(addprefix --blackbox ,$(ELAB_BLACKBOXES)) \
	  -f $(call build_files,$*) > $$log 2>&1; code=$$?; \
	findings=$$(grep -c -E '^(ERROR|Error|Warning|WARNING|CRITICAL)\b' $$log); \
	if [ $$code = 0 ] && [ $$findings = 0 ]; then echo "elab $*: clean"; exit 0; fi; \
	grep -E '^(ERROR|Error|Warning|WARNING|CRITICAL)\b' $$log | sed 's/^/  /'; \
	echo "elab $*: FAILED (exit code $$code, $$findings findings), see $$log"; exit 1

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Slow corner of the kit. The SRAM macros' Liberty files follow the standard
# cells, because the first library read sets the units.
SYNTH_DIR     := $(BUILD_DIR)/synth
SYNTH_SDC     ?= syn/pag_top.sdc
SYNTH_CORNER  ?= slow_1p08V_125C
SYNTH_THREADS ?= $(shell nproc 2>/dev/null || echo 2)
SYNTH_TIMEOUT ?= 3600

IHP_REF         = $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYNTH_CELL_LIB  = $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_$(SYNTH_CORNER).lib
SYNTH_SRAM_LIBS = $(sort $(wildcard $(IHP_REF)/sg13g2_sram/lib/*_$(SYNTH_CORNER).lib))
SYNTH_LIBS      = $(SYNTH_CELL_LIB) $(SYNTH_SRAM_LIBS)
SYNTH_LEFS      = $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef \
                  $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
                  $(sort $(wildcard $(IHP_REF)/sg13g2_sram/lef/*.lef))

# Cells that the layout platform bars
SYNTH_DONT_USE := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

# The units stay modules, so that area and paths are reported by unit.
# The LATENT arrays exist in the full builds only.
SYNTH_KEEP := pag_rst_sync pag_ingest pag_blockscan pag_seq pag_refstore \
              pag_mode pag_bcode pag_link pag_wstore pag_mon
synth_keep  = $(SYNTH_KEEP) $(if $(filter full,$(call build_variant,$1)),pag_enc pag_dec)

# XOR networks (CRC, SECDED) are rebuilt as trees. Left to sharing, the row
# CRC of 128 bits a cycle became a chain of 45 gates.
SYNTH_REBUILD := parities

# With SYNTH_STAGES=1 a run also writes the inner stages and the netlist with
# its kept modules, which the equivalence checks read. Neither changes the
# flat netlist.
SYNTH_STAGES ?=
synth_extra   = $(if $(SYNTH_STAGES),-stages $(SYNTH_DIR)/$1/stages -hier $(SYNTH_DIR)/$1/$(TOP).hier.v)

SYNTH_RUNS    := $(addprefix synth-run-,$(BUILDS))
SYNTH_TARGETS := $(addprefix synth-,$(BUILDS))

# $(call synth_gatesyn,folder,top,file list,constraints,options) runs
# synth.tcl with its log, run time and a line on the outcome
synth_gatesyn = start=$$(date +%s); \
  timeout $(SYNTH_TIMEOUT) $(GATESYN) tools/synth.tcl -top $2 -files $3 -sdc $4 -out $1 \
    -define PAG_SRAM_MACROS $(addprefix -lib ,$(SYNTH_LIBS)) $(addprefix -lef ,$(SYNTH_LEFS)) \
    $(addprefix -dont_use ,$(SYNTH_DONT_USE)) $(addprefix -rebuild ,$(SYNTH_REBUILD)) $5 \
    > $1/synth.log 2>&1; code=$$?; \
  echo $$(( $$(date +%s) - start )) > $1/runtime.txt; \
  if [ $$code = 124 ]; then echo "synthesis FAILED (wall-clock timeout after $(SYNTH_TIMEOUT) s), see $1/synth.log"; \
  elif [ $$code != 0 ]; then echo "synthesis FAILED (exit code $$code), see $1/synth.log"; \
  else echo "synthesis finished in $$(cat $1/runtime.txt) s, log $1/synth.log"; fi; \
  [ $$code = 0 ]

# $(call synth_tmr,folder,name) prints the verdict of the triplication count
synth_tmr = if grep -q '^PASS tmr' $1/tmr.txt 2>/dev/null; then tail -n 1 $1/tmr.txt; \
  else grep -s -E '^(FAILED|tmr )' $1/tmr.txt || echo "tmr $2: FAILED, no count in $1/tmr.txt"; false; fi

# Each run records its verdict in its own folder and exits 0, so that every
# build is synthesized and checked. The targets synth and synth-<build> judge
# the records.
.PHONY: $(SYNTH_RUNS) $(SYNTH_TARGETS)
$(SYNTH_RUNS): synth-run-%:
	@rm -rf $(SYNTH_DIR)/$* && mkdir -p $(SYNTH_DIR)/$*
	@failed=""; \
	if [ -z "$(PDK_ROOT)" ] || [ ! -f "$(SYNTH_CELL_LIB)" ] || [ -z "$(SYNTH_SRAM_LIBS)" ]; then \
	  echo "synth $*: the IHP SG13G2 libraries are not found under PDK_ROOT"; \
	  failed="libraries"; \
	elif ! { $(call synth_gatesyn,$(SYNTH_DIR)/$*,$(TOP),$(call build_files,$*),$(SYNTH_SDC), \
	    -threads $(SYNTH_THREADS) $(addprefix -param ,$(call build_params,$*)) \
	    $(addprefix -keep ,$(call synth_keep,$*)) $(call synth_extra,$*) \
	    -tmr $* -rad_hard $(rad_hard.$(call build_hardening,$*))); }; then \
	  failed="synthesis"; \
	else \
	  $(SYNTHREPORT) --name $* --dir $(SYNTH_DIR)/$* \
	    --summary $(SYNTH_DIR)/$*/summary.txt || failed="timing or reports"; \
	  echo; \
	  $(call synth_tmr,$(SYNTH_DIR)/$*,$*) || failed="$$failed triplication"; \
	fi; \
	if [ -n "$$failed" ]; then echo "fail $$failed" > $(SYNTH_DIR)/$*/status; \
	else echo pass > $(SYNTH_DIR)/$*/status; fi

$(SYNTH_TARGETS): synth-%: synth-run-%
	@$(call synth_summary,$*)

# $(call synth_summary,builds)
synth_summary = passed=0; failed=0; \
  for build in $1; do \
    word=; reason=; [ -f $(SYNTH_DIR)/$$build/status ] && read -r word reason < $(SYNTH_DIR)/$$build/status; \
    if [ "$$word" = pass ]; then passed=$$((passed + 1)); \
      echo "pass       synth $$build, see $(SYNTH_DIR)/$$build/summary.txt"; \
    else failed=$$((failed + 1)); \
      echo "fail       synth $$build: $${reason:-no result}, see $(SYNTH_DIR)/$$build"; fi; \
  done; \
  echo "$$passed passed, $$failed failed"; [ $$failed = 0 ]

# -----------------------------------------------------------------------------
# Test registry
# -----------------------------------------------------------------------------
SIMULATORS       := poppy verilator
MUTANT_SIMULATOR := poppy
POPPY_THREADS    ?= 1
VERILATOR_JOBS   ?= 2
# Split C++ at -O1 builds the top-level testbench in under two minutes; at the
# default -Os one unsplit file took gcc over ten. On a loaded machine the full
# build's testbench with the upset injectors took about fifteen. Unit tests
# run for seconds, so their images are built at -O0.
#
# Verilator joins its C++ files into one per build job. For the top-level
# testbench one joined file of 33 MB took gcc over 8 CPU minutes at -O1,
# where the same files one by one took about 5, so the top-level images
# keep them apart.
VERILATOR_OPT      ?= -O1
VERILATOR_UNIT_OPT ?= -O0
BUILD_TIMEOUT      ?= 2400

# Line, branch and user coverage of every Verilator image, and the data file
# of each run, which make coverage merges. The run options are expanded for
# each run, so they name the run's own file with $*. The common cells are
# counted in their own unit tests only (VL_COVERAGE_UNIT_VLT), and every
# other image leaves them out (VL_COVERAGE_TOP_VLT), because their thousands
# of instances in the triplicated state grew the C++ of the top-level images
# by a third and the CPU time of the wstore image by half.
VL_COVERAGE_FLAGS     ?= --coverage-line --coverage-user
VL_COVERAGE_UNIT_VLT  ?= dv/coverage.vlt
VL_COVERAGE_TOP_VLT   ?= dv/coverage_top.vlt
VL_COVERAGE_RUN_FLAGS ?= +verilator+coverage+file+$(TEST_DIR)/$*.coverage.dat

# Only the product's top-level image (full build, RAD_HARD=1) takes line
# coverage and -O1. The images of the reduced builds carry the cover points
# alone and are compiled at -O0 like the unit images, because each top-level
# image cost about a quarter hour of CPU time and CI must fit two cores. The
# RTL of the reduced builds is reached by the unit tests of both settings.
VL_FULL_IMAGE             ?= _top
VL_COVERAGE_REDUCED_FLAGS ?= --coverage-user

# Gate deduplication merges nothing in the top-level testbench, yet it took
# seven of the eight CPU minutes that Verilator itself spent on each image.
# Without it the C++ of the image is the same, byte for byte.
VL_TOP_FLAGS ?= -fno-dedup

# The refstore testbench loops over its cases, and Verilator unrolled those
# loops with every task inlined in each pass, into 11 MB of C++. Kept as
# loops, the image holds 0.6 MB with the same coverage data, and the builds
# and runs of both refstore images took 92 CPU seconds against 152. The other
# unit images keep the default. Kept as loops, their RTL ran up to twice as
# slow, and in bcode, mode and wstore the loops hold coverage points that an
# unrolled build never counted, which changed the figures.
VL_LOOP_FLAGS  ?= --unroll-count 1
VL_LOOP_IMAGES ?= refstore refstore_rh0

# A unit image is compiled as one C++ file, without precompiled headers.
# Split, each of its small files cost gcc about two CPU seconds of headers
# and the two headers it precompiled five each, so the link image took 36 CPU
# seconds against 9 as one file, and mode_latent 61 against 37. The weight
# store images (15 to 35 MB of C++) and the top-level images stay split,
# because one file of 35 MB took gcc 184 CPU seconds and 1.8 GB.
VL_UNIT_FLAGS  ?= -MAKEFLAGS VM_PARALLEL_BUILDS=0
VL_SPLIT_UNITS ?= wstore wstore_rh0 wstore_latent wstore_latent_rh0

# The Verilator run-time library is the same in every image, so with ccache
# on PATH it is compiled once a run.
VL_OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
VL_CCACHE_DIR := $(abspath $(BUILD_DIR)/ccache)

ALL_TESTS := $(UNIT_TESTS) $(TOP_TESTS)

ifneq ($(words $(ALL_TESTS)),$(words $(sort $(ALL_TESTS))))
  $(error a test name is registered twice: $(ALL_TESTS))
endif
$(foreach t,$(ALL_TESTS),$(if $(findstring .,$t),$(error test name $t holds a dot)))

is_top       = $(filter $1,$(TOP_TESTS))
test_files   = $(or $($1.files),$(if $(call is_top,$1),$(TB_TOP_FILES)))
test_top     = $(or $($1.top),$(if $(call is_top,$1),$(TB_TOP)))
test_c       = $(if $(call is_top,$1),$(TB_MODEL_C)) $($1.c)
test_seed    = $(or $($1.seed),$(SEED))
test_timeout = $(or $($1.timeout),$(TEST_TIMEOUT))
test_args    = +test=$1 +seed=$(call test_seed,$1) $($1.plusargs)
pass_names   = $1 $(if $(call is_top,$1),,$(call test_top,$1))
test_options = $(strip $(addprefix -D,$($1.defines)) $($1.options))

# Top-level tests share one compiled testbench per set of parameters and
# defines unless they change its other inputs. The image of parameters and
# defines P is named _topP.
empty          :=
space          := $(empty) $(empty)
test_own_image = $(or $(if $(call is_top,$1),,1),$($1.files),$($1.top),$($1.c),$($1.options))
top_image      = _top$(subst $(space),_,$(subst =,,$(strip $($1.params) $($1.defines))))
test_image     = $(if $(call test_own_image,$1),$(image_of.$1),$(call top_image,$1))

# Tests of their own image that differ only in seed or plusargs build one
# image, named after the first of them.
same_text      = $(if $(subst x$1,,x$2)$(subst x$2,,x$1),,1)
image_inputs   = $(strip $(call test_files,$1) | $(call test_top,$1) | $(call test_c,$1) | $($1.params) | $(call test_options,$1))
OWN_IMAGE_TESTS := $(foreach t,$(ALL_TESTS),$(if $(call test_own_image,$t),$t))
$(foreach t,$(OWN_IMAGE_TESTS),$(eval image_of.$t := $(firstword $(foreach u,$(OWN_IMAGE_TESTS),$(if $(call same_text,$(call image_inputs,$t),$(call image_inputs,$u)),$u)))))
is_top_image   = $(filter _top%,$1)
image_files    = $(if $(call is_top_image,$1),$(TB_TOP_FILES),$(call test_files,$1))
image_top      = $(if $(call is_top_image,$1),$(TB_TOP),$(call test_top,$1))
image_c        = $(if $(call is_top_image,$1),$(TB_MODEL_C),$(call test_c,$1))
image_params   = $(if $(call is_top_image,$1),$(image$1.params),$($1.params))
image_options  = $(if $(call is_top_image,$1),$(image$1.options),$(call test_options,$1))

$(foreach t,$(TOP_TESTS),$(if $(call test_own_image,$t),,$(eval image$(call top_image,$t).params := $($t.params))$(eval image$(call top_image,$t).options := $(call test_options,$t))))
image_objects  = $(foreach c,$(call image_c,$1),$(abspath $(VL_DIR)/$1/c/$(notdir $(c:.c=.o))))
image_is_top   = $(or $(call is_top_image,$1),$(call is_top,$1))
image_is_full  = $(filter $(VL_FULL_IMAGE),$1)
image_opt      = $(if $(call image_is_full,$1),$(VERILATOR_OPT),$(VERILATOR_UNIT_OPT))
image_top_opts = $(if $(call image_is_top,$1),--output-groups 0 $(VL_TOP_FLAGS),$(if $(filter $(VL_SPLIT_UNITS),$1),,$(VL_UNIT_FLAGS)) $(if $(filter $(VL_LOOP_IMAGES),$1),$(VL_LOOP_FLAGS)))
image_vlt      = $(if $(filter dv/unit/common/%,$(call image_files,$1)),$(VL_COVERAGE_UNIT_VLT),$(VL_COVERAGE_TOP_VLT))
image_coverage = $(if $(VL_COVERAGE_FLAGS),$(if $(call image_is_top,$1),$(if $(call image_is_full,$1),$(VL_COVERAGE_FLAGS) $(VL_COVERAGE_TOP_VLT),$(VL_COVERAGE_REDUCED_FLAGS)),$(VL_COVERAGE_FLAGS) $(call image_vlt,$1)))

# A test runs on the simulators named in NAME.sims, or on every one.
test_sims      = $(or $($1.sims),$(SIMULATORS))
$(foreach t,$(ALL_TESTS),$(if $(filter-out $(SIMULATORS),$($t.sims)),$(error $t.sims names an unknown simulator: $($t.sims))))

TEST_RUN_NAMES := $(foreach t,$(ALL_TESTS),$(addprefix $t.,$(call test_sims,$t)))
TEST_RUNS      := $(addprefix run-,$(TEST_RUN_NAMES))
POPPY_RUNS     := $(addprefix run-,$(addsuffix .poppy,$(ALL_TESTS)))
VERILATOR_RUNS := $(addprefix run-,$(addsuffix .verilator,$(ALL_TESTS)))
VERILATOR_TESTS := $(foreach t,$(ALL_TESTS),$(if $(filter verilator,$(call test_sims,$t)),$t))
VL_IMAGES      := $(addprefix vl-image-,$(sort $(foreach t,$(ALL_TESTS),$(call test_image,$t))))
VL_TEST_IMAGES := $(addprefix vl-image-,$(sort $(foreach t,$(VERILATOR_TESTS),$(call test_image,$t))))
TEST_ONE       := $(addprefix test-,$(ALL_TESTS))
MUTANT_TESTS   := $(addprefix mutant-test-,$(ALL_TESTS))

.PHONY: $(TEST_RUNS) $(VL_IMAGES) $(TEST_ONE) $(MUTANT_TESTS)

# $(call test_summary,runs,file to write)
test_summary = $(call run_summary,$(TEST_DIR),$(KNOWN_FAILING),$(ALL_TESTS),$(SIMULATORS),$1,$2)

# -----------------------------------------------------------------------------
# Team simulator
# -----------------------------------------------------------------------------
# Poppy compiles the testbench with every run and cannot share one compile
# between runs that call C (its cache and batch mode leave such designs out).
# The reference model is built once as a shared library, so that a top-level
# run compiles only the SystemVerilog.
POPPY_DIR       := $(BUILD_DIR)/sim/poppy
POPPY_MODEL     := $(POPPY_DIR)/libpag_model
POPPY_MODEL_LIB := $(POPPY_MODEL).so

poppy_c   = $(if $(call is_top,$1),-sv_lib $(POPPY_MODEL)) $($1.c)
poppy_lib = $(if $(call is_top,$1),$(POPPY_MODEL_LIB))

$(POPPY_MODEL_LIB): $(TB_MODEL_C)
	@mkdir -p $(dir $@)
	$(CC) $(DPI_CFLAGS) -shared -o $@ $(TB_MODEL_C)

# -----------------------------------------------------------------------------
# Verilator
# -----------------------------------------------------------------------------
VERILATOR_ROOT_DIR = $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)
DPI_CFLAGS         = -O2 -fPIC -std=gnu11 -I$(VERILATOR_ROOT_DIR)/include/vltstd

# A C++ build of the top-level testbench peaked at 6 to 8 GB while Verilator
# copied the testbench's helpers into every call site, and make -j with one
# build per core ran the machine out of memory. With those helpers out of line
# a top-level build peaks at about 0.5 GB. Top-level builds still take one of
# a few slots, one per 2 GB of memory available when make starts, and wait for
# a free one, so that a loaded machine does not start them all at once. A unit image
# peaks under 1 GB and takes no slot, so that it never waits for a top-level
# build while holding a job of make. A failed build leaves its reason in
# build.status, which each run of the image reports.
VL_BUILD_SLOTS := $(shell awk '/^MemAvailable/ { n = int($$2 / 2097152); print (n < 1 ? 1 : n) }' /proc/meminfo 2>/dev/null || echo 1)

$(VL_IMAGES): vl-image-%:
	@mkdir -p $(VL_DIR)/$*/c
	@log=$(VL_DIR)/$*/build.log; status=$(VL_DIR)/$*/build.status; rm -f $$status; : > $$log; \
	problem=; \
	[ -n '$(call image_top,$*)' ] || problem="no testbench top is registered"; \
	for need in $(call image_files,$*) $(call image_c,$*); do \
	  [ -f $$need ] || { problem="missing $$need"; break; }; \
	done; \
	if [ -z "$$problem" ]; then \
	  while $(if $(call image_is_top,$*),:,false); do \
	    for slot in $$(seq 0 $$(( $(VL_BUILD_SLOTS) - 1 ))); do \
	      exec 9> $(VL_DIR)/.build-slot-$$slot; flock -n 9 && break 2; \
	    done; \
	    sleep 2; \
	  done; \
	  { $(foreach c,$(call image_c,$*),$(CC) $(DPI_CFLAGS) -c $c -o $(VL_DIR)/$*/c/$(notdir $(c:.c=.o)) &&) \
	    env OBJCACHE=$(VL_OBJCACHE) CCACHE_DIR=$(VL_CCACHE_DIR) \
	    timeout $(BUILD_TIMEOUT) $(VERILATOR) --binary --assert --timing \
	    --x-assign unique --x-initial unique \
	    -Wno-fatal -Wno-lint -Wno-style -j $(VERILATOR_JOBS) \
	    --output-split 5000 --output-split-cfuncs 500 $(call image_top_opts,$*) \
	    -CFLAGS $(call image_opt,$*) \
	    $(call image_coverage,$*) \
	    --top-module $(call image_top,$*) \
	    $(addprefix -G,$(call image_params,$*)) $(call image_options,$*) \
	    -Mdir $(VL_DIR)/$*/obj -o sim \
	    $(addprefix -f ,$(call image_files,$*)) $(call image_objects,$*); } >> $$log 2>&1; \
	  code=$$?; \
	  [ $$code = 0 ] || problem="exit code $$code$$([ $$code != 124 ] || echo ', wall-clock timeout')"; \
	fi; \
	if [ -n "$$problem" ]; then \
	  echo "error $$problem" > $$status; echo "error      build $*: $$problem, see $$log"; \
	else echo ok > $$status; fi

.SECONDEXPANSION:

# How a Poppy run ended, from the status file named in state
poppy_ended = ended=$$(awk 'NF { print $$1; exit }' $$state 2>/dev/null); \
  case "$$code:$$ended" in 124:*|137:*|*:ran) ;; \
    *:refused) word=error; detail="the simulator refused the sources";; \
    *:stopped) word=error; detail="the simulator stopped on a fault";; \
    *:) word=error; detail="the simulator wrote no status";; \
    *) word=error; detail="unknown simulator status $$ended";; esac

# Top-level runs start the design from a random two-state state drawn from
# the test seed, so reset must clear every control register. The simulator
# writes how the run ended (ran, refused, stopped) to its state file.
$(POPPY_RUNS): run-%.poppy: $$(call poppy_lib,$$*)
	@mkdir -p $(TEST_DIR)
	@state=$(TEST_DIR)/$*.poppy.state; rm -f $$state; \
	$(call run_start,$(TEST_DIR),$*.poppy,$(call test_seed,$*),$(call test_files,$*) $(call test_c,$*),$(call test_top,$*)); \
	if [ -z "$$word" ]; then \
	  timeout -k 10 $(call test_timeout,$*) $(POPPY) sim $(call test_options,$*) \
	    $(addprefix -f ,$(call test_files,$*)) $(call poppy_c,$*) \
	    --top $(call test_top,$*) --seed $(call test_seed,$*) \
	    --threads $(POPPY_THREADS) \
	    $(addprefix -G ,$($*.params)) \
	    $(if $(call is_top,$*),--two-state=random:$(call test_seed,$*) --two-state-module $(TOP)) \
	    --status $$state --status-ended \
	    $(call test_args,$*) > $$log 2>&1; code=$$?; \
	  $(poppy_ended); \
	fi; \
	$(call run_judge,$(call pass_names,$*)); \
	$(call run_end,$*.poppy)

# Verilator draws a fresh seed for 0, so a run would not repeat.
$(VERILATOR_RUNS): run-%.verilator: vl-image-$$(call test_image,$$*)
	@mkdir -p $(TEST_DIR)
	@rm -f $(TEST_DIR)/$*.coverage.dat
	@image=$(VL_DIR)/$(call test_image,$*); \
	$(call run_start,$(TEST_DIR),$*.verilator,$(call test_seed,$*),,sim); \
	if [ -z "$$word" ] && [ "$$(cut -d ' ' -f 1 $$image/build.status 2>/dev/null)" != ok ]; then \
	  word=error; detail="build failed: $$(cut -s -d ' ' -f 2- $$image/build.status 2>/dev/null || echo 'no build status')"; \
	  { echo "$$detail"; cat $$image/build.log; } > $$log 2>/dev/null; \
	elif [ -z "$$word" ]; then \
	  timeout -k 10 $(call test_timeout,$*) $$image/obj/sim $(call test_args,$*) \
	    +verilator+seed+$(call test_seed,$*) \
	    $(if $(call is_top,$*),+verilator+rand+reset+2) $(VL_COVERAGE_RUN_FLAGS) > $$log 2>&1; \
	  code=$$?; \
	fi; \
	$(call run_judge,$(call pass_names,$*)); \
	$(call run_end,$*.verilator)

# -----------------------------------------------------------------------------
# Single tests
# -----------------------------------------------------------------------------
$(TEST_ONE): test-%: $$(addprefix run-$$*.,$$(call test_sims,$$*))
	@$(call test_summary,$(addprefix $*.,$(call test_sims,$*)))

# The mutant runner reads one status word from a fixed place.
$(MUTANT_TESTS): mutant-test-%: run-$$*.$$(MUTANT_SIMULATOR)
	@cp $(TEST_DIR)/$*.$(MUTANT_SIMULATOR).status $(BUILD_DIR)/mutant-test.status
