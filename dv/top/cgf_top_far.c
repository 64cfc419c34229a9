/* Far-end line of the top testbenches, with lost frames and restarts at other frame phases */
#include <stdlib.h>
#include <string.h>

#include "cgf_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FAR_ENDS 5
#define FAR_DROPS 4
#define WORD_BITS 512
#define FRAME_BITS ((long long)CGF_FRAME_WORDS * WORD_BITS)

/* One far end: its transmitter, its mode request, and the two stream words the line reads from */
typedef struct {
  cgf_tx *tx;
  uint64_t rng;
  long slot;
  long produced;
  long request_slot;
  int request_mode;
  int request_lead;
  int drops;
  int next_drop;
  long drop_at[FAR_DROPS];
  long drop_words[FAR_DROPS];
  long base;
  uint8_t word[2][CGF_WORD_BYTES];
} far_end;

typedef struct {
  far_end end[FAR_ENDS];
  long long start[FAR_ENDS];
  long long from[FAR_ENDS];
  int count;
  uint64_t seed;
  long long phase;
  long long line_bit;
} far_line;

static uint64_t splitmix(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

/* Next word of the far end's stream, with random client words behind FAS, MFAS and byte 13 */
static void stream_word(far_end *end, uint8_t *word) {
  while (!cgf_tx_pop(end->tx, word)) {
    uint8_t info[CGF_WORD_BYTES];
    int k;
    for (k = 0; k < CGF_WORD_BYTES; k += 8) {
      uint64_t r = splitmix(&end->rng);
      memcpy(info + k, &r, 8);
    }
    if (end->slot == end->request_slot) cgf_tx_request(end->tx, end->request_mode, end->request_lead);
    cgf_tx_push(end->tx, info, end->slot % CGF_FRAME_INFO_WORDS == 0);
    end->slot++;
  }
}

/* Stream word after the frames lost on the line */
static void next_word(far_end *end, uint8_t *word) {
  if (end->next_drop < end->drops && end->produced == end->drop_at[end->next_drop]) {
    long n;
    for (n = 0; n < end->drop_words[end->next_drop]; n++) stream_word(end, word);
    end->next_drop++;
  }
  stream_word(end, word);
  end->produced++;
}

/* A far end whose first frame on the line is its frame `frames`. It holds `mode` from its frame 0 and,
   with a lead, asks for request_mode at its block request_block. */
static void end_start(far_end *end, uint64_t seed, int index, long frames, int mode, long request_block,
                      int request_mode, int request_lead) {
  uint8_t word[CGF_WORD_BYTES];
  long n;
  memset(end, 0, sizeof(*end));
  end->tx = cgf_tx_new();
  end->rng = seed * 0x2545f4914f6cdd1dull + (uint64_t)index;
  end->request_slot = request_lead > 0 ? request_block * CGF_BLK_INFO_WORDS : -1;
  end->request_mode = request_mode;
  end->request_lead = request_lead;
  cgf_tx_hold(end->tx, mode);
  for (n = 0; n < frames * CGF_FRAME_WORDS; n++) stream_word(end, word);
  next_word(end, end->word[0]);
  next_word(end, end->word[1]);
}

static int end_bit(far_end *end, long long bit) {
  long index = (long)(bit / WORD_BITS);
  int at = (int)(bit % WORD_BITS);
  while (end->base < index) {
    memcpy(end->word[0], end->word[1], CGF_WORD_BYTES);
    next_word(end, end->word[1]);
    end->base++;
  }
  return (end->word[index - end->base][at >> 3] >> (7 - (at & 7))) & 1;
}

/* Far end 0 from its frame `frame` (MFAS frame mod 256), that frame at line bit 0. It holds `mode` from
   its frame 0, and a positive lead asks for request_mode at its block request_block with that lead. */
void *cgf_top_far_new_fec(long long seed, int frame, int mode, int request_block, int request_mode,
                          int request_lead) {
  far_line *line;
  if (frame < 0 || mode < CGF_MODE_SFEC || mode > CGF_MODE_RS || (request_lead > 0 && request_block < 0))
    return NULL;
  line = (far_line *)calloc(1, sizeof(*line));
  if (!line) abort();
  cgf_init();
  line->seed = (uint64_t)seed;
  end_start(&line->end[0], line->seed, 0, frame, mode, request_block, request_mode, request_lead);
  line->count = 1;
  return line;
}

/* Far end 0 in super-FEC from MFAS mfas, its frame 0 at line bit 0 */
void *cgf_top_far_new(long long seed, int mfas) {
  return cgf_top_far_new_fec(seed, mfas & 0xff, CGF_MODE_SFEC, -1, 0, 0);
}

void cgf_top_far_free(void *handle) {
  far_line *line = (far_line *)handle;
  int k;
  if (!line) return;
  for (k = 0; k < line->count; k++) cgf_tx_free(line->end[k].tx);
  free(line);
}

/* The frames of the first far end from its frame first on, counted on the line from its frame at line
   bit 0, never reach the line, and its later frames take their places. Drops are given in line order. */
int cgf_top_far_drop(void *handle, int first, int frames) {
  far_line *line = (far_line *)handle;
  far_end *end = &line->end[0];
  long at = (long)first * CGF_FRAME_WORDS;
  if (line->count != 1 || end->drops == FAR_DROPS || first < 1 || frames < 1 || at < end->produced) return -1;
  if (end->drops > 0 && at <= end->drop_at[end->drops - 1]) return -1;
  end->drop_at[end->drops] = at;
  end->drop_words[end->drops] = (long)frames * CGF_FRAME_WORDS;
  end->drops++;
  return 0;
}

/* From bit `bit` of the current far end's frame `frame` (frames counted on the line from its frame 0)
   the line carries a restarted far end. Its frame with MFAS mfas starts phase bits after the current
   far end's frame `frame`, and the frame before it is its first. */
int cgf_top_far_restart(void *handle, int frame, int bit, int mfas, int phase) {
  far_line *line = (far_line *)handle;
  int k = line->count;
  long long frame_start = line->phase + (long long)frame * FRAME_BITS;
  if (k == FAR_ENDS || frame < 1 || bit < 0 || bit >= FRAME_BITS || phase < 0 || phase > bit + FRAME_BITS) return -1;
  if (frame_start + bit <= line->from[k - 1] || frame_start + bit < line->line_bit) return -1;
  line->phase += phase;
  line->from[k] = frame_start + bit;
  line->start[k] = line->phase + (long long)(frame - 1) * FRAME_BITS;
  end_start(&line->end[k], line->seed, k, (mfas + 255) & 0xff, CGF_MODE_SFEC, -1, 0, 0);
  line->count = k + 1;
  return 0;
}

/* Next line word, bit 511 first */
void cgf_top_far_word(void *handle, svBitVecVal *vec) {
  far_line *line = (far_line *)handle;
  uint8_t bytes[CGF_WORD_BYTES];
  int b;
  int k = 0;

  memset(bytes, 0, sizeof(bytes));
  for (b = 0; b < WORD_BITS; b++) {
    long long at = line->line_bit + b;
    while (k + 1 < line->count && at >= line->from[k + 1]) k++;
    if (end_bit(&line->end[k], at - line->start[k])) bytes[b >> 3] |= (uint8_t)(0x80u >> (b & 7));
  }
  line->line_bit += WORD_BITS;
  for (b = 0; b < 16; b++) vec[b] = 0;
  for (b = 0; b < CGF_WORD_BYTES; b++) vec[15 - b / 4] |= (svBitVecVal)bytes[b] << (24 - 8 * (b % 4));
}

#ifdef __cplusplus
}
#endif
