#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "tt_calo_model.h"
#include "tt_calo_regs.h"

static int failures;
static int checks;

#define CHECK(cond, ...)                                   \
  do {                                                     \
    checks++;                                              \
    if (!(cond)) {                                         \
      failures++;                                          \
      printf("FAIL %s:%d: ", __FILE__, __LINE__);          \
      printf(__VA_ARGS__);                                 \
      printf("\n");                                        \
    }                                                      \
  } while (0)

/* REFERENCE CRC BY POLYNOMIAL LONG DIVISION */
static uint16_t crc_divide(const uint8_t *bits, int n) {
  uint8_t work[256];
  memset(work, 0, sizeof(work));
  memcpy(work, bits, (size_t)n);
  for (int i = 0; i < 16; i++) work[i] ^= 1;
  static const uint8_t poly[17] = {1, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1};
  for (int i = 0; i < n; i++)
    if (work[i])
      for (int j = 0; j < 17; j++) work[i + j] ^= poly[j];
  uint16_t crc = 0;
  for (int i = 0; i < 16; i++) crc = (uint16_t)((crc << 1) | work[n + i]);
  return crc;
}

static uint32_t get_bits(const uint32_t *words, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= ((words[bit >> 5] >> (bit & 31)) & 1u) << i;
  }
  return value;
}

static void set_bits(uint32_t *words, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((value >> i) & 1u) words[bit >> 5] |= 1u << (bit & 31);
  }
}

/* CRC of bits msb..lsb of a word array, most significant bit first */
static uint16_t crc_field(const uint32_t *words, int msb, int lsb) {
  uint8_t bits[160];
  int n = 0;
  for (int i = msb; i >= lsb; i--) bits[n++] = (uint8_t)((words[i >> 5] >> (i & 31)) & 1u);
  return crc_divide(bits, n);
}

static void make_in_frame(uint32_t frame[5], const uint8_t row[16], unsigned xid) {
  memset(frame, 0, 5 * sizeof(uint32_t));
  for (int c = 0; c < 16; c++) set_bits(frame, TT_CALO_IN_TOWER_LSB(c), 8, row[c]);
  set_bits(frame, TT_CALO_IN_XID_LSB, 12, xid & 0xFFFu);
  set_bits(frame, 0, 16, crc_field(frame, 155, 16));
}

/* STIMULUS AND CAPTURE */
#define MAX_XING 4096
#define MAX_RECORDS 64

typedef struct {
  int sent;
  long long port;
  uint16_t words[8];
  unsigned xid;
  int crc_ok;
  uint16_t crc[8];
} capture_t;

typedef struct {
  int beats;
  uint32_t beat[9][8];
} received_t;

static struct {
  int n_eta;
  int align_depth;
  int ring_depth;
  long long now;
  uint8_t raw[MAX_XING][16][16]; /* raw towers per aligned crossing */
  int lead;                      /* frames of aligned m are sent in crossing m - lead */
  uint16_t silent;               /* links that send nothing */
  capture_t out[MAX_XING];
  received_t records[MAX_RECORDS];
  int n_records;
  received_t partial;
  long long request_at[MAX_RECORDS];
  uint32_t request_tdata[MAX_RECORDS];
  int n_requests;
  int irq[9];
  int tready[9];
  int hold_beats;    /* m_axis_rec_tready_i low */
  long long load_at; /* crossing-ID load seen by the links */
  long long load_shift;
  void (*hook)(int phase); /* extra events of a test, called in every cycle */
} tb;

static void start(int n_eta, int align_depth, int ring_depth, int hot_log2) {
  memset(&tb, 0, sizeof(tb));
  tb.n_eta = n_eta;
  tb.align_depth = align_depth;
  tb.ring_depth = ring_depth;
  tb.now = -1;
  tb.lead = 1;
  tt_calo_model_init(n_eta, align_depth, ring_depth, hot_log2);
  tt_calo_model_lock();
}

static unsigned aligned_id(long long m) {
  long long shift = tb.load_at > 0 && m >= tb.load_at ? tb.load_shift : 0;
  return (unsigned)(m - 4 + shift) & 0xFFFu;
}

static void send_links(void) {
  long long m = tb.now + tb.lead;
  if (m >= MAX_XING) return;
  for (int r = 0; r < tb.n_eta; r++) {
    if ((tb.silent >> r) & 1u) continue;
    uint32_t frame[5];
    make_in_frame(frame, tb.raw[m][r], aligned_id(m));
    tt_calo_model_frame(1, r, frame);
  }
}

static void capture_frames(void) {
  uint32_t frames[11];
  if (!tt_calo_model_frames(frames)) return;

  /* find the aligned crossing from its ID, which counts with the crossing here */
  unsigned xid = get_bits(frames, TT_CALO_OUT_XID_LSB, 12);
  capture_t *c = NULL;
  for (long long m = tb.now - 5; m >= tb.now - 40 && m >= 0; m--)
    if (aligned_id(m) == xid) {
      c = &tb.out[m];
      break;
    }
  CHECK(c != NULL, "frames in crossing %lld carry unknown ID 0x%03x", tb.now, xid);
  if (!c) return;

  c->sent++;
  c->port = tb.now;
  c->xid = xid;
  c->crc_ok = 1;
  for (int w = 0; w < 8; w++) {
    uint32_t frame[2] = {get_bits(frames, 44 * w, 32), get_bits(frames, 44 * w + 32, 12)};
    c->words[w] = (uint16_t)get_bits(frame, TT_CALO_OUT_WORD_LSB, 16);
    c->crc[w] = (uint16_t)get_bits(frame, 0, 16);
    if (crc_field(frame, 43, 16) != c->crc[w] || get_bits(frame, TT_CALO_OUT_XID_LSB, 12) != xid)
      c->crc_ok = 0;
  }
}

static void take_beat(int phase) {
  uint32_t beat[8];
  int last = 0;
  if (!tt_calo_model_record_beat(phase, beat, &last)) return;
  if (tb.partial.beats < 9) memcpy(tb.partial.beat[tb.partial.beats], beat, sizeof(beat));
  tb.partial.beats++;
  if (last && tb.n_records < MAX_RECORDS) {
    tb.records[tb.n_records++] = tb.partial;
    memset(&tb.partial, 0, sizeof(tb.partial));
  }
}

static void crossing(void) {
  tt_calo_model_begin_crossing();
  tb.now = tt_calo_model_crossing();
  capture_frames();
  for (int phase = 0; phase < 9; phase++) {
    if (phase == 1) send_links();
    if (phase == 2)
      for (int i = 0; i < tb.n_requests; i++)
        if (tb.request_at[i] == tb.now) {
          CHECK(tt_calo_model_tready(phase), "tready low for a request in crossing %lld", tb.now);
          tt_calo_model_request(phase, (int)tb.request_tdata[i]);
        }
    if (tb.hook) tb.hook(phase);
    if (phase >= 1 && !tb.hold_beats) take_beat(phase);
    tb.tready[phase] = tt_calo_model_tready(phase);
    tb.irq[phase] = tt_calo_model_irq(phase);
  }
}

