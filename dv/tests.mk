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
# Test run on one simulator only, with the reason in the verification plan
#   smoke.sims                := poppy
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

# step 5 of the decision against a model of the decoder's results
UNIT_TESTS                += mode_latent
mode_latent.files         := dv/unit/mode/tb_mode.f
mode_latent.top           := tb_mode
mode_latent.params        := LATENT=1

UNIT_TESTS                += mode_latent_rh0
mode_latent_rh0.files     := dv/unit/mode/tb_mode.f
mode_latent_rh0.top       := tb_mode
mode_latent_rh0.params    := LATENT=1 RAD_HARD=0

# pag_enc with pag_dec behind a slice server, on two seeds
UNIT_TESTS                += latent
latent.files              := dv/unit/latent/tb_latent.f
latent.top                := tb_latent
latent.c                  := dv/unit/latent/latent_ref.c dv/model/pag_model_code.c

UNIT_TESTS                += latent_seed2
latent_seed2.files        := dv/unit/latent/tb_latent.f
latent_seed2.top          := tb_latent
latent_seed2.c            := dv/unit/latent/latent_ref.c dv/model/pag_model_code.c
latent_seed2.seed         := 2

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

# the weight slice ports, present in LATENT=1 builds only
UNIT_TESTS                += wstore_latent
wstore_latent.files       := dv/unit/wstore/tb_wstore.f
wstore_latent.top         := tb_wstore
wstore_latent.params      := LATENT=1

UNIT_TESTS                += wstore_latent_rh0
wstore_latent_rh0.files   := dv/unit/wstore/tb_wstore.f
wstore_latent_rh0.top     := tb_wstore
wstore_latent_rh0.params  := LATENT=1 RAD_HARD=0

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

TOP_TESTS                               += smoke
smoke.timeout                           := 120

# The smoke stimulus at 32 x 32 under backpressure, which also runs on the
# synthesized netlist
TOP_TESTS                               += smoke_backpressure
smoke_backpressure.timeout              := 120

# The 200 frames run on the team's simulator only, where they take an eighth
# of Verilator's time. Verilator runs the first 20 of them in workload_20.
TOP_TESTS                               += workload_200
workload_200.timeout                    := 1200
workload_200.sims                       := poppy

TOP_TESTS                               += workload_20
workload_20.timeout                     := 300

TOP_TESTS                               += flush_single_frame
flush_single_frame.timeout              := 120

TOP_TESTS                               += roi_one_block
roi_one_block.timeout                   := 120

TOP_TESTS                               += roi_odd
roi_odd.timeout                         := 120

TOP_TESTS                               += roi_change
roi_change.timeout                      := 180

TOP_TESTS                               += roi_change_sizes
roi_change_sizes.timeout                := 240

TOP_TESTS                               += refresh_rows
refresh_rows.timeout                    := 120

TOP_TESTS                               += rate_control
rate_control.timeout                    := 240

TOP_TESTS                               += noise_intra_backpressure
noise_intra_backpressure.timeout        := 240

TOP_TESTS                               += saturated_beam_off
saturated_beam_off.timeout              := 300

TOP_TESTS                               += roi_tall_missing
roi_tall_missing.timeout                := 120

TOP_TESTS                               += refresh_missing_slice
refresh_missing_slice.timeout           := 300

TOP_TESTS                               += packet_drop
packet_drop.timeout                     := 120

TOP_TESTS                               += err_bad_crc
err_bad_crc.timeout                     := 120

TOP_TESTS                               += err_short_row
err_short_row.timeout                   := 120

TOP_TESTS                               += err_long_row
err_long_row.timeout                    := 120

TOP_TESTS                               += err_wrong_index
err_wrong_index.timeout                 := 120

TOP_TESTS                               += err_missing_rows
err_missing_rows.timeout                := 120

TOP_TESTS                               += err_missing_trailer
err_missing_trailer.timeout             := 120

TOP_TESTS                               += err_idle_timeout
err_idle_timeout.timeout                := 120

TOP_TESTS                               += err_early_header
err_early_header.timeout                := 120

TOP_TESTS                               += err_out_of_frame
err_out_of_frame.timeout                := 120

TOP_TESTS                               += err_crc_then_missing_trailer
err_crc_then_missing_trailer.timeout    := 120

TOP_TESTS                               += err_ref_double_skip
err_ref_double_skip.timeout             := 120

TOP_TESTS                               += err_lb_double
err_lb_double.timeout                   := 120

TOP_TESTS                               += err_single_corrected
err_single_corrected.timeout            := 180

TOP_TESTS                               += err_ob_double
err_ob_double.timeout                   := 120

