/* Line words from the C model's transmitter for the aligner testbench */
#include <stdint.h>

#include "cgf_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Byte 0 of a word is bits 511:504 */
static void to_bytes(const svBitVecVal *bits, uint8_t *bytes) {
  int i;
  for (i = 0; i < CGF_WORD_BYTES; i++) {
    int low = 8 * (CGF_WORD_BYTES - 1 - i);
    bytes[i] = (uint8_t)(bits[low / 32] >> (low % 32));
  }
}

static void to_bits(const uint8_t *bytes, svBitVecVal *bits) {
  int i;
  for (i = 0; i < CGF_WORD_BYTES / 4; i++) bits[i] = 0;
  for (i = 0; i < CGF_WORD_BYTES; i++) {
    int low = 8 * (CGF_WORD_BYTES - 1 - i);
    bits[low / 32] |= (svBitVecVal)bytes[i] << (low % 32);
  }
}

void *rxa_tx_new(void) { return cgf_tx_new(); }

int rxa_tx_push(void *tx, const svBitVecVal *data, int sof) {
  uint8_t bytes[CGF_WORD_BYTES];
  to_bytes(data, bytes);
  return cgf_tx_push((cgf_tx *)tx, bytes, sof);
}

int rxa_tx_pop(void *tx, svBitVecVal *line) {
  uint8_t bytes[CGF_WORD_BYTES];
  if (!cgf_tx_pop((cgf_tx *)tx, bytes)) return 0;
  to_bits(bytes, line);
  return 1;
}

#ifdef __cplusplus
}
#endif