static void run_to(long long q) {
  while (tb.now < q) crossing();
}

static void request(long long at, unsigned evt, unsigned tag) {
  tb.request_at[tb.n_requests] = at;
  tb.request_tdata[tb.n_requests] = (evt & 0xFFFFu) | (tag & 0xFFu) << 16;
  tb.n_requests++;
}

static void write_ok(int phase, uint32_t addr, uint32_t data) {
  int err = tt_calo_model_apb_write(phase, (int)addr, (int)data, 0xF);
  CHECK(err == 0, "write 0x%04x refused", addr);
}

static uint32_t read_ok(int phase, uint32_t addr) {
  int data = 0;
  int known = tt_calo_model_apb_read(phase, (int)addr, &data);
  CHECK(known == 1, "read 0x%04x not predicted (%d)", addr, known);
  return (uint32_t)data;
}

/* Configuration written before crossing 0, active from the swap at crossing 1. */
static void early_config(uint32_t addr, uint32_t data) { write_ok(-1, addr, data); }

static void early_swap(void) { write_ok(-1, TT_CALO_SWAP_AT, 1); }

static const received_t *record_with_tag(unsigned tag) {
  for (int i = 0; i < tb.n_records; i++)
    if (get_bits(tb.records[i].beat[0], TT_CALO_REC_TAG_LSB, 8) == tag) return &tb.records[i];
  return NULL;
}

/* CRC */
static void test_crc(void) {
  uint8_t bits[72];
  const char *text = "123456789";
  for (int i = 0; i < 9; i++)
    for (int b = 0; b < 8; b++) bits[8 * i + b] = (uint8_t)((text[i] >> (7 - b)) & 1);
  CHECK(crc_divide(bits, 72) == 0x29B1, "reference CRC of 123456789 is 0x%04x", crc_divide(bits, 72));

  /* total Et 0x1234 in aligned crossing 301, whose aligned ID is 297 (0x129) */
  start(16, 16, 256, 16);
  for (int c = 0; c < 16; c++) tb.raw[301][0][c] = 255;
  tb.raw[301][1][0] = 255;
  tb.raw[301][1][1] = 255;
  tb.raw[301][1][2] = 70;
  run_to(307);
  uint32_t frame[2] = {0, 0};
  set_bits(frame, TT_CALO_OUT_WORD_LSB, 16, 0x1234);
  set_bits(frame, TT_CALO_OUT_XID_LSB, 12, 0x129);
  uint16_t expect = crc_field(frame, 43, 16);
  capture_t *o = &tb.out[301];
  CHECK(o->sent == 1 && o->words[5] == 0x1234 && o->xid == 0x129, "word 0x1234: sent %d word 0x%04x ID 0x%03x",
        o->sent, o->words[5], o->xid);
  CHECK(o->crc[5] == expect, "CRC of word 0x1234 with ID 0x129: 0x%04x, expected 0x%04x", o->crc[5], expect);
}

/* SINGLE TOWER THROUGH THE IDENTITY TABLE */
static void test_single_tower(int n_eta, int align_depth, int ring_depth) {
  start(n_eta, align_depth, ring_depth, 16);
  int r = 5, c = 9;
  tb.raw[300][r][c] = 77;
  request(306, 300, 0x11);
  run_to(310);

  capture_t *o = &tb.out[300];
  CHECK(o->sent == 1 && o->port == 305, "single tower: sent %d at %lld", o->sent, o->port);
  CHECK(o->crc_ok, "single tower: frame CRC");
  CHECK(o->xid == 296, "single tower: aligned ID %u", o->xid);
  CHECK(o->words[0] == (0x4D00 | 0x1F), "single tower: word 0 0x%04x", o->words[0]);
  CHECK(o->words[1] == 0x111, "single tower: word 1 0x%04x", o->words[1]);
  unsigned patches = (unsigned)(n_eta / 4 - 1) * 4;
  unsigned all = (1u << patches) - 1;
  CHECK(o->words[2] == all && o->words[3] == all, "single tower: jet masks 0x%04x 0x%04x",
        o->words[2], o->words[3]);
  CHECK(o->words[4] == 0xFFF, "single tower: word 4 0x%04x", o->words[4]);
  CHECK(o->words[5] == 77, "single tower: total %u", o->words[5]);
  CHECK(o->words[6] == (19 | 1 << 12), "single tower: word 6 0x%04x", o->words[6]);
  CHECK(o->words[7] == 0, "single tower: link status 0x%04x", o->words[7]);
  CHECK(tb.out[299].sent == 1 && tb.out[299].words[5] == 0, "single tower: crossing 299");
  CHECK(tb.out[301].sent == 1 && tb.out[301].words[5] == 0, "single tower: crossing 301");

  const received_t *rec = record_with_tag(0x11);
  CHECK(rec && rec->beats == 9, "single tower: record of 9 beats");
  if (rec && rec->beats == 9) {
    CHECK(get_bits(rec->beat[0], TT_CALO_REC_STATUS_LSB, 4) == TT_CALO_REC_STATUS_OK, "status");
    CHECK(get_bits(rec->beat[0], TT_CALO_REC_EVT_LSB, 16) == 300, "record address");
    CHECK(get_bits(rec->beat[0], TT_CALO_REC_XID_LSB, 12) == 296, "record ID");
    CHECK(get_bits(rec->beat[0], TT_CALO_REC_WORD_LSB(5), 16) == 77, "record total");
    CHECK(get_bits(rec->beat[2], 8 * (2 * r + 1), 8) == 77, "tower (5, 9) in beat 1, lane 11");
    unsigned others = 0;
    for (int p = 0; p < 8; p++)
      for (int l = 0; l < 32; l++)
        if (!(p == 1 && l == 2 * r + 1)) others |= get_bits(rec->beat[1 + p], 8 * l, 8);
    CHECK(others == 0, "single tower: other towers zero");
  }
  CHECK(tt_calo_model_table(16 * r + c, 77) == 77, "identity table");
}

/* CLUSTERS */
typedef struct {
  const char *name;
  int cells[4][3]; /* row, column, value; rows counted from the top when negative */
  unsigned word1;
} cluster_case_t;