TOP_TESTS                               += reset_mid_frame
reset_mid_frame.timeout                 := 240

TOP_TESTS                               += restart_mid_frame
restart_mid_frame.timeout               := 120

TOP_TESTS                               += restart_after_end
restart_after_end.timeout               := 180

# one synchronizer chain's first stage released an edge late or early
TOP_TESTS                               += reset_release_skew
reset_release_skew.timeout              := 300

TOP_TESTS                               += reset_release_skew_lite
reset_release_skew_lite.params          := LATENT=0
reset_release_skew_lite.timeout         := 300

TOP_TESTS                               += abort_truncated_end
abort_truncated_end.timeout             := 300

TOP_TESTS                               += restart_truncated_close
restart_truncated_close.timeout         := 180

TOP_TESTS                               += restart_truncated_kinds
restart_truncated_kinds.timeout         := 480

TOP_TESTS                               += restart_log_same_cycle
restart_log_same_cycle.timeout          := 300

TOP_TESTS                               += registers
registers.timeout                       := 120

TOP_TESTS                               += swap_lock
swap_lock.timeout                       := 120

TOP_TESTS                               += counters_irq
counters_irq.timeout                    := 120

TOP_TESTS                               += bank_count_empty_frame
bank_count_empty_frame.timeout          := 120

# The parity paths of the RAD_HARD=0 build. Each of these builds a
# testbench image of its own.
TOP_TESTS                               += smoke_rh0
smoke_rh0.params                        := RAD_HARD=0
smoke_rh0.timeout                       := 120

TOP_TESTS                               += err_ref_double_skip_rh0
err_ref_double_skip_rh0.params          := RAD_HARD=0
err_ref_double_skip_rh0.timeout         := 120

TOP_TESTS                               += err_lb_double_rh0
err_lb_double_rh0.params                := RAD_HARD=0
err_lb_double_rh0.timeout               := 120

TOP_TESTS                               += err_ob_double_rh0
err_ob_double_rh0.params                := RAD_HARD=0
err_ob_double_rh0.timeout               := 120

# The LATENT=0 build, on one testbench image of its own, and once more with
# RAD_HARD=0
TOP_TESTS                               += smoke_lite
smoke_lite.params                       := LATENT=0
smoke_lite.timeout                      := 120

# The LATENT=0 image is built without optimization, on which these 20
# frames took Verilator three and a half minutes, so they run on the team's
# simulator only. The other LATENT=0 tests run on both.
TOP_TESTS                               += workload_20_lite
workload_20_lite.params                 := LATENT=0
workload_20_lite.timeout                := 300
workload_20_lite.sims                   := poppy

TOP_TESTS                               += err_lb_double_lite
err_lb_double_lite.params               := LATENT=0
err_lb_double_lite.timeout              := 120

TOP_TESTS                               += restart_mid_frame_lite
restart_mid_frame_lite.params           := LATENT=0
restart_mid_frame_lite.timeout          := 120

TOP_TESTS                               += abort_truncated_end_lite_rh0
abort_truncated_end_lite_rh0.params     := LATENT=0 RAD_HARD=0
abort_truncated_end_lite_rh0.timeout    := 300

TOP_TESTS                               += restart_truncated_close_lite_rh0
restart_truncated_close_lite_rh0.params := LATENT=0 RAD_HARD=0
restart_truncated_close_lite_rh0.timeout := 180

TOP_TESTS                               += restart_truncated_kinds_lite_rh0
restart_truncated_kinds_lite_rh0.params := LATENT=0 RAD_HARD=0
restart_truncated_kinds_lite_rh0.timeout := 480

TOP_TESTS                               += restart_log_same_cycle_lite_rh0
restart_log_same_cycle_lite_rh0.params  := LATENT=0 RAD_HARD=0
restart_log_same_cycle_lite_rh0.timeout := 300

TOP_TESTS                               += registers_lite
registers_lite.params                   := LATENT=0
registers_lite.timeout                  := 120

TOP_TESTS                               += smoke_lite_rh0
smoke_lite_rh0.params                   := LATENT=0 RAD_HARD=0
smoke_lite_rh0.timeout                  := 120

# The register map on the two remaining builds, and the first APB access
# after each of five resets on all four
TOP_TESTS                               += registers_rh0
registers_rh0.params                    := RAD_HARD=0
registers_rh0.timeout                   := 120

TOP_TESTS                               += registers_lite_rh0
registers_lite_rh0.params               := LATENT=0 RAD_HARD=0
registers_lite_rh0.timeout              := 120

TOP_TESTS                               += reg_first_access
reg_first_access.timeout                := 180

