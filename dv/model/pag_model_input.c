// ============================================================================
// pag_model_input.c : input beat record and row parser
// ============================================================================

#include <stdlib.h>
#include <string.h>

#include "pag_model_int.h"

#define MAX_PENDING_FRAMES 64

// ----------------------------------------------------------------------------
// Frame list
// ----------------------------------------------------------------------------
void pmi_in_free(pmi_inframe* f) {
  if (!f) return;
  if (pmi.held == f) pmi.held = NULL;
  if (pmi.cut == f) pmi.cut = NULL;
  free(f->beats);
  free(f->x);
  free(f);
}

void pmi_in_reset(void) {
  for (int k = 0; k < pmi.nin; k++) pmi_in_free(pmi.in[k]);
  free(pmi.in);
  pmi.in            = NULL;
  pmi.nin           = 0;
  pmi.cap_in        = 0;
  pmi.open          = NULL;
  pmi.held          = NULL;
  pmi.cut           = NULL;
  pmi.epoch         = 0;
  pmi.epoch_headers = 0;
  pmi.last_header_fn = 0;
  pmi.ordinal       = 0;
  pmi.headers_total = 0;
}

// A frame closed by its trailer, a header or the idle timeout is counted
// here, at the close, so a later restart that aborts or discards it changes
// nothing. A frame cut by a restart while open is never closed.
static void close_frame(pmi_inframe* f, int cause) {
  f->close = cause;
  if (pmi.open == f) pmi.open = NULL;
  if (cause == PMI_CLOSE_RESTART) return;

  if (f->in_rows < f->in_height) pmi.stat[PM_STAT_IN_TRUNCATED]++;
  for (int s = 0; s < f->in_height / 8; s++) {
    int done = f->in_rows - 8 * s;
    if (!f->in_touched[s]) continue;
    if (done < 0) done = 0;
    if (done > 8) done = 8;
    pmi.stat[PM_STAT_IN_MISSING_ROWS] += 8 - done;
  }
}

// Rows by arrival at the ROI of the frame's header, as section 3.4 counts
// them: surplus data beats of a row and rows past the ROI height are dropped.
static void count_beat(pmi_inframe* f, int kind) {
  if (kind == PM_BEAT_TRAILER) return;
  if (f->in_rows >= f->in_height) {
    pmi.stat[PM_STAT_IN_DROPPED_BEATS]++;
    return;
  }
  f->in_touched[f->in_rows / 8] = 1;
  if (kind == PM_BEAT_DATA) {
    if (f->in_row_beats >= f->in_width / 8) pmi.stat[PM_STAT_IN_DROPPED_BEATS]++;
    f->in_row_beats++;
    return;
  }
  f->in_rows++;
  f->in_row_beats = 0;
}

// Frames that never reach the stream are dropped once too many wait. The
// oldest one may be in decode, so it is kept.
static void append_frame(pmi_inframe* f) {
  if (pmi.nin == MAX_PENDING_FRAMES) {
    pmi_in_free(pmi.in[1]);
    memmove(&pmi.in[1], &pmi.in[2], (size_t)(pmi.nin - 2) * sizeof *pmi.in);
    pmi.nin--;
    pmi.stat[PM_STAT_FRAMES_SKIPPED]++;
  }
  if (pmi.nin == pmi.cap_in) {
    pmi.cap_in = pmi.cap_in ? 2 * pmi.cap_in : 16;
    pmi.in     = (pmi_inframe**)realloc(pmi.in, (size_t)pmi.cap_in * sizeof *pmi.in);
  }
  pmi.in[pmi.nin++] = f;
}

static void append_beat(pmi_inframe* f, int kind, const svBitVecVal* data) {
  if (f->nbeats == f->cap) {
    f->cap   = f->cap ? 2 * f->cap : 9000;
    f->beats = (pmi_beat*)realloc(f->beats, (size_t)f->cap * sizeof *f->beats);
  }
  for (int k = 0; k < 4; k++) f->beats[f->nbeats].d[k] = data[k];
  f->beats[f->nbeats].kind = (uint8_t)kind;
  f->nbeats++;
}

