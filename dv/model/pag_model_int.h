// ============================================================================
// pag_model_int.h : reference model internals shared between files
// ============================================================================

#ifndef PAG_MODEL_INT_H
#define PAG_MODEL_INT_H

#include <stddef.h>
#include <stdint.h>

#include "pag_model.h"

// ----------------------------------------------------------------------------
// Geometry and stream constants
// ----------------------------------------------------------------------------
#define PMI_PIC           256
#define PMI_PIXELS        (PMI_PIC * PMI_PIC)
#define PMI_BLOCKS        32
#define PMI_IDX_MAX       767
#define PMI_PACKET        256
#define PMI_PAYLOAD       253
#define PMI_IDLE          0xD5D5D5D5u
#define PMI_SYNC          0x1ACFu
#define PMI_NO_OFFSET     0xFFFFu
#define PMI_TAG_FRAME     0xF5u
#define PMI_TAG_END       0xE0u
#define PMI_TAG_SLICE     0xCu
#define PMI_ESCAPE        21
#define PMI_RANKS         50
#define PMI_MAX_ERRORS    100

#define PMI_CAUSE_RESET   0x1
#define PMI_CAUSE_RESTART 0x2
#define PMI_CAUSE_ROI     0x4
#define PMI_CAUSE_GAP     0x8
#define PMI_CAUSE_FIRST   (PMI_CAUSE_RESET | PMI_CAUSE_RESTART | PMI_CAUSE_ROI)

// bits 19:18 of the end-of-frame word
#define PMI_NORM_FLAG     0x1
#define PMI_NORM_UNMEASURED 0x2

// ----------------------------------------------------------------------------
// Coding primitives
// ----------------------------------------------------------------------------
typedef struct {
  int8_t  w1[32][64];        // hidden unit j, pixel p
  int8_t  w2[16][32];        // latent k, hidden unit j
  uint8_t s1[32];
  uint8_t s2[16];
  uint8_t s3[32];
  uint8_t t;
  int     norm_block_limit;  // NORM_LIMITS word, 0 turns the flag off
  int     norm_frame_limit;
} pmi_weights;

typedef struct {
  int      mode;
  int      subst;            // zero-filled line mask of a substituted block
  int16_t  val[64];          // INTRA or RAW values, or latents 0 to 15
  uint16_t rec[64];
  int      bits;             // coded bits of the chosen mode, 0 for SKIP
  int      bits_raw;
  int      bits_intra;
  int      bits_latent;
  int      latent_valid;
  int      skip_valid;
} pmi_block;

int      pmi_compand(unsigned container);
uint32_t pmi_crc_byte(uint32_t crc, unsigned byte);
uint32_t pmi_crc_word(uint32_t crc, uint32_t word);
int      pmi_ub_len(unsigned k);
unsigned pmi_sindex(int v);
int      pmi_sb_len(int v);
int      pmi_pair_rank(int a, int b);
int      pmi_rank_pair(int rank, int* a, int* b);
int      pmi_pair_len(int a, int b);
int      pmi_slice_bound(int e, int level);
long     pmi_asr(long v, int s);
int      pmi_quant(int v, int level);
void     pmi_weights_default(pmi_weights* w);
void     pmi_weights_word(pmi_weights* w, int index, uint32_t word);
int      pmi_latents(const int d[64], const pmi_weights* w, int l[16]);
int      pmi_hidden_clipped(const int d[64], const pmi_weights* w);
int      pmi_block_norm(const uint16_t x[64], const uint16_t ref[64], const pmi_weights* w);
int      pmi_latent_norm(const int l[16]);
void     pmi_latent_error(const int l[16], const pmi_weights* w, int e[64]);
void     pmi_block_decide(const uint16_t x[64], const uint16_t ref[64], int bound,
                          int level, int forced, int subst, int latent,
                          const pmi_weights* w, pmi_block* b);
int      pmi_block_rebuild(pmi_block* b, const uint16_t ref[64], int level,
                           const pmi_weights* w);

// ----------------------------------------------------------------------------
// Bit writer and reader
// ----------------------------------------------------------------------------
typedef struct {
  uint32_t* words;
  int       n;
  int       cap;
  uint64_t  acc;
  int       fill;
} pmi_bw;

