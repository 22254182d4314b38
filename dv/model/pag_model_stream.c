// ============================================================================
// pag_model_stream.c : receiver, stream decoder and slice checks
// ============================================================================

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "pag_model_int.h"

#define RX_LOST    0
#define RX_RESYNC  1
#define RX_FRAME   2
#define RX_SLICE   3
#define RX_BODY    4

#define MAX_PACKET_RECORDS 64
#define SNAPSHOTS          256
#define HISTORY            2

// latent-norm exclusion of a block
#define NORM_OUT           0
#define NORM_IN            1
#define NORM_MAYBE         2

// ----------------------------------------------------------------------------
// State
// ----------------------------------------------------------------------------
typedef struct {
  long long first;        // stream index of payload word 0
  int       length;
  int       offset_field;
  int       found;
} packet_record;

// Latent-norm statistics of a frame. A block whose exclusion or norm the
// model cannot know widens the range of C and opens S.
typedef struct {
  int                in;            // blocks measured for certain
  int                maybe;         // blocks that may be measured
  int                known;         // blocks measured for certain with a known norm
  int                c_low;
  int                c_high;
  long               sum;
  int                sum_open;
  int                max;
  int                min;
} norm_acc;

typedef struct {
  int                active;
  int                provisional;   // frame header lost, settings assumed
  uint32_t           fn;
  uint64_t           timestamp;
  int                set_id;
  int                e;
  int                causes;
  int                wb;
  int                hb;
  int                epoch;
  const pmi_weights* w;
  pmi_inframe*       in;
  pmi_lb_note*       lb;
  int                loss;
  uint32_t           cf_owe;        // slices with a coder-FIFO note met
  int                veto;          // block in decode has a LATENT veto note
  norm_acc           norm;
  int                norm_lost;     // blocks lost with a packet
  int                tail_kind[PMI_BLOCKS];  // SKIP blocks ending the last present slice
  int                tail_norm[PMI_BLOCKS];
  int                ntail;

  // slice in progress
  int                slice;
  int                level;
  int                bound;
  int                owed_flag;
  int                forced_pred;
  int                present_pred;
  int                mask_pred;
  int                mask;
  int                known_input;
  int                block;
  long               start_word;
  int                check_blocks;
  int                slice_checkable;
  int                slice_reported;
  int                prev_skip;
  int                bound_reported;
  pmi_block          model[PMI_BLOCKS];

  // deviation that only a restart abort explains
  int                abort_state;     // 0 none, 1 pending, 2 reported
  char               abort_text[200];
} frame_ctx;

typedef struct {
  uint16_t y;
  uint16_t xblk;
  uint16_t pix[8];
} snapshot_word;

typedef struct {
  int            used;
  uint32_t       fn;
  long long      order;
  snapshot_word* words;
  int            n;
  int            cap;
} snapshot;

typedef struct {
  int       valid;
  uint32_t  fn;
  int       wb;
  int       hb;
  int       reported;
  uint16_t* ref;
  uint8_t*  known;
} history;

static struct {
  // link
  int            in_packet;
  int            packet_n;
  uint32_t       packet[PMI_PACKET];
  uint16_t       seq_expect;
  int            dropped;
  long long      next_index;

  // payload words
  uint32_t*      queue;
  long           queued;
  long           queue_cap;
  long long      queue_base;
  long           word;        // next header word
  long           bit;         // next body bit
  int            state;
  packet_record  records[MAX_PACKET_RECORDS];
  int            nrecords;

  // interruption by a loss
  int            loss_pending;
  int            lost_slice;
  int            lost_block;
  int            lost_body;

  // frames
  frame_ctx      f;
  int            have_last;
  frame_ctx      last;        // settings of the last frame with a header
  uint32_t       last_fn;
  int            last_roi_w;
  int            last_roi_h;
  long           last_ordinal;
  int            end_epoch;

  // receiver reference
  uint16_t       ref[PMI_PIXELS];
  uint8_t        known[PMI_PIXELS];

  // owed rows and refresh row as the receiver sees them
  uint8_t        owed[PMI_BLOCKS];
  uint8_t        owed_known[PMI_BLOCKS];
  uint8_t        fresh[PMI_BLOCKS];
  uint8_t        fresh_known[PMI_BLOCKS];
  int            refresh;
  int            refresh_known;
  int            candidate;
  int            candidates;

  snapshot       snaps[SNAPSHOTS];
  long long      snap_order;
  history        hist[HISTORY];
  int            hist_next;
  uint8_t        wset_reported[256];
} rx;

static void norm_tail_merge(int aborted);
static void norm_end(uint32_t w, int aborted);

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
static int input_mode(void) {
  return pmi.headers_total > 0;
}

static void unknown_region(int s0, int c0, int s1, int wb) {
  for (int s = s0; s < s1; s++) {
    int cfirst = s == s0 ? c0 : 0;
    for (int r = 0; r < 8; r++) {
      int y = 8 * s + r;
      if (cfirst * 8 < wb * 8) memset(&rx.known[y * PMI_PIC + 8 * cfirst], 0, (size_t)(8 * (wb - cfirst)));
    }
  }
}

static void all_unknown(void) {
  memset(rx.known, 0, sizeof rx.known);
  memset(rx.owed_known, 0, sizeof rx.owed_known);
  memset(rx.fresh_known, 0, sizeof rx.fresh_known);
  rx.refresh_known = 0;
}

static void mark_header(long index) {
  long long g = rx.queue_base + index;
  for (int k = 0; k < rx.nrecords; k++) {
    packet_record* p = &rx.records[k];
    if (g >= p->first && g < p->first + p->length && p->found < 0) p->found = (int)(g - p->first);
  }
}

static void finalize_records(void) {
  long long consumed = rx.queue_base + (rx.state == RX_BODY ? rx.bit / 32 : rx.word);
  int       keep     = 0;
  for (int k = 0; k < rx.nrecords; k++) {
    packet_record* p = &rx.records[k];
    if (consumed >= p->first + p->length) {
      int expect = p->found >= 0 ? p->found : (int)PMI_NO_OFFSET;
      if (p->offset_field != expect) {
        pmi_error(PM_ERR_LINK, "packet at stream word %lld: offset field 0x%04x, first header at 0x%04x",
                  p->first, p->offset_field, expect);
      }
    } else {
      rx.records[keep++] = *p;
    }
  }
  rx.nrecords = keep;
}

static void trim_queue(void) {
  if (rx.word == 0) return;
  memmove(rx.queue, rx.queue + rx.word, (size_t)(rx.queued - rx.word) * sizeof *rx.queue);
  rx.queued -= rx.word;
  rx.queue_base += rx.word;
  rx.bit -= 32L * rx.word;
  rx.word = 0;
}

static void queue_clear(long long base) {
  rx.queued     = 0;
  rx.queue_base = base;
  rx.word       = 0;
  rx.bit        = 0;
  rx.nrecords   = 0;
}

static void queue_push(uint32_t w) {
  if (rx.queued == rx.queue_cap) {
    rx.queue_cap = rx.queue_cap ? 2 * rx.queue_cap : 4096;
    rx.queue     = (uint32_t*)realloc(rx.queue, (size_t)rx.queue_cap * sizeof *rx.queue);
  }
  rx.queue[rx.queued++] = w;
}

static const char* mode_name(int mode) {
  static const char* names[] = {"INTRA", "RAW", "SKIP", "LATENT", "SUBST"};
  return mode >= 0 && mode <= 4 ? names[mode] : "?";
}

// ----------------------------------------------------------------------------
// Owed rows
// ----------------------------------------------------------------------------
static void owed_frame_start(int causes, int hb) {
  if (causes & PMI_CAUSE_FIRST) {
    memset(rx.owed, 1, sizeof rx.owed);
    memset(rx.owed_known, 1, sizeof rx.owed_known);
    memset(rx.fresh, 1, sizeof rx.fresh);
    memset(rx.fresh_known, 1, sizeof rx.fresh_known);
  }
  rx.candidate  = -1;
  rx.candidates = 0;
  if (rx.refresh_known) {
    int row = rx.refresh < hb ? rx.refresh : 0;
    rx.owed[row]       = 1;
    rx.owed_known[row] = 1;
    rx.refresh         = row == hb - 1 ? 0 : row + 1;
  }
}