static void test_clusters(int n_eta) {
  static const cluster_case_t cases[] = {
      {"equal pair", {{6, 5, 10}, {7, 5, 10}, {0, 0, 0}, {0, 0, 0}}, 0x011},
      {"equal pair before a larger sum", {{6, 4, 10}, {6, 5, 10}, {6, 6, 10}, {6, 7, 20}}, 0x111},
      {"single tower in row 0", {{0, 3, 10}, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}}, 0x010},
      {"single tower in the last row", {{-1, 3, 20}, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}}, 0x011},
      {"row 0 and last row", {{0, 3, 10}, {-1, 3, 20}, {0, 0, 0}, {0, 0, 0}}, 0x031},
      {"column wrap", {{6, 15, 10}, {6, 0, 5}, {0, 0, 0}, {0, 0, 0}}, 0x011},
  };
  int n_cases = (int)(sizeof(cases) / sizeof(cases[0]));
  start(n_eta, 16, 256, 16);
  early_config(TT_CALO_CT(0), 15);
  early_config(TT_CALO_CT(1), 0);
  early_config(TT_CALO_CT(2), 21);
  early_swap();
  for (int i = 0; i < n_cases; i++)
    for (int k = 0; k < 4; k++) {
      int row = cases[i].cells[k][0];
      if (row < 0) row += n_eta;
      if (cases[i].cells[k][2]) tb.raw[300 + i][row][cases[i].cells[k][1]] = (uint8_t)cases[i].cells[k][2];
    }
  for (int c = 0; c < 16; c++) tb.raw[320][6][c] = 10;
  for (int r = 0; r < n_eta; r++)
    for (int c = 0; c < 16; c++) tb.raw[321][r][c] = 255;
  run_to(330);

  for (int i = 0; i < n_cases; i++)
    CHECK(tb.out[300 + i].words[1] == cases[i].word1, "cluster %s at N_ETA %d: word 1 0x%03x, expected 0x%03x",
          cases[i].name, n_eta, tb.out[300 + i].words[1], cases[i].word1);
  CHECK(tb.out[320].words[1] == 0, "ring of 16 equal sums: word 1 0x%03x", tb.out[320].words[1]);

  capture_t *full = &tb.out[321];
  unsigned total = 255u * 16u * (unsigned)n_eta;
  CHECK(full->words[1] == 0, "towers of 255: no cluster, word 1 0x%03x", full->words[1]);
  CHECK(full->words[5] == total, "towers of 255: total %u, expected %u", full->words[5], total);
  CHECK(full->words[0] == (0xFF00 | 0x1F), "towers of 255: word 0 0x%04x", full->words[0]);
  CHECK(full->words[6] == 4080, "towers of 255: largest patch 0x%04x", full->words[6]);
  if (n_eta == 16) CHECK(full->words[5] == 65280, "total Et maximum");
}

/* JETS */
static void test_jets(int n_eta) {
  start(n_eta, 16, 256, 16);
  early_config(TT_CALO_JP(0), 100);
  early_config(TT_CALO_JP(1), 101);
  early_config(TT_CALO_JP(2), 0);
  early_swap();
  tb.raw[300][0][0] = 100;
  tb.raw[301][0][12] = 100;
  tb.raw[302][4][0] = 100;
  tb.raw[303][0][5] = 100;
  tb.raw[303][3][9] = 100;
  run_to(310);

  unsigned jp2 = 0xF00; /* JP2 = 0 counts every patch */
  CHECK(tb.out[300].words[2] == 0x9, "patch wrap j=3 to 0: mask 0x%03x", tb.out[300].words[2]);
  CHECK(tb.out[300].words[3] == 0, "JP1 above the patch: mask 0x%03x", tb.out[300].words[3]);
  CHECK(tb.out[300].words[4] == (jp2 | 0x3), "patch wrap: word 4 0x%03x", tb.out[300].words[4]);
  CHECK(tb.out[300].words[6] == (25 | 0 << 12), "tie of patches 0 and 3: word 6 0x%04x", tb.out[300].words[6]);
  CHECK(tb.out[301].words[2] == 0xC, "block (0, 3): mask 0x%03x", tb.out[301].words[2]);
  CHECK(tb.out[301].words[6] == (25 | 2 << 12), "tie of patches 2 and 3: word 6 0x%04x", tb.out[301].words[6]);
  unsigned second_row = n_eta >= 12 ? 0x99 : 0x9;
  unsigned count = n_eta >= 12 ? 0xF : 0x3;
  CHECK(tb.out[302].words[2] == second_row, "block (1, 0): mask 0x%03x", tb.out[302].words[2]);
  CHECK(tb.out[302].words[4] == (jp2 | count), "block (1, 0): word 4 0x%03x", tb.out[302].words[4]);
  /* blocks (0, 1) and (0, 2) meet in patch 1 only */
  CHECK(tb.out[303].words[6] == (50 | 1 << 12), "largest patch 1: word 6 0x%04x", tb.out[303].words[6]);
  CHECK(tb.out[303].words[2] == 0x7, "JP0 at 100: mask 0x%03x", tb.out[303].words[2]);
  CHECK(tb.out[303].words[3] == 0x2, "JP1 at 101: mask 0x%03x", tb.out[303].words[3]);
}

/* FIXED LATENCY AND THE OUTPUT DELAY */
static void test_delay(void) {
  start(16, 16, 256, 16);
  for (long long m = 256; m < 460; m++) tb.raw[m][2][3] = (uint8_t)(m & 0x7F);
  run_to(299);
  write_ok(4, TT_CALO_OUT_DELAY, 3);
  write_ok(5, TT_CALO_SWAP_AT, 320);
  write_ok(6, TT_CALO_IRQ_ENABLE, TT_CALO_IRQ_DROPPED);
  run_to(349);
  write_ok(4, TT_CALO_OUT_DELAY, 0);
  write_ok(5, TT_CALO_SWAP_AT, 360);
  run_to(364);
  int irq_before = tb.irq[8];
  crossing(); /* 365 */
  int irq_at_365 = tb.irq[0];
  run_to(366);
  int irq_366_phase0 = tb.irq[0];
  int irq_366_phase1 = tb.irq[1];
  run_to(367);
  int irq_367_phase0 = tb.irq[0];
  int irq_367_phase1 = tb.irq[1];
  uint32_t sticky = read_ok(2, TT_CALO_IRQ_STATUS);
  write_ok(4, TT_CALO_SNAP_AT, 370);
  run_to(371);
  uint32_t dropped = read_ok(3, TT_CALO_DROPPED);
  uint32_t sent = read_ok(4, TT_CALO_CROSSINGS_SENT);

  int ok = 1;
  for (long long m = 256; m < 320; m++)
    if (tb.out[m].sent != 1 || tb.out[m].port != m + 5) ok = 0;
  CHECK(ok, "D = 0: every crossing leaves 5 crossings after it");
  ok = 1;
  for (long long m = 320; m < 357; m++)
    if (tb.out[m].sent != 1 || tb.out[m].port != m + 8) ok = 0;
  CHECK(ok, "D = 3: every crossing leaves 8 crossings after it");
  CHECK(tb.out[317].port == 322 && tb.out[319].port == 324, "last frames before the rise");
  ok = 1;
  for (long long m = 320; m < 366; m++)
    if (tb.out[m].sent && tb.out[m].words[5] != (m & 0x7F)) ok = 0;
  CHECK(ok, "frames carry the total of their own crossing");
  CHECK(tb.out[357].sent == 0 && tb.out[358].sent == 0 && tb.out[359].sent == 0,
        "fall of 3 drops crossings 357 to 359");
  CHECK(tb.out[360].sent == 1 && tb.out[360].port == 365, "crossing 360 leaves at 365");
  CHECK(dropped == 3, "DROPPED %u", dropped);
  /* ports 261 to 369: 109 ports less the 3 inserted by the rise */
  CHECK(sent == 106, "CROSSINGS_SENT %u", sent);
  CHECK(!irq_before && !irq_at_365 && !irq_366_phase0 && irq_366_phase1 == 0,
        "dropped bit not yet at 366");
  CHECK(!irq_367_phase0 && irq_367_phase1, "irq_o from phase 1 of 367 (dropped in 365, set at phase 0 of 367)");
  CHECK(sticky == TT_CALO_IRQ_DROPPED, "IRQ_STATUS 0x%02x", sticky);
}

