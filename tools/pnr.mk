# =============================================================================
# pnr.mk  Tool commands for unit synthesis, layout and netlist checks
# =============================================================================

LAYPNR  ?= laypnr
EQCHECK ?= eqcheck

PNR_BUILD   := full_rh
PNR_UNITS   := pag_ingest pag_blockscan pag_refstore pag_enc pag_dec pag_mode \
               pag_bcode pag_link pag_wstore pag_seq pag_mon pag_rst_sync
PNR_DIR     := $(BUILD_DIR)/pnr
PNR_CONFIG  := pnr/config.mk
PNR_SDC     := pnr/pag_unit.sdc
PNR_REPORT  := $(PYTHON) pnr/report.py
PNR_CORES   ?= 6
PNR_TIMEOUT ?= 10800
EQ_TIMEOUT  ?= 3600

# Units whose registers or reset synchronizer chains are triplicated in a
# RAD_HARD build
PNR_TMR_UNITS := pag_ingest pag_blockscan pag_refstore pag_mode pag_bcode \
                 pag_link pag_wstore pag_seq pag_mon pag_rst_sync

# Parameters and reset ports of each unit as the top level sets them. The
# coder arrays take neither parameter nor triplicated reset, and the reset
# synchronizer takes the chip's reset pin.
pnr_params = $(if $(filter pag_enc pag_dec,$1),,$(if $(filter pag_mode pag_wstore,$1),LATENT=$(latent.full)) \
             RAD_HARD=$(rad_hard.rh)) $(PNR_PARAMS.$1)
pnr_resets = $(if $(filter pag_rst_sync,$1),rst_n_i,rst_n $(if $(filter pag_enc pag_dec,$1),,rst_tmr_n))

pnr_flow    = $(PNR_DIR)/$1/flow
pnr_results = $(call pnr_flow,$1)/results/ihp-sg13g2/$1/base
pnr_netlist = $(call pnr_results,$1)/6_final.v
pnr_make    = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) PNR_UNIT=$1 \
              WORK_HOME=$(abspath $(call pnr_flow,$1)) \
              SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$1/synth/$1.v) \
              OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES)

PNR_SYNTH_RUNS  := $(addprefix pnr-synth-,$(PNR_UNITS))
PNR_LAYOUT_RUNS := $(addprefix pnr-layout-,$(PNR_UNITS))
PNR_EQ_RUNS     := $(addprefix pnr-eq-,$(PNR_UNITS))
PNR_TMR_RUNS    := $(addprefix pnr-tmr-,$(PNR_TMR_UNITS))
PNR_TARGETS     := $(addprefix pnr-,$(PNR_UNITS))

.PHONY: pnr pnr-report $(PNR_SYNTH_RUNS) $(PNR_LAYOUT_RUNS) $(PNR_EQ_RUNS) $(PNR_TMR_RUNS) \
        $(PNR_TARGETS)

# -----------------------------------------------------------------------------
# Unit synthesis
# -----------------------------------------------------------------------------
# Each unit is synthesized alone with the layout's constraints. The stages and
# the reference are written for the equivalence check of the routed netlist.
# Units with triplicated registers count them in the netlist of synthesis
# (tmr.txt beside it) and write the registers of the RTL for the count in the
# routed netlist.
$(PNR_SYNTH_RUNS): pnr-synth-%:
	@rm -rf $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/eq $(PNR_DIR)/$*/tmr.txt \
	  && mkdir -p $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/eq/in
	@$(call synth_gatesyn,$(PNR_DIR)/$*/synth,$*,$(call build_files,$(PNR_BUILD)),$(PNR_SDC), \
	  -threads $(PNR_CORES) $(addprefix -param ,$(call pnr_params,$*)) \
	  $(addprefix -reset ,$(call pnr_resets,$*)) \
	  $(if $(filter $*,$(PNR_TMR_UNITS)),-tmr $* -rad_hard 1) \
	  -stages $(PNR_DIR)/$*/eq/in/stages -reference $(PNR_DIR)/$*/eq/in/ref.v)
	@$(SYNTHREPORT) --name $* --dir $(PNR_DIR)/$*/synth --summary $(PNR_DIR)/$*/synth/summary.txt
	@$(if $(filter $*,$(PNR_TMR_UNITS)),$(call synth_tmr,$(PNR_DIR)/$*/synth,$*))

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# The stock flow runs the router in place of openroad on the unit's netlist.
# Its steps must run in order, so it takes no jobs from a parallel make.
# The verdicts of the last netlist checks go with the old layout.
$(PNR_LAYOUT_RUNS): pnr-layout-%:
	@rm -rf $(call pnr_flow,$*) $(PNR_DIR)/$*/eq/status $(PNR_DIR)/$*/tmr.txt \
	  && mkdir -p $(call pnr_flow,$*)
	@start=$$(date +%s); \
	if timeout $(PNR_TIMEOUT) $(call pnr_make,$*) finish > $(call pnr_flow,$*)/flow.log 2>&1; then \
	  result=0; else result=1; fi; \
	echo $$(( $$(date +%s) - start )) > $(call pnr_flow,$*)/runtime.txt; \
	echo "layout $* in $$(cat $(call pnr_flow,$*)/runtime.txt) s, log $(call pnr_flow,$*)/flow.log"; \
	exit $$result