// Returns 1 when the flag contradicts what is known.
static int owed_check(int s, int flag) {
  if (!rx.owed_known[s]) return 0;
  if (rx.owed[s] == flag) return 0;
  if (!rx.refresh_known && !rx.owed[s] && flag) {
    rx.candidate = s;
    rx.candidates++;
    return rx.candidates > 1;
  }
  return 1;
}

// A missing slice keeps the fresh bit of its row.
static void owed_slice_done(int s, int present, int flag) {
  rx.owed[s]       = present ? 0 : (uint8_t)flag;
  rx.owed_known[s] = 1;
  if (present) {
    rx.fresh[s]       = 0;
    rx.fresh_known[s] = 1;
  }
}

static void owed_slice_lost(int s) {
  rx.owed_known[s]  = 0;
  rx.fresh_known[s] = 0;
}

static void owed_frame_end(int hb) {
  if (!rx.refresh_known && rx.candidates == 1) {
    rx.refresh       = rx.candidate == hb - 1 ? 0 : rx.candidate + 1;
    rx.refresh_known = 1;
  }
}

// ----------------------------------------------------------------------------
// Coder-FIFO notes
// ----------------------------------------------------------------------------
static pmi_cf_note* cf_note(uint32_t fn, int s, int c) {
  for (int k = 0; k < pmi.ncf; k++) {
    pmi_cf_note* note = &pmi.cf_notes[k];
    if (note->frame_number == fn && note->slice == s && note->bcol == c) return note;
  }
  return NULL;
}

static void cf_notes_unmet(uint32_t fn) {
  for (int k = 0; k < pmi.ncf; k++) {
    pmi_cf_note* note = &pmi.cf_notes[k];
    if (note->frame_number != fn || note->met) continue;
    note->met = 1;
    pmi_error(PM_ERR_ORDER, "frame %u: coder-FIFO note of slice %d block %d met no coded block",
              fn, note->slice, note->bcol);
  }
}

// ----------------------------------------------------------------------------
// LATENT veto notes
// ----------------------------------------------------------------------------
// Removes every note of the block and returns 1 when there was one.
static int veto_take(uint32_t fn, int s, int c) {
  int found = 0;
  for (int k = pmi.nveto - 1; k >= 0; k--) {
    pmi_veto_note* note = &pmi.veto_notes[k];
    if (note->frame_number != fn || note->slice != s || note->bcol != c) continue;
    *note = pmi.veto_notes[--pmi.nveto];
    found = 1;
  }
  return found;
}

// Notes of a frame that ends: unmet ones are reported unless the frame lost
// blocks to an abort or a lost packet.
static void veto_notes_end(uint32_t fn, int report) {
  for (int k = pmi.nveto - 1; k >= 0; k--) {
    pmi_veto_note* note = &pmi.veto_notes[k];
    if (note->frame_number != fn) continue;
    if (report) {
      pmi_error(PM_ERR_ORDER, "frame %u: LATENT veto note of slice %d block %d met no coded block",
                fn, note->slice, note->bcol);
    }
    *note = pmi.veto_notes[--pmi.nveto];
  }
}

// ----------------------------------------------------------------------------
// Reference snapshots
// ----------------------------------------------------------------------------
static int block_planted(int y, int x) {
  return pmi.ref_ded[y / 8][x / 8] != 0;
}

static void snapshot_compare(uint32_t fn, int wb, int hb) {
  for (int k = 0; k < SNAPSHOTS; k++) {
    snapshot* s          = &rx.snaps[k];
    long      mismatches = 0;
    int       fy = 0, fx = 0, fc = 0, fr = 0;
    if (!s->used || s->fn != fn) continue;
    for (int j = 0; j < s->n; j++) {
      const snapshot_word* w = &s->words[j];
      if (w->y >= 8 * hb || w->xblk >= wb) continue;
      for (int c = 0; c < 8; c++) {
        int x = 8 * w->xblk + c;
        int i = w->y * PMI_PIC + x;
        if (!rx.known[i] || block_planted(w->y, x)) continue;
        pmi.stat[PM_STAT_REF_PIXELS]++;
        if (w->pix[c] != rx.ref[i]) {
          if (!mismatches) {
            fy = w->y;
            fx = x;
            fc = w->pix[c];
            fr = rx.ref[i];
          }
          mismatches++;
        }
      }
    }
    if (mismatches) {
      pmi_error(PM_ERR_REFERENCE,
                "frame %u: on-chip reference differs in %ld pixels, first (y %d, x %d) chip %d decoder %d",
                fn, mismatches, fy, fx, fc, fr);
    }
    s->used = 0;
  }
}

static void history_push(uint32_t fn, int wb, int hb) {
  history* h = &rx.hist[rx.hist_next];
  rx.hist_next = (rx.hist_next + 1) % HISTORY;
  if (!h->ref) {
    h->ref   = (uint16_t*)malloc(sizeof rx.ref);
    h->known = (uint8_t*)malloc(sizeof rx.known);
  }
  memcpy(h->ref, rx.ref, sizeof rx.ref);
  memcpy(h->known, rx.known, sizeof rx.known);
  h->valid      = 1;
  h->fn         = fn;
  h->wb         = wb;
  h->hb         = hb;
  h->reported   = 0;
}

void pmi_rx_snapshot(uint32_t fn, int y, int xblk, const uint16_t pix[8]) {
  snapshot* s = NULL;

  if (y < 0 || y >= PMI_PIC || xblk < 0 || xblk >= PMI_BLOCKS) return;

  // frame already decoded
  for (int k = 0; k < HISTORY; k++) {
    history* h = &rx.hist[k];
    if (!h->valid || h->fn != fn) continue;
    if (y >= 8 * h->hb || xblk >= h->wb) return;
    for (int c = 0; c < 8; c++) {
      int x = 8 * xblk + c;
      int i = y * PMI_PIC + x;
      if (!h->known[i] || block_planted(y, x)) continue;
      pmi.stat[PM_STAT_REF_PIXELS]++;
      if (pix[c] != h->ref[i]) {
        if (!h->reported) {
          h->reported = 1;
          pmi_error(PM_ERR_REFERENCE, "frame %u: on-chip reference (y %d, x %d) chip %d decoder %d",
                    fn, y, x, pix[c], h->ref[i]);
        }
      }
    }
    return;
  }

  // frame still to be decoded
  for (int k = 0; k < SNAPSHOTS; k++) {
    if (rx.snaps[k].used && rx.snaps[k].fn == fn) s = &rx.snaps[k];
  }
  if (!s) {
    for (int k = 0; k < SNAPSHOTS; k++) {
      if (!rx.snaps[k].used) {
        s = &rx.snaps[k];
        break;
      }
    }
    if (!s) {
      s = &rx.snaps[0];
      for (int k = 1; k < SNAPSHOTS; k++) {
        if (rx.snaps[k].order < s->order) s = &rx.snaps[k];
      }
      pmi.stat[PM_STAT_SNAPSHOTS_DROPPED]++;
    }
    s->used  = 1;
    s->fn    = fn;
    s->order = rx.snap_order++;
    s->n     = 0;
  }
  if (s->n == s->cap) {
    s->cap   = s->cap ? 2 * s->cap : 256;
    s->words = (snapshot_word*)realloc(s->words, (size_t)s->cap * sizeof *s->words);
  }
  s->words[s->n].y    = (uint16_t)y;
  s->words[s->n].xblk = (uint16_t)xblk;
  memcpy(s->words[s->n].pix, pix, sizeof s->words[s->n].pix);
  s->n++;
}

int pmi_rx_pixel(int y, int x) {
  if (y < 0 || y >= PMI_PIC || x < 0 || x >= PMI_PIC) return -1;
  return rx.known[y * PMI_PIC + x] ? rx.ref[y * PMI_PIC + x] : -1;
}

// ----------------------------------------------------------------------------
// Input frame matching
// ----------------------------------------------------------------------------
static void drop_input(int count) {
  for (int k = 0; k < count; k++) pmi_in_free(pmi.in[k]);
  memmove(pmi.in, pmi.in + count, (size_t)(pmi.nin - count) * sizeof *pmi.in);
  pmi.nin -= count;
}