/* ALIGNMENT WINDOW */
static void send_test_frame(int phase, int link, unsigned xid, uint8_t value) {
  uint8_t row[16] = {0};
  row[0] = value;
  uint32_t frame[5];
  make_in_frame(frame, row, xid);
  tt_calo_model_frame(phase, link, frame);
}

static struct {
  long long at[5];
  int distance[5];
  uint8_t value[5];
} window;

static void hook_window(int phase) {
  for (int i = 0; i < 5; i++)
    if (tb.now == window.at[i] && phase == 3)
      send_test_frame(phase, 2, (aligned_id(tb.now) + (unsigned)window.distance[i]) & 0xFFFu,
                      window.value[i]);
}

static void test_window(int align_depth) {
  start(16, align_depth, 256, 16);
  tb.silent = 1u << 2;
  long long c1 = 300, c2 = 310, c3 = 350, c4 = 360, c5 = 400;
  long long at[5] = {c1, c2, c3, c4, c5};
  int distance[5] = {1, align_depth, align_depth + 1, align_depth + 1, 0};
  uint8_t value[5] = {11, 22, 33, 44, 55};
  memcpy(window.at, at, sizeof(at));
  memcpy(window.distance, distance, sizeof(distance));
  memcpy(window.value, value, sizeof(value));
  tb.hook = hook_window;
  run_to(419);
  write_ok(4, TT_CALO_SNAP_AT, 420);
  run_to(421);

  CHECK(tb.out[c1 + 1].words[5] == 11, "d = 1: total %u", tb.out[c1 + 1].words[5]);
  CHECK(tb.out[c2 + align_depth].words[5] == 22, "d = ALIGN_DEPTH: total %u",
        tb.out[c2 + align_depth].words[5]);
  CHECK(tb.out[c3 + align_depth + 1].words[5] == 0 && tb.out[c4 + align_depth + 1].words[5] == 0,
        "outside the window: nothing written");
  CHECK(tb.out[c5].words[5] == 0, "d = 0: nothing written");
  CHECK((tb.out[c1 + 1].words[7] & 0x4) == 0 && (tb.out[c1 + 2].words[7] & 0x4) != 0,
        "link-status bit of a missing frame");
  uint32_t slips = read_ok(2, TT_CALO_SLIPS(2));
  CHECK(slips == 4, "SLIPS[2] %u, expected 4", slips);
  uint32_t missing = read_ok(3, TT_CALO_MISSING(2));
  CHECK(missing == 420 - 256 - 2, "MISSING[2] %u", missing);
  CHECK(read_ok(4, TT_CALO_MISSING(1)) == 0, "MISSING[1]");
}

/* RING REACH */
static void test_reach(int n_eta, int ring_depth) {
  start(n_eta, 16, ring_depth, 16);
  long long t = 300;
  tb.raw[t][n_eta - 1][15] = 99;
  int ages[4] = {4, 5, ring_depth, ring_depth + 1};
  for (int i = 0; i < 4; i++) request(t + ages[i] - 1, (unsigned)t, (unsigned)i);
  run_to(t + ring_depth + 3);

  for (int i = 0; i < 4; i++) {
    const received_t *rec = record_with_tag((unsigned)i);
    int expect_ok = i == 1 || i == 2;
    CHECK(rec != NULL, "reach q - t = %d: no record", ages[i]);
    if (!rec) continue;
    unsigned status = get_bits(rec->beat[0], TT_CALO_REC_STATUS_LSB, 4);
    CHECK(status == (expect_ok ? TT_CALO_REC_STATUS_OK : TT_CALO_REC_STATUS_NOT_HELD),
          "reach q - t = %d at RING_DEPTH %d: status %u", ages[i], ring_depth, status);
    CHECK(rec->beats == (expect_ok ? 9 : 1), "reach q - t = %d: %d beats", ages[i], rec->beats);
    if (expect_ok && rec->beats == 9)
      CHECK(get_bits(rec->beat[8], 8 * (2 * (n_eta - 1) + 1), 8) == 99, "tower (N_ETA-1, 15)");
    if (!expect_ok) {
      unsigned rest = get_bits(rec->beat[0], TT_CALO_REC_XID_LSB, 12);
      for (int bit = 40; bit < 256; bit += 24) rest |= get_bits(rec->beat[0], bit, 24);
      CHECK(rest == 0 && get_bits(rec->beat[0], TT_CALO_REC_EVT_LSB, 16) == 300 &&
                get_bits(rec->beat[0], TT_CALO_REC_TAG_LSB, 8) == (unsigned)i,
            "NOT_HELD header holds only address, tag and status");
    }
  }
}

/* SECOND FRAME, SWAP SPACING AND SHADOW VALUES */
static void hook_second_frame(int phase) {
  if (tb.now == 300 && phase == 5) {
    uint8_t row[16] = {0};
    row[1] = 40;
    uint32_t frame[5];
    make_in_frame(frame, row, aligned_id(302));
    tt_calo_model_frame(phase, 3, frame);
  }
  if (tb.now == 290 && phase == 2) write_ok(phase, TT_CALO_SNAP_AT, 290);
}