# -----------------------------------------------------------------------------
# Routed netlist checks
# -----------------------------------------------------------------------------
# The checker refuses inputs in its working folder, so they lie one below it.
# Where the reference holds an x (such as a read past the end of an array),
# the netlist may take any value there.
# The SRAM macros' Liberty files make them boxes compared at their pins.
comma      := ,
pnr_eq_libs = $(subst $(space),$(comma)$(space),$(patsubst %,'%',$(SYNTH_LIBS)))

# Job file in folder $1 for unit $2, whose inputs lie in in/ below the folder.
# $3 is the line of hints, if any.
pnr_eq_job = if grep -qE '^(x|undriven|full_case|parallel_case) ' $1/in/ref.v.findings; \
  then golden_x=dont_care; else golden_x=free; fi; \
  printf '%s\n' \
    "input_paths:" \
    "  - ['in/ref.v', 'in/ref.v.boxes']" \
    "  - ['in/net.v', 'in/ref.v.boxes']" \
    "verilog_design1_top: '$2'" \
    "verilog_design2_top: '$2'" \
    "liberty_files: [$(pnr_eq_libs)]" \
    "mode: replace" \
    "golden_x: $$golden_x" \
    "coarse_cells: true" \
    "clock: ['clk']" \
    $3 \
    "budget_wall_s: $(EQ_TIMEOUT)" \
    "budget_rss_gb: $(EQ_RSS_GB)" \
    "threads: $(EQ_THREADS)" > $1/job.yaml

# Units proved in two steps: the routed netlist against the netlist of
# synthesis, then that netlist against the RTL with the stages of its own run.
# Each step shows that every power-up of its candidate acts as one of its
# reference, so the two together cover the RTL. Synthesis merges the top bits
# of the coder arrays' group sums, which never differ, and the stages did not
# lead the direct check of the routed netlist to them: it gave no answer in
# 3,600 s. The direct check of pag_wstore (1.35 million cells routed) passed
# 17 GB within four minutes, where the two steps stay under 4 GB.
PNR_EQ_SPLIT  := pag_enc pag_dec pag_wstore
PNR_EQ_DIRECT := $(filter-out $(addprefix pnr-eq-,$(PNR_EQ_SPLIT)),$(PNR_EQ_RUNS))

$(PNR_EQ_DIRECT): pnr-eq-%:
	@rm -f $(PNR_DIR)/$*/eq/status
	@test -f $(call pnr_netlist,$*) || { echo "eqcheck $*: FAILED, no routed netlist"; exit 1; }
	@cp $(call pnr_netlist,$*) $(PNR_DIR)/$*/eq/in/net.v
	@$(call pnr_eq_job,$(PNR_DIR)/$*/eq,$*,"hints: ['in/stages']")
	@cd $(PNR_DIR)/$*/eq && start=$$(date +%s); \
	if timeout $$(( $(EQ_TIMEOUT) + 300 )) $(EQCHECK) --config job.yaml > eq.log 2>&1; then \
	  result=0; echo "PASS eqcheck $* in $$(( $$(date +%s) - start )) s"; \
	else \
	  result=1; echo "FAILED eqcheck $* in $$(( $$(date +%s) - start )) s, see $(PNR_DIR)/$*/eq/eq.log"; \
	fi; \
	echo $$result > status; exit $$result

