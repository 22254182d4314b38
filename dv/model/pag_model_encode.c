// ============================================================================
// pag_model_encode.c : model encoder and packetizer
// ============================================================================

#include <stdlib.h>
#include <string.h>

#include "pag_model_int.h"

void pmi_enc_init(pmi_enc* enc) {
  memset(enc, 0, sizeof *enc);
}

void pmi_enc_free(pmi_enc* enc) {
  free(enc->words);
  free(enc->header_start);
  memset(enc, 0, sizeof *enc);
}

static void emit(pmi_enc* enc, uint32_t word, int header_start) {
  if (enc->nwords == enc->cap) {
    enc->cap          = enc->cap ? 2 * enc->cap : 4096;
    enc->words        = (uint32_t*)realloc(enc->words, (size_t)enc->cap * sizeof *enc->words);
    enc->header_start = (uint8_t*)realloc(enc->header_start, (size_t)enc->cap);
  }
  enc->words[enc->nwords]        = word;
  enc->header_start[enc->nwords] = (uint8_t)header_start;
  enc->nwords++;
}

// ----------------------------------------------------------------------------
// Frame coding
// ----------------------------------------------------------------------------
void pmi_enc_code_frame(pmi_enc* enc, const pmi_enc_frame* f) {
  int       wb = f->width / 8;
  int       hb = f->height / 8;
  int       refresh;
  uint32_t  header[4];
  pmi_block blocks[PMI_BLOCKS];
  pmi_bw    bw;

  memset(enc->last_mode, 0xFF, sizeof enc->last_mode);
  memset(enc->norm, 0xFF, sizeof enc->norm);
  enc->norm_blocks = 0;
  enc->norm_count  = 0;
  enc->norm_sum    = 0;

  // frame header
  pmi_frame_header(header, f->set_id, f->e, f->causes, f->frame_number, f->timestamp, wb, hb);
  for (int k = 0; k < 4; k++) emit(enc, header[k], k == 0);

  // refresh row and owed rows
  if (f->causes & PMI_CAUSE_FIRST) {
    memset(enc->owed, 1, sizeof enc->owed);
    memset(enc->fresh, 1, sizeof enc->fresh);
  }
  refresh = enc->refresh < hb ? enc->refresh : 0;
  enc->owed[refresh] = 1;
  enc->refresh = refresh == hb - 1 ? 0 : refresh + 1;

  pmi_bw_init(&bw);
  for (int s = 0; s < hb; s++) {
    int level   = f->level[s];
    int aborted = f->abort_slice >= 0 && s >= f->abort_slice;
    int stop    = wb;
    int owe     = 0;

    if (aborted && (s > f->abort_slice || f->abort_block == 0)) {
      emit(enc, pmi_slice_header(f->frame_number, s, 0, 1, enc->owed[s], 0), 1);
      continue;
    }
    if (!f->present[s]) {
      emit(enc, pmi_slice_header(f->frame_number, s, 0, 1, enc->owed[s], 0), 1);
      continue;
    }
    if (aborted) stop = f->abort_block;

    // blocks
    for (int c = 0; c < wb; c++) {
      uint16_t x[64];
      uint16_t ref[64];
      int      forced;
      if (c >= stop) {
        memset(&blocks[c], 0, sizeof blocks[c]);
        blocks[c].mode = PM_MODE_SKIP;
        continue;
      }
      for (int r = 0; r < 8; r++) {
        for (int k = 0; k < 8; k++) {
          int y  = 8 * s + r;
          int xx = 8 * c + k;
          x[8 * r + k]   = (f->subst[s][c] >> r) & 1 ? 0 : f->x[y * PMI_PIC + xx];
          ref[8 * r + k] = enc->ref[y * PMI_PIC + xx];
        }
      }
      forced = enc->owed[s] || f->bad_mask[s] || f->ref_ded[s][c];
      pmi_block_decide(x, ref, pmi_slice_bound(f->e, level), level, forced, f->subst[s][c],
                       f->latent && !f->latent_veto[s][c] && !f->bank_error[s][c], f->w,
                       &blocks[c]);

      // latent norm of every block the exclusions keep
      if (f->latent && !f->bad_mask[s] && !f->subst[s][c] && !enc->fresh[s] && !f->ref_ded[s][c] &&
          !f->latent_veto[s][c] && !f->bank_error[s][c]) {
        int n = pmi_block_norm(x, ref, f->w);
        enc->norm[s][c] = (int16_t)n;
        enc->norm_blocks++;
        enc->norm_count += n > f->w->norm_block_limit;
        enc->norm_sum += n;
      }
      enc->modes[blocks[c].mode]++;
      enc->last_mode[s][c] = (uint8_t)blocks[c].mode;
      for (int r = 0; r < 8; r++) {
        memcpy(&enc->ref[(8 * s + r) * PMI_PIC + 8 * c], &blocks[c].rec[8 * r],
               8 * sizeof(uint16_t));
      }

      // coder FIFO error: the value leaves changed, the reference keeps it
      if (f->cf_ded[s][c]) {
        if (blocks[c].mode != PM_MODE_SKIP) blocks[c].val[9] += blocks[c].val[9] > 0 ? -1 : 1;
        owe = 1;
      }
    }

    // slice words
    bw.n = 0;
    pmi_bw_put(&bw, pmi_slice_header(f->frame_number, s, level, 0, enc->owed[s], f->bad_mask[s]),
               32);
    pmi_put_blocks(&bw, blocks, wb);
    pmi_bw_align(&bw);
    for (int k = 0; k < bw.n; k++) emit(enc, bw.words[k], k == 0);
    enc->owed[s] = (uint8_t)owe;
    if (stop == wb) enc->fresh[s] = 0;
  }
  pmi_bw_free(&bw);

  // frame judged with the limits of its own set
  if (!f->latent || (f->causes & PMI_CAUSE_FIRST) || enc->norm_blocks == 0 ||
      f->w->norm_frame_limit == 0) {
    enc->norm_bits = PMI_NORM_UNMEASURED;
  } else {
    enc->norm_bits = enc->norm_count >= f->w->norm_frame_limit ? PMI_NORM_FLAG : 0;
  }
  if (!f->latent || (f->causes & PMI_CAUSE_FIRST)) {
    enc->norm_count = 0;
    enc->norm_sum   = 0;
  }
  emit(enc, pmi_end_word(f->frame_number, f->abort_slice >= 0, f->truncated, enc->norm_bits), 0);
}