static void test_second_frame(void) {
  start(16, 16, 256, 16);
  tb.hook = hook_second_frame;
  run_to(309);
  write_ok(4, TT_CALO_SNAP_AT, 310);
  run_to(311);
  CHECK(tb.out[302].words[5] == 0, "second frame of a crossing is discarded");
  CHECK(read_ok(2, TT_CALO_SLIPS(3)) == 1, "second frame counts one slip");
  CHECK(read_ok(2, TT_CALO_SLIPS(2)) == 0, "other links no slip");
  /* a snapshot requested for its own crossing is late */
  CHECK(read_ok(2, TT_CALO_LATE_REQUESTS) == 1, "late snapshot request counted");
}

static void hook_spacing(int phase) {
  if (tb.now == 290 && phase == 3) {
    write_ok(phase, TT_CALO_HT(0), 200);
    write_ok(phase + 1, TT_CALO_SWAP_AT, 300);
  }
  if (tb.now == 301 && phase == 3) {
    write_ok(phase, TT_CALO_HT(0), 50);
    write_ok(phase + 1, TT_CALO_SWAP_AT, 303);
  }
  if (tb.now == 305 && phase == 2) write_ok(phase, TT_CALO_HT(0), 60);
  if (tb.now == 307 && phase == 8) write_ok(phase, TT_CALO_HT(0), 70);
  if (tb.now == 308 && phase == 0) write_ok(phase, TT_CALO_HT(0), 250);
}

static void test_spacing(void) {
  start(16, 16, 256, 16);
  for (int m = 280; m < 330; m++) tb.raw[m][1][1] = 65;
  tb.hook = hook_spacing;
  run_to(302);
  uint32_t status_pending = read_ok(5, TT_CALO_STATUS);
  run_to(307);
  uint32_t status_307 = read_ok(5, TT_CALO_STATUS);
  run_to(308);
  uint32_t status_308 = read_ok(5, TT_CALO_STATUS);
  run_to(320);
  CHECK(status_pending == (TT_CALO_STATUS_LOCKED | TT_CALO_STATUS_RUNNING | TT_CALO_STATUS_STARTED |
                           TT_CALO_STATUS_SWAP_PENDING),
        "STATUS 0x%x with a swap pending", status_pending);
  CHECK(status_307 & TT_CALO_STATUS_SWAP_PENDING, "swap still pending in 307");
  CHECK(!(status_308 & TT_CALO_STATUS_SWAP_PENDING), "swap raised at 308");
  int ok = 1;
  for (int m = 280; m < 300; m++) ok &= (tb.out[m].words[0] & 1) == 1;
  CHECK(ok, "HT0 of reset value before the first swap");
  ok = 1;
  for (int m = 300; m < 308; m++) ok &= (tb.out[m].words[0] & 1) == 0;
  CHECK(ok, "HT0 = 200 from 300 to 307");
  /* the shadow of writes completed before 308 is 70 */
  ok = 1;
  for (int m = 308; m < 315; m++) ok &= (tb.out[m].words[0] & 1) == 0;
  CHECK(ok, "HT0 = 70 from 308, the write in 308 waits for the next swap");
  CHECK(read_ok(3, TT_CALO_HT(0)) == 250, "HT0 reads back the last write");
}

/* TABLE WRITES */
static void hook_table(int phase) {
  int err;
  switch ((int)tb.now) {
    case 250:
      if (phase == 2) {
        write_ok(phase, TT_CALO_TABLE_ADDR, 0x050A);
        err = tt_calo_model_apb_write(phase + 2, TT_CALO_TABLE_DATA, 200, 0xF);
        CHECK(err == 1, "table write refused in the start-up interval");
        CHECK(read_ok(phase + 4, TT_CALO_TABLE_ADDR) == 0x050A, "refused access does not step");
      }
      break;
    case 299:
      if (phase == 0) {
        err = tt_calo_model_apb_write(phase, TT_CALO_TABLE_DATA, 200, 0xF);
        CHECK(err == 0, "table write before the first swap taken");
        CHECK(read_ok(phase + 2, TT_CALO_TABLE_ADDR) == 0x050B, "TABLE_ADDR steps after a write");
      }
      if (phase == 4) write_ok(phase, TT_CALO_SWAP_AT, 310);
      break;
    case 319:
      if (phase == 5) write_ok(phase, TT_CALO_TABLE_ADDR, 0x050A);
      break;
    case 320:
      if (phase == 1) {
        err = tt_calo_model_apb_write(phase, TT_CALO_TABLE_DATA, 100, 0xF);
        CHECK(err == 1, "table write to an unmasked tower after the start refused");
        CHECK(read_ok(phase + 3, TT_CALO_TABLE_ADDR) == 0x050A, "refused write does not step");
      }
      if (phase == 6) {
        write_ok(phase, TT_CALO_SW_MASK(0), 0x0020);
        write_ok(phase + 2, TT_CALO_SWAP_AT, 330);
      }
      break;
    case 331:
      if (phase == 0) {
        err = tt_calo_model_apb_write(phase, TT_CALO_TABLE_DATA, 100, 0xF);
        CHECK(err == 1, "table write refused while aligned crossing b-1 is unmasked");
      }
      break;
    case 332:
      if (phase == 1) {
        err = tt_calo_model_apb_write(phase, TT_CALO_TABLE_DATA, 100, 0xF);
        CHECK(err == 0, "table write to a masked tower taken");
        CHECK(tt_calo_model_table(5, 10) == 100, "entry written");
      }
      if (phase == 5) write_ok(phase, TT_CALO_TABLE_ADDR, 0x05FF);
      break;
    case 333:
      if (phase == 0) {
        write_ok(phase, TT_CALO_TABLE_DATA, 0); /* masked, so taken */
        CHECK(read_ok(phase + 2, TT_CALO_TABLE_ADDR) == 0x0500, "raw field wraps within the tower");
      }
      if (phase == 5) write_ok(phase, TT_CALO_TABLE_ADDR, 0x0510);
      break;
    case 334:
      if (phase == 1) {
        int data = -1;
        CHECK(tt_calo_model_apb_read(phase, TT_CALO_TABLE_DATA, &data) == 1 && data == 0x10,
              "table read returns the identity entry: 0x%x", data);
        CHECK(read_ok(phase + 2, TT_CALO_TABLE_ADDR) == 0x0511, "TABLE_ADDR steps after a read");
      }
      break;
    default:
      break;
  }
}

static void test_table(void) {
  start(16, 16, 256, 16);
  for (int m = 280; m < 340; m++) tb.raw[m][0][5] = 10;
  tb.hook = hook_table;
  run_to(345);
  CHECK(tb.out[297].words[5] == 10, "aligned crossing b-1 uses the old entry: %u", tb.out[297].words[5]);
  CHECK(tb.out[298].words[5] == 200, "aligned crossing b uses the new entry: %u", tb.out[298].words[5]);
  CHECK(tb.out[329].words[5] == 200, "unmasked before the swap");
  CHECK(tb.out[330].words[5] == 0, "masked tower reads zero");
}

