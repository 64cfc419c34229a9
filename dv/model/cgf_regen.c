/* Regenerator: received line words corrected and sent again in the transmit FEC mode */
#include <stdlib.h>
#include <string.h>

#include "cgf_model.h"

#define FRAME_BYTES (CGF_FRAME_WORDS * CGF_WORD_BYTES)
#define BLOCK_WORDS (CGF_BLK_FRAMES * CGF_FRAME_WORDS)
#define RING 4
#define LAST_INPUT_FROW 47

static const uint8_t fas_bytes[CGF_FAS_BYTES] = {0xf6, 0xf6, 0xf6, 0x28, 0x28, 0x28};

static inline int get_bit(const uint8_t *bytes, long bit) { return (bytes[bit >> 3] >> (7 - (bit & 7))) & 1; }

static inline void put_bit(uint8_t *bytes, long bit, int value) {
  uint8_t mask = (uint8_t)(0x80u >> (bit & 7));
  if (value) bytes[bit >> 3] |= mask;
  else bytes[bit >> 3] &= (uint8_t)~mask;
}

static uint8_t *frame_lane(uint8_t *frame, int frow, int lane) {
  return frame + frow * CGF_FROW_BYTES + lane * CGF_LANE_BYTES;
}

/* Line word of a frame that holds info lane j of the frame */
static int info_lane_word(int j) {
  return ((j / CGF_INFO_LANES) * CGF_ROW_LANES + j % CGF_INFO_LANES) / 4;
}

typedef struct {
  long block;
  uint8_t raw[CGF_BLK_INFO_WORDS][CGF_WORD_BYTES];
  uint8_t word_sync[CGF_BLK_INFO_WORDS];
  uint8_t frow_sync[CGF_BLK_FROWS];
} regen_slot;

typedef struct {
  uint8_t *data;
  long head;
  long tail;
  long capacity;
} line_queue;

struct cgf_regen {
  cgf_rx *rx;
  long words;
  uint8_t frame[FRAME_BYTES];
  uint8_t frame_sync[CGF_FRAME_WORDS];
  regen_slot slot[RING];
  long popped;
  uint8_t decoded[CGF_BLK_INFO_WORDS][CGF_WORD_BYTES];
  uint8_t info[CGF_BLK_INFO_WORDS][CGF_WORD_BYTES];

  /* transmit mode, announcement and a change request taken at a given block start */
  int follow;
  int tx_mode;
  int tx_prev_mode;
  long request_block;
  int request_mode;
  int request_lead;
  int pending;
  int pending_mode;
  int pending_dist;
  uint8_t array[CGF_ARRAY_BITS];
  uint8_t stream_cur[CGF_STREAM_BITS];
  uint8_t stream_prev[CGF_STREAM_BITS];
  line_queue out;
  long sent;
  cgf_regen_block *status;
  long status_cap;
};

static void line_push(line_queue *q, const uint8_t *word) {
  if (q->tail == q->capacity) {
    if (q->head > 0) {
      memmove(q->data, q->data + q->head * CGF_WORD_BYTES, (q->tail - q->head) * CGF_WORD_BYTES);
      q->tail -= q->head;
      q->head = 0;
    }
    if (q->tail == q->capacity) {
      q->capacity = q->capacity ? 2 * q->capacity : 4 * BLOCK_WORDS;
      q->data = (uint8_t *)realloc(q->data, q->capacity * CGF_WORD_BYTES);
      if (!q->data) abort();
    }
  }
  memcpy(q->data + q->tail * CGF_WORD_BYTES, word, CGF_WORD_BYTES);
  q->tail++;
}

cgf_regen *cgf_regen_new(int reverting, int iterations) {
  cgf_regen *regen = (cgf_regen *)calloc(1, sizeof(*regen));
  int i;

  cgf_init();
  if (!regen) abort();
  regen->rx = cgf_rx_new(reverting, iterations);
  for (i = 0; i < RING; i++) regen->slot[i].block = -1;
  regen->tx_mode = CGF_MODE_SFEC;
  regen->tx_prev_mode = -1;
  regen->request_block = -1;
  return regen;
}

void cgf_regen_free(cgf_regen *regen) {
  if (!regen) return;
  cgf_rx_free(regen->rx);
  free(regen->out.data);
  free(regen->status);
  free(regen);
}

