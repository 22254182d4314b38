# =============================================================================
# netlist.mk  Equivalence checks and simulation of the synthesized netlist
# =============================================================================

EQCHECK ?= eqcheck

NETLIST_BUILD := full_rh
NETLIST_DIR   := $(BUILD_DIR)/netlist
NETLIST_SYNTH  = $(SYNTH_DIR)/$(NETLIST_BUILD)

# -----------------------------------------------------------------------------
# Netlist simulation
# -----------------------------------------------------------------------------
# The flat netlist of make synth with the kit's cell models, without their
# timing, and the functional models of the SRAM macros. Every flop and SRAM
# word starts unknown: there is no two-state start.
NETLIST_TEST    ?= smoke_backpressure
NETLIST_SEED    ?= 1
NETLIST_TIMEOUT ?= 7200
NETLIST_FILES   := dv/tb/tb_netlist.f
CELL_MODELS      = $(IHP_REF)/sg13g2_stdcell/verilog/sg13g2_udp.v \
                   $(IHP_REF)/sg13g2_stdcell/verilog/sg13g2_stdcell.v
SRAM_CORE_MODELS = $(SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
                   $(SRAM_MODELS)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v

.PHONY: netlist-sim netlist-sim-run
netlist-sim: netlist-sim-run
	@$(call run_summary,$(NETLIST_DIR),,$(NETLIST_TEST),netlist,$(NETLIST_TEST).netlist)

# Runs on the netlist that is there; make synth-full_rh writes it.
netlist-sim-run:
	@mkdir -p $(NETLIST_DIR)
	@state=$(NETLIST_DIR)/$(NETLIST_TEST).poppy.state; rm -f $$state; \
	$(call run_start,$(NETLIST_DIR),$(NETLIST_TEST).netlist,$(NETLIST_SEED),$(NETLIST_SYNTH)/$(TOP).v $(NETLIST_FILES) $(TB_MODEL_C) $(CELL_MODELS) $(SRAM_CORE_MODELS),$(TB_TOP)); \
	if [ -z "$$word" ]; then \
	  timeout -k 10 $(NETLIST_TIMEOUT) $(POPPY) sim -DPAG_NETLIST -DFUNCTIONAL -nospecify \
	    -f $(NETLIST_FILES) $(NETLIST_SYNTH)/$(TOP).v \
	    $(addprefix -v ,$(CELL_MODELS) $(SRAM_CORE_MODELS)) -y $(SRAM_MODELS) +libext+.v \
	    $(TB_MODEL_C) --top $(TB_TOP) --seed $(NETLIST_SEED) --threads $(POPPY_THREADS) \
	    --status $$state --status-ended \
	    +test=$(NETLIST_TEST) +seed=$(NETLIST_SEED) > $$log 2>&1; code=$$?; \
	  $(poppy_ended); \
	fi; \
	$(call run_judge,$(NETLIST_TEST)); \
	$(call run_end,$(NETLIST_TEST).netlist)

# -----------------------------------------------------------------------------
# Equivalence of the synthesized netlist, unit by unit
# -----------------------------------------------------------------------------
# Each job proves one kept unit of the netlist, or a few together, equal to
# the RTL behind wrappers whose ports are the signals of the RTL top. The
# candidate's wrapper wires the netlist units as the top of the netlist does,
# with its buffers left out, so the ports that synthesis added to a unit get
# their copies of other signals. Output bits that nothing reads are left out
# of both sides, and so are signals that stay between the units of one job,
# which synthesis may change where their reader ignores them. The top holds
# only buffers, inverters, ties and units, and equnits.py checks that it
# connects each unit port bit to the signal that the RTL top connects. Where
# synthesis took a tie or an equal signal of the producing unit instead, that
# unit's job gets one more output, which compares the two. The stages and the
# netlist with its kept modules come from the same run as the flat netlist:
# make synth-full_rh SYNTH_STAGES=1. One job alone, after eqcheck-prepare:
# make -o eqcheck-prepare eqcheck-job-<job>.
EQUNITS    := $(PYTHON) tools/equnits.py
eq_empty   :=
eq_space   := $(eq_empty) $(eq_empty)
eq_comma   := ,
EQ_DIR     := $(BUILD_DIR)/eqcheck
EQ_WALL    ?= 3600
EQ_THREADS ?= 4
EQ_RSS_GB  ?= 8

EQ_UNITS := rst_sync ingest blockscan seq refstore mode bcode link wstore mon enc dec
eq_instance = $(if $(filter enc dec,$1),g_latent.u_$1,u_$1)
eq_params   = $(if $(filter enc dec,$1),,$(if $(filter mode wstore,$1),LATENT=$(latent.full) )RAD_HARD=$(rad_hard.rh))
eq_unit_arg = pag_$1:$(call eq_instance,$1)$(subst $(eq_space),,$(foreach p,$(call eq_params,$1),:$p))

# Jobs of one unit, or of several joined by +. Units whose netlist rests on
# what their neighbour sends are proved together: pag_blockscan reads the
# slice half over the equal write half from pag_ingest, pag_bcode and
# pag_link read outputs that synthesis added to each other, and pag_wstore
# and pag_mon alone differ on the APB read data.
EQ_JOBS  ?= rst_sync ingest+blockscan seq refstore mode bcode+link wstore+mon enc dec
eq_name   = $(subst +,_,$1)
eq_job    = $(call eq_name,$1)=$(subst $(eq_space),+,$(addprefix pag_,$(subst +, ,$1)))

# Units proved in two steps through the netlist of the unit synthesized alone,
# as for layout. Job <unit>_unit proves that netlist equal to the RTL with the
# stages of its own run. The job that holds the unit takes that netlist,
# renamed eq_alone_<unit>, in place of the unit's RTL in its reference, beside
# the RTL of the other units of the job, and proves the netlist units equal to
# it. Each step shows that every power-up of its candidate acts as one of its
# reference for every input sequence, so the two together cover the RTL. The
# checker leaves the ladder of the full build out (too many lines), and reads
# no stage whose top lacks the ports of the job's reference, so no stage
# guides a job of the full netlist. That way the direct jobs of pag_enc and
# pag_dec gave no answer in 3,600 s, and that of pag_wstore with pag_mon none
# in 1,984 s.
EQ_SPLIT     ?= enc dec wstore
eq_unit_dir   = $(EQ_DIR)/units/pag_$1
eq_unit_synth = $(call eq_unit_dir,$1)/synth/pag_$1.v
eq_alone      = $(filter $(subst +, ,$1),$(EQ_SPLIT))
eq_rtl        = $(filter-out $(EQ_SPLIT),$(subst +, ,$1))

# Reference of job $1 in folder $2: the RTL units and, renamed, the netlists of
# the units synthesized alone
eq_reference = $(foreach u,$(call eq_alone,$1),sed 's/^module pag_$u\b/module eq_alone_pag_$u/' \
  $(call eq_unit_synth,$u) > $(EQ_DIR)/$2/alone_pag_$u.v &&) \
  $(EQ_REF) --top eq_$2 -o $(EQ_DIR)/$2/in/ref.v --findings $(EQ_DIR)/$2/in/findings.txt \
  $(foreach u,$(call eq_alone,$1),$(EQ_DIR)/$2/alone_pag_$u.v) \
  $(if $(call eq_rtl,$1),-f $(call build_files,$(NETLIST_BUILD))) $(EQ_DIR)/$2/wrapper.sv > $(EQ_DIR)/$2/ref.log 2>&1
EQ_NAMES     := $(foreach j,$(EQ_JOBS),$(call eq_name,$j)) $(addsuffix _unit,$(EQ_SPLIT))

# Input bits that a unit of the netlist no longer reads, because synthesis
# took them for constants or for copies of another bit of their producer. The
# reader's job drives them so in its reference, and the producer's job proves
# that its RTL drives them so. Free, they made pag_wstore with pag_mon differ
# on the log read data. The log codes and detail fields are those of the
# specification (error log codes), and a bank count reaches at most the four
# frame tags, so its bit 3 stays 0. RAD_HARD=1 builds keep no weight-bank
# error state. The triplicated resets are copies of the synchronized reset,
# and are driven so on both sides. pag_blockscan loads its zeroed-line flag
# and the monitor's uncorrectable-line event from the same bit under the same
# reset, so synthesis kept one flop. pag_mode reads it both on its zeroed-line
# port and on a port that synthesis added, and the candidate takes the added
# port for the zeroed-line flag. Driven from the event bit in the reference,
# the flag differed from the candidate's added port on mode_latent_line, so it
# stays free on both sides, and the wiring check leaves its equality to the
# event bit to the job of pag_blockscan. pag_mode logs code 0x0E alone, with
# the block row, column and slice kind in detail bits 11:0, and with the
# block's slice parity count, so its valid bit is that event bit.
EQ_ASSUME := wstore_mode_bank_error[1:0]=0 ingest_mon_log[31:27]=0 \
             blockscan_mon_log[23:18]=0 blockscan_mon_log[31:27]=0 \
             blockscan_mon_log[25]=blockscan_mon_log[24] blockscan_mon_log[26]=blockscan_mon_log[24] \
             refstore_mon_log[26:10]=0 refstore_mon_log[31:28]=0 \
             link_mon_log[23:11]=0 link_mon_log[24]=link_mon_log[27] link_mon_log[26:25]=0 \
             link_mon_log[31:28]=0 link_mon_log[32]=link_mon_evt[4] \
             seq_mon_log[23:1]=0 seq_mon_log[25:24]=1 seq_mon_log[26]=0 seq_mon_log[27]=1 \
             seq_mon_log[31:28]=0 seq_mon_log[32]=seq_mon_evt[1] \
             bcode_mon_log[23:18]=0 bcode_mon_log[25]=0 bcode_mon_log[27]=bcode_mon_log[24] \
             bcode_mon_log[31:28]=0 \
             mode_mon_log[23:12]=0 mode_mon_log[24]=0 mode_mon_log[26]=mode_mon_log[25] \
             mode_mon_log[27]=mode_mon_log[25] mode_mon_log[31:28]=0 mode_mon_log[32]=mode_mon_evt[1] \
             seq_wstore_bank_count[3]=0 seq_wstore_bank_count[7]=0 \
             rst_tmr_n[2:0]=rst_sync_n[0]

# Jobs proved from a reset of the block, as job=reset input. pag_wstore with
# pag_mon starts from its units' reset, as in the block, so that no power-up
# state of the candidate counts.
EQ_FROM_RESET ?= wstore_mon=rst_sync_n

# Jobs proved from any power-up state after a number of clock ticks, as
# job=ticks. Each copy of the synchronized reset loads the vote of the three
# chains' stages before the last, so the copies and the voted reset agree
# from the first tick whatever the chains hold. The units' jobs take the
# copies for the voted reset (EQ_ASSUME), and this job proves it.
EQ_SETTLE ?= rst_sync=1

# Jobs in which a reset may not end at a clock edge (race: hold). The units'
# resets come from the synchronizer, one clock after an edge, and layout times
# their recovery. Under race: free the netlist of pag_wstore with pag_mon
# differed from the RTL on pslverr only where a reset ended at an edge.
EQ_RACE_HOLD ?= wstore_mon

# Jobs run with registers paired one to one by name, for jobs whose reference
# holds the netlist of a unit synthesized alone (enc dec wstore_mon). The
# pairing claims more than free registers and spares the checker the search
# for a match. Such a reference holds no x, so unknowns are not let off
# either, and no stage fits their wrappers. Paired, enc was proved equal in
# 1,910 CPU seconds; free, wstore_mon found no relation between its registers.
EQ_PAIRED ?= enc dec wstore_mon

EQ_REF = $(GATESYN) ref $(addprefix --lib ,$(SYNTH_LIBS)) -D PAG_SRAM_MACROS
eq_keys = $(if $(filter $1,$(EQ_RACE_HOLD)),"race: hold") \
          $(foreach r,$(filter $1=%,$(EQ_FROM_RESET)),"reset: {$(lastword $(subst =, ,$r)): 0}" "reset_cycles: 2") \
          $(foreach r,$(filter $1=%,$(EQ_SETTLE)),"settle_ticks: $(lastword $(subst =, ,$r))") \
          $(if $(filter $1,$(EQ_PAIRED)),"registers: paired")
eq_loose = $(if $(filter $1,$(EQ_PAIRED)),"golden_x: free","golden_x: dont_care" "hints: ['in/stages']")

# Job file of top $2 in folder $1, whose inputs lie in in/ below it, for job $4
eq_job_file = printf '%s\n' "input_paths:" "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" "verilog_design1_top: '$2'" "verilog_design2_top: '$2'" \
  "liberty_files: [$(subst $(eq_space),$(eq_comma) ,$(foreach l,$(SYNTH_LIBS),'$l'))]" \
  "mode: replace" $(call eq_loose,$4) "coarse_cells: true" "clock: ['clk']" \
  "budget_wall_s: $(EQ_WALL)" "budget_rss_gb: $(EQ_RSS_GB)" "threads: $(EQ_THREADS)" \
  "report_json: report.json" "log_file: eqcheck.log" "trace_vcd: difference.vcd" $3 > $1/job.yaml

EQ_RUNS := $(addprefix eqcheck-job-,$(EQ_NAMES))

.PHONY: eqcheck eqcheck-prepare $(EQ_RUNS)
eqcheck: $(EQ_RUNS)
	@failed=0; for name in $(EQ_NAMES); do \
	  grep -s . $(EQ_DIR)/$$name/status || echo "fail   $$name did not run"; \
	  grep -qs '^pass' $(EQ_DIR)/$$name/status || failed=$$((failed + 1)); \
	done; \
	wiring="$$(head -n 1 $(EQ_DIR)/glue.txt 2>/dev/null)"; \
	case "$$wiring" in *" 0 faults,"*) echo "pass   top wiring       $$wiring";; \
	  *) failed=$$((failed + 1)); echo "fail   top wiring       $${wiring:-no report}"; \
	     grep -s '^fault' $(EQ_DIR)/glue.txt | head -n 10;; esac; \
	echo "$$(( $(words $(EQ_NAMES)) + 1 - failed )) passed, $$failed failed"; [ $$failed -eq 0 ]