/* TABLE ACCESS AT THE END OF THE START-UP INTERVAL */
static void hook_startup_slot(int phase) {
  int data = -1;
  if (tb.now == 255 && phase == 3) write_ok(phase, TT_CALO_TABLE_ADDR, 0x0207);
  if (tb.now == 256 && phase == 0) {
    CHECK(tt_calo_model_apb_write(phase, TT_CALO_TABLE_DATA, 99, 0xF) == 1,
          "table write with its slot in crossing 255 refused in crossing 256");
    CHECK(tt_calo_model_apb_read(phase, TT_CALO_TABLE_DATA, &data) == 2 && data == 0,
          "table read with its slot in crossing 255 refused");
    CHECK(read_ok(phase + 2, TT_CALO_TABLE_ADDR) == 0x0207, "refused access does not step");
  }
  if (tb.now == 257 && phase == 0) {
    CHECK(tt_calo_model_apb_write(phase, TT_CALO_TABLE_DATA, 99, 0xF) == 0,
          "table write with its slot in crossing 256 taken");
    CHECK(tt_calo_model_table(2, 7) == 99, "entry written in crossing 257");
  }
}

static void test_startup_slot(void) {
  start(16, 16, 256, 16);
  tb.hook = hook_startup_slot;
  run_to(258);
}

/* REQUESTS BEFORE CROSSING 0 */
static void test_early_requests(void) {
  static const uint32_t values[3] = {0u, 0xFFFFFFFFu, 1u};
  for (int k = 0; k < 3; k++) {
    start(16, 16, 256, 16);
    uint32_t v = values[k];
    write_ok(-1, TT_CALO_EVT_RESET_VALUE, v);
    write_ok(-1, TT_CALO_XID_LOAD_VALUE, v);
    write_ok(-1, TT_CALO_SNAP_AT, 40); /* replaced below */
    write_ok(-1, TT_CALO_SWAP_AT, v);
    write_ok(-1, TT_CALO_SNAP_AT, v);
    write_ok(-1, TT_CALO_PTR_RESET_AT, v);
    write_ok(-1, TT_CALO_XID_LOAD_AT, v);
    uint32_t pending = TT_CALO_STATUS_SWAP_PENDING | TT_CALO_STATUS_SNAP_PENDING |
                       TT_CALO_STATUS_PTR_RESET_PENDING | TT_CALO_STATUS_XID_LOAD_PENDING;
    CHECK(read_ok(-1, TT_CALO_STATUS) == (TT_CALO_STATUS_LOCKED | pending),
          "requests pending before crossing 0, value 0x%08x", v);
    run_to(0);
    uint32_t status0 = read_ok(8, TT_CALO_STATUS);
    uint32_t xid0 = read_ok(8, TT_CALO_XID);
    run_to(1);
    uint32_t status1 = read_ok(0, TT_CALO_STATUS);
    uint32_t xid1 = read_ok(2, TT_CALO_XID);
    run_to(2);
    uint32_t xid2 = read_ok(2, TT_CALO_XID);
    uint32_t expected1 = (v & 0xFFFu) | (v & 0xFFFFu) << 16;
    uint32_t expected2 = ((v + 1u) & 0xFFFu) | ((v + 1u) & 0xFFFFu) << 16;
    CHECK(status0 == (TT_CALO_STATUS_LOCKED | pending), "still pending in crossing 0: 0x%x", status0);
    CHECK(xid0 == 0, "XID in crossing 0 is zero: 0x%08x", xid0);
    CHECK(status1 == (TT_CALO_STATUS_LOCKED | TT_CALO_STATUS_STARTED),
          "every request raised at crossing 1: 0x%x", status1);
    CHECK(xid1 == expected1, "XID in crossing 1 holds the loaded values: 0x%08x", xid1);
    CHECK(xid2 == expected2, "XID in crossing 2: 0x%08x", xid2);
    CHECK(read_ok(3, TT_CALO_LATE_REQUESTS) == 0 && read_ok(5, TT_CALO_IRQ_STATUS) == 0,
          "late requests before crossing 0 are not counted");
    CHECK(read_ok(6, TT_CALO_SWAP_AT) == v, "SWAP_AT reads back the last value written");
  }
}

/* HOT TOWERS */
static void hook_hot(int phase) {
  if (tb.now == 511 && phase == 8) write_ok(phase, TT_CALO_AUTO_MASK(2), 0xFFFF);
  if (tb.now == 530 && phase == 3) write_ok(phase, TT_CALO_AUTO_MASK(1), 0x0002);
}

static void test_hot(void) {
  start(16, 16, 256, 8);
  early_config(TT_CALO_HOT_THRESHOLD, 50);
  early_config(TT_CALO_HOT_LIMIT, 10);
  early_config(TT_CALO_HOT_CTRL, TT_CALO_HOT_CTRL_AUTO_MASK_EN);
  early_config(TT_CALO_IRQ_ENABLE, TT_CALO_IRQ_HOT);
  early_swap();
  for (int m = 300; m < 310; m++) tb.raw[m][1][1] = 60;
  for (int m = 505; m < 540; m++) tb.raw[m][1][1] = 60;
  for (int m = 400; m < 411; m++) tb.raw[m][2][7] = 50;
  tb.hook = hook_hot;
  run_to(512);
  uint32_t hot_512 = read_ok(2, TT_CALO_HOT(1));
  int irq_512 = tb.irq[8];
  run_to(513);
  uint32_t hot_513 = read_ok(2, TT_CALO_HOT(1));
  uint32_t hot_row2 = read_ok(3, TT_CALO_HOT(2));
  uint32_t mask_513 = read_ok(4, TT_CALO_AUTO_MASK(1));
  uint32_t mask_row2 = read_ok(5, TT_CALO_AUTO_MASK(2));
  run_to(514);
  int irq_514 = tb.irq[1];
  write_ok(4, TT_CALO_SNAP_AT, 515);
  run_to(516);
  uint32_t events = read_ok(2, TT_CALO_HOT_EVENTS);
  run_to(540);
  uint32_t mask_after_clear = read_ok(2, TT_CALO_AUTO_MASK(1));
  run_to(545);

  /* window 0 is aligned crossings 256 to 511: tower (1, 1) has 10 + 7 crossings at 60 */
  CHECK(hot_512 == 0 && hot_513 == 0x2, "HOT[1] replaced at phase 0 of 513: 0x%x 0x%x", hot_512, hot_513);
  CHECK(hot_row2 == 0x80, "tower (2, 7) at 50 in 11 crossings is hot: 0x%x", hot_row2);
  CHECK(mask_513 == 0x2 && mask_row2 == 0x80, "AUTO_MASK set with the flags: 0x%x 0x%x", mask_513, mask_row2);
  CHECK(events == 2, "HOT_EVENTS %u", events);
  CHECK(!irq_512 && irq_514, "hot sticky bit at phase 0 of 514");
  CHECK(tb.out[511].words[5] == 60 && tb.out[512].words[5] == 0, "masked from aligned crossing 512");
  CHECK(mask_after_clear == 0, "AUTO_MASK cleared by a write of one");
  /* the clear is seen from phase 4 of 530, so the sample at phase 0 of 531 is unmasked */
  CHECK(tb.out[529].words[5] == 0 && tb.out[530].words[5] == 60, "clear in 530 unmasks aligned 530");
}