cgf_rx *cgf_regen_rx(cgf_regen *regen) { return regen->rx; }

void cgf_regen_follow(cgf_regen *regen, int on) { regen->follow = on != 0; }

/* Returns 1 when a change is already waiting or pending or the mode follows the receiver, -1 for a mode or
   lead out of range */
int cgf_regen_tx_request(cgf_regen *regen, long block, int mode, int lead) {
  if (regen->follow || regen->request_block >= 0 || regen->pending) return 1;
  if (mode < CGF_MODE_SFEC || mode > CGF_MODE_RS || lead < CGF_LEAD_MIN || lead > CGF_LEAD_MAX) return -1;
  regen->request_block = block;
  regen->request_mode = mode;
  regen->request_lead = lead;
  return 0;
}

int cgf_regen_block_status(const cgf_regen *regen, long block, cgf_regen_block *status) {
  if (block < 0 || block >= regen->sent) return -1;
  *status = regen->status[block];
  return 0;
}

static regen_slot *slot_of(cgf_regen *regen, long block) {
  regen_slot *sl = &regen->slot[block % RING];
  if (sl->block != block) {
    memset(sl, 0, sizeof(*sl));
    sl->block = block;
  }
  return sl;
}

/* Raw info words and sync flags of a received frame */
static void take_frame(cgf_regen *regen, long frame_index) {
  long block = frame_index / CGF_BLK_FRAMES;
  int fi = (int)(frame_index % CGF_BLK_FRAMES);
  regen_slot *sl = slot_of(regen, block);
  uint8_t plain[FRAME_BYTES];
  int s;
  int k;
  int fr;

  memcpy(plain, regen->frame, FRAME_BYTES);
  cgf_scramble_frame(plain);
  for (s = 0; s < CGF_FRAME_INFO_WORDS; s++) {
    int n = fi * CGF_FRAME_INFO_WORDS + s;
    int sync = 1;
    for (k = 0; k < 4; k++) {
      int j = 4 * s + k;
      memcpy(sl->raw[n] + k * CGF_LANE_BYTES, frame_lane(plain, j / CGF_INFO_LANES, j % CGF_INFO_LANES),
             CGF_LANE_BYTES);
      sync &= regen->frame_sync[info_lane_word(j)];
    }
    sl->word_sync[n] = (uint8_t)sync;
  }
  for (fr = 0; fr < CGF_FRAME_ROWS; fr++) {
    int first = fr * CGF_ROW_LANES / 4;
    int last = (fr * CGF_ROW_LANES + CGF_ROW_LANES - 1) / 4;
    int sync = 1;
    for (k = first; k <= last; k++) sync &= regen->frame_sync[k];
    sl->frow_sync[fi * CGF_FRAME_ROWS + fr] = (uint8_t)sync;
  }
}

/* Block b is decoded when its frame rows up to the one with its last input word came in sync */
static int block_complete(cgf_regen *regen, long block) {
  regen_slot *own = slot_of(regen, block);
  regen_slot *next = &regen->slot[(block + 1) % RING];
  int fr;

  if (next->block != block + 1) return 0;
  for (fr = 0; fr < CGF_BLK_FROWS; fr++)
    if (!own->frow_sync[fr]) return 0;
  for (fr = 0; fr <= LAST_INPUT_FROW - CGF_BLK_FROWS; fr++)
    if (!next->frow_sync[fr]) return 0;
  return 1;
}

static void ensure_status(cgf_regen *regen, long block) {
  if (block < regen->status_cap) return;
  regen->status_cap = regen->status_cap ? 2 * regen->status_cap : 64;
  regen->status = (cgf_regen_block *)realloc(regen->status, regen->status_cap * sizeof(*regen->status));
  if (!regen->status) abort();
}