// Finds the input frame of a frame header. Frames passed over were either
// discarded by a restart or lost with a packet. Returns NULL in decode-only
// use or when no frame matches.
static pmi_inframe* match_input(uint32_t fn, int causes, int* skipped) {
  int found = -1;

  *skipped = 0;
  if (!input_mode()) return NULL;
  for (int k = 0; k < pmi.nin && found < 0; k++) {
    pmi_inframe* f = pmi.in[k];
    if (f->frame_number == fn && (f->causes & PMI_CAUSE_RESTART) == (causes & PMI_CAUSE_RESTART)) {
      found = k;
    }
  }
  for (int k = 0; k < pmi.nin && found < 0; k++) {
    if (pmi.in[k]->frame_number == fn) found = k;
  }
  if (found < 0) {
    pmi_error(PM_ERR_ORDER, "frame %u: header in the stream has no accepted input frame", fn);
    return NULL;
  }
  for (int k = 0; k < found; k++) {
    pmi_inframe* f = pmi.in[k];
    if (!rx.loss_pending && f->epoch >= pmi.in[found]->epoch) {
      pmi_error(PM_ERR_ORDER, "input frame %u never appeared in the stream before frame %u",
                f->frame_number, fn);
    }
    pmi.stat[PM_STAT_FRAMES_SKIPPED]++;
  }
  *skipped = found;
  drop_input(found);
  return pmi.in[0];
}

static void retire_input(void) {
  if (rx.f.in && pmi.nin > 0 && pmi.in[0] == rx.f.in) drop_input(1);
  rx.f.in = NULL;
}

static int abortable(void) {
  if (rx.f.in) return rx.f.in->epoch < pmi.epoch;
  return pmi.epoch > rx.f.epoch;
}

// ----------------------------------------------------------------------------
// Frame notes
// ----------------------------------------------------------------------------
// The settings and LATENT blocks of each frame header decoded, in stream
// order. PM_STAT_FRAME_HEADERS counts them, so pm_init empties the list.
#define FRAME_NOTES 4096

typedef struct {
  uint32_t fn;
  int      set_id;
  int      e;
  int      latent;
  int      latent_degraded;
  int      saturated;
  long     unknown;          // decoder pixels of the ROI not known at its end
  int      norm_done;        // end word decoded
  uint32_t end_word;
  int      measured;
  int      flag;
  int      count;
  long     sum;
  int      norm_blocks;
  int      norm_max;
  int      norm_min;
} frame_note;

static frame_note notes[FRAME_NOTES];

static frame_note* current_note(void) {
  long long n = pmi.stat[PM_STAT_FRAME_HEADERS];
  if (rx.f.provisional || n < 1 || n > FRAME_NOTES) return NULL;
  return &notes[n - 1];
}

static void note_frame(void) {
  frame_note* note;
  pmi.stat[PM_STAT_FRAME_HEADERS]++;
  note = current_note();
  if (!note) return;
  memset(note, 0, sizeof *note);
  note->fn     = rx.f.fn;
  note->set_id = rx.f.set_id;
  note->e      = rx.f.e;
  note->unknown = -1;
}

// x is the input block when checked is set. A saturated block has a latent
// that sat8 clamped in the encoder.
static void note_block(const pmi_block* rb, const uint16_t ref[64], const uint16_t x[64],
                       int checked) {
  frame_note* note = current_note();
  int         saturated = 0;

  if (checked) {
    int d[64];
    for (int i = 0; i < 64; i++) d[i] = (int)x[i] - (int)ref[i];
    pmi.stat[PM_STAT_HIDDEN_CLIPPED] += pmi_hidden_clipped(d, rx.f.w);
  }
  if (rb->mode != PM_MODE_LATENT) return;
  if (rx.f.level > 0) pmi.stat[PM_STAT_LATENT_DEGRADED]++;
  if (checked) {
    int d[64];
    int l[16];
    for (int i = 0; i < 64; i++) d[i] = (int)x[i] - (int)ref[i];
    saturated = pmi_latents(d, rx.f.w, l) > 0;
    pmi.stat[PM_STAT_LATENT_SATURATED] += saturated;
  }
  if (!note) return;
  note->latent++;
  note->latent_degraded += rx.f.level > 0;
  note->saturated += saturated;
}

int pm_frame_note(int n, int* frame_number, int* set_id, int* e, int* latent,
                  int* latent_degraded, int* saturated) {
  if (n < 0 || n >= pmi.stat[PM_STAT_FRAME_HEADERS] || n >= FRAME_NOTES) return -1;
  *frame_number    = (int)notes[n].fn;
  *set_id          = notes[n].set_id;
  *e               = notes[n].e;
  *latent          = notes[n].latent;
  *latent_degraded = notes[n].latent_degraded;
  *saturated       = notes[n].saturated;
  return 0;
}

int pm_frame_unknown(int n) {
  if (n < 0 || n >= pmi.stat[PM_STAT_FRAME_HEADERS] || n >= FRAME_NOTES) return -1;
  return (int)notes[n].unknown;
}

int pm_frame_end(int n, unsigned int* word) {
  if (n < 0 || n >= pmi.stat[PM_STAT_FRAME_HEADERS] || n >= FRAME_NOTES) return -1;
  if (!notes[n].norm_done) return -1;
  *word = notes[n].end_word;
  return 0;
}

int pm_frame_norm(int n, int* measured, int* flag, int* count, int* sum) {
  if (n < 0 || n >= pmi.stat[PM_STAT_FRAME_HEADERS] || n >= FRAME_NOTES) return -1;
  if (!notes[n].norm_done) return -1;
  *measured = notes[n].measured;
  *flag     = notes[n].flag;
  *count    = notes[n].count;
  *sum      = (int)notes[n].sum;
  return 0;
}

int pm_frame_norm_by_number(unsigned int frame_number, int* measured, int* flag, int* count,
                            int* sum) {
  long long n = pmi.stat[PM_STAT_FRAME_HEADERS];

  // later headers than the notes hold may carry the number
  if (n > FRAME_NOTES) return -1;
  while (--n >= 0) {
    if (notes[n].fn == frame_number) return pm_frame_norm((int)n, measured, flag, count, sum);
  }
  return -1;
}

int pm_norm_block_stats(int n, int* measured_blocks, int* max_norm, int* min_norm) {
  if (n < 0 || n >= pmi.stat[PM_STAT_FRAME_HEADERS] || n >= FRAME_NOTES) return -1;
  if (!notes[n].norm_done) return -1;
  *measured_blocks = notes[n].norm_blocks;
  *max_norm        = notes[n].norm_max;
  *min_norm        = notes[n].norm_min;
  return 0;
}