# Both steps run, each in its folder below eq/, and the unit passes only when
# both pass. Only the step against the RTL takes the stages.
$(addprefix pnr-eq-,$(PNR_EQ_SPLIT)): pnr-eq-%:
	@rm -rf $(PNR_DIR)/$*/eq/status $(PNR_DIR)/$*/eq/synth $(PNR_DIR)/$*/eq/routed
	@test -f $(call pnr_netlist,$*) || { echo "eqcheck $*: FAILED, no routed netlist"; exit 1; }
	@mkdir -p $(PNR_DIR)/$*/eq/synth/in $(PNR_DIR)/$*/eq/routed/in
	@cp -a $(PNR_DIR)/$*/eq/in/ref.v $(PNR_DIR)/$*/eq/in/ref.v.boxes $(PNR_DIR)/$*/eq/in/ref.v.findings \
	  $(PNR_DIR)/$*/eq/in/stages $(PNR_DIR)/$*/eq/synth/in/
	@cp $(PNR_DIR)/$*/synth/$*.v $(PNR_DIR)/$*/eq/synth/in/net.v
	@$(EQ_REF) --top $* -o $(PNR_DIR)/$*/eq/routed/in/ref.v --findings $(PNR_DIR)/$*/eq/routed/in/ref.v.findings \
	  $(PNR_DIR)/$*/synth/$*.v > $(PNR_DIR)/$*/eq/routed/ref.log 2>&1 \
	  || { echo "eqcheck $*: FAILED, no reference from the netlist of synthesis"; exit 1; }
	@cp $(call pnr_netlist,$*) $(PNR_DIR)/$*/eq/routed/in/net.v
	@result=0; for step in routed synth; do \
	  dir=$(PNR_DIR)/$*/eq/$$step; start=$$(date +%s); \
	  if [ $$step = synth ]; then name="synthesis against RTL"; hints="hints: ['in/stages']"; \
	  else name="routed against synthesis"; hints=; fi; \
	  $(call pnr_eq_job,$$dir,$*,$${hints:+"$$hints"}); \
	  if (cd $$dir && timeout $$(( $(EQ_TIMEOUT) + 300 )) $(EQCHECK) --config job.yaml > eq.log 2>&1); then \
	    echo "PASS eqcheck $* $$name in $$(( $$(date +%s) - start )) s"; \
	  else \
	    result=1; echo "FAILED eqcheck $* $$name in $$(( $$(date +%s) - start )) s, see $$dir/eq.log"; \
	  fi; \
	done; \
	echo $$result > $(PNR_DIR)/$*/eq/status; exit $$result

# The count of synthesis again, on the routed netlist after the layout's
# repairs, against the registers of the RTL that synthesis wrote
$(PNR_TMR_RUNS): pnr-tmr-%:
	@rm -f $(PNR_DIR)/$*/tmr.txt
	@test -f $(call pnr_netlist,$*) || { echo "tmr $*: FAILED, no routed netlist"; exit 1; }
	@test -f $(PNR_DIR)/$*/synth/tmr_design.tsv || { echo "tmr $*: FAILED, no registers from synthesis"; exit 1; }
	@timeout $(SYNTH_TIMEOUT) $(GATESYN) tools/tmr.tcl -netlist $(call pnr_netlist,$*) -top $* \
	  $(addprefix -lib ,$(SYNTH_LIBS)) -design $(PNR_DIR)/$*/synth/tmr_design.tsv \
	  -record $(PNR_DIR)/$*/synth/registers.tsv -summary $(PNR_DIR)/$*/tmr.txt -name $* \
	  > $(PNR_DIR)/$*/tmr.log 2>&1; \
	status=$$?; $(call synth_tmr,$(PNR_DIR)/$*,$*) && exit $$status

# -----------------------------------------------------------------------------
# All units
# -----------------------------------------------------------------------------
# Every step of a unit runs, so that the report shows all that failed.
$(PNR_TARGETS): pnr-%:
	-@$(MAKE) --no-print-directory pnr-synth-$* && $(MAKE) --no-print-directory pnr-layout-$*
	-@$(MAKE) --no-print-directory pnr-eq-$*
	-@$(if $(filter $*,$(PNR_TMR_UNITS)),$(MAKE) --no-print-directory pnr-tmr-$*)

# The figures of every unit, then the verdicts of its netlist checks
pnr-report:
	@failed=0; \
	$(PNR_REPORT) --dir $(PNR_DIR) $(PNR_UNITS) || failed=1; \
	for unit in $(PNR_UNITS); do \
	  [ "$$(cat $(PNR_DIR)/$$unit/eq/status 2>/dev/null)" = 0 ] \
	    || { echo "eqcheck $$unit: FAILED or not run"; failed=1; }; \
	done; \
	for unit in $(PNR_TMR_UNITS); do \
	  grep -q '^PASS tmr' $(PNR_DIR)/$$unit/tmr.txt 2>/dev/null \
	    || { echo "tmr $$unit: FAILED or not run"; failed=1; }; \
	done; \
	[ $$failed = 0 ] && echo "PASS pnr: layout, equivalence and triplication of every unit"; \
	exit $$failed

pnr: $(PNR_TARGETS)
	@$(MAKE) --no-print-directory pnr-report