TOP_TESTS                               += reg_first_access_rh0
reg_first_access_rh0.params             := RAD_HARD=0
reg_first_access_rh0.timeout            := 180

TOP_TESTS                               += reg_first_access_lite
reg_first_access_lite.params            := LATENT=0
reg_first_access_lite.timeout           := 180

TOP_TESTS                               += reg_first_access_lite_rh0
reg_first_access_lite_rh0.params        := LATENT=0 RAD_HARD=0
reg_first_access_lite_rh0.timeout       := 180

# -----------------------------------------------------------------------------
# Latent-norm registers
# -----------------------------------------------------------------------------
# The snapshot read across frame ends at the 8 x 8 ROI, the flagged-frame
# counter and the alarm cause, reset under traffic with limits set, and the
# LATENT=0 builds, where nothing is measured
TOP_TESTS                               += norm_snapshot_latch
norm_snapshot_latch.timeout             := 300

TOP_TESTS                               += norm_counter_irq
norm_counter_irq.timeout                := 180

TOP_TESTS                               += norm_counter_irq_rh0
norm_counter_irq_rh0.params             := RAD_HARD=0
norm_counter_irq_rh0.timeout            := 180

TOP_TESTS                               += norm_reset_traffic
norm_reset_traffic.timeout              := 300

# each exclusion of a block from a judged frame, for cp_norm_exclusion
TOP_TESTS                               += norm_cover_exclusions
norm_cover_exclusions.timeout           := 300

TOP_TESTS                               += norm_cover_exclusions_rh0
norm_cover_exclusions_rh0.params        := RAD_HARD=0
norm_cover_exclusions_rh0.timeout       := 300

TOP_TESTS                               += norm_lite
norm_lite.params                        := LATENT=0
norm_lite.timeout                       := 180

TOP_TESTS                               += norm_lite_rh0
norm_lite_rh0.params                    := LATENT=0 RAD_HARD=0
norm_lite_rh0.timeout                   := 180

# -----------------------------------------------------------------------------
# Latent-norm flag
# -----------------------------------------------------------------------------
# End-of-frame bits 18 and 19 at the link against the model, with the
# snapshot after every frame: limits at and around the model's figures, the
# design-review cases A1, A2, A3 and A5, and every exclusion of a block or a
# frame. A2 needs the parity build.
TOP_TESTS                               += norm_limits_directed
norm_limits_directed.timeout            := 600

TOP_TESTS                               += norm_a1_fresh
norm_a1_fresh.timeout                   := 300

TOP_TESTS                               += norm_a2_bank_error
norm_a2_bank_error.params               := RAD_HARD=0
norm_a2_bank_error.timeout              := 300

TOP_TESTS                               += norm_a3_unmeasured
norm_a3_unmeasured.timeout              := 300

TOP_TESTS                               += norm_a5_swap
norm_a5_swap.timeout                    := 300

TOP_TESTS                               += norm_exclusions
norm_exclusions.timeout                 := 300

# -----------------------------------------------------------------------------
# LATENT tests
# -----------------------------------------------------------------------------
TOP_TESTS                               += latent_e0
latent_e0.timeout                       := 300

TOP_TESTS                               += latent_e1
latent_e1.timeout                       := 300

TOP_TESTS                               += latent_e2
latent_e2.timeout                       := 300

TOP_TESTS                               += latent_e3
latent_e3.timeout                       := 300

TOP_TESTS                               += latent_custom_weights
latent_custom_weights.timeout           := 300

TOP_TESTS                               += latent_swap_in_flight
latent_swap_in_flight.timeout           := 600

TOP_TESTS                               += latent_swap_upset
latent_swap_upset.timeout               := 300

TOP_TESTS                               += latent_degraded
latent_degraded.timeout                 := 600

# Hidden-layer sets written over APB: ReLU clipping at full ROI, and two
# swaps in a frame's last cycle with shadow upsets
TOP_TESTS                               += hidden_clip_weights
hidden_clip_weights.timeout             := 600

TOP_TESTS                               += hidden_swap_last_cycle
hidden_swap_last_cycle.timeout          := 600

# Weight banks with parity in place of voting
TOP_TESTS                               += latent_custom_weights_rh0
latent_custom_weights_rh0.params        := RAD_HARD=0
latent_custom_weights_rh0.timeout       := 300

TOP_TESTS                               += latent_swap_in_flight_rh0
latent_swap_in_flight_rh0.params        := RAD_HARD=0
latent_swap_in_flight_rh0.timeout       := 600

# -----------------------------------------------------------------------------
# Weight slices
# -----------------------------------------------------------------------------
# A flip in each weight slice register during a LATENT-rich stream
TOP_TESTS                               += latent_slice_parity
latent_slice_parity.timeout             := 300

