// ============================================================================
// pag_model.c : model state, results and DPI entry points
// ============================================================================

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "pag_model_int.h"

pmi_state pmi;

// ----------------------------------------------------------------------------
// Errors
// ----------------------------------------------------------------------------
int pmi_error(int code, const char* fmt, ...) {
  if (pmi.errors < PMI_MAX_ERRORS) {
    char    text[400];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    pmi.error_text[pmi.errors] = (char*)malloc(strlen(text) + 1);
    strcpy(pmi.error_text[pmi.errors], text);
  }
  pmi.errors++;
  if (!pmi.first_error) pmi.first_error = code;
  return code;
}

int pm_errors(void) {
  return pmi.errors;
}

const char* pm_error_text(int n) {
  if (n < 0 || n >= pmi.errors || n >= PMI_MAX_ERRORS) return "";
  return pmi.error_text[n];
}

// ----------------------------------------------------------------------------
// Lifecycle
// ----------------------------------------------------------------------------
void pm_init(int latent_build, int rad_hard) {
  for (int k = 0; k < PMI_MAX_ERRORS; k++) free(pmi.error_text[k]);
  pmi_in_reset();
  free(pmi.lb_notes);
  free(pmi.veto_notes);
  memset(&pmi, 0, sizeof pmi);

  pmi.latent_build = latent_build != 0;
  pmi.rad_hard     = rad_hard != 0;
  pmi.in_width     = PMI_PIC;
  pmi.in_height    = PMI_PIC;
  pmi_weights_default(&pmi.wset[0]);
  pmi.wset_known[0] = 1;
  pmi_rx_reset();
}

// ----------------------------------------------------------------------------
// Weight sets
// ----------------------------------------------------------------------------
const pmi_weights* pmi_weight_set(int set_id) {
  set_id &= 0xFF;
  return pmi.wset_known[set_id] ? &pmi.wset[set_id] : &pmi.wset[0];
}

void pm_weight_word(int set_id, int index, unsigned int word) {
  if (set_id < 0 || set_id > 255 || index < 0 || index >= PM_SET_WORDS) return;
  pmi.wset_upset[set_id] = 0;
  if (!pmi.wset_known[set_id]) {
    pmi_weights_default(&pmi.wset[set_id]);
    pmi.wset_known[set_id] = 1;
  }
  pmi_weights_word(&pmi.wset[set_id], index, word);
}

void pm_note_weight_upset(int set_id, int frame_number) {
  if (set_id < 0 || set_id > 255) return;
  pmi.wset_upset[set_id]    = 1;
  pmi.wset_upset_fn[set_id] = (uint32_t)frame_number;
}

void pm_note_latent_veto(int frame_number, int slice, int bcol) {
  if (slice < 0 || slice >= PMI_BLOCKS || bcol < 0 || bcol >= PMI_BLOCKS) return;
  if (pmi.nveto == pmi.cap_veto) {
    pmi.cap_veto   = pmi.cap_veto ? 2 * pmi.cap_veto : 64;
    pmi.veto_notes = (pmi_veto_note*)realloc(pmi.veto_notes,
                                             (size_t)pmi.cap_veto * sizeof *pmi.veto_notes);
  }
  pmi.veto_notes[pmi.nveto].frame_number = (uint32_t)frame_number;
  pmi.veto_notes[pmi.nveto].slice        = slice;
  pmi.veto_notes[pmi.nveto].bcol         = bcol;
  pmi.nveto++;
}

// ----------------------------------------------------------------------------
// Output side
// ----------------------------------------------------------------------------
int pm_out_word(unsigned int word) {
  pmi.first_error = 0;
  pmi_rx_word(word);
  return pmi.first_error;
}

void pm_out_dropped_packet(void) {
  pmi.first_error = 0;
  pmi_rx_dropped();
}

void pm_chip_ref_word(int frame_number, int y, int xblk, const svBitVecVal* w80) {
  uint16_t pix[8];
  for (int c = 0; c < 8; c++) {
    int      bit = 10 * c;
    uint32_t v   = w80[bit / 32] >> (bit % 32);
    if (bit % 32 > 22) v |= w80[bit / 32 + 1] << (32 - bit % 32);
    pix[c] = (uint16_t)(v & 0x3FFu);
  }
  pmi_rx_snapshot((uint32_t)frame_number, y, xblk, pix);
}

int pm_ref_pixel(int y, int x) {
  return pmi_rx_pixel(y, x);
}

// ----------------------------------------------------------------------------
// Results
// ----------------------------------------------------------------------------
int pm_frames_decoded(void) {
  return (int)pmi.stat[PM_STAT_FRAMES];
}

int pm_frame_decoded(int frame_number) {
  if (frame_number < 0 || frame_number >= 64) return -1;
  return (int)((pmi.decoded_numbers >> frame_number) & 1u);
}

int pm_stat(int which, long long* value) {
  if (which < 0 || which >= PM_STAT_COUNT) return -1;
  *value = pmi.stat[which];
  return 0;
}