// ----------------------------------------------------------------------------
// Frame start and end
// ----------------------------------------------------------------------------
static int start_frame(const uint32_t* w) {
  frame_ctx* f = &rx.f;
  int        set_id  = (int)((w[0] >> 16) & 0xFF);
  int        e       = (int)((w[0] >> 14) & 3);
  int        causes  = (int)((w[0] >> 8) & 0xF);
  int        wb      = (int)((w[3] >> 10) & 63);
  int        hb      = (int)((w[3] >> 4) & 63);
  uint32_t   fn      = w[1];
  uint64_t   ts      = ((uint64_t)w[2] << 16) | (w[3] >> 16);
  int        skipped = 0;

  if ((w[0] & 0x30FFu) || (w[3] & 0xFu) || wb < 1 || wb > 32 || hb < 1 || hb > 32) {
    pmi_error(PM_ERR_SYNTAX, "frame %u: frame header 0x%08x 0x%08x with reserved bits or ROI %dx%d blocks",
              fn, w[0], w[3], wb, hb);
    return -1;
  }

  memset(f, 0, sizeof *f);
  f->active      = 1;
  f->fn          = fn;
  f->timestamp   = ts;
  f->set_id      = set_id;
  f->e           = e;
  f->causes      = causes;
  f->wb          = wb;
  f->hb          = hb;
  f->epoch       = rx.end_epoch;
  f->w           = pmi_weight_set(set_id);
  if (!pmi.wset_known[set_id] && !rx.wset_reported[set_id]) {
    rx.wset_reported[set_id] = 1;
    pmi_error(PM_ERR_HEADER, "frame %u: weight-set ID %d was never loaded, default table used", fn, set_id);
  }
  if (!pmi.latent_build && e != 0) {
    pmi_error(PM_ERR_HEADER, "frame %u: E = %d in a LATENT=0 build", fn, e);
  }

  // input frame and frame causes
  f->in = match_input(fn, causes, &skipped);
  if (rx.loss_pending) {
    int whole = skipped > 0 || (!input_mode() && (!rx.have_last || fn != rx.last_fn + 1u));
    if (whole) all_unknown();
    pmi.stat[PM_STAT_NOT_COMPARABLE]++;
    f->loss = 1;
  }
  if (f->in) {
    pmi_inframe* in      = f->in;
    int          predict = in->causes;
    int          mask    = PMI_CAUSE_RESET | PMI_CAUSE_RESTART | PMI_CAUSE_GAP;

    if (!(in->causes & (PMI_CAUSE_RESET | PMI_CAUSE_RESTART)) && rx.have_last &&
        rx.last_ordinal == in->ordinal - 1) {
      mask |= PMI_CAUSE_ROI;
      if (wb * 8 != rx.last_roi_w || hb * 8 != rx.last_roi_h) predict |= PMI_CAUSE_ROI;
    }
    if ((causes & mask) != (predict & mask)) {
      pmi_error(PM_ERR_HEADER, "frame %u: frame causes 0x%x, expected 0x%x (bits 11:8, checked 0x%x)",
                fn, causes, predict & mask, mask);
    }
    if (ts != in->timestamp) {
      pmi_error(PM_ERR_HEADER, "frame %u: timestamp 0x%012llx, input 0x%012llx", fn,
                (unsigned long long)ts, (unsigned long long)in->timestamp);
    }
    pmi_in_set_roi(in, 8 * wb, 8 * hb);
    rx.last_ordinal = in->ordinal;
  } else {
    rx.last_ordinal = -2;
  }
  rx.loss_pending = 0;

  // line-buffer notes of this frame
  for (int k = 0; k < pmi.nlb; k++) {
    if (!pmi.lb_notes[k].used && (uint32_t)pmi.lb_notes[k].frame_number == fn) {
      pmi.lb_notes[k].used = 1;
      f->lb = &pmi.lb_notes[k];
      break;
    }
  }

  owed_frame_start(causes, hb);
  rx.have_last  = 1;
  rx.last       = *f;
  rx.last.in    = NULL;
  rx.last.lb    = NULL;
  rx.last_fn    = fn;
  rx.last_roi_w = 8 * wb;
  rx.last_roi_h = 8 * hb;
  note_frame();
  return 0;
}

static void count_unknown(int wb, int hb) {
  long n = 0;
  for (int y = 0; y < 8 * hb; y++) {
    for (int x = 0; x < 8 * wb; x++) n += !rx.known[y * PMI_PIC + x];
  }
  pmi.stat[PM_STAT_UNKNOWN_PIXELS] = n;
}

static void end_frame(uint32_t w) {
  frame_ctx* f         = &rx.f;
  int        aborted   = (w >> 17) & 1;
  int        truncated = (w >> 16) & 1;

  if (!f->provisional) {
    if ((w & 0x00F00000u) || (w & 0xFFFFu) != (f->fn & 0xFFFFu)) {
      pmi_error(PM_ERR_HEADER, "frame %u: end word 0x%08x", f->fn, w);
    }
    if (aborted && !abortable()) {
      pmi_error(PM_ERR_HEADER, "frame %u: aborted bit set with no restart after its header", f->fn);
    }
    if (!aborted && f->abort_state == 1) pmi_error(PM_ERR_CODE, "%s", f->abort_text);
    if (!aborted && f->in && f->in->close == PMI_CLOSE_RESTART) {
      pmi_error(PM_ERR_HEADER, "frame %u: input open at the restart, end word without the aborted bit",
                f->fn);
    }
    if (f->in) {
      int expect = pmi_in_truncated(f->in);
      if (expect >= 0 && expect != truncated) {
        pmi_error(PM_ERR_HEADER, "frame %u: truncated bit %d, expected %d%s", f->fn, truncated,
                  expect, aborted ? " in the aborted end word" : "");
      }
    }
    if (f->in) {
      pmi.stat[PM_STAT_DROPPED_BEATS] += f->in->dropped;
    }
    cf_notes_unmet(f->fn);
    veto_notes_end(f->fn, !aborted && !f->loss);
    norm_end(w, aborted);
    pmi.stat[PM_STAT_FRAMES]++;
    if (f->fn < 64) pmi.decoded_numbers |= 1ull << f->fn;
    pmi.stat[PM_STAT_ROI_PIXELS] += 64LL * f->wb * f->hb;
    owed_frame_end(f->hb);
    snapshot_compare(f->fn, f->wb, f->hb);
    history_push(f->fn, f->wb, f->hb);
    count_unknown(f->wb, f->hb);
    if (current_note()) {
      current_note()->unknown  = (long)pmi.stat[PM_STAT_UNKNOWN_PIXELS];
      current_note()->end_word = w;
    }
  } else if (input_mode()) {
    // skip input frames up to the one this end word names
    for (int k = 0; k < pmi.nin; k++) {
      if ((pmi.in[k]->frame_number & 0xFFFFu) == (w & 0xFFFFu)) {
        pmi.stat[PM_STAT_FRAMES_SKIPPED] += k + 1;
        drop_input(k + 1);
        break;
      }
    }
  }
  pmi.stat[PM_STAT_ABORTED] += aborted;
  pmi.stat[PM_STAT_TRUNCATED] += truncated;
  pmi.stat[PM_STAT_NORM_FLAGGED] += (w >> 18) & 1;
  pmi.stat[PM_STAT_NORM_UNMEASURED] += (w >> 19) & 1;
  rx.end_epoch = pmi.epoch;
  retire_input();
  f->active = 0;
}

// A frame whose end was lost: its unseen region becomes unknown.
static void finish_interrupted(void) {
  frame_ctx* f = &rx.f;
  if (!f->active) return;
  if (!f->provisional) {
    unknown_region(rx.lost_slice, rx.lost_block, f->hb, f->wb);
    for (int s = rx.lost_slice; s < f->hb; s++) {
      int present = 0;
      int mask    = 0;
      if (f->in && pmi_in_slice(f->in, s, &present, &mask) == 0 && !abortable()) {
        if (present) owed_slice_done(s, 1, 0);
      } else {
        owed_slice_lost(s);
      }
    }
    snapshot_compare(f->fn, f->wb, f->hb);
    history_push(f->fn, f->wb, f->hb);
    veto_notes_end(f->fn, 0);
  }
  retire_input();
  f->active = 0;
}

// ----------------------------------------------------------------------------
// Slices
// ----------------------------------------------------------------------------
static void deviation(const char* text) {
  frame_ctx* f = &rx.f;
  if (f->abort_state) return;
  f->abort_state = 1;
  snprintf(f->abort_text, sizeof f->abort_text, "%s", text);
}

// Everything after a deviation must look like an abort: SKIP blocks to the
// end of the slice and missing slices after it.
static void deviation_broken(void) {
  frame_ctx* f = &rx.f;
  if (f->abort_state != 1) return;
  pmi_error(PM_ERR_CODE, "%s", f->abort_text);
  f->abort_state = 2;
}