TOP_TESTS                               += latent_slice_parity_rh0
latent_slice_parity_rh0.params          := RAD_HARD=0
latent_slice_parity_rh0.timeout         := 300

# hidden clamps on both layers and a bank change on every slice port
TOP_TESTS                               += latent_cover_clamps
latent_cover_clamps.timeout             := 300

# -----------------------------------------------------------------------------
# Upset campaign
# -----------------------------------------------------------------------------
# 1,000 upsets in four shares of 250, each run by a test of its own. The
# campaign runs on the team's simulator only, so that CI builds no testbench
# image with the injectors.

TOP_TESTS                               += upset_campaign_0
upset_campaign_0.plusargs               := +upset_first=0 +upset_count=250
upset_campaign_0.defines                := PAG_UPSET_INJECTORS
upset_campaign_0.timeout                := 900
upset_campaign_0.sims                   := poppy

TOP_TESTS                               += upset_campaign_1
upset_campaign_1.plusargs               := +upset_first=250 +upset_count=250
upset_campaign_1.defines                := PAG_UPSET_INJECTORS
upset_campaign_1.timeout                := 900
upset_campaign_1.sims                   := poppy

TOP_TESTS                               += upset_campaign_2
upset_campaign_2.plusargs               := +upset_first=500 +upset_count=250
upset_campaign_2.defines                := PAG_UPSET_INJECTORS
upset_campaign_2.timeout                := 900
upset_campaign_2.sims                   := poppy

TOP_TESTS                               += upset_campaign_3
upset_campaign_3.plusargs               := +upset_first=750 +upset_count=250
upset_campaign_3.defines                := PAG_UPSET_INJECTORS
upset_campaign_3.timeout                := 900
upset_campaign_3.sims                   := poppy

# one upset in each of 50 runs into unprotected flip-flops
TOP_TESTS                               += upset_unprotected
upset_unprotected.defines               := PAG_UPSET_INJECTORS
upset_unprotected.timeout               := 900
upset_unprotected.sims                  := poppy

# the decoder's single-copy paths and the mode line ring, in a LATENT-rich
# stream, on the same image
TOP_TESTS                               += upset_unprotected_latent
upset_unprotected_latent.defines        := PAG_UPSET_INJECTORS
upset_unprotected_latent.timeout        := 900
upset_unprotected_latent.sims           := poppy

# -----------------------------------------------------------------------------
# Error containment and monitor
# -----------------------------------------------------------------------------
# one upset on each carrier of a frame end or a column release, recovered
# by the watchdog restart
TOP_TESTS                               += upset_hang_recovery
upset_hang_recovery.timeout             := 300

# the same recovery from reset with no register write, and a held link
# that restarts nothing. Each runs past the reset watchdog limit of 65,536
# cycles at full ROI, so they run on the team's simulator only, like the
# 200-frame workload.
TOP_TESTS                               += wdog_reset_recovery
wdog_reset_recovery.timeout             := 900
wdog_reset_recovery.sims                := poppy

TOP_TESTS                               += wdog_reset_pausing_link
wdog_reset_pausing_link.timeout         := 600
wdog_reset_pausing_link.sims            := poppy

TOP_TESTS                               += wdog_reset_link_held
wdog_reset_link_held.timeout            := 600
wdog_reset_link_held.sims               := poppy

TOP_TESTS                               += wdog_reset_noise_link
wdog_reset_noise_link.timeout           := 600
wdog_reset_noise_link.sims              := poppy

# the packer's write count struck above the space of a full output buffer;
# the strike deposits on register copies, which only the team's simulator
# does in this testbench
TOP_TESTS                               += link_guard_count
link_guard_count.sims                   := poppy
link_guard_count.timeout                := 300

# the packetizer's read enable forced for one cycle, three spurious and
# three missed reads; the force and the checker's deposits run on the team's
# simulator only, as for link_guard_count
TOP_TESTS                               += link_guard_read
link_guard_read.sims                    := poppy
link_guard_read.timeout                 := 600

# design review finding 37: the admission timer zeroed in every copy with
# records in flight and the link held
TOP_TESTS                               += cf_timer_zero
cf_timer_zero.timeout                   := 600

# a one-cycle credit transient lets one record of each kind meet the full
# coder FIFO
TOP_TESTS                               += cf_credit_transient
cf_credit_transient.timeout             := 900

TOP_TESTS                               += watchdog_restart
watchdog_restart.timeout                := 120

TOP_TESTS                               += watchdog_hold
watchdog_hold.timeout                   := 120

TOP_TESTS                               += watchdog_link_held
watchdog_link_held.timeout              := 180