// ----------------------------------------------------------------------------
// Packets
// ----------------------------------------------------------------------------
// Cuts the next packet when 253 words wait, or any words with flush set.
int pmi_enc_packet(pmi_enc* enc, int flush, uint32_t out[PMI_PACKET]) {
  int      length = enc->nwords < PMI_PAYLOAD ? enc->nwords : PMI_PAYLOAD;
  uint32_t offset = PMI_NO_OFFSET;
  uint32_t crc    = 0xFFFFFFFFu;

  if (length == 0 || (length < PMI_PAYLOAD && !flush)) return 0;

  for (int k = 0; k < length; k++) {
    if (enc->header_start[k]) {
      offset = (uint32_t)k;
      break;
    }
  }
  out[0] = (PMI_SYNC << 16) | enc->sequence;
  out[1] = (offset << 16) | (uint32_t)length;
  for (int k = 0; k < PMI_PAYLOAD; k++) out[2 + k] = k < length ? enc->words[k] : 0;
  for (int k = 0; k < PMI_PACKET - 1; k++) crc = pmi_crc_word(crc, out[k]);
  out[PMI_PACKET - 1] = ~crc;
  enc->sequence++;

  memmove(enc->words, enc->words + length, (size_t)(enc->nwords - length) * sizeof *enc->words);
  memmove(enc->header_start, enc->header_start + length, (size_t)(enc->nwords - length));
  enc->nwords -= length;
  return 1;
}