// ----------------------------------------------------------------------------
// Input events
// ----------------------------------------------------------------------------
void pm_in_beat(int kind, const svBitVecVal* data) {
  kind &= 3;

  if (kind == PM_BEAT_HEADER) {
    pmi_inframe* f = (pmi_inframe*)calloc(1, sizeof *f);
    uint32_t     fn = data[0];

    if (pmi.open) close_frame(pmi.open, PMI_CLOSE_HEADER);
    pmi.held        = NULL;
    f->frame_number = fn;
    f->timestamp    = (uint64_t)data[1] | ((uint64_t)(data[2] & 0xFFFFu) << 32);
    f->ordinal      = pmi.ordinal++;
    f->epoch        = pmi.epoch;
    f->in_width     = pmi.in_width;
    f->in_height    = pmi.in_height;
    if (pmi.headers_total == 0) f->causes |= PMI_CAUSE_RESET;
    if (pmi.epoch > 0 && pmi.epoch_headers == 0) f->causes |= PMI_CAUSE_RESTART;
    if (pmi.epoch_headers > 0 && fn != pmi.last_header_fn + 1u) {
      f->causes |= PMI_CAUSE_GAP;
      pmi.stat[PM_STAT_IN_GAPS]++;
    }
    pmi.epoch_headers++;
    pmi.headers_total++;
    pmi.last_header_fn = fn;
    pmi.stat[PM_STAT_FRAMES_IN]++;
    append_frame(f);
    pmi.open = f;
    return;
  }

  if (!pmi.open) {
    pmi.stat[PM_STAT_DROPPED_BEATS]++;
    pmi.stat[PM_STAT_IN_DROPPED_BEATS]++;
    return;
  }
  append_beat(pmi.open, kind, data);
  count_beat(pmi.open, kind);
  if (kind == PM_BEAT_TRAILER) {
    pmi.open->trailer_mismatch = data[0] != pmi.open->frame_number;
    if (pmi.open->trailer_mismatch) pmi.stat[PM_STAT_IN_TRAILER_MISMATCHES]++;
    close_frame(pmi.open, PMI_CLOSE_TRAILER);
  }
}

// A header closes the open frame when it is presented, and it is held while
// the closing records are queued, so the partly received slice can be coded
// before the header is accepted. No beat can follow it in the meantime.
void pm_in_header_held(void) {
  if (!pmi.open) return;
  pmi.held = pmi.open;
  close_frame(pmi.open, PMI_CLOSE_HEADER);
}

void pm_in_timeout(void) {
  if (pmi.open) close_frame(pmi.open, PMI_CLOSE_TIMEOUT);
}

// A frame already closed keeps its cause, which gives its truncated bit and
// its present slices, also a frame closed by a header that the restart
// leaves held. That frame may still be closing, so its truncated bit is left
// free, and a present slice not yet issued is sent missing by the abort.
void pm_in_restart(void) {
  pmi.cut = pmi.open;
  if (pmi.open) close_frame(pmi.open, PMI_CLOSE_RESTART);
  if (pmi.held) pmi.held->closing_at_restart = 1;
  pmi.held = NULL;
  pmi.epoch++;
  pmi.epoch_headers = 0;
}

void pm_in_late_close(void) {
  if (pmi.cut) pmi.cut->closing_at_restart = 1;
}

void pm_in_roi(int width, int height) {
  if (width < 8 || width > PMI_PIC || height < 8 || height > PMI_PIC) return;
  pmi.in_width  = width & ~7;
  pmi.in_height = height & ~7;
}

void pm_note_ref_ded(int brow, int bcol) {
  if (brow < 0 || brow >= PMI_BLOCKS || bcol < 0 || bcol >= PMI_BLOCKS) return;
  pmi.ref_ded[brow][bcol] = 2;
}

void pm_note_lb_ded(int frame_number, int slice, int row, int half_col) {
  pmi_lb_note* note = NULL;

  if (slice < 0 || slice >= PMI_BLOCKS || row < 0 || row > 7 || half_col < 0 ||
      half_col >= PMI_BLOCKS) {
    return;
  }
  for (int k = 0; k < pmi.nlb; k++) {
    if (!pmi.lb_notes[k].used && pmi.lb_notes[k].frame_number == frame_number) {
      note = &pmi.lb_notes[k];
    }
  }
  if (!note) {
    if (pmi.nlb == pmi.cap_lb) {
      pmi.cap_lb   = pmi.cap_lb ? 2 * pmi.cap_lb : 8;
      pmi.lb_notes = (pmi_lb_note*)realloc(pmi.lb_notes, (size_t)pmi.cap_lb * sizeof *pmi.lb_notes);
    }
    note = &pmi.lb_notes[pmi.nlb++];
    memset(note, 0, sizeof *note);
    note->frame_number = frame_number;
  }
  note->mask[slice][half_col] |= (uint8_t)(1u << row);
}