static int slice_header(uint32_t w) {
  frame_ctx* f       = &rx.f;
  int        fn4     = (int)((w >> 24) & 0xF);
  int        index   = (int)((w >> 19) & 31);
  int        level   = (int)((w >> 16) & 7);
  int        degr    = (int)((w >> 15) & 1);
  int        missing = (int)((w >> 14) & 1);
  int        owed    = (int)((w >> 13) & 1);
  int        badf    = (int)((w >> 12) & 1);
  int        mask    = (int)(w & 0xFF);
  int        present     = 1;
  int        mask_pred   = 0;
  int        known_input = 0;
  char       text[200];

  if ((w >> 28) != PMI_TAG_SLICE || index != f->slice || (w & 0xF00u) ||
      (!f->provisional && fn4 != (int)(f->fn & 0xF))) {
    if (!f->provisional) {
      pmi_error(PM_ERR_SYNTAX, "frame %u slice %d: slice header 0x%08x", f->fn, f->slice, w);
    }
    return -1;
  }
  pmi.stat[PM_STAT_SLICES]++;
  pmi.stat[PM_STAT_DEGRADED] += level > 0;
  pmi.stat[PM_STAT_MISSING] += missing;
  if (degr != (level > 0) || badf != (mask != 0) || (missing && (level || mask))) {
    pmi_error(PM_ERR_HEADER, "frame %u slice %d: inconsistent slice header 0x%08x", f->fn, index, w);
  }

  f->level           = level;
  f->bound           = pmi_slice_bound(f->e, level);
  f->mask            = mask;
  f->known_input     = 0;
  f->owed_flag       = owed;
  f->block           = 0;
  f->check_blocks    = 0;
  f->slice_checkable = 0;
  f->slice_reported  = 0;
  f->bound_reported  = 0;
  f->prev_skip       = 0;

  if (f->provisional) {
    owed_slice_done(index, !missing, owed);
    return missing;
  }

  // input prediction
  if (f->in) {
    int status = pmi_in_slice(f->in, index, &present, &mask_pred);
    if (status < 0) {
      pmi_error(PM_ERR_ORDER, "frame %u slice %d: decoded before its input rows were complete",
                f->fn, index);
    } else {
      known_input = 1;
    }
  }
  f->present_pred = present;
  f->mask_pred    = mask_pred;
  f->known_input  = known_input;
  if (!missing) norm_tail_merge(0);

  // owed flag
  if (owed_check(index, owed)) {
    pmi_error(PM_ERR_HEADER, "frame %u slice %d: owed flag %d, expected %d", f->fn, index, owed,
              rx.owed[index]);
  }

  if (missing) {
    if (known_input && present) {
      snprintf(text, sizeof text, "frame %u slice %d: missing slice, input slice was present",
               f->fn, index);
      if (abortable()) deviation(text);
      else pmi_error(PM_ERR_HEADER, "%s", text);
    }
    owed_slice_done(index, 0, owed);
    return 1;
  }

  if (f->abort_state) deviation_broken();
  pmi.stat[PM_STAT_FORCED_SLICES] += owed || mask;
  for (int r = 0; r < 8; r++) pmi.stat[PM_STAT_BAD_ROWS] += (mask >> r) & 1;
  if (known_input) {
    if (!present) {
      pmi_error(PM_ERR_HEADER, "frame %u slice %d: present slice, no input beat of it was accepted",
                f->fn, index);
    } else if (mask != mask_pred) {
      pmi_error(PM_ERR_HEADER, "frame %u slice %d: bad-row mask 0x%02x, expected 0x%02x", f->fn,
                index, mask, mask_pred);
    } else if (!f->abort_state) {
      f->check_blocks    = 1;
      f->slice_checkable = 1;
    }
  }
  f->forced_pred = owed || mask;
  return 0;
}

// A frame whose weight bank took a planted parity error codes no LATENT
// block from the error on
static int weight_upset(void) {
  int set_id = rx.f.set_id & 0xFF;
  return !rx.f.provisional && pmi.wset_upset[set_id] && rx.f.fn >= pmi.wset_upset_fn[set_id];
}

static int latent_allowed(void) {
  return pmi.latent_build && !weight_upset() && !rx.f.veto;
}

static void check_block(int c, pmi_block* rb, const uint16_t ref[64], int ref_known,
                        const uint16_t x[64]) {
  frame_ctx* f       = &rx.f;
  int        s       = f->slice;
  int        subst   = f->lb ? f->lb->mask[s][c] : 0;
  int        planted = pmi.ref_ded[s][c];
  int        forced  = f->forced_pred;
  pmi_block* mb      = &f->model[c];
  int        same;
  char       text[200];

  // planted reference error: INTRA in one of the next reads
  if (planted && !forced && !subst) {
    pmi_block_decide(x, ref, f->bound, f->level, 0, 0, latent_allowed(), f->w, mb);
    if (rb->mode == PM_MODE_INTRA && mb->mode != PM_MODE_INTRA) forced = 1;
    pmi.ref_ded[s][c] = rb->mode == PM_MODE_INTRA ? 0 : (uint8_t)(planted - 1);
  } else if (planted) {
    pmi.ref_ded[s][c] = 0;
  }

  if (!forced && !subst && !ref_known) {
    f->slice_checkable = 0;
    return;
  }
  pmi_block_decide(x, ref, f->bound, f->level, forced, subst, latent_allowed(), f->w, mb);
  pmi.stat[PM_STAT_BLOCKS_CHECKED]++;
  if (f->veto && pmi.latent_build && !weight_upset()) {
    pmi_block unvetoed;
    pmi_block_decide(x, ref, f->bound, f->level, forced, subst, 1, f->w, &unvetoed);
    pmi.stat[PM_STAT_VETOES_DECISIVE] += unvetoed.mode == PM_MODE_LATENT;
  }

  same = rb->mode == mb->mode && rb->subst == mb->subst;
  if (same && rb->mode != PM_MODE_SKIP) {
    int n = rb->mode == PM_MODE_LATENT ? 16 : 64;
    for (int i = 0; i < n; i++) same &= rb->val[i] == mb->val[i];
  }
  if (same) return;

  if (rb->mode != mb->mode) {
    snprintf(text, sizeof text,
             "frame %u slice %d block %d: mode %s, model %s (bits RAW %d INTRA %d LATENT %d%s, L %d, forced %d)",
             f->fn, s, c, mode_name(rb->mode), mode_name(mb->mode), mb->bits_raw, mb->bits_intra,
             mb->bits_latent, mb->latent_valid ? "" : " invalid", f->level, forced || subst);
  } else {
    int i = 0;
    while (i < 63 && rb->val[i] == mb->val[i]) i++;
    snprintf(text, sizeof text, "frame %u slice %d block %d: %s value %d is %d, model %d (mask %d/%d)",
             f->fn, s, c, mode_name(rb->mode), i, rb->val[i], mb->val[i], rb->subst, mb->subst);
  }
  if (rb->mode == PM_MODE_SKIP && abortable()) {
    deviation(text);
    return;
  }
  if (!f->slice_reported) pmi_error(PM_ERR_CODE, "%s", text);
  f->slice_reported  = 1;
  f->slice_checkable = 0;
}

// A block coded from a corrupted line keeps the mode of its decision and
// leaves with other values, because the coder codes the line as read.
static void cf_check(int c, const pmi_block* rb, const uint16_t ref[64], int ref_known,
                     const uint16_t x[64]) {
  frame_ctx* f  = &rx.f;
  pmi_block* mb = &f->model[c];
  int        n  = rb->mode == PM_MODE_LATENT ? 16 : 64;
  int        same;

  if (!f->forced_pred && !ref_known) return;
  pmi_block_decide(x, ref, f->bound, f->level, f->forced_pred, 0, latent_allowed(), f->w, mb);
  pmi.stat[PM_STAT_BLOCKS_CHECKED]++;
  if (rb->mode != mb->mode) {
    pmi_error(PM_ERR_CODE, "frame %u slice %d block %d: coder-FIFO note, mode %s, model %s", f->fn,
              f->slice, c, mode_name(rb->mode), mode_name(mb->mode));
    return;
  }
  same = rb->mode != PM_MODE_SKIP;
  for (int i = 0; same && i < n; i++) same = rb->val[i] == mb->val[i];
  if (same) {
    pmi_error(PM_ERR_CODE, "frame %u slice %d block %d: coder-FIFO note, block coded as the model codes it",
              f->fn, f->slice, c);
  }
}

static void check_bound(int c, const pmi_block* rb, const uint8_t kn[64], const uint16_t x[64]) {
  frame_ctx* f     = &rx.f;
  int        exact = f->level == 0 && rb->mode != PM_MODE_SKIP && rb->mode != PM_MODE_LATENT;
  int        limit = exact ? 0 : f->bound;
  for (int i = 0; i < 64; i++) {
    int diff;
    if (!kn[i]) continue;
    diff = abs((int)rb->rec[i] - (int)x[i]);
    if (diff > limit) {
      if (!f->bound_reported) {
        pmi_error(PM_ERR_BOUND, "frame %u slice %d block %d: %s pixel %d rec %d input %d, bound %d",
                  f->fn, f->slice, c, mode_name(rb->mode), i, rb->rec[i], x[i], limit);
      }
      f->bound_reported = 1;
      return;
    }
  }
}

