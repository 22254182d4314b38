// ============================================================================
// pag_model.h : Pagosa-AE reference model, DPI-C interface
// ============================================================================

#ifndef PAG_MODEL_H
#define PAG_MODEL_H

#include <stdint.h>

#ifdef PAG_MODEL_DPI
#include "svdpi.h"
#else
typedef uint32_t svBitVecVal;
#endif

#ifdef __cplusplus
extern "C" {
#endif

// ----------------------------------------------------------------------------
// Beat kinds, modes and error codes
// ----------------------------------------------------------------------------
#define PM_BEAT_DATA       0
#define PM_BEAT_HEADER     1
#define PM_BEAT_ROW_END    2
#define PM_BEAT_TRAILER    3

#define PM_MODE_INTRA      0
#define PM_MODE_RAW        1
#define PM_MODE_SKIP       2
#define PM_MODE_LATENT     3
#define PM_MODE_SUBST      4

// Bank indices of the words of a weight set
#define PM_W1_INDEX        0
#define PM_W2_INDEX        512
#define PM_SHIFT_INDEX     640
#define PM_SET_ID_INDEX    651
#define PM_NORM_LIMITS_INDEX 652
#define PM_SET_WORDS       653

// Return values of pm_out_word, the first error found while handling the word.
#define PM_OK              0
#define PM_ERR_LINK       -1   // idle fill, sync, length, offset or padding
#define PM_ERR_SEQUENCE   -2   // sequence gap not announced by the testbench
#define PM_ERR_CRC        -3   // packet CRC failure not caused by the testbench
#define PM_ERR_SYNTAX     -4   // stream that cannot be parsed
#define PM_ERR_HEADER     -5   // frame, slice or end word field differs
#define PM_ERR_CODE       -6   // slice differs from the re-encoded slice
#define PM_ERR_BOUND      -7   // error bound or exactness broken
#define PM_ERR_REFERENCE  -8   // on-chip reference differs from the decoder
#define PM_ERR_ORDER      -9   // stream and input events cannot be matched

// ----------------------------------------------------------------------------
// Statistics for pm_stat
// ----------------------------------------------------------------------------
#define PM_STAT_PACKETS          0   // packets received
#define PM_STAT_PACKET_WORDS     1   // words in received packets
#define PM_STAT_IDLE_WORDS       2   // idle words
#define PM_STAT_FRAMES           3   // frames decoded
#define PM_STAT_ROI_PIXELS       4   // sum of width x height over decoded frames
#define PM_STAT_DEGRADED         5   // slices with L above 0
#define PM_STAT_MISSING          6   // missing slices
#define PM_STAT_CRC_FAILED       7   // packets with a CRC failure
#define PM_STAT_SEQ_GAPS         8   // sequence gaps, announced or not
#define PM_STAT_BLK_INTRA        9   // blocks per received mode
#define PM_STAT_BLK_RAW         10
#define PM_STAT_BLK_SKIP        11
#define PM_STAT_BLK_LATENT      12
#define PM_STAT_BLK_SUBST       13
#define PM_STAT_SLICES          14   // slice headers decoded
#define PM_STAT_SLICES_EXACT    15   // slices compared bit for bit with the re-encode
#define PM_STAT_BLOCKS_CHECKED  16   // blocks compared with the re-encode
#define PM_STAT_REF_PIXELS      17   // on-chip reference pixels compared
#define PM_STAT_ABORTED         18   // end words with the aborted bit
#define PM_STAT_TRUNCATED       19   // end words with the truncated bit
#define PM_STAT_FRAMES_IN       20   // input headers accepted
#define PM_STAT_FRAMES_SKIPPED  21   // input frames never decoded (discarded or lost)
#define PM_STAT_FORCED_SLICES   22   // present slices with header bit 12 or 13
#define PM_STAT_PARTIAL_PACKETS 23   // packets with fewer than 253 payload words
#define PM_STAT_INVERTED_CRC    24   // packets with an inverted CRC, announced
#define PM_STAT_UNKNOWN_PIXELS  25   // decoder reference pixels of the last ROI not known
#define PM_STAT_NOT_COMPARABLE  26   // frames touched by a lost packet
#define PM_STAT_PAYLOAD_WORDS   27   // stream words decoded
#define PM_STAT_DROPPED_BEATS   28   // input beats dropped by the parser (decoded frames)
#define PM_STAT_BAD_ROWS        29   // bad or missing rows in present slices (decoded)
#define PM_STAT_SNAPSHOTS_DROPPED 30 // reference snapshots of frames never decoded
#define PM_STAT_FRAME_HEADERS   31   // frame headers decoded, entries of pm_frame_note
#define PM_STAT_LATENT_DEGRADED 32   // LATENT blocks in slices with L above 0
#define PM_STAT_LATENT_SATURATED 33  // checked LATENT blocks with a latent clamped by sat8
#define PM_STAT_VETOES_MET      34   // blocks decoded with a pm_note_latent_veto note
#define PM_STAT_VETOES_DECISIVE 35   // of those, blocks that LATENT would have won
#define PM_STAT_HIDDEN_CLIPPED  36   // encoder hidden values clamped to 0 or 255 in checked blocks
#define PM_STAT_NORM_FLAGGED    37   // end words with the latent-norm flag (bit 18)
#define PM_STAT_NORM_UNMEASURED 38   // end words with the not-measured bit (bit 19)
#define PM_STAT_NORM_MEASURED_BLOCKS 39  // blocks measured for certain, frames without cause 8 to 10

// Input-side counts, taken at the input event itself and kept across a
// restart, whether the frame reaches the stream or not
#define PM_STAT_IN_TRUNCATED    40   // frames closed with fewer than ROI-height completed rows
#define PM_STAT_IN_MISSING_ROWS 41   // rows of present slices not completed at the close
#define PM_STAT_IN_GAPS         42   // headers with a frame-number gap
#define PM_STAT_IN_TRAILER_MISMATCHES 43  // trailers with a wrong frame number
#define PM_STAT_IN_DROPPED_BEATS 44  // beats dropped out of frame or past the ROI
#define PM_STAT_COUNT           45

// ----------------------------------------------------------------------------
// Lifecycle and input side
// ----------------------------------------------------------------------------
void pm_init(int latent_build, int rad_hard);
void pm_in_beat(int kind, const svBitVecVal* data);
void pm_in_header_held(void);
void pm_in_timeout(void);
void pm_in_restart(void);

// The frame that the last restart cut open may have been closed by a held
// header or the idle timeout while the restart was in progress, so its
// truncated bit is free (interface section 12.6).
void pm_in_late_close(void);

// Active ROI taken by the headers accepted from now on, 256 x 256 after
// pm_init. The input-side counts need it, the stream decode does not.
void pm_in_roi(int width, int height);
void pm_note_ref_ded(int brow, int bcol);
void pm_note_lb_ded(int frame_number, int slice, int row, int half_col);

// Uncorrectable output-buffer word planted: one packet may carry an inverted
// CRC.
void pm_note_ob_ded(void);

// Uncorrectable coder-FIFO word planted in a value line of block (slice,
// bcol) of a frame, with data bits flipped. The block must keep its mode and
// leave with other values, clamped to the mode's range, and its decoded
// pixels are not known until the row's INTRA refresh. The next frame must
// owe it, which the specification gives for ROIs of seven or more block
// rows.
void pm_note_cf_ded(int frame_number, int slice, int bcol);

// Parity error planted in a weight of the bank holding this set ID while it
// is active, in frame frame_number, the frame at the input when the flip
// lands. LATENT blocks of that frame and later ones with the set are
// accepted unchecked and their pixels are unknown until refreshed, and every
// other block is checked against a decision without LATENT, because no block
// may take LATENT from that bank until it is rewritten. Loading the set ID
// again ends it. For the latent-norm flag a LATENT block of these frames is
// measured, and a RAW or INTRA block that was not forced is left out in the
// later frames, and in frame frame_number when LATENT would have won. SKIP
// and forced blocks stop before step 5 of the decision, so either is
// accepted for them.
void pm_note_weight_upset(int set_id, int frame_number);

// Weight slice parity error in block (slice, bcol) of a frame, slice being
// the block row. The block must not be LATENT, and it is checked against the
// decision without LATENT. A note that meets no decoded block of a frame
// that ends without the aborted bit is reported.
void pm_note_latent_veto(int frame_number, int slice, int bcol);

// One register word of a weight set loaded into the shadow bank, by its bank
// index: 0 to 511 SH_W1[index], 512 to 639 SH_W2[index - 512], 640 to 650
// SH_W_SHIFT[index - 640], 651 SH_W_SET_ID, 652 SH_W_NORM_LIMITS. The set
// is named by set_id, so word 651 is accepted and not used. A set ID seen for
// the first time starts from the default set, limits 0 included, and set ID
// 0 holds the default set after pm_init.
void pm_weight_word(int set_id, int index, unsigned int word);

// ----------------------------------------------------------------------------
// Output side and reference comparison
// ----------------------------------------------------------------------------
int  pm_out_word(unsigned int word);
void pm_out_dropped_packet(void);
void pm_chip_ref_word(int frame_number, int y, int xblk, const svBitVecVal* w80);

// Decoder reference pixel, or -1 while unknown.
int  pm_ref_pixel(int y, int x);

// ----------------------------------------------------------------------------
// Results
// ----------------------------------------------------------------------------
int         pm_errors(void);
const char* pm_error_text(int n);
int         pm_frames_decoded(void);

// 1 when a frame with this number (0 to 63) has been decoded since pm_init,
// else 0; -1 for a number outside that range.
int         pm_frame_decoded(int frame_number);
int         pm_stat(int which, long long* value);

// Header fields and LATENT block counts of frame header n in stream order,
// or -1 when there is no such header.
int         pm_frame_note(int n, int* frame_number, int* set_id, int* e, int* latent,
                          int* latent_degraded, int* saturated);

// Decoder pixels of the ROI not known at the end of frame header n, or -1
// when there is no such header or the frame did not end.
int         pm_frame_unknown(int n);

// End-of-frame word of frame header n in stream order, or -1 when there is
// no such header or its end word has not been decoded.
int         pm_frame_end(int n, unsigned int* word);

// Latent-norm result of frame header n in stream order, or -1 when there is
// no such header or its end word has not been decoded. measured is 1 or 0,
// or -1 when the model accepts either; flag is 1 or 0, or -1 when the model
// accepts either. count (C) and sum (S) are over the blocks that the
// exclusions keep, also for a frame not measured because NORM_FRAME_LIMIT
// is 0, and 0 for a frame with cause bit 8, 9 or 10 or a LATENT=0 build.
// Each is -1 when a block's exclusion or norm was not known, and then any
// value is accepted.
int         pm_frame_norm(int n, int* measured, int* flag, int* count, int* sum);

// The same for the latest frame header with this frame number, -1 when there
// is none or its end word has not been decoded. Like pm_frame_note, these
// cover the first 4,096 frame headers after pm_init.
int         pm_frame_norm_by_number(unsigned int frame_number, int* measured, int* flag,
                                    int* count, int* sum);

// Blocks of frame header n measured for certain with a known norm, and the
// largest and smallest of their norms (-1 when there is none), or -1 as
// pm_frame_norm.
int         pm_norm_block_stats(int n, int* measured_blocks, int* max_norm, int* min_norm);

// ----------------------------------------------------------------------------
// Workload generator and helpers
// ----------------------------------------------------------------------------
// kind 0 beamline, 1 uniform noise, 2 flat, 3 gradient. The picture is always
// generated at 256 x 256, so an ROI sees the same scene at any size.
void         pm_wl_frame(int kind, int seed, int index, int width, int height);
int          pm_wl_container(int y, int x);
unsigned int pm_crc32(unsigned int crc, unsigned int byte);
int          pm_compand(int container);

// Value of the symbol PAG_<name> of the software register header, or -1
// when the header has none. Function-like macros are named with their
// arguments, as in "COUNTER(29)".
long long    pm_regs_value(const char* name);

#ifdef __cplusplus
}
#endif

#endif
