# =============================================================================
# config.mk  Layout of one Pagosa-AE unit on IHP SG13G2
# =============================================================================

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# PNR_UNIT names the unit and SYNTH_NETLIST_FILES its synthesized netlist.
PNR_HOME := $(abspath $(dir $(DESIGN_CONFIG)))

export PLATFORM        = ihp-sg13g2
export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export VERILOG_FILES   = $(SYNTH_NETLIST_FILES)
export SDC_FILE        = $(PNR_HOME)/pag_unit.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNERS = slow fast

# -----------------------------------------------------------------------------
# SRAM macros
# -----------------------------------------------------------------------------
SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_4096x16_c3_bm_bist RM_IHPSG13_1P_4096x8_c3_bm_bist \
              RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_512x8_c2_bm_bist \
              RM_IHPSG13_2P_512x16_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)

export MACRO_PLACE_HALO = 20 20

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# Core utilization by unit, from the cell area of synthesis. Units with
# macros get room for the macros' halos and the channels between them.
utilization.pag_refstore  = 30
utilization.pag_link      = 30
utilization.pag_bcode     = 35
utilization.pag_blockscan = 20
utilization.pag_ingest    = 40

# The weight slices pass between wstore and the coder arrays as some 5,600
# port bits, and the whole banks did as some 16,000 before them. All three
# place their pins on two layers each way, and the coder arrays keep a core
# sized for their pins, on which they were first laid out. With a pin on
# every track of one layer the edges were nearly full, and routing left
# thousands of spacing faults there. wstore left about 1,300 at its left and
# right edges with a pin on every track, so it takes a pin on every other
# track.
utilization.pag_wstore = 40
utilization.pag_enc = 20
utilization.pag_dec = 20

wide_ports = pag_enc pag_dec pag_wstore

# The reset synchronizer holds ten cells, and at any utilization its core
# would fall far short of the 100 um that the power ring needs, so its die
# and core are set outright, the core 20 um inside the die.
fixed_area_units = pag_rst_sync
ifneq ($(filter $(PNR_UNIT),$(fixed_area_units)),)
export DIE_AREA  = 0 0 160 160
export CORE_AREA = 20 20 140 140
else
export CORE_UTILIZATION = $(or $(utilization.$(PNR_UNIT)),50)
endif
export PLACE_PINS_ARGS  = $(if $(filter $(PNR_UNIT),pag_wstore),-min_distance 2 -min_distance_in_tracks)
export IO_PLACER_H      = $(if $(filter $(PNR_UNIT),$(wide_ports)),Metal3 Metal5,Metal3)
export IO_PLACER_V      = $(if $(filter $(PNR_UNIT),$(wide_ports)),Metal2 Metal4,Metal2)
export PDN_TCL          = $(PNR_HOME)/pdn.tcl

export PRE_FLOORPLAN_TCL  = $(PNR_HOME)/floorplan.tcl
export POST_FLOORPLAN_TCL = $(PNR_HOME)/floorplan.tcl

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 0.2

# The weight store's APB read pages take their select straight from the
# address port, which hold repair delays, so timing repair aims at 0.5 ns of
# setup margin there.
setup_margin.pag_wstore = 0.5
ifneq ($(setup_margin.$(PNR_UNIT)),)
export SETUP_SLACK_MARGIN = $(setup_margin.$(PNR_UNIT))
endif

# Timing repair rebuilds cones of logic unless pins are left unswapped. In
# pag_wstore it merged one copy's feedback voter away, and in pag_link it
# fed the write pointer's copies 0 and 1 from gates shared with feedback
# voter 2, both of which the triplication check of the routed netlist
# refused.
skip_pin_swap_units = pag_wstore pag_link
export SKIP_PIN_SWAP = $(if $(filter $(PNR_UNIT),$(skip_pin_swap_units)),1,0)

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# Slack by corner and unrouted nets, after the flow's own final report
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/signoff.tcl