TOP_TESTS                               += reg_parity_once_rh0
reg_parity_once_rh0.params              := RAD_HARD=0
reg_parity_once_rh0.timeout             := 120

TOP_TESTS                               += poison_flip_rh0
poison_flip_rh0.params                  := RAD_HARD=0
poison_flip_rh0.timeout                 := 120

TOP_TESTS                               += err_cf_double
err_cf_double.timeout                   := 120

TOP_TESTS                               += err_cf_single
err_cf_single.timeout                   := 120

TOP_TESTS                               += err_cf_double_rh0
err_cf_double_rh0.params                := RAD_HARD=0
err_cf_double_rh0.timeout               := 120

# the ten-record bound between a coder FIFO error and its report
TOP_TESTS                               += err_cf_double_bound
err_cf_double_bound.timeout             := 180

TOP_TESTS                               += err_cf_double_small_roi
err_cf_double_small_roi.timeout         := 240

TOP_TESTS                               += err_cf_double_latent
err_cf_double_latent.timeout            := 120

# a flipped active weight under parity, against the refresh bound
TOP_TESTS                               += weight_parity_bound_rh0
weight_parity_bound_rh0.params          := RAD_HARD=0
weight_parity_bound_rh0.timeout         := 180

# -----------------------------------------------------------------------------
# Register, alarm, log and weight-bank probes
# -----------------------------------------------------------------------------
TOP_TESTS                               += probe_apb_sweep
probe_apb_sweep.timeout                 := 180
probe_apb_sweep.sims                    := poppy

TOP_TESTS                               += probe_apb_sweep_rh0
probe_apb_sweep_rh0.params              := RAD_HARD=0
probe_apb_sweep_rh0.timeout             := 180
probe_apb_sweep_rh0.sims                := poppy

TOP_TESTS                               += probe_apb_sweep_lite
probe_apb_sweep_lite.params             := LATENT=0
probe_apb_sweep_lite.timeout            := 180
probe_apb_sweep_lite.sims               := poppy

TOP_TESTS                               += probe_irq_causes
probe_irq_causes.timeout                := 180
probe_irq_causes.sims                   := poppy

TOP_TESTS                               += probe_swap_meet
probe_swap_meet.timeout                 := 180
probe_swap_meet.sims                    := poppy

TOP_TESTS                               += probe_bank_count
probe_bank_count.timeout                := 120
probe_bank_count.sims                   := poppy

TOP_TESTS                               += probe_restart_reset_state
probe_restart_reset_state.timeout       := 180
probe_restart_reset_state.sims          := poppy

TOP_TESTS                               += probe_flush_occupancy
probe_flush_occupancy.timeout           := 120
probe_flush_occupancy.sims              := poppy

TOP_TESTS                               += probe_log_fields
probe_log_fields.timeout                := 180
probe_log_fields.sims                   := poppy

TOP_TESTS                               += probe_restart_discard
probe_restart_discard.timeout           := 120
probe_restart_discard.sims              := poppy

TOP_TESTS                               += probe_idle_timeout_edge
probe_idle_timeout_edge.timeout         := 120
probe_idle_timeout_edge.sims            := poppy

TOP_TESTS                               += probe_log_late_block
probe_log_late_block.timeout            := 120
probe_log_late_block.sims               := poppy

TOP_TESTS                               += probe_rc_threshold_count
probe_rc_threshold_count.timeout        := 180
probe_rc_threshold_count.sims           := poppy

TOP_TESTS                               += probe_irq_w1c_meet
probe_irq_w1c_meet.timeout              := 180
probe_irq_w1c_meet.sims                 := poppy

TOP_TESTS                               += probe_weight_repair_rh0
probe_weight_repair_rh0.params          := RAD_HARD=0
probe_weight_repair_rh0.timeout         := 180
probe_weight_repair_rh0.sims            := poppy

# -----------------------------------------------------------------------------
# Voter checkers
# -----------------------------------------------------------------------------
# The twin of the voter proof is bound into every triplicated register only
# here, because it triples the run time. The team's simulator compiles every
# run anew, so these tests need no image of their own.
TOP_TESTS                               += smoke_voters
smoke_voters.defines                    := PAG_VOTER_CHECKERS
smoke_voters.sims                       := poppy
smoke_voters.timeout                    := 300

TOP_TESTS                               += smoke_rh0_voters
smoke_rh0_voters.params                 := RAD_HARD=0
smoke_rh0_voters.defines                := PAG_VOTER_CHECKERS
smoke_rh0_voters.sims                   := poppy
smoke_rh0_voters.timeout                := 300

