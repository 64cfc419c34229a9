/* Regenerator: received line words aligned, corrected and sent again in the transmit FEC mode */
#include <stdlib.h>
#include <string.h>

#include "cgf_model.h"

#define FRAME_BYTES (CGF_FRAME_WORDS * CGF_WORD_BYTES)
#define BLOCK_WORDS (CGF_BLK_FRAMES * CGF_FRAME_WORDS)
#define KEEP_FRAMES 64
#define KEEP_BLOCKS 4
#define LAST_INPUT_FROW 47
#define FAS_TOL 2
#define OOF_ERRORED 5
#define ANN_RESERVED 0xff
#define NO_SLOT (-1)

enum { HUNT, PRESYNC, SYNC };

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

/* Keystream byte 13 of a frame, so that a received byte can be made to read as a reserved mode */
static uint8_t ann_key(void) {
  static uint8_t zero[FRAME_BYTES];
  static int done;
  if (!done) {
    cgf_scramble_frame(zero);
    done = 1;
  }
  return zero[CGF_ANN_BYTE];
}

typedef struct {
  uint8_t *data;
  long *tag;
  long head;
  long tail;
  long capacity;
} line_queue;

static void line_push(line_queue *q, const uint8_t *word, long tag) {
  if (q->tail == q->capacity) {
    if (q->head > 0) {
      memmove(q->data, q->data + q->head * CGF_WORD_BYTES, (q->tail - q->head) * CGF_WORD_BYTES);
      memmove(q->tag, q->tag + q->head, (q->tail - q->head) * sizeof(long));
      q->tail -= q->head;
      q->head = 0;
    }
    if (q->tail == q->capacity) {
      q->capacity = q->capacity ? 2 * q->capacity : 4 * BLOCK_WORDS;
      q->data = (uint8_t *)realloc(q->data, q->capacity * CGF_WORD_BYTES);
      q->tag = (long *)realloc(q->tag, q->capacity * sizeof(long));
      if (!q->data || !q->tag) abort();
    }
  }
  memcpy(q->data + q->tail * CGF_WORD_BYTES, word, CGF_WORD_BYTES);
  q->tag[q->tail] = tag;
  q->tail++;
}

static int line_pop(line_queue *q, uint8_t *word, long *tag) {
  if (q->head == q->tail) return 0;
  memcpy(word, q->data + q->head * CGF_WORD_BYTES, CGF_WORD_BYTES);
  if (tag) *tag = q->tag[q->head];
  q->head++;
  return 1;
}

static void line_free(line_queue *q) {
  free(q->data);
  free(q->tag);
}

/* Client words with what a testbench needs to place them */
typedef struct {
  uint8_t *data;
  cgf_regen_client_word *meta;
  long head;
  long tail;
  long capacity;
} client_queue;

static void client_push(client_queue *q, const uint8_t *word, const cgf_regen_client_word *meta) {
  if (q->tail == q->capacity && q->head > 0) {
    memmove(q->data, q->data + q->head * CGF_WORD_BYTES, (q->tail - q->head) * CGF_WORD_BYTES);
    memmove(q->meta, q->meta + q->head, (q->tail - q->head) * sizeof(*q->meta));
    q->tail -= q->head;
    q->head = 0;
  }
  if (q->tail == q->capacity) {
    q->capacity = q->capacity ? 2 * q->capacity : 2 * CGF_BLK_INFO_WORDS;
    q->data = (uint8_t *)realloc(q->data, q->capacity * CGF_WORD_BYTES);
    q->meta = (cgf_regen_client_word *)realloc(q->meta, q->capacity * sizeof(*q->meta));
    if (!q->data || !q->meta) abort();
  }
  memcpy(q->data + q->tail * CGF_WORD_BYTES, word, CGF_WORD_BYTES);
  q->meta[q->tail] = *meta;
  q->tail++;
}

static int client_pop(client_queue *q, uint8_t *word, cgf_regen_client_word *meta) {
  if (q->head == q->tail) return 0;
  memcpy(word, q->data + q->head * CGF_WORD_BYTES, CGF_WORD_BYTES);
  *meta = q->meta[q->head];
  q->head++;
  return 1;
}

/* One received frame as the aligner framed it, numbered by its frame in the receive model */
typedef struct {
  long serial;
  int mfas;
  int len;
  int start_slot;
  long line;
  uint8_t raw[CGF_FRAME_INFO_WORDS][CGF_WORD_BYTES];
  uint8_t word_sync[CGF_FRAME_INFO_WORDS];
  uint8_t word_in_frame[CGF_FRAME_INFO_WORDS];
  uint8_t frow_sync[CGF_FRAME_ROWS];
} rx_record;

/* Transmit block being gathered: frames of one MFAS block from the first one after a block start or a slip */
typedef struct {
  int open;
  long serial;
  int first;
  int count;
  int between;
  int prev_mode;
  int mfas[CGF_BLK_FRAMES];
  int len[CGF_BLK_FRAMES];
} tx_gather;

struct cgf_regen {
  cgf_rx *rx;
  int lof_frames;

  /* aligner */
  long raw_words;
  uint8_t prev_raw[CGF_WORD_BYTES];
  int state;
  int shift;
  int fw;
  int fas_errored;
  int in_mf;
  int mfas_read;
  uint8_t mfas_prev;
  uint8_t mfas_count;
  int mf_mismatch;
  int oof_run;
  int sync_run;
  int lof;
  int lof_seen;
  long hits;

  /* received frame being framed */
  uint8_t frame[FRAME_BYTES];
  uint8_t frame_sync[CGF_FRAME_WORDS];
  uint8_t frame_in_frame[CGF_FRAME_WORDS];
  int frame_len;
  int frame_mfas;
  int frame_slot;
  long frame_line;
  long words;

  /* block slots in rotation, each given again only when it has been free for long enough */
  long slot_given[3];
  long grants;