static void test_hot_without_mask(void) {
  start(8, 16, 64, 8);
  early_config(TT_CALO_HOT_LIMIT, 255);
  early_swap();
  run_to(513);
  /* threshold 0 counts all 256 crossings of window 0 */
  CHECK(read_ok(2, TT_CALO_HOT(0)) == 0xFFFF && read_ok(3, TT_CALO_HOT(7)) == 0xFFFF, "every tower hot");
  CHECK(read_ok(4, TT_CALO_HOT(8)) == 0, "row beyond N_ETA reads zero");
  CHECK(read_ok(5, TT_CALO_AUTO_MASK(0)) == 0, "no automatic mask without AUTO_MASK_EN");
  write_ok(6, TT_CALO_SNAP_AT, 514);
  run_to(518);
  CHECK(read_ok(2, TT_CALO_HOT_EVENTS) == 128, "HOT_EVENTS counts 128 newly hot towers");
  CHECK(tb.out[512].words[7] == 0, "link status without masks");
}

/* STICKY BITS */
static void hook_sticky(int phase) {
  if ((tb.now == 300 || tb.now == 310) && phase == 4) {
    uint32_t frame[5] = {0, 0, 0, 0, 0};
    tt_calo_model_frame(phase, 6, frame); /* CRC of zero bits is not zero */
  }
  if (tb.now == 302 && phase == 0) write_ok(phase, TT_CALO_IRQ_STATUS, TT_CALO_IRQ_ALL);
  if (tb.now == 312 && phase == 3) write_ok(phase, TT_CALO_IRQ_STATUS, TT_CALO_IRQ_ALL);
}

static void test_sticky(void) {
  start(16, 16, 256, 16);
  early_config(TT_CALO_IRQ_ENABLE, TT_CALO_IRQ_CRC_ERROR);
  tb.hook = hook_sticky;
  run_to(301);
  int irq_301 = tb.irq[8];
  run_to(302);
  int irq_302[9];
  memcpy(irq_302, tb.irq, sizeof(irq_302));
  uint32_t kept = read_ok(4, TT_CALO_IRQ_STATUS);
  run_to(312);
  int irq_312[9];
  memcpy(irq_312, tb.irq, sizeof(irq_312));
  uint32_t cleared = read_ok(6, TT_CALO_IRQ_STATUS);
  CHECK(!irq_301 && !irq_302[0] && irq_302[1], "irq_o one cycle after the CRC bit is set");
  CHECK(kept == TT_CALO_IRQ_CRC_ERROR, "bit set in the cycle of the clear stays: 0x%x", kept);
  CHECK(irq_312[4] && !irq_312[5], "clear at phase 3 lowers irq_o at phase 5");
  CHECK(cleared == 0, "IRQ_STATUS cleared: 0x%x", cleared);
  int data = 0;
  write_ok(7, TT_CALO_SNAP_AT, 313);
  run_to(313);
  int known = tt_calo_model_apb_read(1, TT_CALO_CRC_ERRORS(6), &data);
  int alt = tt_calo_model_read_alt();
  CHECK(known == 0 && ((data == 2 && alt == 0) || (data == 0 && alt == 2)),
        "snapshot read at phase 1 may return either copy: %d %d %d", known, data, alt);
  CHECK(read_ok(2, TT_CALO_CRC_ERRORS(6)) == 2, "snapshot read at phase 2 returns the new copy");
}

/* POINTER RESET, CROSSING-ID LOAD AND TIMEBASE READS */
static void hook_timebase(int phase) {
  if (tb.now == 280 && phase == 2) {
    write_ok(phase, TT_CALO_EVT_RESET_VALUE, 0xFFFE);
    write_ok(phase + 2, TT_CALO_PTR_RESET_AT, 300);
  }
}

static void test_timebase(void) {
  start(16, 16, 256, 16);
  tb.hook = hook_timebase;
  int data = -1;
  CHECK(tt_calo_model_apb_read(-1, TT_CALO_XNUM, &data) == 1 && data == 0, "XNUM before crossing 0");
  CHECK(tt_calo_model_tready(-1) == 0, "tready low before crossing 0");
  tb.raw[301][4][4] = 33;
  request(302, 0xFFFF, 7);
  request(306, 0xFFFF, 8);
  run_to(255);
  CHECK(!tb.tready[8] && !(read_ok(3, TT_CALO_STATUS) & TT_CALO_STATUS_RUNNING), "start-up at 255");
  run_to(256);
  CHECK(tb.tready[0] && (read_ok(3, TT_CALO_STATUS) & TT_CALO_STATUS_RUNNING), "running at 256");
  run_to(299);
  CHECK(read_ok(3, TT_CALO_STATUS) & TT_CALO_STATUS_PTR_RESET_PENDING, "pointer reset pending");
  run_to(302);
  uint32_t xid = read_ok(3, TT_CALO_XID);
  CHECK(xid == (302u | 0u << 16), "XID after the pointer reset 0x%08x", xid);
  CHECK(read_ok(4, TT_CALO_XNUM) == 302, "XNUM");
  CHECK(tt_calo_model_evt_addr(300) == 0xFFFE && tt_calo_model_evt_addr(301) == 0xFFFF, "E after reset");
  run_to(310);
  const received_t *rec = record_with_tag(7);
  CHECK(rec && rec->beats == 1, "record of 301 requested in 302 is not held yet");
  rec = record_with_tag(8);
  CHECK(rec && rec->beats == 9 && get_bits(rec->beat[1 + 4], 8 * 8, 8) == 33,
        "record of event address 0xFFFF held in 307");
}