void pmi_bw_init(pmi_bw* bw);
void pmi_bw_free(pmi_bw* bw);
void pmi_bw_put(pmi_bw* bw, uint32_t value, int nbits);
void pmi_bw_ub(pmi_bw* bw, unsigned k);
void pmi_bw_sb(pmi_bw* bw, int v);
void pmi_bw_align(pmi_bw* bw);
void pmi_put_blocks(pmi_bw* bw, const pmi_block* blocks, int n);

typedef struct {
  const uint32_t* w;
  long            nbits;
  long            pos;
} pmi_br;

// Results of the reader: 0 done, 1 more words needed, negative syntax error.
#define PMI_MORE           1
#define PMI_BAD_WORD      -1
#define PMI_BAD_MODE      -2
#define PMI_BAD_RUN       -3
#define PMI_BAD_RANK      -4
#define PMI_BAD_ESCAPE    -5
#define PMI_BAD_MASK      -6
#define PMI_BAD_LATENT    -7

int         pmi_br_bits(pmi_br* br, int nbits, uint32_t* value);
int         pmi_br_ub(pmi_br* br, unsigned* k);
int         pmi_br_sb(pmi_br* br, int* v);
int         pmi_get_code(pmi_br* br, int remaining, pmi_block* b, int* count);
const char* pmi_syntax_text(int code);

// ----------------------------------------------------------------------------
// Stream words
// ----------------------------------------------------------------------------
uint32_t pmi_slice_header(uint32_t frame_number, int slice, int level, int missing,
                          int owed, int bad_mask);
uint32_t pmi_end_word(uint32_t frame_number, int aborted, int truncated, int norm);
void     pmi_frame_header(uint32_t out[4], int set_id, int e, int causes,
                          uint32_t frame_number, uint64_t timestamp, int wblocks,
                          int hblocks);

// ----------------------------------------------------------------------------
// Model encoder
// ----------------------------------------------------------------------------
typedef struct {
  uint32_t           frame_number;
  uint64_t           timestamp;
  int                width;
  int                height;
  int                e;
  int                set_id;
  int                latent;
  int                causes;          // PMI_CAUSE_* bits
  const pmi_weights* w;
  const uint16_t*    x;               // 256 x 256 indices, bad rows zero
  uint8_t            present[32];
  uint8_t            bad_mask[32];
  uint8_t            level[32];
  uint8_t            subst[32][32];
  uint8_t            ref_ded[32][32];
  uint8_t            cf_ded[32][32];  // value 9 leaves wrong, row owed after
  uint8_t            latent_veto[32][32];
  uint8_t            bank_error[32][32];  // LATENT refused, block left out
  int                abort_slice;     // -1 when the frame ends normally
  int                abort_block;     // 0: abort_slice onward missing
  int                truncated;
} pmi_enc_frame;

typedef struct {
  uint16_t  ref[PMI_PIXELS];
  int       refresh;
  uint8_t   owed[32];
  uint16_t  sequence;
  uint32_t* words;
  uint8_t*  header_start;
  int       nwords;
  int       cap;
  long long modes[5];
  uint8_t   last_mode[32][32];        // modes of the last frame coded

  // latent-norm flag of the last frame coded
  uint8_t   fresh[32];
  int16_t   norm[32][32];             // -1 for a block left out
  int       norm_blocks;
  int       norm_count;
  long      norm_sum;
  int       norm_bits;                // PMI_NORM_* of the end word
} pmi_enc;

void pmi_enc_init(pmi_enc* enc);
void pmi_enc_free(pmi_enc* enc);
void pmi_enc_code_frame(pmi_enc* enc, const pmi_enc_frame* f);
int  pmi_enc_packet(pmi_enc* enc, int flush, uint32_t out[PMI_PACKET]);

// ----------------------------------------------------------------------------
// Input side
// ----------------------------------------------------------------------------
#define PMI_CLOSE_OPEN     0
#define PMI_CLOSE_TRAILER  1
#define PMI_CLOSE_HEADER   2
#define PMI_CLOSE_TIMEOUT  3
#define PMI_CLOSE_RESTART  4