/* FEC lanes of frame row brow of the block being sent, by the block's mode and the one before */
static void fill_fec(cgf_regen *regen, uint8_t *frame, int fr, int brow) {
  uint8_t *fec = frame_lane(frame, fr, CGF_INFO_LANES);
  int prev = regen->tx_prev_mode;
  int b;

  if (regen->tx_mode == CGF_MODE_RS && (brow >= CGF_PAR_LAG || prev != CGF_MODE_SFEC)) {
    cgf_rs_encode_frow(frame_lane(frame, fr, 0));
    return;
  }
  if (brow < CGF_PAR_LAG && prev != CGF_MODE_SFEC) return;
  if (brow < CGF_PAR_LAG) {
    long first = (long)(brow + CGF_BLK_FROWS - CGF_PAR_LAG) * CGF_STREAM_FROW_BITS;
    for (b = 0; b < CGF_STREAM_FROW_BITS; b++) put_bit(fec, b, regen->stream_prev[first + b]);
  } else {
    long first = (long)(brow - CGF_PAR_LAG) * CGF_STREAM_FROW_BITS;
    for (b = 0; b < CGF_STREAM_FROW_BITS; b++) put_bit(fec, b, regen->stream_cur[first + b]);
  }
}

/* Encode one block of info words and queue its 2040 line words */
static void send_block(cgf_regen *regen, long block) {
  uint8_t frame[FRAME_BYTES];
  cgf_regen_block *st;
  long q;
  int fi;
  int s;
  int k;

  ensure_status(regen, block);
  st = &regen->status[block];

  /* block start: count down, switch, then take a request */
  if (regen->follow) {
    cgf_rx_block rx_status;
    if (cgf_rx_block_status(regen->rx, block, &rx_status) == 0) regen->tx_mode = rx_status.mode;
  } else {
    if (regen->pending && --regen->pending_dist == 0) {
      regen->tx_mode = regen->pending_mode;
      regen->pending = 0;
    }
    if (regen->request_block >= 0 && regen->request_block <= block) {
      regen->pending = 1;
      regen->pending_mode = regen->request_mode;
      regen->pending_dist = regen->request_lead;
      regen->request_block = -1;
    }
  }

  /* overhead bytes the transmitter owns */
  for (fi = 0; fi < CGF_BLK_FRAMES; fi++) {
    uint8_t *word = regen->info[fi * CGF_FRAME_INFO_WORDS];
    memcpy(word, fas_bytes, CGF_FAS_BYTES);
    word[CGF_MFAS_BYTE] = (uint8_t)((block * CGF_BLK_FRAMES + fi) & 0xff);
    if (regen->follow) continue;
    if (regen->pending) word[CGF_ANN_BYTE] = (uint8_t)(regen->pending_mode << 6 | regen->pending_dist);
    else word[CGF_ANN_BYTE] = (uint8_t)(regen->tx_mode << 6 | CGF_ANN_NONE);
  }
  st->tx_mode = regen->tx_mode;
  st->announce = regen->info[0][CGF_ANN_BYTE];

  memset(regen->array, 0, sizeof(regen->array));
  for (q = 0; q < CGF_INFO_BITS; q++) {
    int r;
    int c;
    cgf_info_pos(q, &r, &c);
    regen->array[(long)r * CGF_COLS + c] = (uint8_t)get_bit(regen->info[q / 512], q % 512);
  }
  cgf_enc_array(regen->array);
  cgf_array_to_stream(regen->array, regen->stream_cur);

  for (fi = 0; fi < CGF_BLK_FRAMES; fi++) {
    memset(frame, 0, sizeof(frame));
    for (s = 0; s < CGF_FRAME_INFO_WORDS; s++)
      for (k = 0; k < 4; k++) {
        int j = 4 * s + k;
        memcpy(frame_lane(frame, j / CGF_INFO_LANES, j % CGF_INFO_LANES),
               regen->info[fi * CGF_FRAME_INFO_WORDS + s] + k * CGF_LANE_BYTES, CGF_LANE_BYTES);
      }
    for (k = 0; k < CGF_FRAME_ROWS; k++) fill_fec(regen, frame, k, fi * CGF_FRAME_ROWS + k);
    cgf_scramble_frame(frame);
    for (s = 0; s < CGF_FRAME_WORDS; s++) line_push(&regen->out, frame + s * CGF_WORD_BYTES);
  }

  memcpy(regen->stream_prev, regen->stream_cur, sizeof(regen->stream_prev));
  regen->tx_prev_mode = regen->tx_mode;
  regen->sent = block + 1;
}