/* REGISTER ACCESS */
static void test_registers(void) {
  start(8, 4, 64, 8);
  int data = 0;
  CHECK(tt_calo_model_apb_read(-1, TT_CALO_ID, &data) == 1 && (uint32_t)data == 0x54430001u, "ID");
  CHECK(tt_calo_model_apb_read(-1, TT_CALO_PARAMS, &data) == 1 &&
            (uint32_t)data == (8u | 4u << 8 | 64u << 16 | 8u << 27),
        "PARAMS 0x%08x", (uint32_t)data);
  CHECK(tt_calo_model_apb_write(-1, TT_CALO_ID, 0, 0xF) == 1, "write to ID refused");
  CHECK(tt_calo_model_apb_write(-1, TT_CALO_HT(0) + 2, 0, 0xF) == 1, "misaligned write refused");
  CHECK(tt_calo_model_apb_read(-1, TT_CALO_HT(0) + 1, &data) == 2, "misaligned read refused");
  CHECK(tt_calo_model_apb_write(-1, TT_CALO_HT(0), 5, 0x7) == 1, "partial strobe refused");
  CHECK(tt_calo_model_apb_read(-1, 0x0008, &data) == 2, "0x0008 unmapped");
  CHECK(tt_calo_model_apb_read(-1, 0x5000, &data) == 2, "page 5 unmapped");
  CHECK(tt_calo_model_apb_write(-1, TT_CALO_HOT(12), 0, 0xF) == 1, "HOT of a missing row read-only");
  CHECK(tt_calo_model_apb_write(-1, TT_CALO_SW_MASK(12), 0xFFFF, 0xF) == 0, "SW_MASK of a missing row");
  CHECK(tt_calo_model_apb_read(-1, TT_CALO_SW_MASK(12), &data) == 1 && data == 0, "reads zero");
  CHECK(tt_calo_model_apb_write(-1, TT_CALO_HT(0), 0x1FF, 0xF) == 0, "HT0 write");
  CHECK(tt_calo_model_apb_read(-1, TT_CALO_HT(0), &data) == 1 && data == 0xFF, "HT0 bits above 7 zero");
  CHECK(tt_calo_model_apb_read(-1, TT_CALO_MISSING(12), &data) == 1 && data == 0, "counter of a missing row");
  CHECK(tt_calo_model_apb_read(-1, TT_CALO_TABLE_DATA, &data) == 2 && data == 0, "table read at start-up");
  CHECK(tt_calo_model_apb_read(-1, TT_CALO_HOT_LIMIT, &data) == 1 && data == 0x10000, "HOT_LIMIT reset");
  CHECK(tt_calo_model_apb_read(-1, TT_CALO_ALIGN_LATENCY, &data) == 1 && data == 4, "ALIGN_LATENCY reset");
}

/* CROSSING-ID LOAD */
static void hook_load(int phase) {
  if (tb.now == 290 && phase == 2) {
    write_ok(phase, TT_CALO_XID_LOAD_VALUE, 100);
    write_ok(phase + 2, TT_CALO_XID_LOAD_AT, 300);
  }
  if (tb.now == 309 && phase == 2) write_ok(phase, TT_CALO_SNAP_AT, 310);
}

static void test_load(void) {
  start(16, 16, 256, 16);
  tb.load_at = 300;
  tb.load_shift = 100 - 300;
  tb.hook = hook_load;
  for (int m = 290; m < 310; m++) tb.raw[m][0][0] = 1;
  run_to(311);
  CHECK(tt_calo_model_aligned_xid(300) == 96, "A(300) = 96 after the load: %d", tt_calo_model_aligned_xid(300));
  CHECK(tb.out[299].sent == 1 && tb.out[299].words[7] == 0 && tb.out[299].words[5] == 1, "crossing 299 intact");
  CHECK(tb.out[300].sent == 1 && tb.out[300].xid == 96, "crossing 300 sent with ID 96");
  CHECK(tb.out[300].words[7] == 0xFFFF && tb.out[300].words[5] == 0, "jump: every link missing in 300");
  CHECK(tb.out[301].words[7] == 0 && tb.out[301].words[5] == 1, "crossing 301 aligned again");
  /* The frame sent in 299 already carries the new ID, so its offset moves and it counts a slip. */
  CHECK(read_ok(2, TT_CALO_MISSING(0)) == 1, "one missing frame");
  CHECK(read_ok(4, TT_CALO_SLIPS(0)) == 1, "one slip for the frame of 299");
}

/* REQUEST FIFO AND THE TWO-RECORD LIMIT */
static int offered;

static void hook_fifo(int phase) {
  if (tb.now < 400 || tb.now > 405) return;
  if (!tt_calo_model_tready(phase)) return;
  tt_calo_model_request(phase, (int)((unsigned)(300 + offered) | (unsigned)offered << 16));
  offered++;
}

static void test_fifo(void) {
  start(16, 16, 256, 16);
  offered = 0;
  tb.hold_beats = 1;
  tb.hook = hook_fifo;
  run_to(420);
  int accepted_held = offered;
  int low_at_end = !tb.tready[8];
  tb.hold_beats = 0;
  tb.hook = NULL;
  run_to(460);
  write_ok(2, TT_CALO_SNAP_AT, 461);
  run_to(462);

  /* two records are read, in 401 and 402, and sixteen requests wait */
  CHECK(accepted_held == 18, "requests accepted with the records held: %d", accepted_held);
  CHECK(low_at_end, "tready low with sixteen requests waiting");
  CHECK(tb.n_records == 18, "every request answered: %d records", tb.n_records);
  int in_order = 1;
  for (int i = 0; i < tb.n_records; i++)
    if (get_bits(tb.records[i].beat[0], TT_CALO_REC_TAG_LSB, 8) != (unsigned)i ||
        get_bits(tb.records[i].beat[0], TT_CALO_REC_EVT_LSB, 16) != (unsigned)(300 + i) ||
        tb.records[i].beats != 9)
      in_order = 0;
  CHECK(in_order, "records in the order of acceptance, all OK");
  CHECK(read_ok(3, TT_CALO_RECORDS_OK) == 18 && read_ok(5, TT_CALO_RECORDS_NOT_HELD) == 0, "record counters");
}

int main(void) {
  test_crc();
  test_single_tower(16, 16, 256);
  test_single_tower(8, 4, 64);
  test_single_tower(12, 32, 1024);
  test_clusters(16);
  test_clusters(8);
  test_clusters(12);
  test_jets(16);
  test_jets(8);
  test_delay();
  test_window(16);
  test_window(4);
  test_window(32);
  test_reach(16, 256);
  test_reach(8, 64);
  test_reach(12, 1024);
  test_second_frame();
  test_spacing();
  test_table();
  test_startup_slot();
  test_early_requests();
  test_hot();
  test_hot_without_mask();
  test_sticky();
  test_timebase();
  test_registers();
  test_load();
  test_fifo();
  printf("%d checks, %d failed\n", checks, failures);
  return failures ? 1 : 0;
}