// ----------------------------------------------------------------------------
// Latent-norm flag
// ----------------------------------------------------------------------------
static void norm_add(int kind, int n) {
  norm_acc* a     = &rx.f.norm;
  int       limit = rx.f.w->norm_block_limit;

  if (kind == NORM_OUT) return;
  if (kind == NORM_MAYBE) {
    a->maybe++;
    a->c_high += n < 0 || n > limit;
    a->sum_open = 1;
    return;
  }
  a->in++;
  if (n < 0) {
    a->c_high++;
    a->sum_open = 1;
    return;
  }
  a->known++;
  a->c_low += n > limit;
  a->c_high += n > limit;
  a->sum += n;
  if (a->known == 1 || n > a->max) a->max = n;
  if (a->known == 1 || n < a->min) a->min = n;
}

// SKIP blocks that end the last present slice may be the filler of an
// aborted frame, which is known only from its end word.
static void norm_tail_merge(int aborted) {
  frame_ctx* f = &rx.f;
  for (int k = 0; k < f->ntail; k++) {
    int kind = f->tail_kind[k];
    norm_add(aborted && kind != NORM_OUT ? NORM_MAYBE : kind, f->tail_norm[k]);
  }
  f->ntail = 0;
}

static int norm_frame_kept(void) {
  return pmi.latent_build && !rx.f.provisional && !(rx.f.causes & PMI_CAUSE_FIRST);
}

// Mode of the block without a forcing cause, or -1 when the input or the
// reference is not known
static int unforced_mode(const uint16_t x[64], const uint16_t ref[64], int known, int latent) {
  pmi_block b;
  if (!known) return -1;
  pmi_block_decide(x, ref, rx.f.bound, rx.f.level, 0, 0, latent, rx.f.w, &b);
  return b.mode;
}

static void norm_block(int c, const pmi_block* rb, const uint16_t ref[64], int ref_known,
                       int planted, int coder_fifo, int deviated) {
  frame_ctx* f        = &rx.f;
  int        s        = f->slice;
  int        out      = 0;
  int        maybe    = 0;
  int        n        = -1;
  int        both     = 0;
  uint16_t   x[64];

  if (!norm_frame_kept()) return;

  // input block of a slice without bad rows
  if (f->in && f->known_input && !f->mask) {
    for (int r = 0; r < 8; r++) {
      memcpy(&x[8 * r], &f->in->x[(8 * s + r) * PMI_PIC + 8 * c], 8 * sizeof(uint16_t));
    }
    both = ref_known;
  }

  // substituted line, fresh row, slice parity
  out = f->mask || rb->mode == PM_MODE_SUBST || f->veto ||
        (rx.fresh_known[s] && rx.fresh[s]);
  maybe = !rx.fresh_known[s] || deviated;

  // uncorrectable reference: a planted word forces INTRA once it is read
  if (!out && planted && rb->mode == PM_MODE_INTRA) {
    int mode = f->forced_pred ? -1 : unforced_mode(x, ref, both, latent_allowed());
    if (mode >= 0 && mode != PM_MODE_INTRA) out = 1;
    else maybe = 1;
  }

  // bank in error: a block that reaches step 5 is left out. SKIP and forced
  // blocks stop earlier in the decision, so either is accepted for them.
  if (!out && weight_upset() && rb->mode != PM_MODE_LATENT) {
    int forced = f->forced_pred || (planted && rb->mode == PM_MODE_INTRA);
    if (rb->mode == PM_MODE_SKIP || forced) {
      maybe = 1;
    } else if (f->fn != pmi.wset_upset_fn[f->set_id & 0xFF]) {
      out = 1;
    } else if (unforced_mode(x, ref, both, 1) == PM_MODE_LATENT) {
      out = 1;
    } else {
      maybe = 1;
    }
  }

  // norm from the coded latents, else from the input and the reference
  if (!out) {
    if (rb->mode == PM_MODE_LATENT && !coder_fifo) {
      int l[16];
      for (int k = 0; k < 16; k++) l[k] = rb->val[k];
      n = pmi_latent_norm(l);
    } else if (both) {
      n = pmi_block_norm(x, ref, f->w);
    }
  }

  if (rb->mode != PM_MODE_SKIP) norm_tail_merge(0);
  if (rb->mode == PM_MODE_SKIP && f->ntail < PMI_BLOCKS) {
    f->tail_kind[f->ntail] = out ? NORM_OUT : maybe ? NORM_MAYBE : NORM_IN;
    f->tail_norm[f->ntail] = n;
    f->ntail++;
  } else {
    norm_add(out ? NORM_OUT : maybe ? NORM_MAYBE : NORM_IN, n);
  }
}

// Expected bits 19:18 of the end word against the word, and the frame's
// note. A frame with lost blocks leaves C and S open.
static void norm_end(uint32_t w, int aborted) {
  frame_ctx*  f     = &rx.f;
  norm_acc*   a     = &f->norm;
  frame_note* note  = current_note();
  int         limit = f->w->norm_frame_limit;
  int         bits  = (int)((w >> 18) & 3);
  int         measured;
  int         flag;
  int         ok;

  norm_tail_merge(aborted);
  if (f->norm_lost) {
    a->maybe++;
    a->c_high += PMI_BLOCKS * PMI_BLOCKS;
    a->sum_open = 1;
  }

  if (!norm_frame_kept()) {
    measured = 0;
    memset(a, 0, sizeof *a);
  } else if (limit == 0) {
    measured = 0;
  } else {
    measured = a->in ? 1 : a->maybe ? -1 : 0;
  }
  if (measured == 0) flag = 0;
  else if (measured == 1 && a->c_low >= limit) flag = 1;
  else if (a->c_high < limit) flag = 0;
  else flag = -1;
  pmi.stat[PM_STAT_NORM_MEASURED_BLOCKS] += a->in;

  ok = bits != 3;
  if (measured >= 0) ok &= (bits >> 1) == !measured;
  if (flag >= 0 && !(bits & PMI_NORM_UNMEASURED)) ok &= (bits & PMI_NORM_FLAG) == flag;
  if (!ok) {
    pmi_error(PM_ERR_HEADER,
              "frame %u: end word 0x%08x, latent-norm bits 19:18 %d%d, expected measured %d flag %d "
              "(C %d to %d over %d blocks, %d may be, limits %d and %d)",
              f->fn, w, bits >> 1, bits & 1, measured, flag, a->c_low, a->c_high, a->in, a->maybe,
              f->w->norm_block_limit, limit);
  }

  if (!note) return;
  note->norm_done   = 1;
  note->measured    = measured;
  note->flag        = flag;
  note->count       = a->c_low == a->c_high ? a->c_low : -1;
  note->sum         = a->sum_open ? -1 : a->sum;
  note->norm_blocks = a->known;
  note->norm_max    = a->known ? a->max : -1;
  note->norm_min    = a->known ? a->min : -1;
}