  /* bypass request, and what the frame in progress took if it began at a block start */
  int bypass;
  int frame_bypass;

  /* receive model feed */
  long rx_frames;
  rx_record record[KEEP_FRAMES];
  long order[KEEP_FRAMES];
  long order_head;
  long order_tail;
  long popped;
  uint8_t decoded[KEEP_BLOCKS][CGF_BLK_INFO_WORDS][CGF_WORD_BYTES];
  uint8_t decoded_uncorr[KEEP_BLOCKS][CGF_BLK_INFO_WORDS];
  int complete[KEEP_BLOCKS];

  /* client words as a terminal core would give them, and what became of each receive block */
  int client_on;
  client_queue client;
  long complete_block[KEEP_BLOCKS];
  cgf_regen_rx_info *rx_info;
  long rx_info_count;
  long rx_info_cap;

  /* transmit mode, announcement and a change request taken at a given block */
  int follow;
  int tx_mode;
  int prev_mode;
  long request_block;
  int request_mode;
  int request_lead;
  int pending;
  int pending_mode;
  int pending_dist;

  /* framer and encoder */
  int tx_started;
  int last_len;
  int last_mfas;
  int enc_hold;
  tx_gather gather;
  uint8_t info[CGF_BLK_INFO_WORDS][CGF_WORD_BYTES];
  uint8_t array[CGF_ARRAY_BITS];
  uint8_t stream_cur[CGF_STREAM_BITS];
  uint8_t stream_prev[CGF_STREAM_BITS];
  line_queue out;
  long sent;
  cgf_regen_block *status;
  long status_cap;
};

cgf_regen *cgf_regen_new(int reverting, int iterations) {
  cgf_regen *regen = (cgf_regen *)calloc(1, sizeof(*regen));
  int i;

  cgf_init();
  if (!regen) abort();
  regen->rx = cgf_rx_new(reverting, iterations);
  regen->lof_frames = 3;
  regen->state = HUNT;
  regen->fw = -1;
  regen->mfas_count = 0xff;
  for (i = 0; i < KEEP_FRAMES; i++) regen->record[i].serial = -1;
  for (i = 0; i < KEEP_BLOCKS; i++) regen->complete_block[i] = -1;
  regen->tx_mode = CGF_MODE_SFEC;
  regen->prev_mode = -1;
  regen->request_block = -1;
  return regen;
}

void cgf_regen_free(cgf_regen *regen) {
  if (!regen) return;
  cgf_rx_free(regen->rx);
  line_free(&regen->out);
  free(regen->client.data);
  free(regen->client.meta);
  free(regen->rx_info);
  free(regen->status);
  free(regen);
}

cgf_rx *cgf_regen_rx(cgf_regen *regen) { return regen->rx; }

void cgf_regen_follow(cgf_regen *regen, int on) { regen->follow = on != 0; }

void cgf_regen_lof_frames(cgf_regen *regen, int frames) { regen->lof_frames = frames; }

void cgf_regen_bypass(cgf_regen *regen, int on) { regen->bypass = on != 0; }

/* Modes kept through a datapath reset alone, given to a fresh regenerator */
void cgf_regen_hold(cgf_regen *regen, int tx_mode, int rx_mode, int rx_prev_mode) {
  regen->tx_mode = tx_mode;
  cgf_rx_hold(regen->rx, rx_mode, rx_prev_mode);
}

/* Receive mode and previous mode of the block in progress. A frame begun at a block start has already
   passed that block start in the design, even though the receive model takes the frame only when it ends. */
void cgf_regen_rx_modes(const cgf_regen *regen, int *mode, int *prev_mode) {
  long started = cgf_rx_started(regen->rx);
  cgf_rx_block status;

  if (regen->frame_len > 0 && (regen->frame_mfas & (CGF_BLK_FRAMES - 1)) == 0) {
    cgf_rx_next_start(regen->rx, regen->frame_sync[0], mode, prev_mode);
    return;
  }
  if (started == 0 || cgf_rx_block_status(regen->rx, started - 1, &status)) {
    cgf_rx_next_start(regen->rx, 0, mode, prev_mode);
    return;
  }
  *mode = status.mode;
  *prev_mode = status.prev_mode;
}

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

void cgf_regen_align_status(const cgf_regen *regen, cgf_regen_align *align) {
  align->in_frame = regen->state == SYNC;
  align->in_mf = regen->in_mf;
  align->shift = regen->shift;
  align->lof = regen->lof;
  align->lof_seen = regen->lof_seen;
  align->hits = regen->hits;
  align->frame_word = regen->fw;
  align->mfas = regen->mfas_count;
}

static void ensure_status(cgf_regen *regen, long block) {
  if (block < regen->status_cap) return;
  regen->status_cap = regen->status_cap ? 2 * regen->status_cap : 64;
  regen->status = (cgf_regen_block *)realloc(regen->status, regen->status_cap * sizeof(*regen->status));
  if (!regen->status) abort();
}

/* Transmit side */

/* FEC lanes of frame row brow of the block being sent, by the block's mode, the one before and the encoder */
static void fill_fec(cgf_regen *regen, uint8_t *frame, int fr, int brow, int between) {
  uint8_t *fec = frame_lane(frame, fr, CGF_INFO_LANES);
  int prev = regen->gather.prev_mode;
  int b;

  if (regen->tx_mode == CGF_MODE_RS && (brow >= CGF_PAR_LAG || prev != CGF_MODE_SFEC)) {
    cgf_rs_encode_frow(frame_lane(frame, fr, 0));
    return;
  }
  if (between) return;
  if (brow < CGF_PAR_LAG && prev != CGF_MODE_SFEC) return;
  if (brow < CGF_PAR_LAG) {
    long first = (long)(brow + CGF_BLK_FROWS - CGF_PAR_LAG) * CGF_STREAM_FROW_BITS;
    for (b = 0; b < CGF_STREAM_FROW_BITS; b++) put_bit(fec, b, regen->stream_prev[first + b]);
  } else {
    long first = (long)(brow - CGF_PAR_LAG) * CGF_STREAM_FROW_BITS;
    for (b = 0; b < CGF_STREAM_FROW_BITS; b++) put_bit(fec, b, regen->stream_cur[first + b]);
  }
}