TOP_TESTS                               += reset_mid_frame_voters
reset_mid_frame_voters.defines          := PAG_VOTER_CHECKERS
reset_mid_frame_voters.sims             := poppy
reset_mid_frame_voters.timeout          := 600

TOP_TESTS                               += latent_swap_upset_voters
latent_swap_upset_voters.defines        := PAG_VOTER_CHECKERS
latent_swap_upset_voters.sims           := poppy
latent_swap_upset_voters.timeout        := 600

# -----------------------------------------------------------------------------
# Stream, framing and link probes
# -----------------------------------------------------------------------------
TOP_TESTS                               += probe_framing
probe_framing.seed                      := 3
probe_framing.timeout                   := 180
probe_framing.sims                      := poppy

TOP_TESTS                               += probe_rate_levels
probe_rate_levels.timeout               := 180
probe_rate_levels.sims                  := poppy

TOP_TESTS                               += probe_roi_walk
probe_roi_walk.seed                     := 5
probe_roi_walk.timeout                  := 240
probe_roi_walk.sims                     := poppy

TOP_TESTS                               += probe_link_patterns
probe_link_patterns.timeout             := 300
probe_link_patterns.sims                := poppy

TOP_TESTS                               += probe_flush
probe_flush.timeout                     := 120
probe_flush.sims                        := poppy

TOP_TESTS                               += probe_tiny_frames
probe_tiny_frames.timeout               := 180
probe_tiny_frames.sims                  := poppy

TOP_TESTS                               += probe_frame_numbers
probe_frame_numbers.timeout             := 120
probe_frame_numbers.sims                := poppy

TOP_TESTS                               += probe_idle_edge
probe_idle_edge.timeout                 := 120
probe_idle_edge.sims                    := poppy

TOP_TESTS                               += probe_rate_held
probe_rate_held.timeout                 := 240
probe_rate_held.sims                    := poppy

TOP_TESTS                               += probe_flush_race
probe_flush_race.timeout                := 180
probe_flush_race.sims                   := poppy

TOP_TESTS                               += probe_roi_stall
probe_roi_stall.timeout                 := 240
probe_roi_stall.sims                    := poppy

TOP_TESTS                               += probe_partial_slices
probe_partial_slices.timeout            := 180
probe_partial_slices.sims               := poppy

# probe_partial_slices on a seed where the partly received slice of the
# frame closed by a held header leaves before that header is accepted
TOP_TESTS                               += probe_partial_slices_seed103
probe_partial_slices_seed103.seed       := 103
probe_partial_slices_seed103.timeout    := 180
probe_partial_slices_seed103.sims       := poppy

TOP_TESTS                               += probe_swap_header_cycle
probe_swap_header_cycle.timeout         := 120
probe_swap_header_cycle.sims            := poppy

TOP_TESTS                               += probe_extreme_blocks
probe_extreme_blocks.timeout            := 180
probe_extreme_blocks.sims               := poppy

TOP_TESTS                               += probe_idle_random
probe_idle_random.timeout               := 120
probe_idle_random.sims                  := poppy

TOP_TESTS                               += probe_reset_values
probe_reset_values.timeout              := 120
probe_reset_values.sims                 := poppy

TOP_TESTS                               += probe_restart_phases
probe_restart_phases.timeout            := 600
probe_restart_phases.sims               := poppy

TOP_TESTS                               += probe_restart_after_close
probe_restart_after_close.timeout       := 600
probe_restart_after_close.sims          := poppy

TOP_TESTS                                  += probe_restart_after_close_lite_rh0
probe_restart_after_close_lite_rh0.params  := LATENT=0 RAD_HARD=0
probe_restart_after_close_lite_rh0.timeout := 600
probe_restart_after_close_lite_rh0.sims    := poppy

TOP_TESTS                               += probe_backpressure_long
probe_backpressure_long.timeout         := 600
probe_backpressure_long.sims            := poppy

TOP_TESTS                               += probe_backpressure_flicker
probe_backpressure_flicker.timeout      := 300
probe_backpressure_flicker.sims         := poppy

TOP_TESTS                               += probe_wdog_zero_limit
probe_wdog_zero_limit.timeout           := 300
probe_wdog_zero_limit.sims              := poppy

TOP_TESTS                               += probe_wdog_reset_restart
probe_wdog_reset_restart.timeout        := 300
probe_wdog_reset_restart.sims           := poppy

# -----------------------------------------------------------------------------
# Watchdog stall probes
# -----------------------------------------------------------------------------
TOP_TESTS                               += probe_stall_drain
probe_stall_drain.timeout               := 180
probe_stall_drain.sims                  := poppy