static void decode_block(int c, pmi_block* rb) {
  frame_ctx* f = &rx.f;
  int        s = f->slice;
  uint16_t   ref[64];
  uint8_t    kn[64];
  uint16_t   x[64];
  int        ref_known = 1;
  int        deviated;
  int        upset;
  int        planted = pmi.ref_ded[s][c];
  pmi_cf_note* cf = f->provisional ? NULL : cf_note(f->fn, s, c);

  for (int r = 0; r < 8; r++) {
    for (int k = 0; k < 8; k++) {
      int i = (8 * s + r) * PMI_PIC + 8 * c + k;
      ref[8 * r + k] = rx.ref[i];
      kn[8 * r + k]  = rx.known[i];
      ref_known &= rx.known[i];
    }
  }

  if (pmi_block_rebuild(rb, ref, f->level, f->w) && !f->provisional && !cf) {
    pmi_error(PM_ERR_SYNTAX, "frame %u slice %d block %d: %s value outside the coder's range",
              f->fn, s, c, mode_name(rb->mode));
  }
  if (rb->mode == PM_MODE_LATENT && !pmi.latent_build && !f->provisional) {
    pmi_error(PM_ERR_SYNTAX, "frame %u slice %d block %d: LATENT block in a LATENT=0 build", f->fn, s, c);
  }
  f->veto = !f->provisional && veto_take(f->fn, s, c);
  pmi.stat[PM_STAT_VETOES_MET] += f->veto;
  if (f->veto && rb->mode == PM_MODE_LATENT) {
    pmi_error(PM_ERR_CODE, "frame %u slice %d block %d: LATENT after a weight slice parity error",
              f->fn, s, c);
  }
  pmi.stat[PM_STAT_BLK_INTRA + rb->mode]++;

  if (rb->mode == PM_MODE_INTRA || rb->mode == PM_MODE_SUBST) memset(kn, 1, sizeof kn);
  if (f->provisional) memset(kn, 0, sizeof kn);

  // LATENT from a bank with a planted parity error: coded before the error
  // was seen or with the flipped weight, so unknown until refreshed
  upset = rb->mode == PM_MODE_LATENT && weight_upset();

  // checks against the input
  deviated = f->abort_state != 0;
  if (deviated && rb->mode != PM_MODE_SKIP) deviation_broken();
  if (upset) {
    f->slice_checkable = 0;
  } else if (!f->provisional && f->check_blocks && !deviated) {
    int subst = f->lb ? f->lb->mask[s][c] : 0;
    for (int r = 0; r < 8; r++) {
      for (int k = 0; k < 8; k++) {
        int i = (8 * s + r) * PMI_PIC + 8 * c + k;
        x[8 * r + k] = (subst >> r) & 1 ? 0 : f->in->x[i];
      }
    }
    if (cf) {
      cf_check(c, rb, ref, ref_known, x);
    } else {
      check_block(c, rb, ref, ref_known, x);
      if (!f->abort_state) check_bound(c, rb, kn, x);
    }
  } else {
    f->slice_checkable = 0;
  }
  note_block(rb, ref, x, !upset && !f->provisional && f->check_blocks && !deviated && ref_known);
  norm_block(c, rb, ref, ref_known, planted, cf != NULL, f->abort_state != 0);
  if (upset) memset(kn, 0, sizeof kn);

  // coded from a corrupted line, each value clamped to its mode's range:
  // unknown to the receiver until its row is refreshed, which the row owes
  // from this slice on
  if (cf) {
    int n    = rb->mode == PM_MODE_LATENT ? 16 : rb->mode == PM_MODE_SKIP ? 0 : 64;
    int vmax = rb->mode == PM_MODE_LATENT ? 127 : PMI_IDX_MAX;
    int vmin = rb->mode == PM_MODE_LATENT ? -128 : -PMI_IDX_MAX;
    for (int i = 0; i < n; i++) {
      if (rb->val[i] < vmin || rb->val[i] > vmax) {
        pmi_error(PM_ERR_SYNTAX, "frame %u slice %d block %d: %s value %d is %d, outside the clamp range",
                  f->fn, s, c, mode_name(rb->mode), i, rb->val[i]);
        break;
      }
    }
    cf->met = 1;
    memset(kn, 0, sizeof kn);
    f->slice_checkable = 0;
    f->cf_owe |= 1u << s;
  }

  for (int r = 0; r < 8; r++) {
    int i = (8 * s + r) * PMI_PIC + 8 * c;
    memcpy(&rx.ref[i], &rb->rec[8 * r], 8 * sizeof(uint16_t));
    memcpy(&rx.known[i], &kn[8 * r], 8);
  }
}

static void finish_slice(long end_word) {
  frame_ctx* f = &rx.f;
  pmi_bw     bw;

  if (!f->provisional && f->slice_checkable && !f->abort_state && !f->slice_reported) {
    long n = end_word - f->start_word;
    pmi_bw_init(&bw);
    pmi_bw_put(&bw, pmi_slice_header(f->fn, f->slice, f->level, 0, f->owed_flag, f->mask_pred), 32);
    pmi_put_blocks(&bw, f->model, f->wb);
    pmi_bw_align(&bw);
    if (bw.n != n || memcmp(bw.words, &rx.queue[f->start_word], (size_t)n * sizeof(uint32_t))) {
      int k = 0;
      while (k < n && k < bw.n && bw.words[k] == rx.queue[f->start_word + k]) k++;
      pmi_error(PM_ERR_CODE, "frame %u slice %d: %ld words, model %d, first difference at word %d",
                f->fn, f->slice, n, bw.n, k);
    } else {
      pmi.stat[PM_STAT_SLICES_EXACT]++;
    }
    pmi_bw_free(&bw);
  }
  owed_slice_done(f->slice, 1, f->owed_flag);
  if (f->cf_owe & (1u << f->slice)) {
    rx.owed[f->slice]       = 1;
    rx.owed_known[f->slice] = 1;
  }
  f->slice++;
}

// ----------------------------------------------------------------------------
// Parser
// ----------------------------------------------------------------------------
static void lose_sync(void) {
  if (rx.f.active && rx.state != RX_LOST && rx.state != RX_RESYNC) {
    rx.lost_slice = rx.f.slice;
    rx.lost_block = rx.state == RX_BODY ? rx.f.block : 0;
    rx.lost_body  = rx.state == RX_BODY;
  }
  rx.loss_pending = 1;
  rx.state        = RX_LOST;
  queue_clear(rx.next_index);
}

// Resynchronization at a slice header: the same frame continues when the
// frame number and index fit, otherwise the frame header was lost.
static int resync_slice(uint32_t w) {
  frame_ctx* f     = &rx.f;
  int        fn4   = (int)((w >> 24) & 0xF);
  int        index = (int)((w >> 19) & 31);

  if (f->active && !f->provisional && fn4 == (int)(f->fn & 0xF) && index < f->hb &&
      index >= rx.lost_slice + rx.lost_body) {
    int skip_from = rx.lost_slice;
    unknown_region(skip_from, rx.lost_block, index, f->wb);
    for (int s = skip_from; s < index; s++) {
      int present = 0;
      int mask    = 0;
      if (f->in && pmi_in_slice(f->in, s, &present, &mask) == 0 && !abortable()) {
        if (present) owed_slice_done(s, 1, 0);
      } else {
        owed_slice_lost(s);
      }
    }
    f->slice     = index;
    f->loss      = 1;
    f->norm_lost = 1;
    return 0;
  }

  finish_interrupted();
  all_unknown();
  if (!rx.have_last) return -1;
  *f             = rx.last;
  f->active      = 1;
  f->provisional = 1;
  f->in          = NULL;
  f->lb          = NULL;
  f->slice       = index;
  f->abort_state = 0;
  if (index >= f->hb) return -1;
  return 0;
}