/* Encode the gathered frames and queue their line words, a cut frame up to its cut */
static void send_gather(cgf_regen *regen) {
  tx_gather *g = &regen->gather;
  uint8_t frame[FRAME_BYTES];
  long q;
  int n;
  int s;
  int k;

  if (!g->open) return;
  g->open = 0;

  memset(regen->array, 0, sizeof(regen->array));
  for (q = 0; q < CGF_INFO_BITS; q++) {
    int r;
    int c;
    cgf_info_pos(q, &r, &c);
    regen->array[(long)r * CGF_COLS + c] = (uint8_t)get_bit(regen->info[q / 512], q % 512);
  }
  cgf_enc_array(regen->array);
  cgf_array_to_stream(regen->array, regen->stream_cur);

  for (n = 0; n < g->count; n++) {
    int fi = g->first + n;
    memset(frame, 0, sizeof(frame));
    for (s = 0; s < CGF_FRAME_INFO_WORDS; s++)
      for (k = 0; k < 4; k++) {
        int j = 4 * s + k;
        memcpy(frame_lane(frame, j / CGF_INFO_LANES, j % CGF_INFO_LANES),
               regen->info[fi * CGF_FRAME_INFO_WORDS + s] + k * CGF_LANE_BYTES, CGF_LANE_BYTES);
      }
    for (k = 0; k < CGF_FRAME_ROWS; k++) fill_fec(regen, frame, k, fi * CGF_FRAME_ROWS + k, g->between);
    cgf_scramble_frame(frame);
    for (s = 0; s < g->len[n]; s++) line_push(&regen->out, frame + s * CGF_WORD_BYTES, g->serial);
    regen->status[g->serial].words += g->len[n];
  }

  /* a block that was sent whole gives its parity stream to the next one */
  if (!g->between && g->first == 0 && g->count == CGF_BLK_FRAMES && g->len[CGF_BLK_FRAMES - 1] == CGF_FRAME_WORDS) {
    memcpy(regen->stream_prev, regen->stream_cur, sizeof(regen->stream_prev));
    regen->prev_mode = regen->tx_mode;
  } else {
    regen->prev_mode = -1;
  }
}

/* Block start: count down, switch, then take a request */
static void tx_block_start(cgf_regen *regen, long serial, int rx_mode) {
  if (regen->follow) {
    regen->tx_mode = rx_mode;
    return;
  }
  if (regen->pending && --regen->pending_dist == 0) {
    regen->tx_mode = regen->pending_mode;
    regen->pending = 0;
  }
  if (regen->request_block >= 0 && regen->request_block <= serial) {
    regen->pending = 1;
    regen->pending_mode = regen->request_mode;
    regen->pending_dist = regen->request_lead;
    regen->request_block = -1;
  }
}

/* One received frame on to the framer. The framer follows the receive frame and MFAS, so a frame after a
   cut one or with an unexpected MFAS is a transmit slip: the block in progress ends there and the encoder
   stays in reset up to the next block start after the slip. */
static void tx_frame(cgf_regen *regen, const rx_record *rec, uint8_t (*words)[CGF_WORD_BYTES], int decoded,
                     int rx_mode, int ais_words) {
  tx_gather *g = &regen->gather;
  int fi = rec->mfas & (CGF_BLK_FRAMES - 1);
  int slip = regen->tx_started &&
             (regen->last_len < CGF_FRAME_WORDS || rec->mfas != ((regen->last_mfas + 1) & 0xff));
  uint8_t *word0;

  if (slip) {
    send_gather(regen);
    regen->prev_mode = -1;
    regen->enc_hold = 1;
  }
  if (!g->open || fi == 0 || slip) {
    long serial = regen->sent;
    cgf_regen_block *st;

    send_gather(regen);
    ensure_status(regen, serial);
    st = &regen->status[serial];
    memset(st, 0, sizeof(*st));
    if (fi == 0) tx_block_start(regen, serial, rx_mode);
    g->open = 1;
    g->serial = serial;
    g->first = fi;
    g->count = 0;
    g->between = regen->enc_hold && (slip || fi != 0);
    if (regen->enc_hold && !g->between) {
      regen->enc_hold = 0;
      regen->prev_mode = -1;
    }
    g->prev_mode = regen->prev_mode;
    memset(regen->info, 0, sizeof(regen->info));
    st->decoded = decoded;
    st->tx_mode = regen->tx_mode;
    st->rx_mode = rx_mode;
    st->first_mfas = rec->mfas;
    st->between = g->between;
    regen->sent = serial + 1;
  }

  memcpy(regen->info[fi * CGF_FRAME_INFO_WORDS], words, (size_t)CGF_FRAME_INFO_WORDS * CGF_WORD_BYTES);
  word0 = regen->info[fi * CGF_FRAME_INFO_WORDS];
  memcpy(word0, fas_bytes, CGF_FAS_BYTES);
  word0[CGF_MFAS_BYTE] = (uint8_t)rec->mfas;
  if (!regen->follow) {
    if (regen->pending) word0[CGF_ANN_BYTE] = (uint8_t)(regen->pending_mode << 6 | regen->pending_dist);
    else word0[CGF_ANN_BYTE] = (uint8_t)(regen->tx_mode << 6 | CGF_ANN_NONE);
  }
  if (g->count == 0) regen->status[g->serial].announce = word0[CGF_ANN_BYTE];
  regen->status[g->serial].ais_words += ais_words;
  g->mfas[g->count] = rec->mfas;
  g->len[g->count] = rec->len;
  g->count++;

  regen->tx_started = 1;
  regen->last_len = rec->len;
  regen->last_mfas = rec->mfas;
  if (fi == CGF_BLK_FRAMES - 1 && rec->len == CGF_FRAME_WORDS) send_gather(regen);
}