/* The receive model hands over a whole block of corrected words at once */
static void collect(cgf_regen *regen) {
  uint8_t word[CGF_WORD_BYTES];
  int sof;
  int uncorr;

  while (cgf_rx_pop(regen->rx, word, &sof, &uncorr)) {
    long block = regen->popped / CGF_BLK_INFO_WORDS;
    int n = (int)(regen->popped % CGF_BLK_INFO_WORDS);
    memcpy(regen->decoded[n], word, CGF_WORD_BYTES);
    regen->popped++;
    if (n == CGF_BLK_INFO_WORDS - 1) {
      regen_slot *sl = slot_of(regen, block);
      int complete = block_complete(regen, block);
      int i;

      ensure_status(regen, block);
      memset(&regen->status[block], 0, sizeof(regen->status[block]));
      regen->status[block].decoded = complete;
      for (i = 0; i < CGF_BLK_INFO_WORDS; i++) {
        const uint8_t *word = complete ? regen->decoded[i] : sl->raw[i];
        if (sl->word_sync[i]) {
          memcpy(regen->info[i], word, CGF_WORD_BYTES);
          continue;
        }
        /* ODU-AIS. A transmitter that follows sends its byte 13 as 0xFF too, a reserved mode that never
           wins a vote, because an all-ones line descrambles to an RS announcement. */
        memset(regen->info[i], 0xff, CGF_WORD_BYTES);
        regen->status[block].ais_words++;
      }
      send_block(regen, block);
    }
  }
}

void cgf_regen_push(cgf_regen *regen, const uint8_t *line_word, int sync) {
  long in_frame = regen->words % CGF_FRAME_WORDS;

  memcpy(regen->frame + in_frame * CGF_WORD_BYTES, line_word, CGF_WORD_BYTES);
  regen->frame_sync[in_frame] = (uint8_t)(sync != 0);
  regen->words++;
  if (in_frame == CGF_FRAME_WORDS - 1) take_frame(regen, regen->words / CGF_FRAME_WORDS - 1);
  cgf_rx_push(regen->rx, line_word);
  collect(regen);
}

int cgf_regen_pop(cgf_regen *regen, uint8_t *line_word) {
  line_queue *q = &regen->out;
  if (q->head == q->tail) return 0;
  memcpy(line_word, q->data + q->head * CGF_WORD_BYTES, CGF_WORD_BYTES);
  q->head++;
  return 1;
}

/* Transmitted stream check: every super-FEC block a codeword and every RS codeword clean */

struct cgf_regen_check {
  long words;
  uint8_t frame[FRAME_BYTES];
  int mode[2];
  long block[2];
  uint8_t info[2][CGF_BLK_INFO_WORDS][CGF_WORD_BYTES];
  uint8_t stream[2][CGF_STREAM_BITS];
  int prev_mode;
  cgf_dec *dec;
  uint8_t array[CGF_ARRAY_BITS];
  line_queue out;
  cgf_regen_check_counts counts;
};

cgf_regen_check *cgf_regen_check_new(void) {
  cgf_regen_check *check = (cgf_regen_check *)calloc(1, sizeof(*check));

  cgf_init();
  if (!check) abort();
  check->dec = cgf_dec_new();
  check->block[0] = check->block[1] = -1;
  check->prev_mode = -1;
  return check;
}

void cgf_regen_check_free(cgf_regen_check *check) {
  if (!check) return;
  cgf_dec_free(check->dec);
  free(check->out.data);
  free(check);
}

void cgf_regen_check_counts_get(const cgf_regen_check *check, cgf_regen_check_counts *counts) {
  *counts = check->counts;
}

static void check_sfec_block(cgf_regen_check *check, int k) {
  cgf_dec_result res;
  long q;
  int t;

  memset(check->array, 0, sizeof(check->array));
  for (q = 0; q < CGF_INFO_BITS; q++) {
    int r;
    int c;
    cgf_info_pos(q, &r, &c);
    check->array[(long)r * CGF_COLS + c] = (uint8_t)get_bit(check->info[k][q / 512], q % 512);
  }
  cgf_array_from_stream(check->array, check->stream[k]);
  for (t = CGF_CODE_PAR_BITS; t < CGF_STREAM_BITS; t++)
    if (check->stream[k][t]) {
      check->counts.reserved_bad++;
      break;
    }
  cgf_dec_load_array(check->dec, check->array);
  cgf_dec_run(check->dec, CGF_RVT_OFF, 1, &res);
  check->counts.sfec_blocks++;
  if (res.flips || res.uncorr) check->counts.sfec_bad++;
}