typedef struct {
  uint32_t d[4];
  uint8_t  kind;
} pmi_beat;

typedef struct pmi_inframe {
  uint32_t  frame_number;
  uint64_t  timestamp;
  long      ordinal;
  int       epoch;
  int       causes;           // PMI_CAUSE_RESET, _RESTART and _GAP
  int       close;
  int       closing_at_restart;  // closed by a header still held at the restart
  int       trailer_mismatch;
  pmi_beat* beats;
  int       nbeats;
  int       cap;

  // parse, once the ROI is known
  int       width;
  int       height;
  int       parsed;
  int       rows_done;
  int       row_beats;
  uint32_t  row_crc;
  uint16_t* x;
  uint8_t   row_bad[256];
  uint8_t   row_done[256];
  uint8_t   touched[32];
  long      dropped;

  // input-side counts, at the ROI active when the header was accepted
  int       in_width;
  int       in_height;
  int       in_rows;
  int       in_row_beats;
  uint8_t   in_touched[32];
} pmi_inframe;

// Slice status: 0 final, -1 input not complete yet.
int  pmi_in_slice(pmi_inframe* f, int slice, int* present, int* bad_mask);
void pmi_in_set_roi(pmi_inframe* f, int width, int height);
int  pmi_in_truncated(pmi_inframe* f);
void pmi_in_free(pmi_inframe* f);
void pmi_in_reset(void);

// ----------------------------------------------------------------------------
// Receiver
// ----------------------------------------------------------------------------
void pmi_rx_reset(void);
void pmi_rx_free(void);
int  pmi_rx_word(uint32_t word);
void pmi_rx_dropped(void);
void pmi_rx_snapshot(uint32_t frame_number, int y, int xblk, const uint16_t pix[8]);
int  pmi_rx_pixel(int y, int x);

// ----------------------------------------------------------------------------
// Shared state
// ----------------------------------------------------------------------------
typedef struct {
  int   frame_number;
  uint8_t mask[32][32];
  int   used;
} pmi_lb_note;

#define PMI_CF_NOTES 16

typedef struct {
  uint32_t frame_number;
  int      slice;
  int      bcol;
} pmi_veto_note;

typedef struct {
  uint32_t frame_number;
  int      slice;
  int      bcol;
  int      met;
} pmi_cf_note;

typedef struct {
  int           latent_build;
  int           rad_hard;

  // errors and statistics
  int           errors;
  int           first_error;      // first error code of the current call
  char*         error_text[PMI_MAX_ERRORS];
  long long     stat[PM_STAT_COUNT];

  // weight sets by ID
  pmi_weights   wset[256];
  uint8_t       wset_known[256];
  uint8_t       wset_upset[256];  // active copy flipped, until the set is loaded again
  uint32_t      wset_upset_fn[256];  // first frame coded after the flip

  // input frames in acceptance order, oldest first
  pmi_inframe** in;
  int           nin;
  int           cap_in;
  pmi_inframe*  open;
  pmi_inframe*  held;             // closed by a header not yet accepted
  pmi_inframe*  cut;              // open at the last restart
  int           epoch;
  int           epoch_headers;    // headers accepted in the current epoch
  uint32_t      last_header_fn;
  int           in_width;         // active ROI for the next header
  int           in_height;
  long          ordinal;
  long          headers_total;

  // planted errors
  uint8_t       ref_ded[32][32];  // occurrences still allowed to be forced
  pmi_cf_note   cf_notes[PMI_CF_NOTES];
  int           ncf;
  pmi_lb_note*  lb_notes;
  int           nlb;
  int           cap_lb;
  pmi_veto_note* veto_notes;
  int           nveto;
  int           cap_veto;
  int           ob_ded;

  // frame numbers below 64 decoded since pm_init
  uint64_t      decoded_numbers;
} pmi_state;

extern pmi_state pmi;

int  pmi_error(int code, const char* fmt, ...)
#ifdef __GNUC__
    __attribute__((format(printf, 2, 3)))
#endif
    ;
const pmi_weights* pmi_weight_set(int set_id);

#endif