/* Receive side */

static rx_record *record_of(cgf_regen *regen, long serial) {
  rx_record *rec = &regen->record[serial % KEEP_FRAMES];
  return rec->serial == serial ? rec : NULL;
}

/* Block b is decoded when its frame rows up to the one with its last input word came in sync. A
   super-FEC block also needs a slot from its block start, while RS frame rows never use one. */
static int block_complete(cgf_regen *regen, long block, int mode) {
  rx_record *first = record_of(regen, block * CGF_BLK_FRAMES);
  int fr;

  if (mode != CGF_MODE_RS && (!first || first->start_slot == NO_SLOT)) return 0;
  for (fr = 0; fr <= LAST_INPUT_FROW; fr++) {
    long serial = block * CGF_BLK_FRAMES + fr / CGF_FRAME_ROWS;
    rx_record *rec = record_of(regen, serial);
    if (!rec || !rec->frow_sync[fr % CGF_FRAME_ROWS]) return 0;
  }
  return 1;
}

/* The words of a received frame as the terminal build gives them on m_axis. A word out of sync is
   passed as received and flagged, and the out-of-frame flag follows the aligner at the word's first lane. */
static void queue_client(cgf_regen *regen, const rx_record *rec, int keep, int fi, int mode) {
  int i;

  for (i = 0; i < CGF_FRAME_INFO_WORDS; i++) {
    int n = fi * CGF_FRAME_INFO_WORDS + i;
    const uint8_t *decoded = regen->decoded[keep][n];
    uint8_t word[CGF_WORD_BYTES];
    cgf_regen_client_word meta;
    int uncorr = 1;
    int k;

    if (info_lane_word(4 * i) >= rec->len) break;
    memcpy(word, rec->raw[i], CGF_WORD_BYTES);
    if (rec->word_sync[i] && mode == CGF_MODE_RS) {
      uncorr = regen->decoded_uncorr[keep][n];
      for (k = 0; k < 4; k++) {
        int fr = (4 * i + k) / CGF_INFO_LANES;
        if (rec->frow_sync[fr]) memcpy(word + k * CGF_LANE_BYTES, decoded + k * CGF_LANE_BYTES, CGF_LANE_BYTES);
        else uncorr = 1;
      }
    } else if (rec->word_sync[i] && regen->complete[keep]) {
      memcpy(word, decoded, CGF_WORD_BYTES);
      uncorr = regen->decoded_uncorr[keep][n];
    }
    meta.flags = (i == 0) | uncorr << 1 | !rec->word_in_frame[i] << 2 | !rec->word_sync[i] << 3;
    meta.index = n;
    meta.block = rec->serial / CGF_BLK_FRAMES;
    meta.line = rec->line + info_lane_word(4 * i);
    meta.fixed = 0;
    for (k = 0; k < CGF_WORD_BYTES; k++) meta.fixed += __builtin_popcount((unsigned)(word[k] ^ rec->raw[i][k]));
    client_push(&regen->client, word, &meta);
  }
}

/* What the receive side did with a block, kept for every block once its words are out */
static void note_block(cgf_regen *regen, long block, int complete) {
  rx_record *first = record_of(regen, block * CGF_BLK_FRAMES);
  cgf_regen_rx_info *info;
  cgf_rx_block status;
  cgf_dec_result res;

  if (block >= regen->rx_info_cap) {
    long cap = regen->rx_info_cap ? 2 * regen->rx_info_cap : 64;
    while (cap <= block) cap *= 2;
    regen->rx_info = (cgf_regen_rx_info *)realloc(regen->rx_info, cap * sizeof(*regen->rx_info));
    if (!regen->rx_info) abort();
    memset(regen->rx_info + regen->rx_info_cap, 0, (cap - regen->rx_info_cap) * sizeof(*regen->rx_info));
    regen->rx_info_cap = cap;
  }
  info = &regen->rx_info[block];
  if (cgf_rx_block_status(regen->rx, block, &status) || cgf_rx_block_result(regen->rx, block, &res)) abort();
  info->first_mfas = first ? first->mfas : -1;
  info->slot = first ? first->start_slot : NO_SLOT;
  info->mode = status.mode;
  info->bypass = status.bypass;
  info->rs_corrected = status.rs_corrected;
  info->corrected_words = 0;
  info->decoded = complete && status.mode != CGF_MODE_RS;
  info->uncorr = res.uncorr;
  info->ones = res.ones;
  info->zeros = res.zeros;
  regen->rx_info_count = block + 1;
}