TOP_TESTS                               += probe_stall_link_release
probe_stall_link_release.timeout        := 300
probe_stall_link_release.sims           := poppy

TOP_TESTS                               += probe_stall_frame_tags
probe_stall_frame_tags.timeout          := 180
probe_stall_frame_tags.sims             := poppy

TOP_TESTS                               += probe_stall_missing_end
probe_stall_missing_end.timeout         := 240
probe_stall_missing_end.sims            := poppy

TOP_TESTS                               += probe_stall_roi_swap
probe_stall_roi_swap.timeout            := 240
probe_stall_roi_swap.sims               := poppy

TOP_TESTS                               += probe_stall_flush_hold
probe_stall_flush_hold.timeout          := 240
probe_stall_flush_hold.sims             := poppy

# -----------------------------------------------------------------------------
# Hidden-layer probes
# -----------------------------------------------------------------------------
TOP_TESTS                               += probe_hidden_random_sets
probe_hidden_random_sets.timeout        := 180
probe_hidden_random_sets.sims           := poppy

TOP_TESTS                               += probe_hidden_clip_extremes
probe_hidden_clip_extremes.timeout      := 180
probe_hidden_clip_extremes.sims         := poppy

TOP_TESTS                               += probe_hidden_swap_in_flight
probe_hidden_swap_in_flight.timeout     := 180
probe_hidden_swap_in_flight.sims        := poppy

TOP_TESTS                               += probe_hidden_levels
probe_hidden_levels.timeout             := 180
probe_hidden_levels.sims                := poppy

TOP_TESTS                               += probe_hidden_random_sets_rh0
probe_hidden_random_sets_rh0.params     := RAD_HARD=0
probe_hidden_random_sets_rh0.timeout    := 180
probe_hidden_random_sets_rh0.sims       := poppy

TOP_TESTS                               += probe_hidden_swap_in_flight_rh0
probe_hidden_swap_in_flight_rh0.params  := RAD_HARD=0
probe_hidden_swap_in_flight_rh0.timeout := 180
probe_hidden_swap_in_flight_rh0.sims    := poppy

# -----------------------------------------------------------------------------
# Weight-set window, CRC and lock probes
# -----------------------------------------------------------------------------
TOP_TESTS                               += probe_wset_strobes
probe_wset_strobes.timeout              := 120
probe_wset_strobes.sims                 := poppy

TOP_TESTS                               += probe_wset_strobes_rh0
probe_wset_strobes_rh0.params           := RAD_HARD=0
probe_wset_strobes_rh0.timeout          := 120
probe_wset_strobes_rh0.sims             := poppy

TOP_TESTS                               += probe_wset_strobes_lite
probe_wset_strobes_lite.params          := LATENT=0
probe_wset_strobes_lite.timeout         := 120
probe_wset_strobes_lite.sims            := poppy

TOP_TESTS                               += probe_wset_unmapped
probe_wset_unmapped.timeout             := 120
probe_wset_unmapped.sims                := poppy

TOP_TESTS                               += probe_wset_unmapped_rh0
probe_wset_unmapped_rh0.params          := RAD_HARD=0
probe_wset_unmapped_rh0.timeout         := 120
probe_wset_unmapped_rh0.sims            := poppy

TOP_TESTS                               += probe_wset_unmapped_lite
probe_wset_unmapped_lite.params         := LATENT=0
probe_wset_unmapped_lite.timeout        := 120
probe_wset_unmapped_lite.sims           := poppy

TOP_TESTS                               += probe_wset_crc
probe_wset_crc.timeout                  := 180
probe_wset_crc.sims                     := poppy

TOP_TESTS                               += probe_wset_crc_rh0
probe_wset_crc_rh0.params               := RAD_HARD=0
probe_wset_crc_rh0.timeout              := 180
probe_wset_crc_rh0.sims                 := poppy

TOP_TESTS                               += probe_wset_crc_lite
probe_wset_crc_lite.params              := LATENT=0
probe_wset_crc_lite.timeout             := 180
probe_wset_crc_lite.sims                := poppy

TOP_TESTS                               += probe_wset_lock
probe_wset_lock.timeout                 := 180
probe_wset_lock.sims                    := poppy

TOP_TESTS                               += probe_wset_lock_rh0
probe_wset_lock_rh0.params              := RAD_HARD=0
probe_wset_lock_rh0.timeout             := 180
probe_wset_lock_rh0.sims                := poppy

TOP_TESTS                               += probe_wset_lock_lite
probe_wset_lock_lite.params             := LATENT=0
probe_wset_lock_lite.timeout            := 180
probe_wset_lock_lite.sims               := poppy