/* Frame rows of a received frame: RS rows decoded, FEC lanes of super-FEC parity collected */
static void check_frame(cgf_regen_check *check, long frame_index, int mode) {
  long block = frame_index / CGF_BLK_FRAMES;
  int fi = (int)(frame_index % CGF_BLK_FRAMES);
  int k = (int)(block & 1);
  int fr;
  int s;
  int b;

  if (fi == 0) {
    if (block > 0 && check->block[k ^ 1] == block - 1) check->prev_mode = check->mode[k ^ 1];
    else check->prev_mode = -1;
    check->block[k] = block;
    check->mode[k] = mode;
    memset(check->stream[k], 0, CGF_STREAM_BITS);
  }
  cgf_scramble_frame(check->frame);

  for (fr = 0; fr < CGF_FRAME_ROWS; fr++) {
    int brow = fi * CGF_FRAME_ROWS + fr;
    uint8_t *fec = frame_lane(check->frame, fr, CGF_INFO_LANES);
    int owner = -1;
    long first = 0;

    if (brow >= CGF_PAR_LAG && check->mode[k] == CGF_MODE_SFEC) {
      owner = k;
      first = (long)(brow - CGF_PAR_LAG) * CGF_STREAM_FROW_BITS;
    } else if (brow < CGF_PAR_LAG && check->prev_mode == CGF_MODE_SFEC) {
      owner = k ^ 1;
      first = (long)(brow + CGF_BLK_FROWS - CGF_PAR_LAG) * CGF_STREAM_FROW_BITS;
    }
    if (owner >= 0) {
      for (b = 0; b < CGF_STREAM_FROW_BITS; b++) check->stream[owner][first + b] = (uint8_t)get_bit(fec, b);
    } else if (check->mode[k] == CGF_MODE_RS) {
      uint8_t frow[CGF_FROW_BYTES];
      int corrected[CGF_RS_WAYS];
      int uncorr[CGF_RS_WAYS];
      int way;
      memcpy(frow, frame_lane(check->frame, fr, 0), CGF_FROW_BYTES);
      cgf_rs_decode_frow(frow, corrected, uncorr);
      check->counts.rs_rows++;
      for (way = 0; way < CGF_RS_WAYS; way++) check->counts.rs_bad += uncorr[way] || corrected[way];
    } else {
      int zero = 1;
      for (b = 0; b < CGF_FEC_LANES * CGF_LANE_BYTES; b++) zero &= fec[b] == 0;
      check->counts.zero_rows++;
      check->counts.zero_bad += !zero;
    }
  }

  for (s = 0; s < CGF_FRAME_INFO_WORDS; s++) {
    uint8_t *word = check->info[k][fi * CGF_FRAME_INFO_WORDS + s];
    for (b = 0; b < 4; b++) {
      int j = 4 * s + b;
      memcpy(word + b * CGF_LANE_BYTES, frame_lane(check->frame, j / CGF_INFO_LANES, j % CGF_INFO_LANES),
             CGF_LANE_BYTES);
    }
    line_push(&check->out, word);
  }

  /* the previous block's parity stream is complete with frame row 17 */
  if (fi == CGF_PAR_LAG / CGF_FRAME_ROWS && check->prev_mode == CGF_MODE_SFEC)
    check_sfec_block(check, k ^ 1);
}

void cgf_regen_check_push(cgf_regen_check *check, const uint8_t *line_word, int mode) {
  long in_frame = check->words % CGF_FRAME_WORDS;
  long frame_index = check->words / CGF_FRAME_WORDS;

  memcpy(check->frame + in_frame * CGF_WORD_BYTES, line_word, CGF_WORD_BYTES);
  check->words++;
  if (in_frame == CGF_FRAME_WORDS - 1) check_frame(check, frame_index, mode != 0);
}

/* Descrambled info words of the checked stream, a frame at a time */
int cgf_regen_check_pop(cgf_regen_check *check, uint8_t *info_word) {
  line_queue *q = &check->out;
  if (q->head == q->tail) return 0;
  memcpy(info_word, q->data + q->head * CGF_WORD_BYTES, CGF_WORD_BYTES);
  q->head++;
  return 1;
}