/* Frames whose receive block has left the receive model go on to the framer in order */
static void drain(cgf_regen *regen) {
  uint8_t word[CGF_WORD_BYTES];
  uint8_t words[CGF_FRAME_INFO_WORDS][CGF_WORD_BYTES];
  int sof;
  int uncorr;

  while (cgf_rx_pop(regen->rx, word, &sof, &uncorr)) {
    long block = regen->popped / CGF_BLK_INFO_WORDS;
    int n = (int)(regen->popped % CGF_BLK_INFO_WORDS);
    int keep = (int)(block % KEEP_BLOCKS);
    memcpy(regen->decoded[keep][n], word, CGF_WORD_BYTES);
    regen->decoded_uncorr[keep][n] = (uint8_t)(uncorr != 0);
    regen->popped++;
    if (n == CGF_BLK_INFO_WORDS - 1) {
      cgf_rx_block status;
      if (cgf_rx_block_status(regen->rx, block, &status)) abort();
      regen->complete[keep] = block_complete(regen, block, status.mode);
      regen->complete_block[keep] = block;
      note_block(regen, block, regen->complete[keep]);
    }
  }

  while (regen->order_head < regen->order_tail) {
    long serial = regen->order[regen->order_head % KEEP_FRAMES];
    long block = serial / CGF_BLK_FRAMES;
    int keep = (int)(block % KEEP_BLOCKS);
    int fi = (int)(serial % CGF_BLK_FRAMES);
    rx_record *rec = record_of(regen, serial);
    cgf_rx_block rx_status;
    int ais = 0;
    int i;

    if (regen->complete_block[keep] != block) break;
    if (!rec) abort();
    if (cgf_rx_block_status(regen->rx, block, &rx_status)) abort();
    for (i = 0; i < CGF_FRAME_INFO_WORDS; i++) {
      const uint8_t *decoded = regen->decoded[keep][fi * CGF_FRAME_INFO_WORDS + i];
      if (rec->word_sync[i] && rx_status.mode == CGF_MODE_RS) {
        /* RS corrections apply per frame row, to the rows that arrived whole in sync */
        int k;
        for (k = 0; k < 4; k++) {
          int fr = (4 * i + k) / CGF_INFO_LANES;
          const uint8_t *lane = rec->frow_sync[fr] ? decoded : rec->raw[i];
          memcpy(words[i] + k * CGF_LANE_BYTES, lane + k * CGF_LANE_BYTES, CGF_LANE_BYTES);
        }
        continue;
      }
      if (rec->word_sync[i]) {
        memcpy(words[i], regen->complete[keep] ? decoded : rec->raw[i], CGF_WORD_BYTES);
        continue;
      }
      /* ODU-AIS. A transmitter that follows sends its byte 13 as 0xFF too, a reserved mode that never
         wins a vote, because a dead input can descramble to an announcement (all zeros read 0x1F). */
      memset(words[i], 0xff, CGF_WORD_BYTES);
      ais++;
    }
    for (i = 0; i < CGF_FRAME_INFO_WORDS; i++)
      if (rec->word_sync[i] && memcmp(words[i], rec->raw[i], CGF_WORD_BYTES))
        regen->rx_info[block].corrected_words++;
    if (regen->client_on) queue_client(regen, rec, keep, fi, rx_status.mode);
    tx_frame(regen, rec, words, regen->complete[keep], rx_status.mode, ais);
    for (i = 0; i < CGF_FRAME_ROWS && rx_status.mode == CGF_MODE_RS; i++) {
      int skipped = cgf_rx_row_skipped(regen->rx, block, fi * CGF_FRAME_ROWS + i);
      if (!rec->frow_sync[i] || skipped < 0) continue;
      regen->status[regen->gather.serial].rs_held_rows++;
      regen->status[regen->gather.serial].rs_held_symbols += skipped;
    }
    regen->order_head++;
  }
}

/* A received frame, whole or cut by a slip, into the receive model and the framer's queue. The receive
   model counts frames on its own, so filler frames keep its blocks on the received MFAS. */
static void finish_frame(cgf_regen *regen) {
  uint8_t plain[FRAME_BYTES];
  uint8_t filler[CGF_WORD_BYTES];
  long serial;
  rx_record *rec;
  int len = regen->frame_len;
  int s;
  int k;
  int fr;

  regen->frame_len = 0;
  if (len == 0) return;
  if (len < CGF_FRAME_WORDS) {
    memset(regen->frame + (long)len * CGF_WORD_BYTES, 0, (size_t)(CGF_FRAME_WORDS - len) * CGF_WORD_BYTES);
    memset(regen->frame_sync + len, 0, CGF_FRAME_WORDS - len);
    memset(regen->frame_in_frame + len, 0, CGF_FRAME_WORDS - len);
  }

  memset(filler, 0, sizeof(filler));
  while (regen->rx_frames % CGF_BLK_FRAMES != (regen->frame_mfas & (CGF_BLK_FRAMES - 1))) {
    filler[CGF_ANN_BYTE] = (uint8_t)(ANN_RESERVED ^ ann_key());
    if (regen->rx_frames % CGF_BLK_FRAMES == 0) cgf_rx_start_sync(regen->rx, 0);
    for (s = 0; s < CGF_FRAME_WORDS; s++) cgf_rx_push(regen->rx, filler);
    regen->rx_frames++;
  }
  serial = regen->rx_frames++;
  if (regen->order_tail - regen->order_head >= KEEP_FRAMES) abort();
  rec = &regen->record[serial % KEEP_FRAMES];
  rec->serial = serial;
  rec->mfas = regen->frame_mfas;
  rec->len = len;
  rec->start_slot = regen->frame_slot;
  rec->line = regen->frame_line;

  /* the aligner completes a word left open by a slip with its missing lanes zero */
  memcpy(plain, regen->frame, FRAME_BYTES);
  cgf_scramble_frame(plain);
  memset(plain + (long)len * CGF_WORD_BYTES, 0, (size_t)(CGF_FRAME_WORDS - len) * CGF_WORD_BYTES);
  for (s = 0; s < CGF_FRAME_INFO_WORDS; s++) {
    int sync = 1;
    for (k = 0; k < 4; k++) {
      int j = 4 * s + k;
      memcpy(rec->raw[s] + k * CGF_LANE_BYTES, frame_lane(plain, j / CGF_INFO_LANES, j % CGF_INFO_LANES),
             CGF_LANE_BYTES);
      sync &= regen->frame_sync[info_lane_word(j)];
    }
    rec->word_sync[s] = (uint8_t)sync;
    rec->word_in_frame[s] = regen->frame_in_frame[info_lane_word(4 * s)];
  }
  for (fr = 0; fr < CGF_FRAME_ROWS; fr++) {
    int first = fr * CGF_ROW_LANES / 4;
    int last = (fr * CGF_ROW_LANES + CGF_ROW_LANES - 1) / 4;
    int sync = 1;
    for (k = first; k <= last; k++) sync &= regen->frame_sync[k];
    rec->frow_sync[fr] = (uint8_t)sync;
  }
  regen->order[regen->order_tail % KEEP_FRAMES] = serial;
  regen->order_tail++;

  /* the receiver votes only on frames that arrived in frame and in multiframe */
  if (!regen->frame_sync[0]) regen->frame[CGF_ANN_BYTE] = (uint8_t)(ANN_RESERVED ^ ann_key());
  /* Filler blocks have no block start in the design, so the receive model is given the bypass only
     here, and a filler block keeps that of the last real block start. */
  if (serial % CGF_BLK_FRAMES == 0) {
    cgf_rx_bypass(regen->rx, regen->frame_bypass);
    cgf_rx_start_sync(regen->rx, regen->frame_sync[0]);
  }
  for (s = 0; s < CGF_FRAME_WORDS; s++) cgf_rx_push(regen->rx, regen->frame + (long)s * CGF_WORD_BYTES);
  drain(regen);
}