TOP_TESTS                               += probe_wset_swap_consecutive
probe_wset_swap_consecutive.timeout     := 120
probe_wset_swap_consecutive.sims        := poppy

TOP_TESTS                               += probe_wset_swap_consecutive_rh0
probe_wset_swap_consecutive_rh0.params  := RAD_HARD=0
probe_wset_swap_consecutive_rh0.timeout := 120
probe_wset_swap_consecutive_rh0.sims    := poppy

TOP_TESTS                               += probe_wset_swap_consecutive_lite
probe_wset_swap_consecutive_lite.params := LATENT=0
probe_wset_swap_consecutive_lite.timeout:= 120
probe_wset_swap_consecutive_lite.sims   := poppy

TOP_TESTS                               += probe_wset_reset_load
probe_wset_reset_load.timeout           := 120
probe_wset_reset_load.sims              := poppy

TOP_TESTS                               += probe_wset_reset_load_rh0
probe_wset_reset_load_rh0.params        := RAD_HARD=0
probe_wset_reset_load_rh0.timeout       := 120
probe_wset_reset_load_rh0.sims          := poppy

TOP_TESTS                               += probe_wset_reset_load_lite
probe_wset_reset_load_lite.params       := LATENT=0
probe_wset_reset_load_lite.timeout      := 120
probe_wset_reset_load_lite.sims         := poppy

TOP_TESTS                               += probe_wset_version
probe_wset_version.timeout              := 60
probe_wset_version.sims                 := poppy

TOP_TESTS                               += probe_wset_version_rh0
probe_wset_version_rh0.params           := RAD_HARD=0
probe_wset_version_rh0.timeout          := 60
probe_wset_version_rh0.sims             := poppy

TOP_TESTS                               += probe_wset_version_lite
probe_wset_version_lite.params          := LATENT=0
probe_wset_version_lite.timeout         := 60
probe_wset_version_lite.sims            := poppy

TOP_TESTS                               += probe_wset_version_lite_rh0
probe_wset_version_lite_rh0.params      := LATENT=0 RAD_HARD=0
probe_wset_version_lite_rh0.timeout     := 60
probe_wset_version_lite_rh0.sims        := poppy

TOP_TESTS                               += probe_wset_swap_edge
probe_wset_swap_edge.timeout            := 120
probe_wset_swap_edge.sims               := poppy

TOP_TESTS                               += probe_wset_swap_edge_rh0
probe_wset_swap_edge_rh0.params         := RAD_HARD=0
probe_wset_swap_edge_rh0.timeout        := 120
probe_wset_swap_edge_rh0.sims           := poppy

TOP_TESTS                               += probe_wset_swap_edge_lite
probe_wset_swap_edge_lite.params        := LATENT=0
probe_wset_swap_edge_lite.timeout       := 120
probe_wset_swap_edge_lite.sims          := poppy

TOP_TESTS                               += probe_wset_crc_swap
probe_wset_crc_swap.timeout             := 180
probe_wset_crc_swap.sims                := poppy

TOP_TESTS                               += probe_wset_crc_swap_rh0
probe_wset_crc_swap_rh0.params          := RAD_HARD=0
probe_wset_crc_swap_rh0.timeout         := 180
probe_wset_crc_swap_rh0.sims            := poppy

TOP_TESTS                               += probe_wset_crc_swap_lite
probe_wset_crc_swap_lite.params         := LATENT=0
probe_wset_crc_swap_lite.timeout        := 180
probe_wset_crc_swap_lite.sims           := poppy

TOP_TESTS                               += probe_wset_crc_both
probe_wset_crc_both.timeout             := 180
probe_wset_crc_both.sims                := poppy

TOP_TESTS                               += probe_wset_crc_both_rh0
probe_wset_crc_both_rh0.params          := RAD_HARD=0
probe_wset_crc_both_rh0.timeout         := 180
probe_wset_crc_both_rh0.sims            := poppy

TOP_TESTS                               += probe_wset_crc_both_lite
probe_wset_crc_both_lite.params         := LATENT=0
probe_wset_crc_both_lite.timeout        := 180
probe_wset_crc_both_lite.sims           := poppy

TOP_TESTS                               += probe_wset_crc_race
probe_wset_crc_race.timeout             := 180
probe_wset_crc_race.sims                := poppy

TOP_TESTS                               += probe_wset_crc_race_rh0
probe_wset_crc_race_rh0.params          := RAD_HARD=0
probe_wset_crc_race_rh0.timeout         := 180
probe_wset_crc_race_rh0.sims            := poppy

# -----------------------------------------------------------------------------
# Known failures
# -----------------------------------------------------------------------------
KNOWN_FAILING :=