eqcheck-prepare:
	@for file in $(NETLIST_SYNTH)/$(TOP).v $(NETLIST_SYNTH)/$(TOP).hier.v $(NETLIST_SYNTH)/stages/ladder.txt; do \
	  if [ ! -f $$file ]; then \
	    echo "eqcheck: $$file is missing, run make synth-$(NETLIST_BUILD) SYNTH_STAGES=1"; exit 1; \
	  fi; \
	done
	@rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)
	@$(foreach u,$(EQ_SPLIT),$(MAKE) --no-print-directory pnr-synth-pag_$u PNR_DIR=$(EQ_DIR)/units \
	  PNR_CORES=$(EQ_THREADS) > $(EQ_DIR)/synth_$u.log 2>&1 \
	  || { echo "eqcheck: synthesis of pag_$u alone failed, see $(EQ_DIR)/synth_$u.log"; exit 1; }; \
	  mkdir -p $(EQ_DIR)/$(u)_unit && cp -al $(call eq_unit_dir,$u)/eq/in $(EQ_DIR)/$(u)_unit/in \
	  && cp $(call eq_unit_synth,$u) $(EQ_DIR)/$(u)_unit/in/net.v \
	  && $(call eq_job_file,$(EQ_DIR)/$(u)_unit,pag_$u,,$(u)_unit);)
	@$(GATESYN) ports $(addprefix --top pag_,$(EQ_UNITS)) $(addprefix -G ,$(call build_params,$(NETLIST_BUILD))) \
	  -f $(call build_files,$(NETLIST_BUILD)) -o $(EQ_DIR)/ports.json > $(EQ_DIR)/ports.log 2>&1 \
	  && $(GATESYN) json $(addprefix --lib ,$(SYNTH_LIBS)) --top $(TOP) -o $(EQ_DIR)/netlist.json \
	  $(NETLIST_SYNTH)/$(TOP).hier.v > $(EQ_DIR)/json.log 2>&1 \
	  || { echo "eqcheck: reading the ports or the netlist failed, see $(EQ_DIR)/*.log"; exit 1; }
	@$(EQUNITS) --netlist $(NETLIST_SYNTH)/$(TOP).hier.v --json $(EQ_DIR)/netlist.json \
	  --ports $(EQ_DIR)/ports.json --top $(TOP) --dir $(EQ_DIR) --rtl rtl/$(TOP).sv \
	  $(foreach u,$(EQ_UNITS),--unit $(call eq_unit_arg,$u)) \
	  $(foreach j,$(EQ_JOBS),--job $(call eq_job,$j)) $(addprefix --assume ,$(EQ_ASSUME)) \
	  $(addprefix --alone pag_,$(EQ_SPLIT))
	@$(foreach j,$(EQ_JOBS),$(call eq_reference,$j,$(call eq_name,$j)) \
	  || { echo "eqcheck: reference of eq_$(call eq_name,$j) failed"; exit 1; }; \
	  rm -f $(EQ_DIR)/$(call eq_name,$j)/alone_*.v; \
	  cp -al $(NETLIST_SYNTH)/stages $(EQ_DIR)/$(call eq_name,$j)/in/stages; \
	  $(call eq_job_file,$(EQ_DIR)/$(call eq_name,$j),eq_$(call eq_name,$j),$(call eq_keys,$(call eq_name,$j)),$(call eq_name,$j));)

# The checker refuses paths through symbolic links, so it runs in the real
# folder of each job. Only exit code 0 passes.
$(EQ_RUNS): eqcheck-job-%: eqcheck-prepare
	@cd $(EQ_DIR)/$* 2> /dev/null && cd "$$(pwd -P)" && rm -f status && start=$$(date +%s) \
	  && { timeout $$(( $(EQ_WALL) + 600 )) $(EQCHECK) --config job.yaml > run.log 2>&1; code=$$?; } \
	  && verdict="$$(grep -o 'Verdict: .*' run.log | tail -n 1)" \
	  && printf '%-6s %-16s %6s s  exit %s  %s\n' "$$([ $$code -eq 0 ] && echo pass || echo fail)" $* \
	     $$(( $$(date +%s) - start )) "$$code" "$${verdict#Verdict: }" | cut -c 1-200 | tee status \
	  || echo "fail   $* has no job folder"