/* Slot of a block start at the current line word. The next slot in the rotation is given only once
   CGF_SLOT_FREE_WORDS line words have come since it was last given, and a refusal leaves the rotation
   where it is. Every slot is free after a reset. */
static int slot_start(cgf_regen *regen) {
  int slot = (int)(regen->grants % 3);
  if (regen->grants >= 3 && regen->words - regen->slot_given[slot] < CGF_SLOT_FREE_WORDS) return NO_SLOT;
  regen->slot_given[slot] = regen->words;
  regen->grants++;
  return slot;
}

/* Aligned word at frame word fw of a frame with the given MFAS */
static void take_word(cgf_regen *regen, const uint8_t *aligned, int sync, int in_frame, int fw, int mfas) {
  if (fw == 0) {
    finish_frame(regen);
    regen->frame_mfas = mfas;
    regen->frame_line = regen->words;
    regen->frame_slot = (mfas & (CGF_BLK_FRAMES - 1)) == 0 ? slot_start(regen) : NO_SLOT;
    regen->frame_bypass = regen->bypass;
  }
  memcpy(regen->frame + (long)fw * CGF_WORD_BYTES, aligned, CGF_WORD_BYTES);
  regen->frame_sync[fw] = (uint8_t)(sync != 0);
  regen->frame_in_frame[fw] = (uint8_t)(in_frame != 0);
  regen->frame_len = fw + 1;
  regen->words++;
  if (fw == CGF_FRAME_WORDS - 1) finish_frame(regen);
}

void cgf_regen_push(cgf_regen *regen, const uint8_t *line_word, int sync) {
  long words = regen->words;
  take_word(regen, line_word, sync, sync, (int)(words % CGF_FRAME_WORDS), (int)((words / CGF_FRAME_WORDS) & 0xff));
}

/* Aligner */

/* Word at shift o: the frame starts o bits before the first bit of the current word */
static void shifted(const uint8_t *prev, const uint8_t *cur, int shift, uint8_t *out) {
  int k;
  if (shift == 0) {
    memcpy(out, cur, CGF_WORD_BYTES);
    return;
  }
  for (k = 0; k < CGF_WORD_BYTES; k++) {
    int at = 512 - shift + 8 * k;
    int byte = at >> 3;
    int bit = at & 7;
    unsigned hi = byte < CGF_WORD_BYTES ? prev[byte] : cur[byte - CGF_WORD_BYTES];
    unsigned lo = byte + 1 < CGF_WORD_BYTES ? prev[byte + 1] : cur[byte + 1 - CGF_WORD_BYTES];
    out[k] = (uint8_t)(bit ? (hi << bit | lo >> (8 - bit)) : hi);
  }
}

static int fas_wrong(const uint8_t *word) {
  int wrong = 0;
  int k;
  for (k = 0; k < CGF_FAS_BYTES; k++) wrong += __builtin_popcount((unsigned)(word[k] ^ fas_bytes[k]));
  return wrong;
}

/* Lowest shift with an exact FAS, -1 for none. The first word after reset has no previous word. */
static int hunt(const cgf_regen *regen, const uint8_t *cur) {
  uint8_t bits[1024];
  int shift;
  int n;

  for (n = 0; n < 512; n++) {
    bits[n] = (uint8_t)(regen->raw_words > 0 ? get_bit(regen->prev_raw, n) : 0);
    bits[512 + n] = (uint8_t)get_bit(cur, n);
  }
  for (shift = 0; shift < (regen->raw_words > 0 ? 512 : 1); shift++) {
    const uint8_t *at = bits + 512 - shift;
    for (n = 0; n < 8 * CGF_FAS_BYTES; n++)
      if (at[n] != ((fas_bytes[n >> 3] >> (7 - (n & 7))) & 1)) break;
    if (n == 8 * CGF_FAS_BYTES) return shift;
  }
  return -1;
}