void pm_note_ob_ded(void) {
  pmi.ob_ded++;
}

void pm_note_cf_ded(int frame_number, int slice, int bcol) {
  pmi_cf_note* note;

  if (slice < 0 || slice >= PMI_BLOCKS || bcol < 0 || bcol >= PMI_BLOCKS) return;
  if (pmi.ncf == PMI_CF_NOTES) {
    pmi_error(PM_ERR_ORDER, "more than %d coder-FIFO notes", PMI_CF_NOTES);
    return;
  }
  note               = &pmi.cf_notes[pmi.ncf++];
  note->frame_number = (uint32_t)frame_number;
  note->slice        = slice;
  note->bcol         = bcol;
  note->met          = 0;
}

// ----------------------------------------------------------------------------
// Row parser, run once the frame's ROI is known from the stream
// ----------------------------------------------------------------------------
void pmi_in_set_roi(pmi_inframe* f, int width, int height) {
  if (f->x) return;
  f->width   = width;
  f->height  = height;
  f->row_crc = 0xFFFFFFFFu;
  f->x       = (uint16_t*)calloc(PMI_PIXELS, sizeof *f->x);
}

static void zero_row(pmi_inframe* f, int row) {
  memset(&f->x[row * PMI_PIC], 0, PMI_PIC * sizeof *f->x);
}

static void advance(pmi_inframe* f) {
  int beats_per_row = f->width / 8;

  while (f->parsed < f->nbeats) {
    const pmi_beat* b   = &f->beats[f->parsed++];
    int             row = f->rows_done;

    if (b->kind == PM_BEAT_TRAILER) continue;
    if (row >= f->height) {
      f->dropped++;
      continue;
    }
    f->touched[row / 8] = 1;

    if (b->kind == PM_BEAT_DATA) {
      if (f->row_beats < beats_per_row) {
        for (int i = 0; i < 8; i++) {
          unsigned c = (b->d[i / 2] >> (16 * (i & 1))) & 0xFFFFu;
          f->x[row * PMI_PIC + 8 * f->row_beats + i] = (uint16_t)pmi_compand(c);
        }
      } else {
        f->dropped++;
      }
      for (int k = 0; k < 4; k++) f->row_crc = pmi_crc_word(f->row_crc, b->d[k]);
      f->row_beats++;
      continue;
    }

    // row end
    if (f->row_beats != beats_per_row || (int)(b->d[0] & 0xFFu) != row ||
        (uint32_t)~f->row_crc != b->d[1]) {
      f->row_bad[row] = 1;
      zero_row(f, row);
    }
    f->row_done[row] = 1;
    f->rows_done++;
    f->row_beats = 0;
    f->row_crc   = 0xFFFFFFFFu;
  }
}

// A slice is final once its eight rows are complete or the frame is closed.
// A frame cut open by a restart queued only its complete slices, the rest
// never appear.
int pmi_in_slice(pmi_inframe* f, int slice, int* present, int* bad_mask) {
  int mask = 0;

  advance(f);
  if (f->rows_done >= 8 * slice + 8) {
    for (int r = 0; r < 8; r++) mask |= f->row_bad[8 * slice + r] << r;
    *present  = 1;
    *bad_mask = mask;
    return 0;
  }
  if (f->close == PMI_CLOSE_OPEN) return -1;
  if (f->close == PMI_CLOSE_RESTART || !f->touched[slice]) {
    *present  = 0;
    *bad_mask = 0;
    return 0;
  }
  for (int r = 0; r < 8; r++) {
    int row = 8 * slice + r;
    if (!f->row_done[row] || f->row_bad[row]) {
      mask |= 1 << r;
      zero_row(f, row);
    }
  }
  *present  = 1;
  *bad_mask = mask;
  return 0;
}

// Truncated bit of the end word: 1, 0, or -1 when it cannot be predicted.
// A frame closed with rows missing is truncated whatever record ends it, so
// also when a later restart aborts it. A frame still open at the restart is
// never closed and is not truncated. A frame whose closing header was held
// at the restart, or that a header or the idle timeout met during the
// restart, may end either way.
int pmi_in_truncated(pmi_inframe* f) {
  advance(f);
  if (f->closing_at_restart) return -1;
  switch (f->close) {
    case PMI_CLOSE_TRAILER:
    case PMI_CLOSE_HEADER:
    case PMI_CLOSE_TIMEOUT: return f->rows_done < f->height;
    case PMI_CLOSE_RESTART: return 0;
    default:                return -1;
  }
}
