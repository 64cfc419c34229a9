/* Self-test of the model's regenerator path */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cgf_model.h"

#define BLOCK_WORDS (CGF_BLK_FRAMES * CGF_FRAME_WORDS)

static int failures;

#define CHECK(cond, ...)                        \
  do {                                          \
    if (!(cond)) {                              \
      failures++;                               \
      if (failures < 20) {                      \
        printf("  check failed: " __VA_ARGS__); \
        printf("\n");                           \
      }                                         \
    }                                           \
  } while (0)

static uint64_t splitmix(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

typedef struct {
  cgf_tx *far;
  cgf_chan *chan;
  uint64_t payload;
  long slots;
  uint8_t (*sent)[CGF_WORD_BYTES];
  uint8_t (*clean)[CGF_WORD_BYTES];
  long lines;
  long capacity;
} far_end;

static void far_new(far_end *fe, uint64_t seed, long blocks) {
  memset(fe, 0, sizeof(*fe));
  fe->far = cgf_tx_new();
  fe->chan = cgf_chan_new(seed, 0.0);
  fe->payload = seed * 77;
  fe->capacity = blocks * BLOCK_WORDS;
  fe->sent = calloc(blocks * CGF_BLK_INFO_WORDS, CGF_WORD_BYTES);
  fe->clean = calloc(fe->capacity, CGF_WORD_BYTES);
  if (!fe->sent || !fe->clean) abort();
}

static void far_free(far_end *fe) {
  cgf_tx_free(fe->far);
  cgf_chan_free(fe->chan);
  free(fe->sent);
  free(fe->clean);
}

/* Next line word after the channel, with the clean word and the sent info words kept */
static void far_line(far_end *fe, uint8_t *line) {
  while (!cgf_tx_pop(fe->far, line)) {
    uint8_t word[CGF_WORD_BYTES];
    int k;
    for (k = 0; k < CGF_WORD_BYTES; k += 8) {
      uint64_t v = splitmix(&fe->payload);
      memcpy(word + k, &v, 8);
    }
    cgf_tx_push(fe->far, word, fe->slots % CGF_FRAME_INFO_WORDS == 0);
    if (fe->slots % CGF_FRAME_INFO_WORDS == 0) {
      word[CGF_ANN_BYTE] = (uint8_t)cgf_tx_announce(fe->far);
      memcpy(word, "\xf6\xf6\xf6\x28\x28\x28", CGF_FAS_BYTES);
      word[CGF_MFAS_BYTE] = (uint8_t)(fe->slots / CGF_FRAME_INFO_WORDS);
    }
    if (fe->slots < fe->capacity / BLOCK_WORDS * CGF_BLK_INFO_WORDS) memcpy(fe->sent[fe->slots], word, CGF_WORD_BYTES);
    fe->slots++;
  }
  if (fe->lines < fe->capacity) memcpy(fe->clean[fe->lines], line, CGF_WORD_BYTES);
  fe->lines++;
  cgf_chan_apply(fe->chan, line);
}

/* One run: far end through the channel into the regenerator, its output checked and compared. Errors
   start at block first_check, so that every block compared decodes to the far end's words. A mode of -1
   asks for no change, and a change asked for at the start switches at block 32. */
static void run(const char *name, int far_mode, int tx_mode, int follow, long blocks, double ber, long first_check,
                int expect_equal) {
  far_end fe;
  cgf_regen *regen = cgf_regen_new(CGF_RVT_ON, 7);
  cgf_regen_check *check = cgf_regen_check_new();
  cgf_regen_check_counts counts;
  uint8_t line[CGF_WORD_BYTES];
  uint8_t word[CGF_WORD_BYTES];
  long in;
  long out = 0;
  long info = 0;
  long differ = 0;
  long info_differ = 0;

  far_new(&fe, 11, blocks);
  cgf_regen_follow(regen, follow);
  if (far_mode >= 0) CHECK(cgf_tx_request(fe.far, far_mode, CGF_LEAD_MIN) == 0, "%s far end refused", name);
  if (tx_mode >= 0) CHECK(cgf_regen_tx_request(regen, 0, tx_mode, CGF_LEAD_MIN) == 0, "%s request refused", name);

  for (in = 0; in < blocks * BLOCK_WORDS; in++) {
    if (in == first_check * BLOCK_WORDS) cgf_chan_set_pattern(fe.chan, 1, 11, ber);
    far_line(&fe, line);
    cgf_regen_push(regen, line, 1);
    while (cgf_regen_pop(regen, line)) {
      cgf_regen_block status;
      long block = out / BLOCK_WORDS;
      CHECK(cgf_regen_block_status(regen, block, &status) == 0, "%s block %ld has no status", name, block);
      if (expect_equal && block >= first_check && memcmp(line, fe.clean[out], CGF_WORD_BYTES)) differ++;
      cgf_regen_check_push(check, line, status.tx_mode);
      out++;
    }
    while (cgf_regen_check_pop(check, word)) {
      long block = info / CGF_BLK_INFO_WORDS;
      if (block >= first_check) {
        uint8_t want[CGF_WORD_BYTES];
        memcpy(want, fe.sent[info], CGF_WORD_BYTES);
        if (info % CGF_FRAME_INFO_WORDS == 0 && !follow) want[CGF_ANN_BYTE] = word[CGF_ANN_BYTE];
        if (memcmp(want, word, CGF_WORD_BYTES)) {
          int b = 0;
          while (want[b] == word[b]) b++;
          if (info_differ < 3) printf("  info word %ld differs at byte %d\n", info, b);
          info_differ++;
        }
      }
      info++;
    }
  }

  cgf_regen_check_counts_get(check, &counts);
  printf("%s: %ld line words out, %ld differ from the far end, %ld info words, %ld differ; super-FEC blocks %ld "
         "(%ld bad), RS rows %ld (%ld bad codewords), zero FEC rows %ld (%ld bad)\n",
         name, out, differ, info, info_differ, counts.sfec_blocks, counts.sfec_bad, counts.rs_rows, counts.rs_bad,
         counts.zero_rows, counts.zero_bad);
  CHECK(out >= (blocks - 1) * BLOCK_WORDS, "%s only %ld line words out", name, out);
  CHECK(differ == 0 && info_differ == 0, "%s output differs from the far end", name);
  CHECK(counts.sfec_bad == 0 && counts.rs_bad == 0 && counts.zero_bad == 0 && counts.reserved_bad == 0,
        "%s transmitted stream does not decode clean", name);
  CHECK(counts.sfec_blocks + counts.rs_rows > 0, "%s nothing checked", name);

  cgf_regen_check_free(check);
  cgf_regen_free(regen);
  far_free(&fe);
}

/* Raw line through the model's aligner. Events, at far-end line words: drop frames of the far end (an MFAS
   jump), insert bits into the line (a new bit position), or send all ones for a span of frames. Every whole
   frame from frame first_check on must carry the far end's info words. */
typedef struct {
  long drop_at;
  int drop_frames;
  long bits_at;
  int bits;
  int offset;
  long ones_first;
  long ones_last;
  int follow;
} raw_events;

static void run_raw(const char *name, const raw_events *ev, long blocks, double ber, long first_ber,
                    long first_check, int min_slips, int expect_lof) {
  far_end fe;
  cgf_regen *regen = cgf_regen_new(CGF_RVT_ON, 7);
  cgf_regen_check *check = cgf_regen_check_new();
  cgf_regen_check_counts counts;
  cgf_regen_align align;
  uint8_t line[CGF_WORD_BYTES];
  uint8_t word[CGF_WORD_BYTES];
  long in;
  long out = 0;
  long compared = 0;
  long info_differ = 0;
  long block = -1;
  int mode = 0;
  int slot = 0;
  int last_mfas = -1;

  far_new(&fe, 13, blocks + 2);
  cgf_regen_follow(regen, ev->follow);
  if (ev->offset) cgf_chan_offset(fe.chan, ev->offset);
  for (in = 0; in < blocks * BLOCK_WORDS; in++) {
    if (in == first_ber * BLOCK_WORDS) cgf_chan_set_pattern(fe.chan, 1, 13, ber);
    if (in == ev->bits_at) cgf_chan_offset(fe.chan, ev->bits);
    if (in == ev->drop_at) {
      long k;
      for (k = 0; k < (long)ev->drop_frames * CGF_FRAME_WORDS; k++) far_line(&fe, line);
    }
    far_line(&fe, line);
    if (in >= ev->ones_first && in <= ev->ones_last) memset(line, 0xff, CGF_WORD_BYTES);
    cgf_regen_push_raw(regen, line);
    while (cgf_regen_pop_block(regen, line, &block)) {
      cgf_regen_block status;
      CHECK(cgf_regen_block_status(regen, block, &status) == 0, "%s block %ld has no status", name, block);
      mode = status.tx_mode;
      cgf_regen_check_push(check, line, mode);
      out++;
    }
    while (cgf_regen_check_pop_mfas(check, word, &last_mfas)) {
      long far_slot = (long)last_mfas * CGF_FRAME_INFO_WORDS + slot;
      if (last_mfas >= first_check * CGF_BLK_FRAMES && far_slot < fe.slots) {
        uint8_t want[CGF_WORD_BYTES];
        memcpy(want, fe.sent[far_slot], CGF_WORD_BYTES);
        if (slot == 0 && !ev->follow) want[CGF_ANN_BYTE] = word[CGF_ANN_BYTE];
        if (memcmp(want, word, CGF_WORD_BYTES)) {
          if (info_differ < 3) printf("  frame %d info word %d differs\n", last_mfas, slot);
          info_differ++;
        }
        compared++;
      }
      slot = (slot + 1) % CGF_FRAME_INFO_WORDS;
    }
  }

  cgf_regen_check_counts_get(check, &counts);
  cgf_regen_align_status(regen, &align);
  printf("%s: %ld line words out, %ld info words compared, %ld differ; %ld frames (%ld cut, %ld without FAS), "
         "%ld slips, super-FEC blocks %ld (%ld bad), zero FEC rows %ld (%ld bad), %ld AIS frames (%ld with "
         "byte 13 not 0xFF), votes %ld (%ld RS), LOF %d\n",
         name, out, compared, info_differ, counts.frames, counts.cut_frames, counts.frames_bad, counts.slips,
         counts.sfec_blocks, counts.sfec_bad, counts.zero_rows, counts.zero_bad, counts.ais_frames,
         counts.ais_ann_bad, counts.votes, counts.votes_rs, align.lof_seen);
  CHECK(out >= (blocks - 2) * BLOCK_WORDS, "%s only %ld line words out", name, out);
  CHECK(compared >= CGF_BLK_INFO_WORDS && info_differ == 0, "%s output differs from the far end", name);
  CHECK(counts.sfec_bad == 0 && counts.rs_bad == 0 && counts.zero_bad == 0 && counts.reserved_bad == 0 &&
            counts.frames_bad == 0,
        "%s transmitted stream does not decode clean", name);
  CHECK(counts.slips >= min_slips, "%s %ld slips, expected at least %d", name, counts.slips, min_slips);
  CHECK(counts.votes_rs == 0 && (!ev->follow || counts.ais_ann_bad == 0), "%s AIS announces a mode", name);
  CHECK(align.lof_seen == expect_lof, "%s LOF %d", name, align.lof_seen);

  cgf_regen_check_free(check);
  cgf_regen_free(regen);
  far_free(&fe);
}

/* The check must see a flipped bit in a super-FEC block and in a zero FEC area */
static void tamper(void) {
  far_end fe;
  cgf_regen *regen = cgf_regen_new(CGF_RVT_ON, 7);
  cgf_regen_check *check = cgf_regen_check_new();
  cgf_regen_check_counts counts;
  uint8_t line[CGF_WORD_BYTES];
  long in;
  long out = 0;

  far_new(&fe, 12, 4);
  for (in = 0; in < 4 * BLOCK_WORDS; in++) {
    far_line(&fe, line);
    cgf_regen_push(regen, line, 1);
    while (cgf_regen_pop(regen, line)) {
      /* FEC lane 0 of frame row 0, then info lane 100 of block 1 */
      if (out == 59) line[60] ^= 0x10;
      if (out == BLOCK_WORDS + 25) line[3] ^= 0x01;
      cgf_regen_check_push(check, line, CGF_MODE_SFEC);
      out++;
    }
  }
  cgf_regen_check_counts_get(check, &counts);
  printf("tamper: super-FEC blocks %ld (%ld bad), zero FEC rows %ld (%ld bad)\n", counts.sfec_blocks,
         counts.sfec_bad, counts.zero_rows, counts.zero_bad);
  CHECK(counts.sfec_bad == 1 && counts.zero_bad == 1, "tamper not seen by the check");
  cgf_regen_check_free(check);
  cgf_regen_free(regen);
  far_free(&fe);
}

/* rst_n alone in frame 0 of the first RS block of a receiver that joined a far end running RS. The far end
   runs on, so the aligner finds that block again from its frame 3. Its frame rows 12 to 17 must leave
   without RS decoding (with their line errors), and every later frame row decoded. */
static void reset_rs(void) {
  far_end fe;
  cgf_regen *regen = cgf_regen_new(CGF_RVT_ON, 7);
  cgf_regen_check *check = cgf_regen_check_new();
  cgf_regen_check_counts counts;
  uint8_t line[CGF_WORD_BYTES];
  uint8_t word[CGF_WORD_BYTES];
  const long reset_at = BLOCK_WORDS + 30;
  const int first_mfas = CGF_BLK_FRAMES + 3;
  long in;
  long block = -1;
  long last_block = -1;
  long held_rows = 0;
  long held_symbols = 0;
  long compared = 0;
  long held_differ = 0;
  long other_differ = 0;
  int rx_mode = -1;
  int prev_mode = -1;
  int mfas = -1;
  int slot = 0;

  far_new(&fe, 14, 6);
  cgf_tx_hold(fe.far, CGF_MODE_RS);
  cgf_chan_set_pattern(fe.chan, 1, 14, 5.0e-4);
  for (in = 0; in < 5 * BLOCK_WORDS; in++) {
    far_line(&fe, line);

    /* clean FAS, so that the aligner is back in multiframe at frame 3 of the cut block */
    if (in % CGF_FRAME_WORDS == 0) memcpy(line, "\xf6\xf6\xf6\x28\x28\x28", CGF_FAS_BYTES);
    if (in == reset_at) {
      cgf_regen_rx_modes(regen, &rx_mode, &prev_mode);
      cgf_regen_check_free(check);
      cgf_regen_free(regen);
      regen = cgf_regen_new(CGF_RVT_ON, 7);
      check = cgf_regen_check_new();
      cgf_regen_hold(regen, CGF_MODE_SFEC, rx_mode, prev_mode);
      last_block = -1;
      slot = 0;
    }
    cgf_regen_push_raw(regen, line);
    while (cgf_regen_pop_block(regen, line, &block)) {
      cgf_regen_block status;
      CHECK(cgf_regen_block_status(regen, block, &status) == 0, "reset-rs block %ld has no status", block);
      if (block != last_block) {
        held_rows += status.rs_held_rows;
        held_symbols += status.rs_held_symbols;
        last_block = block;
      }
      cgf_regen_check_push(check, line, status.tx_mode);
    }
    while (cgf_regen_check_pop_mfas(check, word, &mfas)) {
      long far_slot = (long)mfas * CGF_FRAME_INFO_WORDS + slot;
      if (in > reset_at && mfas >= first_mfas && far_slot < fe.slots) {
        int first_lane = 4 * slot;
        int frow = (mfas % CGF_BLK_FRAMES) * CGF_FRAME_ROWS + first_lane / CGF_INFO_LANES;
        int held = mfas < 2 * CGF_BLK_FRAMES && frow < CGF_PAR_LAG;
        uint8_t want[CGF_WORD_BYTES];
        memcpy(want, fe.sent[far_slot], CGF_WORD_BYTES);
        if (slot == 0) want[CGF_ANN_BYTE] = word[CGF_ANN_BYTE];
        if (memcmp(want, word, CGF_WORD_BYTES)) {
          if (held) held_differ++;
          else other_differ++;
        }
        compared++;
      }
      slot = (slot + 1) % CGF_FRAME_INFO_WORDS;
    }
  }

  cgf_regen_check_counts_get(check, &counts);
  printf("reset-rs: modes held rx %d, previous block %d; %ld info words compared, %ld of frame rows 12 to 17 "
         "differ from the far end, %ld others differ; %ld rows not RS decoded in sync (%ld symbols a decode "
         "would fix), super-FEC blocks %ld (%ld bad)\n",
         rx_mode, prev_mode, compared, held_differ, other_differ, held_rows, held_symbols, counts.sfec_blocks,
         counts.sfec_bad);
  CHECK(rx_mode == CGF_MODE_RS && prev_mode == CGF_MODE_SFEC, "reset-rs modes at the reset %d %d", rx_mode,
        prev_mode);
  CHECK(held_rows == CGF_PAR_LAG - 4 * (first_mfas % CGF_BLK_FRAMES), "reset-rs %ld rows held", held_rows);
  CHECK(held_symbols > 0 && held_differ > 0, "reset-rs no line error in the rows held");
  CHECK(other_differ == 0 && compared >= 2 * CGF_BLK_INFO_WORDS, "reset-rs decoded rows differ from the far end");
  CHECK(counts.sfec_bad == 0 && counts.reserved_bad == 0 && counts.zero_bad == 0 && counts.sfec_blocks > 0,
        "reset-rs transmitted stream does not decode clean");

  cgf_regen_check_free(check);
  cgf_regen_free(regen);
  far_free(&fe);
}

/* The words a terminal build gives on m_axis, through an MFAS jump of three frames at the start of frame 2
   of block 2 while the far end runs RS at 5e-4. Every word whose lanes all arrived in sync must come out
   RS decoded and unflagged, equal to the far end's word, on both sides of the jump. */
static void client_jump(void) {
  far_end fe;
  cgf_regen *regen = cgf_regen_new(CGF_RVT_ON, 7);
  uint8_t line[CGF_WORD_BYTES];
  uint8_t word[CGF_WORD_BYTES];
  long drop_at = 2 * BLOCK_WORDS + 2 * CGF_FRAME_WORDS;
  long jump = drop_at / CGF_FRAME_WORDS;
  long in;
  long n = 0;
  long in_sync = 0;
  long out_of_sync = 0;
  long differ = 0;
  long flagged = 0;

  far_new(&fe, 15, 8);
  cgf_tx_hold(fe.far, CGF_MODE_RS);
  cgf_regen_client_on(regen);
  for (in = 0; in < 6 * BLOCK_WORDS; in++) {
    int flags;
    if (in == BLOCK_WORDS) cgf_chan_set_pattern(fe.chan, 1, 15, 5.0e-4);
    if (in == drop_at) {
      long k;
      for (k = 0; k < 3 * CGF_FRAME_WORDS; k++) far_line(&fe, line);
    }
    far_line(&fe, line);
    cgf_regen_push_raw(regen, line);
    while (cgf_regen_pop(regen, line)) {
    }
    while (cgf_regen_client_pop(regen, word, &flags)) {
      long frame = n / CGF_FRAME_INFO_WORDS;
      long slot = (frame >= jump ? frame + 3 : frame) * CGF_FRAME_INFO_WORDS + n % CGF_FRAME_INFO_WORDS;
      CHECK((flags & 1) == (n % CGF_FRAME_INFO_WORDS == 0), "client-jump word %ld frame start flag", n);
      if (frame >= 2 * CGF_BLK_FRAMES && (flags & 8) == 0) {
        in_sync++;
        flagged += (flags & 2) != 0;
        differ += memcmp(word, fe.sent[slot], CGF_WORD_BYTES) != 0;
      } else if (frame >= 2 * CGF_BLK_FRAMES) {
        out_of_sync++;
        CHECK(flags & 2, "client-jump word %ld out of sync but not flagged", n);
      }
      n++;
    }
  }
  printf("client-jump: %ld words, %ld in sync from block 2 (%ld flagged, %ld differ from the far end), %ld out of "
         "sync\n",
         n, in_sync, flagged, differ, out_of_sync);
  CHECK(n >= 4 * CGF_BLK_INFO_WORDS, "client-jump only %ld words", n);
  CHECK(flagged == 0 && differ == 0, "client-jump words in sync not RS decoded");
  CHECK(out_of_sync > 0 && out_of_sync <= 2 * CGF_FRAME_INFO_WORDS, "client-jump %ld words out of sync", out_of_sync);
  cgf_regen_free(regen);
  far_free(&fe);
}

/* Two blocks in a row without a slot in RS, the second in bypass. The far end runs RS from its frame with
   MFAS 7, so the acquisition block takes slot 0 at line word 0 and the block at MFAS 24 finds it busy, and
   it drops its frames 25 to 27, so the count takes 32 a frame early and that block start finds slot 0 busy
   again. Bypass is set after the block start at MFAS 24 and cleared after the one at MFAS 32. Every word in
   sync of the first block must equal the far end's, and the second must keep line errors. */
static void noslot_bypass(void) {
  far_end fe;
  cgf_regen *regen = cgf_regen_new(CGF_RVT_ON, 7);
  uint8_t line[CGF_WORD_BYTES];
  uint8_t word[CGF_WORD_BYTES];
  const long skip_words = 7 * CGF_FRAME_WORDS;
  const long drop_at = 18 * CGF_FRAME_WORDS;
  const long drop_words = 3 * CGF_FRAME_WORDS;
  long in;
  long compared[3] = {0, 0, 0};
  long differ[3] = {0, 0, 0};
  cgf_regen_rx_info info[2];
  int found = 0;
  long k;

  memset(info, 0, sizeof(info));
  far_new(&fe, 16, 8);
  cgf_tx_hold(fe.far, CGF_MODE_RS);
  cgf_regen_client_on(regen);
  for (k = 0; k < skip_words; k++) far_line(&fe, line);
  for (in = 0; in < 6 * BLOCK_WORDS; in++) {
    cgf_regen_client_word meta;
    if (in == BLOCK_WORDS) cgf_chan_set_pattern(fe.chan, 1, 16, 5.0e-4);
    if (in == drop_at)
      for (k = 0; k < drop_words; k++) far_line(&fe, line);
    if (in == 4470) cgf_regen_bypass(regen, 1);
    if (in == 5745) cgf_regen_bypass(regen, 0);
    far_line(&fe, line);
    if (in % CGF_FRAME_WORDS == 0) memcpy(line, "\xf6\xf6\xf6\x28\x28\x28", CGF_FAS_BYTES);
    cgf_regen_push_raw(regen, line);
    while (cgf_regen_pop(regen, line)) {
    }

    /* words in sync of the two blocks and of the blocks after them, against the far end */
    while (cgf_regen_client_pop_word(regen, word, &meta)) {
      cgf_regen_rx_info rx;
      long far_line_word = meta.line + skip_words + (meta.line >= drop_at ? drop_words : 0);
      long far_slot = far_line_word / CGF_FRAME_WORDS * CGF_FRAME_INFO_WORDS + meta.index % CGF_FRAME_INFO_WORDS;
      int group;
      CHECK(cgf_regen_rx_block_info(regen, meta.block, &rx) == 0, "noslot-bypass block %ld has no info", meta.block);
      if (rx.first_mfas == 24 || rx.first_mfas == 32) info[rx.first_mfas == 32] = rx;
      found |= rx.first_mfas == 24 ? 1 : rx.first_mfas == 32 ? 2 : 0;
      group = rx.first_mfas == 24 ? 0 : rx.first_mfas == 32 ? 1 : rx.first_mfas > 32 ? 2 : -1;
      if (group < 0 || (meta.flags & 8) || far_slot >= fe.slots) continue;
      compared[group]++;
      differ[group] += memcmp(word, fe.sent[far_slot], CGF_WORD_BYTES) != 0;
    }
  }

  printf("noslot-bypass: blocks from MFAS 24 and 32 with slots %d and %d, bypass %d and %d, %d and %d RS codewords "
         "corrected; words in sync that differ from the far end: %ld of %ld, %ld of %ld, and %ld of %ld after\n",
         info[0].slot, info[1].slot, info[0].bypass, info[1].bypass, info[0].rs_corrected, info[1].rs_corrected,
         differ[0], compared[0], differ[1], compared[1], differ[2], compared[2]);
  CHECK(found == 3, "noslot-bypass blocks from MFAS 24 and 32 not both seen");
  CHECK(info[0].slot < 0 && info[1].slot < 0, "noslot-bypass a block got a slot");
  CHECK(info[0].mode == CGF_MODE_RS && info[1].mode == CGF_MODE_RS, "noslot-bypass a block not in RS");
  CHECK(info[0].bypass == 0 && info[1].bypass == 1, "noslot-bypass bypass taken by the wrong block");
  CHECK(info[0].rs_corrected > 0 && info[1].rs_corrected > 0, "noslot-bypass no RS correction found");
  CHECK(compared[0] > 0 && differ[0] == 0 && info[0].corrected_words > 0, "noslot-bypass first block not corrected");
  CHECK(differ[1] > 0 && info[1].corrected_words == 0, "noslot-bypass block in bypass corrected");
  CHECK(compared[2] >= CGF_BLK_INFO_WORDS && differ[2] == 0, "noslot-bypass blocks after the bypass not corrected");
  cgf_regen_free(regen);
  far_free(&fe);
}

int main(void) {
  cgf_init();

  /* a super-FEC relay gives back exactly the far end's line words */
  run("sf-sf", -1, -1, 0, 5, 3.76e-3, 0, 1);
  run("sf-rs", -1, CGF_MODE_RS, 0, 35, 3.76e-3, 31, 0);
  run("rs-sf", CGF_MODE_RS, -1, 0, 35, 5.0e-4, 33, 0);
  run("rs-rs", CGF_MODE_RS, CGF_MODE_RS, 0, 35, 5.0e-4, 33, 0);
  run("follow", CGF_MODE_RS, -1, 1, 35, 5.0e-4, 33, 1);
  tamper();

  /* through the model's aligner: a slip to another MFAS, one to another bit position, a bit offset from the
     start and ODU-AIS with the transmitter following */
  {
    raw_events ev;
    memset(&ev, 0, sizeof(ev));
    ev.drop_at = ev.bits_at = ev.ones_first = ev.ones_last = -1;
    ev.drop_at = BLOCK_WORDS + 2 * CGF_FRAME_WORDS + 17;
    ev.drop_frames = 3;
    ev.bits_at = 4 * BLOCK_WORDS + 300;
    ev.bits = 100;
    run_raw("slip", &ev, 8, 3.76e-3, 6, 6, 2, 0);
    memset(&ev, 0, sizeof(ev));
    ev.drop_at = ev.bits_at = ev.ones_first = ev.ones_last = -1;
    ev.offset = 137;
    run_raw("offset", &ev, 4, 3.76e-3, 1, 1, 1, 0);
    memset(&ev, 0, sizeof(ev));
    ev.drop_at = ev.bits_at = -1;
    ev.ones_first = 8 * CGF_FRAME_WORDS;
    ev.ones_last = 40 * CGF_FRAME_WORDS - 1;
    ev.follow = 1;
    run_raw("ais-follow", &ev, 8, 3.76e-3, 6, 6, 0, 1);
  }

  reset_rs();
  client_jump();
  noslot_bypass();

  if (failures) {
    printf("cgf_regen_test: FAIL (%d checks)\n", failures);
    return 1;
  }
  printf("cgf_regen_test: PASS\n");
  return 0;
}