int cgf_regen_push_raw(cgf_regen *regen, const uint8_t *line_word) {
  uint8_t aligned[CGF_WORD_BYTES];
  int frame_start;
  int sync;

  /* frame state, on the state the word arrives in */
  if (regen->state == HUNT) {
    int shift = hunt(regen, line_word);
    if (shift >= 0) {
      regen->shift = shift;
      regen->fw = 0;
      regen->state = PRESYNC;
      regen->hits++;
    } else {
      regen->fw = (regen->fw + 1) % CGF_FRAME_WORDS;
    }
    frame_start = regen->fw == 0;
    shifted(regen->prev_raw, line_word, regen->shift, aligned);
  } else {
    regen->fw = (regen->fw + 1) % CGF_FRAME_WORDS;
    frame_start = regen->fw == 0;
    shifted(regen->prev_raw, line_word, regen->shift, aligned);
    if (frame_start && regen->state == PRESYNC) {
      regen->state = fas_wrong(aligned) == 0 ? SYNC : HUNT;
      regen->fas_errored = 0;
    } else if (frame_start) {
      if (fas_wrong(aligned) > FAS_TOL) regen->fas_errored++;
      else regen->fas_errored = 0;
      if (regen->fas_errored == OOF_ERRORED) regen->state = HUNT;
    }
  }

  /* multiframe and loss of frame, at every frame word 0 */
  if (frame_start) {
    uint8_t mfas = (uint8_t)(aligned[CGF_MFAS_BYTE] ^ 0xff);
    regen->mfas_count++;
    if (regen->state != SYNC) {
      regen->in_mf = 0;
      regen->mf_mismatch = 0;
      regen->mfas_read = 0;
    } else if (regen->in_mf) {
      regen->mf_mismatch = mfas == regen->mfas_count ? 0 : regen->mf_mismatch + 1;
      /* the frame of the fifth mismatch is already out of multiframe, so it takes the received count */
      if (regen->mf_mismatch == OOF_ERRORED) {
        regen->in_mf = 0;
        regen->mf_mismatch = 0;
        regen->mfas_count = mfas;
      }
    } else {
      if (regen->mfas_read && mfas == (uint8_t)(regen->mfas_prev + 1)) regen->in_mf = 1;
      regen->mfas_count = mfas;
    }
    if (regen->state == SYNC) {
      regen->mfas_prev = mfas;
      regen->mfas_read = 1;
      regen->sync_run++;
      regen->oof_run = 0;
    } else {
      regen->oof_run++;
      regen->sync_run = 0;
    }
    if (regen->oof_run == regen->lof_frames) regen->lof = 1;
    if (regen->sync_run == regen->lof_frames) regen->lof = 0;
    regen->lof_seen |= regen->lof;
  }

  memcpy(regen->prev_raw, line_word, CGF_WORD_BYTES);
  regen->raw_words++;
  sync = regen->state == SYNC && regen->in_mf;
  take_word(regen, aligned, sync, regen->state == SYNC, regen->fw, regen->mfas_count);
  return sync;
}

int cgf_regen_pop(cgf_regen *regen, uint8_t *line_word) { return line_pop(&regen->out, line_word, NULL); }

void cgf_regen_client_on(cgf_regen *regen) { regen->client_on = 1; }

int cgf_regen_client_pop(cgf_regen *regen, uint8_t *info_word, int *flags) {
  cgf_regen_client_word meta;
  if (!client_pop(&regen->client, info_word, &meta)) return 0;
  *flags = meta.flags;
  return 1;
}

int cgf_regen_client_pop_word(cgf_regen *regen, uint8_t *info_word, cgf_regen_client_word *word) {
  return client_pop(&regen->client, info_word, word);
}

int cgf_regen_rx_block_info(const cgf_regen *regen, long block, cgf_regen_rx_info *info) {
  if (block < 0 || block >= regen->rx_info_count) return -1;
  *info = regen->rx_info[block];
  return 0;
}

int cgf_regen_pop_block(cgf_regen *regen, uint8_t *line_word, long *block) {
  return line_pop(&regen->out, line_word, block);
}

/* Transmitted stream check: every whole super-FEC block a codeword, every RS codeword clean, FEC lanes zero
   where no parity is due, and no slip that the framing of the stream does not show */

struct cgf_regen_check {
  uint8_t frame[FRAME_BYTES];
  int len;
  int mode;
  int started;
  int last_len;
  int last_mfas;
  int hold;

  /* blocks, the current one in k and the one before in k ^ 1 */
  int open;
  int k;
  int first;
  int between;
  int prev_mode;
  int last_mode;
  int last_whole;
  int mode_of[2];
  uint8_t info[2][CGF_BLK_INFO_WORDS][CGF_WORD_BYTES];
  uint8_t stream[2][CGF_STREAM_BITS];
  uint8_t announce[CGF_BLK_FRAMES];
  int whole;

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
  check->prev_mode = -1;
  check->last_mode = -1;
  return check;
}

