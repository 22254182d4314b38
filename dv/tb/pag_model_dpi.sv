// ============================================================================
// pag_model_dpi.sv : DPI-C imports of the reference model
// ============================================================================

package pag_model_dpi;

  // --------------------------------------------------------------------------
  // Return codes and statistics
  // --------------------------------------------------------------------------
  localparam int PM_OK                   = 0;

  localparam int PM_STAT_PACKETS         = 0;
  localparam int PM_STAT_PACKET_WORDS    = 1;
  localparam int PM_STAT_IDLE_WORDS      = 2;
  localparam int PM_STAT_FRAMES          = 3;
  localparam int PM_STAT_ROI_PIXELS      = 4;
  localparam int PM_STAT_DEGRADED        = 5;
  localparam int PM_STAT_MISSING         = 6;
  localparam int PM_STAT_CRC_FAILED      = 7;
  localparam int PM_STAT_SEQ_GAPS        = 8;
  localparam int PM_STAT_BLK_INTRA       = 9;
  localparam int PM_STAT_BLK_RAW         = 10;
  localparam int PM_STAT_BLK_SKIP        = 11;
  localparam int PM_STAT_BLK_LATENT      = 12;
  localparam int PM_STAT_BLK_SUBST       = 13;
  localparam int PM_STAT_SLICES          = 14;
  localparam int PM_STAT_SLICES_EXACT    = 15;
  localparam int PM_STAT_BLOCKS_CHECKED  = 16;
  localparam int PM_STAT_REF_PIXELS      = 17;
  localparam int PM_STAT_ABORTED         = 18;
  localparam int PM_STAT_TRUNCATED       = 19;
  localparam int PM_STAT_FRAMES_IN       = 20;
  localparam int PM_STAT_FRAMES_SKIPPED  = 21;
  localparam int PM_STAT_FORCED_SLICES   = 22;
  localparam int PM_STAT_PARTIAL_PACKETS = 23;
  localparam int PM_STAT_INVERTED_CRC    = 24;
  localparam int PM_STAT_UNKNOWN_PIXELS  = 25;
  localparam int PM_STAT_NOT_COMPARABLE  = 26;
  localparam int PM_STAT_PAYLOAD_WORDS   = 27;
  localparam int PM_STAT_DROPPED_BEATS   = 28;
  localparam int PM_STAT_BAD_ROWS        = 29;
  localparam int PM_STAT_FRAME_HEADERS   = 31;
  localparam int PM_STAT_LATENT_DEGRADED = 32;
  localparam int PM_STAT_LATENT_SATURATED = 33;
  localparam int PM_STAT_VETOES_MET      = 34;
  localparam int PM_STAT_VETOES_DECISIVE = 35;
  localparam int PM_STAT_HIDDEN_CLIPPED  = 36;
  localparam int PM_STAT_NORM_FLAGGED    = 37;
  localparam int PM_STAT_NORM_UNMEASURED = 38;
  localparam int PM_STAT_NORM_MEASURED_BLOCKS = 39;
  localparam int PM_STAT_IN_TRUNCATED    = 40;
  localparam int PM_STAT_IN_MISSING_ROWS = 41;
  localparam int PM_STAT_IN_GAPS         = 42;
  localparam int PM_STAT_IN_TRAILER_MISMATCHES = 43;
  localparam int PM_STAT_IN_DROPPED_BEATS = 44;

  // weight-set bank indices of pm_weight_word
  localparam int PM_W1_INDEX             = 0;
  localparam int PM_W2_INDEX             = 512;
  localparam int PM_SHIFT_INDEX          = 640;
  localparam int PM_SET_ID_INDEX         = 651;
  localparam int PM_NORM_LIMITS_INDEX    = 652;
  localparam int PM_SET_WORDS            = 653;

  // workload kinds
  localparam int PM_WL_BEAMLINE          = 0;
  localparam int PM_WL_NOISE             = 1;
  localparam int PM_WL_FLAT              = 2;
  localparam int PM_WL_GRADIENT          = 3;

  // --------------------------------------------------------------------------
  // Lifecycle and input side
  // --------------------------------------------------------------------------
  import "DPI-C" function void pm_init(input int latent_build, input int rad_hard);
  import "DPI-C" function void pm_in_beat(input int kind, input bit [127:0] data);
  import "DPI-C" function void pm_in_header_held();
  import "DPI-C" function void pm_in_timeout();
  import "DPI-C" function void pm_in_restart();
  import "DPI-C" function void pm_in_late_close();
  import "DPI-C" function void pm_in_roi(input int width, input int height);
  import "DPI-C" function void pm_note_ref_ded(input int brow, input int bcol);
  import "DPI-C" function void pm_note_lb_ded(input int frame_number, input int slice,
                                              input int row, input int half_col);
  import "DPI-C" function void pm_note_ob_ded();
  import "DPI-C" function void pm_note_cf_ded(input int frame_number, input int slice, input int bcol);
  import "DPI-C" function void pm_note_weight_upset(input int set_id, input int frame_number);
  import "DPI-C" function void pm_note_latent_veto(input int frame_number, input int slice,
                                                   input int bcol);
  import "DPI-C" function void pm_weight_word(input int set_id, input int index,
                                              input int unsigned word);

  // --------------------------------------------------------------------------
  // Output side and reference comparison
  // --------------------------------------------------------------------------
  import "DPI-C" function int pm_out_word(input int unsigned word);
  import "DPI-C" function void pm_out_dropped_packet();
  import "DPI-C" function void pm_chip_ref_word(input int frame_number, input int y,
                                                input int xblk, input bit [79:0] w80);
  import "DPI-C" function int pm_ref_pixel(input int y, input int x);

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  import "DPI-C" function int pm_errors();
  import "DPI-C" function string pm_error_text(input int n);
  import "DPI-C" function int pm_frames_decoded();
  import "DPI-C" function int pm_frame_decoded(input int frame_number);
  import "DPI-C" function int pm_stat(input int which, output longint value);
  import "DPI-C" function int pm_frame_note(input int n, output int frame_number, output int set_id,
                                            output int e, output int latent_blocks,
                                            output int latent_degraded, output int saturated_blocks);

  import "DPI-C" function int pm_frame_unknown(input int n);
  import "DPI-C" function int pm_frame_end(input int n, output int unsigned word);

  // Latent-norm judgement of a frame: measured, flag, C and S, each -1
  // where the model accepts any value
  import "DPI-C" function int pm_frame_norm(input int n, output int measured, output int flag,
                                            output int count, output int sum);
  import "DPI-C" function int pm_frame_norm_by_number(input int unsigned frame_number, output int measured,
                                                      output int flag, output int count, output int sum);
  import "DPI-C" function int pm_norm_block_stats(input int n, output int measured_blocks,
                                                  output int max_norm, output int min_norm);

  // --------------------------------------------------------------------------
  // Workload generator and helpers
  // --------------------------------------------------------------------------
  import "DPI-C" function void pm_wl_frame(input int kind, input int seed, input int index,
                                           input int width, input int height);
  import "DPI-C" function int pm_wl_container(input int y, input int x);
  import "DPI-C" function int unsigned pm_crc32(input int unsigned crc, input int unsigned byte_value);
  import "DPI-C" function int pm_compand(input int container);
  import "DPI-C" function longint pm_regs_value(input string name);

endpackage