static void run_parser(void) {
  for (;;) {
    switch (rx.state) {
      case RX_LOST:
        return;

      case RX_RESYNC: {
        uint32_t w;
        if (rx.queued - rx.word < 1) return;
        w = rx.queue[rx.word];
        if ((w >> 24) == PMI_TAG_FRAME) {
          finish_interrupted();
          rx.state = RX_FRAME;
        } else if ((w >> 28) == PMI_TAG_SLICE) {
          if (resync_slice(w)) {
            lose_sync();
            return;
          }
          rx.state = RX_SLICE;
        } else {
          pmi_error(PM_ERR_LINK, "packet offset points at 0x%08x, not a header", w);
          lose_sync();
          return;
        }
        break;
      }

      case RX_FRAME: {
        trim_queue();
        if (rx.queued - rx.word < 1) return;
        if ((rx.queue[rx.word] >> 24) != PMI_TAG_FRAME) {
          pmi_error(PM_ERR_SYNTAX, "word 0x%08x where a frame header was expected", rx.queue[rx.word]);
          lose_sync();
          return;
        }
        if (rx.queued - rx.word < 4) return;
        mark_header(rx.word);
        if (start_frame(&rx.queue[rx.word])) {
          lose_sync();
          return;
        }
        rx.word += 4;
        rx.state = RX_SLICE;
        break;
      }

      case RX_SLICE: {
        frame_ctx* f = &rx.f;
        uint32_t   w;
        int        kind;
        trim_queue();
        if (rx.queued - rx.word < 1) return;
        w = rx.queue[rx.word];
        if (f->slice == f->hb) {
          if ((w >> 24) != PMI_TAG_END) {
            if (!f->provisional) {
              pmi_error(PM_ERR_SYNTAX, "frame %u: word 0x%08x where the end word was expected", f->fn, w);
            }
            lose_sync();
            return;
          }
          end_frame(w);
          rx.word++;
          rx.state = RX_FRAME;
          break;
        }
        mark_header(rx.word);
        kind = slice_header(w);
        if (kind < 0) {
          lose_sync();
          return;
        }
        rx.word++;
        if (kind == 1) {
          f->slice++;
          break;
        }
        f->start_word = rx.word - 1;
        rx.bit        = 32L * rx.word;
        rx.state      = RX_BODY;
        break;
      }

      case RX_BODY: {
        frame_ctx* f = &rx.f;
        pmi_br     br;
        br.w     = rx.queue;
        br.nbits = 32L * rx.queued;
        br.pos   = rx.bit;
        while (f->block < f->wb) {
          pmi_block b;
          int       count;
          int       status = pmi_get_code(&br, f->wb - f->block, &b, &count);
          if (status == PMI_MORE) {
            rx.bit = br.pos;
            return;
          }
          if (status < 0) {
            if (!f->provisional) {
              pmi_error(PM_ERR_SYNTAX, "frame %u slice %d block %d: %s", f->fn, f->slice, f->block,
                        pmi_syntax_text(status));
            }
            rx.bit = br.pos;
            lose_sync();
            return;
          }
          if (b.mode == PM_MODE_SKIP && f->prev_skip && !f->provisional) {
            pmi_error(PM_ERR_SYNTAX, "frame %u slice %d block %d: SKIP run not as long as possible",
                      f->fn, f->slice, f->block);
          }
          f->prev_skip = b.mode == PM_MODE_SKIP;
          for (int k = 0; k < count; k++) {
            decode_block(f->block, &b);
            f->block++;
          }
        }
        rx.bit = br.pos;

        // padding to the word boundary
        if (rx.bit & 31) {
          uint32_t pad;
          int      n = 32 - (int)(rx.bit & 31);
          pmi_br_bits(&br, n, &pad);
          if (pad && !f->provisional) {
            pmi_error(PM_ERR_SYNTAX, "frame %u slice %d: padding bits 0x%x not zero", f->fn, f->slice, pad);
          }
          rx.bit = br.pos;
        }
        rx.word = rx.bit / 32;
        finish_slice(rx.word);
        rx.state = RX_SLICE;
        break;
      }

      default:
        return;
    }
  }
}

// ----------------------------------------------------------------------------
// Link
// ----------------------------------------------------------------------------
static void packet_lost(void) {
  pmi.stat[PM_STAT_NOT_COMPARABLE] += rx.f.active && !rx.f.loss;
  rx.f.loss = 1;
  if (rx.state != RX_LOST) lose_sync();
}

static void packet_done(void) {
  uint32_t* p      = rx.packet;
  uint32_t  crc    = 0xFFFFFFFFu;
  uint16_t  seq    = (uint16_t)(p[0] & 0xFFFFu);
  int       offset = (int)(p[1] >> 16);
  int       length = (int)(p[1] & 0xFFFFu);
  uint16_t  expect = (uint16_t)(rx.seq_expect + rx.dropped);
  int       bad    = 0;

  pmi.stat[PM_STAT_PACKETS]++;
  pmi.stat[PM_STAT_PACKET_WORDS] += PMI_PACKET;
  for (int k = 0; k < PMI_PACKET - 1; k++) crc = pmi_crc_word(crc, p[k]);
  crc = ~crc;

  // CRC
  if (p[PMI_PACKET - 1] != crc) {
    pmi.stat[PM_STAT_CRC_FAILED]++;
    if (p[PMI_PACKET - 1] == ~crc && pmi.ob_ded > 0) {
      pmi.ob_ded--;
      pmi.stat[PM_STAT_INVERTED_CRC]++;
    } else {
      pmi_error(PM_ERR_CRC, "packet %u: CRC 0x%08x, computed 0x%08x", seq, p[PMI_PACKET - 1], crc);
    }
    rx.seq_expect = (uint16_t)(expect + 1);
    rx.dropped    = 0;
    packet_lost();
    return;
  }

  // sequence
  if (seq != expect || rx.dropped) pmi.stat[PM_STAT_SEQ_GAPS]++;
  if (seq != expect) {
    pmi_error(PM_ERR_SEQUENCE, "packet sequence %u, expected %u", seq, expect);
    packet_lost();
  }
  rx.seq_expect = (uint16_t)(seq + 1);
  rx.dropped    = 0;

  // header fields and padding
  if (length < 1 || length > PMI_PAYLOAD) {
    pmi_error(PM_ERR_LINK, "packet %u: payload length %d", seq, length);
    bad = 1;
  } else if (offset != (int)PMI_NO_OFFSET && offset >= length) {
    pmi_error(PM_ERR_LINK, "packet %u: offset %d beyond length %d", seq, offset, length);
    bad = 1;
  }
  for (int k = 2 + (bad ? PMI_PAYLOAD : length); k < PMI_PACKET - 1; k++) {
    if (p[k]) {
      pmi_error(PM_ERR_LINK, "packet %u: padding word %d is 0x%08x", seq, k, p[k]);
      break;
    }
  }
  if (bad) {
    packet_lost();
    return;
  }
  if (length < PMI_PAYLOAD) pmi.stat[PM_STAT_PARTIAL_PACKETS]++;
  pmi.stat[PM_STAT_PAYLOAD_WORDS] += length;

  // payload into the stream
  if (rx.state == RX_LOST) {
    if (offset == (int)PMI_NO_OFFSET) {
      rx.next_index += length;
      return;
    }
    queue_clear(rx.next_index + offset);
    for (int k = offset; k < length; k++) queue_push(p[2 + k]);
    rx.state = RX_RESYNC;
  } else {
    for (int k = 0; k < length; k++) queue_push(p[2 + k]);
  }
  if (rx.nrecords < MAX_PACKET_RECORDS) {
    packet_record* r = &rx.records[rx.nrecords++];
    r->first        = rx.next_index;
    r->length       = length;
    r->offset_field = offset;
    r->found        = -1;
  }
  rx.next_index += length;

  run_parser();
  finalize_records();
}

int pmi_rx_word(uint32_t word) {
  if (!rx.in_packet) {
    if (word == PMI_IDLE) {
      pmi.stat[PM_STAT_IDLE_WORDS]++;
      return 0;
    }
    if ((word >> 16) != PMI_SYNC) {
      pmi_error(PM_ERR_LINK, "word 0x%08x outside a packet is neither idle nor sync", word);
      return 0;
    }
    rx.in_packet = 1;
    rx.packet_n  = 0;
  }
  rx.packet[rx.packet_n++] = word;
  if (rx.packet_n == PMI_PACKET) {
    rx.in_packet = 0;
    packet_done();
  }
  return 0;
}

void pmi_rx_dropped(void) {
  rx.in_packet = 0;
  rx.dropped++;
  packet_lost();
}

// ----------------------------------------------------------------------------
// Lifecycle
// ----------------------------------------------------------------------------
void pmi_rx_free(void) {
  free(rx.queue);
  for (int k = 0; k < SNAPSHOTS; k++) free(rx.snaps[k].words);
  for (int k = 0; k < HISTORY; k++) {
    free(rx.hist[k].ref);
    free(rx.hist[k].known);
  }
  memset(&rx, 0, sizeof rx);
}

void pmi_rx_reset(void) {
  pmi_rx_free();
  rx.state         = RX_FRAME;
  rx.refresh_known = 1;
  memset(rx.owed_known, 1, sizeof rx.owed_known);
  memset(rx.fresh, 1, sizeof rx.fresh);
  memset(rx.fresh_known, 1, sizeof rx.fresh_known);
  rx.last_ordinal  = -2;
}