void cgf_regen_check_free(cgf_regen_check *check) {
  if (!check) return;
  cgf_dec_free(check->dec);
  line_free(&check->out);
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

/* Vote of a far-end receiver on a whole block of the stream */
static void check_vote(cgf_regen_check *check) {
  int best = 0;
  int byte = 0;
  int i;
  int j;

  for (i = 0; i < CGF_BLK_FRAMES; i++) {
    int count = 0;
    int value = check->announce[i];
    if (value >> 6 > CGF_MODE_RS || (value & CGF_ANN_NONE) == 0) continue;
    for (j = 0; j < CGF_BLK_FRAMES; j++) count += check->announce[j] == value;
    if (count > best) {
      best = count;
      byte = value;
    }
  }
  if (best < CGF_VOTE_MIN) return;
  check->counts.votes++;
  if (byte >> 6 == CGF_MODE_RS) check->counts.votes_rs++;
}

/* A transmitted frame, whole or cut at len words */
static void check_frame(cgf_regen_check *check, int len, int mode) {
  uint8_t *frame = check->frame;
  int mfas;
  int fi;
  int slip;
  int fr;
  int s;
  int b;

  if (len < CGF_FRAME_WORDS) memset(frame + (long)len * CGF_WORD_BYTES, 0, (size_t)(CGF_FRAME_WORDS - len) * CGF_WORD_BYTES);
  cgf_scramble_frame(frame);
  mfas = frame[CGF_MFAS_BYTE];
  fi = mfas & (CGF_BLK_FRAMES - 1);
  slip = check->started && (check->last_len < CGF_FRAME_WORDS || mfas != ((check->last_mfas + 1) & 0xff));
  check->counts.frames++;
  if (len < CGF_FRAME_WORDS) check->counts.cut_frames++;

  if (slip) {
    check->counts.slips++;
    check->open = 0;
    check->hold = 1;
    check->last_whole = 0;
  }
  if (!check->open || fi == 0 || slip) {
    check->k ^= 1;
    check->open = 1;
    check->first = fi;
    check->whole = 1;
    check->between = check->hold && (slip || fi != 0);
    if (check->hold && !check->between) check->hold = 0;
    check->prev_mode = !check->between && check->last_whole ? check->last_mode : -1;
    check->mode_of[check->k] = mode;
    memset(check->stream[check->k], 0, CGF_STREAM_BITS);
    memset(check->announce, 0, sizeof(check->announce));
  }
  if (len < CGF_FRAME_WORDS) check->whole = 0;
  check->announce[fi] = frame[CGF_ANN_BYTE];

  for (fr = 0; fr < CGF_FRAME_ROWS; fr++) {
    int brow = fi * CGF_FRAME_ROWS + fr;
    uint8_t *fec = frame_lane(frame, fr, CGF_INFO_LANES);
    int rs = check->mode_of[check->k] == CGF_MODE_RS;
    int owner = -1;
    long first = 0;

    if ((fr + 1) * CGF_ROW_LANES > 4 * len) break;
    if (rs && (brow >= CGF_PAR_LAG || check->prev_mode != CGF_MODE_SFEC)) {
      uint8_t frow[CGF_FROW_BYTES];
      int corrected[CGF_RS_WAYS];
      int uncorr[CGF_RS_WAYS];
      int way;
      memcpy(frow, frame_lane(frame, fr, 0), CGF_FROW_BYTES);
      cgf_rs_decode_frow(frow, corrected, uncorr);
      check->counts.rs_rows++;
      for (way = 0; way < CGF_RS_WAYS; way++) check->counts.rs_bad += uncorr[way] || corrected[way];
      continue;
    }
    if (!check->between && !rs && brow >= CGF_PAR_LAG) {
      owner = check->k;
      first = (long)(brow - CGF_PAR_LAG) * CGF_STREAM_FROW_BITS;
    } else if (!check->between && brow < CGF_PAR_LAG && check->prev_mode == CGF_MODE_SFEC) {
      owner = check->k ^ 1;
      first = (long)(brow + CGF_BLK_FROWS - CGF_PAR_LAG) * CGF_STREAM_FROW_BITS;
    }
    if (owner >= 0) {
      for (b = 0; b < CGF_STREAM_FROW_BITS; b++) check->stream[owner][first + b] = (uint8_t)get_bit(fec, b);
    } else {
      int zero = 1;
      for (b = 0; b < CGF_FEC_LANES * CGF_LANE_BYTES; b++) zero &= fec[b] == 0;
      check->counts.zero_rows++;
      check->counts.zero_bad += !zero;
    }
  }

  /* ODU-AIS in info word 0 reads as ones everywhere except FAS, MFAS and the announcement */
  {
    int ais = 1;
    for (b = CGF_MFAS_BYTE + 1; b < CGF_WORD_BYTES; b++)
      if (b != CGF_ANN_BYTE) ais &= frame[b] == 0xff;
    if (ais) {
      check->counts.ais_frames++;
      check->counts.ais_ann_bad += frame[CGF_ANN_BYTE] != ANN_RESERVED;
    }
  }

  for (s = 0; s < CGF_FRAME_INFO_WORDS; s++) {
    uint8_t *word = check->info[check->k][fi * CGF_FRAME_INFO_WORDS + s];
    for (b = 0; b < 4; b++) {
      int j = 4 * s + b;
      memcpy(word + b * CGF_LANE_BYTES, frame_lane(frame, j / CGF_INFO_LANES, j % CGF_INFO_LANES),
             CGF_LANE_BYTES);
    }
    if (len == CGF_FRAME_WORDS) line_push(&check->out, word, mfas);
  }

  /* the previous block's parity stream is complete with frame row 17 */
  if (fi == CGF_PAR_LAG / CGF_FRAME_ROWS && len == CGF_FRAME_WORDS && check->prev_mode == CGF_MODE_SFEC &&
      !check->between)
    check_sfec_block(check, check->k ^ 1);

  if (fi == CGF_BLK_FRAMES - 1) {
    int whole = check->whole && check->first == 0 && !check->between;
    if (check->whole && check->first == 0) check_vote(check);
    check->last_whole = whole;
    check->last_mode = check->mode_of[check->k];
    check->open = 0;
  }
  check->started = 1;
  check->last_len = len;
  check->last_mfas = mfas;
}

void cgf_regen_check_push(cgf_regen_check *check, const uint8_t *line_word, int mode) {
  int fas = memcmp(line_word, fas_bytes, CGF_FAS_BYTES) == 0;

  if (fas && check->len > 0) {
    check_frame(check, check->len, check->mode);
    check->len = 0;
  }
  if (check->len == 0) {
    if (!fas) check->counts.frames_bad++;
    check->mode = mode != 0;
  }
  memcpy(check->frame + (long)check->len * CGF_WORD_BYTES, line_word, CGF_WORD_BYTES);
  check->len++;
  if (check->len == CGF_FRAME_WORDS) {
    check_frame(check, check->len, check->mode);
    check->len = 0;
  }
}

/* Descrambled info words of the whole frames of the checked stream, a frame at a time */
int cgf_regen_check_pop(cgf_regen_check *check, uint8_t *info_word) { return line_pop(&check->out, info_word, NULL); }

int cgf_regen_check_pop_mfas(cgf_regen_check *check, uint8_t *info_word, int *mfas) {
  long tag;
  if (!line_pop(&check->out, info_word, &tag)) return 0;
  *mfas = (int)tag;
  return 1;
}
