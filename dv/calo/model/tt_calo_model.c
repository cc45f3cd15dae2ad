#include "tt_calo_model.h"

#include <string.h>

#include "../../../sw/include/tt_calo_regs.h"

/* FIXED SIZES */
#define MAX_ETA TT_CALO_MAX_ETA
#define N_PHI TT_CALO_N_PHI
#define MAX_TOWERS TT_CALO_MAX_TOWERS
#define N_WORDS TT_CALO_N_OUT
#define INIT_XINGS TT_CALO_INIT_XINGS
#define SPACING TT_CALO_SWAP_SPACING
#define REQ_DEPTH TT_CALO_REQ_DEPTH
#define HISTORY 64 /* recent crossings, covers D + 5 and the table slot */
#define SLOT_RING 64
#define MAX_RING 1024
#define RECORD_QUEUE 4
#define EVENT_RING 8
#define BEAT_WORDS 8

/* CONFIGURATION */
typedef struct {
  uint32_t align_latency;
  uint32_t hot_threshold;
  uint32_t hot_limit;
  uint32_t hot_ctrl;
  uint32_t ht[3];
  uint32_t cluster_seed;
  uint32_t ct[3];
  uint32_t jp[3];
  uint32_t et[2];
  uint32_t out_delay;
  uint32_t sw_mask[MAX_ETA];
} config_t;

typedef struct {
  uint32_t crc[MAX_ETA];
  uint32_t slips[MAX_ETA];
  uint32_t missing[MAX_ETA];
  uint32_t hot_events;
  uint32_t crossings_sent;
  uint32_t dropped;
  uint32_t records_ok;
  uint32_t records_not_held;
  uint32_t timing_faults;
  uint32_t late_requests;
} counters_t;

/* PER-CROSSING STATE */
typedef struct {
  long long number;
  int local;
  int evt;
  int aligned;
  config_t cfg;                /* active for aligned crossing number */
  uint16_t auto_mask[MAX_ETA]; /* at phase 0 of port crossing number+1 */
  int link_valid[MAX_ETA];
  uint8_t raw[MAX_TOWERS];
  int done;
  uint8_t et[MAX_TOWERS];
  uint16_t words[N_WORDS];
  uint16_t link_status;
} crossing_t;

typedef struct {
  long long target; /* crossing that reads the slot, -1 for a placeholder */
  uint8_t payload[N_PHI];
} align_slot_t;

typedef struct {
  long long newest; /* newest aligned crossing marked in the slot, -1 for none */
  int evt;
  int aligned;
  uint16_t link_status;
  uint16_t words[N_WORDS];
  uint8_t et[MAX_TOWERS];
} ring_slot_t;

typedef struct {
  uint32_t value;
  int pending;
  long long due;
} request_t;

typedef struct {
  uint32_t tdata;
  long long accepted;
} fifo_entry_t;

typedef struct {
  int beats;
  int sent;
  uint32_t beat[9][BEAT_WORDS];
} record_t;

static struct {
  int n_eta;
  int align_depth;
  int ring_depth;
  int hot_log2;

  /* time */
  long long q; /* -1 before crossing 0 */
  int phase;

  crossing_t history[HISTORY];

  /* configuration */
  config_t shadow;
  config_t active;
  request_t swap;
  request_t snap;
  request_t ptr_reset;
  request_t xid_load;
  long long last_swap;
  long long last_snap;
  long long started;
  uint32_t evt_reset_value;
  uint32_t xid_load_value;

  /* alignment */
  align_slot_t slots[MAX_ETA][SLOT_RING];
  int offset_valid[MAX_ETA];
  int offset[MAX_ETA];
  long long last_good[MAX_ETA];

  /* tables and hot monitors */
  uint8_t table[MAX_TOWERS][256];
  uint32_t table_addr;
  uint32_t hot_count[MAX_TOWERS];
  uint16_t hot[MAX_ETA];
  uint16_t auto_mask[MAX_ETA];
  uint16_t auto_clear[MAX_ETA];

  /* counters */
  counters_t live;
  counters_t snap_copy;
  counters_t snap_old;

  /* interrupt */
  uint32_t irq_status;
  uint32_t irq_enable;
  uint32_t irq_enable_next;
  uint32_t irq_clear;
  uint32_t irq_set_now;
  uint32_t irq_events[EVENT_RING];
  int irq_out;

  /* output */
  long long newest_out;
  int frames_valid;
  uint32_t frames[11];

  /* ring and readout */
  ring_slot_t ring[MAX_RING];
  fifo_entry_t fifo[REQ_DEPTH];
  int fifo_head;
  int fifo_count;
  int fifo_start;
  record_t records[RECORD_QUEUE];
  int record_head;
  int record_count;

  int read_alt;
  int locked;
} m;

/* BIT HELPERS */
static void put_bits(uint32_t *words, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((value >> i) & 1u)
      words[bit >> 5] |= 1u << (bit & 31);
    else
      words[bit >> 5] &= ~(1u << (bit & 31));
  }
}

static uint32_t get_bits(const uint32_t *words, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= ((words[bit >> 5] >> (bit & 31)) & 1u) << i;
  }
  return value;
}

static uint16_t crc16(const uint32_t *words, int msb, int lsb) {
  uint16_t crc = TT_CALO_CRC_INIT;
  for (int i = msb; i >= lsb; i--) {
    unsigned bit = (words[i >> 5] >> (i & 31)) & 1u;
    unsigned feedback = ((crc >> 15) & 1u) ^ bit;
    crc = (uint16_t)(crc << 1);
    if (feedback) crc ^= TT_CALO_CRC_POLY;
  }
  return crc;
}

static int popcount16(unsigned value) {
  int n = 0;
  for (; value; value &= value - 1) n++;
  return n;
}

static unsigned thermometer(int n) { return n >= 4 ? 0xFu : (1u << n) - 1u; }

static crossing_t *crossing_at(long long number) { return &m.history[number & (HISTORY - 1)]; }

static int in_history(long long number) {
  return number >= 0 && number <= m.q && m.q - number < HISTORY &&
         crossing_at(number)->number == number;
}

/* EVENTS AND COUNTERS */
static void raise_event(long long handled, int bit) {
  if (handled >= INIT_XINGS && bit >= 0) m.irq_events[handled & (EVENT_RING - 1)] |= 1u << bit;
}

static void count(uint32_t *counter, long long handled, int bit) {
  if (handled < INIT_XINGS) return;
  (*counter)++;
  raise_event(handled, bit);
}

/* CYCLES */
/* Writes completed in a cycle become visible in the next one, so the registered irq_o and the
   start-of-cycle FIFO count are taken before they are applied. */
static void step_cycle(void) {
  m.irq_out = (m.irq_status & m.irq_enable) != 0;
  m.irq_status &= ~m.irq_clear;
  m.irq_clear = 0;
  m.irq_enable = m.irq_enable_next;
  for (int r = 0; r < MAX_ETA; r++) {
    m.auto_mask[r] &= (uint16_t)~m.auto_clear[r];
    m.auto_clear[r] = 0;
  }
  m.irq_set_now = 0;
  m.fifo_start = m.fifo_count;
}

static void advance_to(int phase) {
  if (m.q < 0 || phase < 0 || phase > 8) return;
  while (m.phase < phase) {
    step_cycle();
    m.phase++;
  }
}

/* STAGES L TO O OF ONE ALIGNED CROSSING */
static void compute_words(crossing_t *x) {
  const config_t *cfg = &x->cfg;
  int n = m.n_eta;
  const uint8_t *et = x->et;

  /* high towers and total */
  unsigned largest = 0;
  unsigned total = 0;
  for (int t = 0; t < 16 * n; t++) {
    if (et[t] > largest) largest = et[t];
    total += et[t];
  }
  unsigned word0 = largest << 8;
  for (int i = 0; i < 3; i++)
    if (largest >= cfg->ht[i]) word0 |= 1u << i;
  if (total >= cfg->et[0]) word0 |= TT_CALO_FLAGS_ET0;
  if (total >= cfg->et[1]) word0 |= TT_CALO_FLAGS_ET1;

  /* cluster sums */
  unsigned sum[MAX_ETA][N_PHI];
  int rows = n - 1;
  for (int r = 0; r < rows; r++)
    for (int c = 0; c < N_PHI; c++) {
      int c1 = (c + 1) & 15;
      sum[r][c] = et[16 * r + c] + et[16 * (r + 1) + c] + et[16 * r + c1] + et[16 * (r + 1) + c1];
    }

  /* local maxima */
  int clusters[3] = {0, 0, 0};
  for (int r = 0; r < rows; r++)
    for (int c = 0; c < N_PHI; c++) {
      unsigned s = sum[r][c];
      if (s < cfg->cluster_seed) continue;
      int peak = 1;
      for (int dr = -1; dr <= 1 && peak; dr++)
        for (int dc = -1; dc <= 1; dc++) {
          int rr = r + dr;
          if ((dr == 0 && dc == 0) || rr < 0 || rr >= rows) continue;
          unsigned other = sum[rr][(c + dc + 16) & 15];
          int strict = dr == 1 || (dr == 0 && dc == 1);
          if (strict ? !(s > other) : !(s >= other)) {
            peak = 0;
            break;
          }
        }
      if (!peak) continue;
      for (int i = 0; i < 3; i++)
        if (s >= cfg->ct[i]) clusters[i]++;
    }
  unsigned word1 = 0;
  for (int i = 0; i < 3; i++) word1 |= thermometer(clusters[i]) << (4 * i);

  /* blocks and patches */
  unsigned block[MAX_ETA / 4][4];
  for (int i = 0; i < n / 4; i++)
    for (int j = 0; j < 4; j++) {
      unsigned b = 0;
      for (int r = 4 * i; r < 4 * i + 4; r++)
        for (int c = 4 * j; c < 4 * j + 4; c++) b += et[16 * r + c];
      block[i][j] = b;
    }
  unsigned mask[2] = {0, 0};
  int jets[3] = {0, 0, 0};
  unsigned best = 0;
  int best_index = 0;
  for (int i = 0; i < n / 4 - 1; i++)
    for (int j = 0; j < 4; j++) {
      int j1 = (j + 1) & 3;
      unsigned patch = block[i][j] + block[i + 1][j] + block[i][j1] + block[i + 1][j1];
      int index = 4 * i + j;
      for (int k = 0; k < 3; k++)
        if (patch >= cfg->jp[k]) {
          jets[k]++;
          if (k < 2) mask[k] |= 1u << index;
        }
      if (index == 0 || patch > best) {
        best = patch;
        best_index = index;
      }
    }
  unsigned word4 = 0;
  for (int k = 0; k < 3; k++) word4 |= thermometer(jets[k]) << (4 * k);

  x->words[0] = (uint16_t)word0;
  x->words[1] = (uint16_t)word1;
  x->words[2] = (uint16_t)mask[0];
  x->words[3] = (uint16_t)mask[1];
  x->words[4] = (uint16_t)word4;
  x->words[5] = (uint16_t)total;
  x->words[6] = (uint16_t)(((best / 4) & 0xFFFu) | ((unsigned)best_index << 12));
  x->words[7] = x->link_status;
}

static void hot_monitor(crossing_t *x) {
  const config_t *cfg = &x->cfg;
  long long window = 1ll << m.hot_log2;
  for (int t = 0; t < 16 * m.n_eta; t++)
    if (x->et[t] >= cfg->hot_threshold) m.hot_count[t]++;
  if (((x->number - INIT_XINGS) & (window - 1)) != window - 1) return;

  /* window end, seen at phase 0 of port crossing w+2 */
  for (int r = 0; r < m.n_eta; r++) {
    uint16_t flags = 0;
    for (int c = 0; c < N_PHI; c++)
      if (m.hot_count[16 * r + c] > cfg->hot_limit) flags |= (uint16_t)(1u << c);
    uint16_t newly = flags & (uint16_t)~m.hot[r];
    for (int k = popcount16(newly); k > 0; k--)
      count(&m.live.hot_events, x->number + 1, TT_CALO_IRQ_HOT_BIT);
    m.hot[r] = flags;
    if (cfg->hot_ctrl & TT_CALO_HOT_CTRL_AUTO_MASK_EN) m.auto_mask[r] |= flags;
  }
  memset(m.hot_count, 0, sizeof(m.hot_count));
}

/* Runs at phase 0 of port crossing number+2, after every table write of slot number or
   earlier has completed. */
static void finish_crossing(crossing_t *x) {
  const config_t *cfg = &x->cfg;
  x->link_status = 0;
  memset(x->et, 0, sizeof(x->et));
  for (int r = 0; r < m.n_eta; r++) {
    uint16_t masked = (uint16_t)(cfg->sw_mask[r] | x->auto_mask[r]);
    if (!x->link_valid[r] || masked == 0xFFFFu) x->link_status |= (uint16_t)(1u << r);
    for (int c = 0; c < N_PHI; c++) {
      int t = 16 * r + c;
      if (x->link_valid[r] && !((masked >> c) & 1u)) x->et[t] = m.table[t][x->raw[t]];
    }
  }
  compute_words(x);
  x->done = 1;
  if (x->number < INIT_XINGS) return;

  ring_slot_t *slot = &m.ring[x->evt & (m.ring_depth - 1)];
  if (slot->newest == x->number) {
    slot->link_status = x->link_status;
    memcpy(slot->words, x->words, sizeof(slot->words));
    memcpy(slot->et, x->et, sizeof(slot->et));
  }
  hot_monitor(x);
}

/* ALIGNMENT READ, STAGE A */
static void read_slots(crossing_t *x) {
  int jump = x->number > 0 &&
             x->aligned != ((crossing_at(x->number - 1)->aligned + 1) & 0xFFF);
  if (jump) {
    for (int r = 0; r < MAX_ETA; r++) {
      for (int k = 0; k < SLOT_RING; k++) m.slots[r][k].target = -1;
      m.offset_valid[r] = 0;
    }
  }
  memset(x->raw, 0, sizeof(x->raw));
  for (int r = 0; r < MAX_ETA; r++) {
    align_slot_t *slot = &m.slots[r][x->number & (SLOT_RING - 1)];
    x->link_valid[r] = 0;
    if (r >= m.n_eta) continue;
    if (slot->target == x->number) {
      x->link_valid[r] = 1;
      memcpy(&x->raw[16 * r], slot->payload, N_PHI);
    } else {
      count(&m.live.missing[r], x->number, TT_CALO_IRQ_MISSING_BIT);
    }
    slot->target = -1;
  }
}

/* OUTPUT DELAY LINE */
static void send_frames(void) {
  long long q = m.q;
  unsigned delay = q >= 5 ? crossing_at(q - 5)->cfg.out_delay : 0;
  long long due = q - 5 - (long long)delay;
  m.frames_valid = 0;
  memset(m.frames, 0, sizeof(m.frames));
  if (due < INIT_XINGS || due <= m.newest_out) return;
  for (long long k = m.newest_out + 1; k < due; k++)
    count(&m.live.dropped, q, TT_CALO_IRQ_DROPPED_BIT);
  m.newest_out = due;
  count(&m.live.crossings_sent, q, -1);

  crossing_t *x = crossing_at(due);
  for (int w = 0; w < N_WORDS; w++) {
    uint32_t frame[2] = {0, 0};
    put_bits(frame, TT_CALO_OUT_WORD_LSB, 16, x->words[w]);
    put_bits(frame, TT_CALO_OUT_XID_LSB, 12, (uint32_t)x->aligned);
    put_bits(frame, 0, 16, crc16(frame, 43, 16));
    put_bits(m.frames, 44 * w, 32, frame[0]);
    put_bits(m.frames, 44 * w + 32, 12, frame[1]);
  }
  m.frames_valid = 1;
}

/* READOUT */
static void read_record(void) {
  fifo_entry_t *head = &m.fifo[m.fifo_head];
  if (m.q < INIT_XINGS || m.fifo_count == 0 || head->accepted >= m.q || m.record_count > 1)
    return;
  uint32_t tdata = head->tdata;
  m.fifo_head = (m.fifo_head + 1) % REQ_DEPTH;
  m.fifo_count--;

  int evt = (int)(tdata & 0xFFFFu);
  ring_slot_t *slot = &m.ring[evt & (m.ring_depth - 1)];
  int ok = slot->newest >= 0 && slot->evt == evt && slot->newest + 5 <= m.q;

  record_t *rec = &m.records[(m.record_head + m.record_count) % RECORD_QUEUE];
  m.record_count++;
  memset(rec, 0, sizeof(*rec));
  rec->beats = ok ? 9 : 1;
  uint32_t *header = rec->beat[0];
  put_bits(header, TT_CALO_REC_EVT_LSB, 16, (uint32_t)evt);
  put_bits(header, TT_CALO_REC_TAG_LSB, 8, (tdata >> 16) & 0xFFu);
  if (ok) {
    put_bits(header, TT_CALO_REC_XID_LSB, 12, (uint32_t)slot->aligned);
    put_bits(header, TT_CALO_REC_LINK_STATUS_LSB, 16, slot->link_status);
    for (int w = 0; w < N_WORDS; w++) put_bits(header, TT_CALO_REC_WORD_LSB(w), 16, slot->words[w]);
    for (int p = 0; p < 8; p++)
      for (int r = 0; r < m.n_eta; r++) {
        put_bits(rec->beat[1 + p], 8 * (2 * r), 8, slot->et[16 * r + p]);
        put_bits(rec->beat[1 + p], 8 * (2 * r + 1), 8, slot->et[16 * r + p + 8]);
      }
    count(&m.live.records_ok, m.q, -1);
  } else {
    put_bits(header, TT_CALO_REC_STATUS_LSB, 4, TT_CALO_REC_STATUS_NOT_HELD);
    count(&m.live.records_not_held, m.q, TT_CALO_IRQ_NOT_HELD_BIT);
  }
}

/* BUILD AND RESET */
static void reset_config(config_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->align_latency = TT_CALO_ALIGN_LATENCY_RESET;
  cfg->hot_limit = TT_CALO_HOT_LIMIT_RESET;
}

void tt_calo_model_init(int n_eta, int align_depth, int ring_depth, int hot_window_log2) {
  memset(&m, 0, sizeof(m));
  m.n_eta = n_eta;
  m.align_depth = align_depth;
  m.ring_depth = ring_depth;
  m.hot_log2 = hot_window_log2;
  m.q = -1;
  m.phase = -1;
  for (int k = 0; k < HISTORY; k++) m.history[k].number = -1;
  reset_config(&m.shadow);
  reset_config(&m.active);
  m.last_swap = -1;
  m.last_snap = -1;
  m.started = -1;
  for (int r = 0; r < MAX_ETA; r++) {
    for (int k = 0; k < SLOT_RING; k++) m.slots[r][k].target = -1;
    m.last_good[r] = -1;
  }
  for (int t = 0; t < MAX_TOWERS; t++)
    for (int v = 0; v < 256; v++) m.table[t][v] = (uint8_t)v;
  for (int k = 0; k < MAX_RING; k++) m.ring[k].newest = -1;
  m.newest_out = INIT_XINGS - 1;
}

/* CROSSINGS */
static int raise_due(request_t *request, long long last, int spaced) {
  if (!request->pending || m.q < request->due) return 0;
  if (spaced && last >= 0 && m.q < last + SPACING) return 0;
  request->pending = 0;
  return 1;
}

void tt_calo_model_begin_crossing(void) {
  if (m.q >= 0)
    while (m.phase < 8) {
      step_cycle();
      m.phase++;
    }
  step_cycle();
  m.q++;
  m.phase = 0;
  long long q = m.q;

  if (q >= 2 && in_history(q - 2) && !crossing_at(q - 2)->done) finish_crossing(crossing_at(q - 2));

  /* raises */
  int load_xid = 0;
  int reset_pointer = 0;
  if (raise_due(&m.swap, m.last_swap, 1)) {
    m.active = m.shadow;
    m.last_swap = q;
    if (m.started < 0) m.started = q;
  }
  if (raise_due(&m.snap, m.last_snap, 1)) {
    m.snap_old = m.snap_copy;
    m.snap_copy = m.live;
    m.last_snap = q;
  }
  if (raise_due(&m.ptr_reset, -1, 0)) reset_pointer = 1;
  if (raise_due(&m.xid_load, -1, 0)) load_xid = 1;

  /* timebase */
  crossing_t *x = crossing_at(q);
  crossing_t *previous = q > 0 ? crossing_at(q - 1) : NULL;
  memset(x, 0, sizeof(*x));
  x->number = q;
  x->cfg = m.active;
  if (load_xid)
    x->local = (int)(m.xid_load_value & 0xFFFu);
  else
    x->local = previous ? (previous->local + 1) & 0xFFF : 0;
  if (reset_pointer)
    x->evt = (int)(m.evt_reset_value & 0xFFFFu);
  else
    x->evt = previous ? (previous->evt + 1) & 0xFFFF : 0;
  x->aligned = (int)((unsigned)(x->local - (int)x->cfg.align_latency) & 0xFFFu);

  /* sticky bits of crossing q-2 */
  m.irq_set_now = m.irq_events[(q - 2) & (EVENT_RING - 1)];
  m.irq_status |= m.irq_set_now;
  m.irq_events[(q - 2) & (EVENT_RING - 1)] = 0;

  if (previous) memcpy(previous->auto_mask, m.auto_mask, sizeof(m.auto_mask));

  read_slots(x);

  /* stage L marks the slot of aligned crossing q-1 */
  if (previous && previous->number >= INIT_XINGS) {
    ring_slot_t *slot = &m.ring[previous->evt & (m.ring_depth - 1)];
    slot->newest = previous->number;
    slot->evt = previous->evt;
    slot->aligned = previous->aligned;
  }

  send_frames();
  read_record();
}

/* EVENTS OF THE CURRENT CYCLE */
void tt_calo_model_bad_strobe(int phase) {
  if (m.q < 0) return;
  advance_to(phase);
  count(&m.live.timing_faults, m.q, TT_CALO_IRQ_TIMING_BIT);
}

void tt_calo_model_frame(int phase, int link, const svBitVecVal *frame156) {
  if (m.q < 0 || phase < 0 || link < 0 || link >= m.n_eta) return;
  advance_to(phase);
  long long q = m.q;
  crossing_t *x = crossing_at(q);

  if (crc16(frame156, 155, 16) != get_bits(frame156, 0, 16)) {
    count(&m.live.crc[link], q, TT_CALO_IRQ_CRC_ERROR_BIT);
    return;
  }

  /* second frame of the crossing */
  if (m.last_good[link] == q) {
    count(&m.live.slips[link], q, TT_CALO_IRQ_SLIP_BIT);
    return;
  }
  m.last_good[link] = q;

  /* offset */
  int xid = (int)get_bits(frame156, TT_CALO_IN_XID_LSB, 12);
  int offset = (x->aligned - xid) & 0xFFF;
  int slipped = 0;
  if (m.offset_valid[link] && m.offset[link] != offset) {
    count(&m.live.slips[link], q, TT_CALO_IRQ_SLIP_BIT);
    slipped = 1;
  }
  m.offset[link] = offset;
  m.offset_valid[link] = 1;

  /* window */
  int distance = (xid - x->aligned) & 0xFFF;
  if (distance >= 1 && distance <= m.align_depth) {
    align_slot_t *slot = &m.slots[link][(q + distance) & (SLOT_RING - 1)];
    if (slot->target != q + distance) {
      slot->target = q + distance;
      for (int c = 0; c < N_PHI; c++)
        slot->payload[c] = (uint8_t)get_bits(frame156, TT_CALO_IN_TOWER_LSB(c), 8);
      return;
    }
  }
  if (!slipped) count(&m.live.slips[link], q, TT_CALO_IRQ_SLIP_BIT);
}

void tt_calo_model_request(int phase, int tdata32) {
  advance_to(phase);
  if (m.q < INIT_XINGS || m.fifo_start >= REQ_DEPTH || m.fifo_count >= REQ_DEPTH) return;
  fifo_entry_t *entry = &m.fifo[(m.fifo_head + m.fifo_count) % REQ_DEPTH];
  entry->tdata = (uint32_t)tdata32;
  entry->accepted = m.q;
  m.fifo_count++;
}

/* REGISTERS */
static int row_of(uint32_t addr, uint32_t base) {
  if (addr < base || addr >= base + 4u * MAX_ETA) return -1;
  return (int)((addr - base) / 4u);
}

/* Returns 1 and the counter when addr names one. */
static int counter_of(const counters_t *set, uint32_t addr, uint32_t *value) {
  int r;
  uint32_t v = 0;
  if (addr == TT_CALO_TIMING_FAULTS)
    v = set->timing_faults;
  else if (addr == TT_CALO_LATE_REQUESTS)
    v = set->late_requests;
  else if ((r = row_of(addr, TT_CALO_CRC_ERRORS(0))) >= 0)
    v = r < m.n_eta ? set->crc[r] : 0;
  else if ((r = row_of(addr, TT_CALO_SLIPS(0))) >= 0)
    v = r < m.n_eta ? set->slips[r] : 0;
  else if ((r = row_of(addr, TT_CALO_MISSING(0))) >= 0)
    v = r < m.n_eta ? set->missing[r] : 0;
  else if (addr == TT_CALO_HOT_EVENTS)
    v = set->hot_events;
  else if (addr == TT_CALO_CROSSINGS_SENT)
    v = set->crossings_sent;
  else if (addr == TT_CALO_DROPPED)
    v = set->dropped;
  else if (addr == TT_CALO_RECORDS_OK)
    v = set->records_ok;
  else if (addr == TT_CALO_RECORDS_NOT_HELD)
    v = set->records_not_held;
  else
    return 0;
  *value = v;
  return 1;
}

static uint32_t *shadow_field(uint32_t addr, uint32_t *mask) {
  config_t *s = &m.shadow;
  int r;
  switch (addr) {
    case TT_CALO_ALIGN_LATENCY: *mask = TT_CALO_ALIGN_LATENCY_MASK; return &s->align_latency;
    case TT_CALO_HOT_THRESHOLD: *mask = TT_CALO_HOT_THRESHOLD_MASK; return &s->hot_threshold;
    case TT_CALO_HOT_LIMIT: *mask = TT_CALO_HOT_LIMIT_MASK; return &s->hot_limit;
    case TT_CALO_HOT_CTRL: *mask = TT_CALO_HOT_CTRL_AUTO_MASK_EN; return &s->hot_ctrl;
    case TT_CALO_CLUSTER_SEED: *mask = TT_CALO_CLUSTER_SEED_MASK; return &s->cluster_seed;
    case TT_CALO_OUT_DELAY: *mask = TT_CALO_OUT_DELAY_MASK; return &s->out_delay;
    default: break;
  }
  for (int i = 0; i < 3; i++) {
    if (addr == TT_CALO_HT(i)) { *mask = TT_CALO_HT_MASK; return &s->ht[i]; }
    if (addr == TT_CALO_CT(i)) { *mask = TT_CALO_CT_MASK; return &s->ct[i]; }
    if (addr == TT_CALO_JP(i)) { *mask = TT_CALO_JP_MASK; return &s->jp[i]; }
    if (i < 2 && addr == TT_CALO_ET(i)) { *mask = TT_CALO_ET_MASK; return &s->et[i]; }
  }
  if ((r = row_of(addr, TT_CALO_SW_MASK(0))) >= 0) {
    *mask = r < m.n_eta ? TT_CALO_SW_MASK_MASK : 0;
    return &s->sw_mask[r];
  }
  return NULL;
}

static request_t *request_of(uint32_t addr) {
  switch (addr) {
    case TT_CALO_SWAP_AT: return &m.swap;
    case TT_CALO_SNAP_AT: return &m.snap;
    case TT_CALO_PTR_RESET_AT: return &m.ptr_reset;
    case TT_CALO_XID_LOAD_AT: return &m.xid_load;
    default: return NULL;
  }
}

static uint32_t status_word(int locked) {
  uint32_t s = locked ? TT_CALO_STATUS_LOCKED : 0;
  if (m.q >= INIT_XINGS) s |= TT_CALO_STATUS_RUNNING;
  if (m.swap.pending) s |= TT_CALO_STATUS_SWAP_PENDING;
  if (m.started >= 0) s |= TT_CALO_STATUS_STARTED;
  if (m.snap.pending) s |= TT_CALO_STATUS_SNAP_PENDING;
  if (m.ptr_reset.pending) s |= TT_CALO_STATUS_PTR_RESET_PENDING;
  if (m.xid_load.pending) s |= TT_CALO_STATUS_XID_LOAD_PENDING;
  return s;
}

/* TABLE_DATA, completed in crossing b+1 for the software slot of crossing b. An access whose
   slot lies in the start-up interval is refused, also when it completes in crossing 256. */
static int table_access(int write, uint32_t data, int *read_data) {
  long long b = m.q - 1;
  if (b < INIT_XINGS) return 1;
  int tower = (int)((m.table_addr >> 8) & 0xFFu);
  int raw = (int)(m.table_addr & 0xFFu);
  int exists = tower < 16 * m.n_eta;

  /* A tower beyond the build ignores writes without error, whatever its SW_MASK. */
  if (write && exists && m.started >= 0 && m.started <= b) {
    int r = tower / 16;
    int c = tower % 16;
    int open_before = !((crossing_at(b - 1)->cfg.sw_mask[r] >> c) & 1u);
    int open_now = !((crossing_at(b)->cfg.sw_mask[r] >> c) & 1u);
    if (open_before || open_now) return 1;
  }
  if (write && exists) m.table[tower][raw] = (uint8_t)(data & 0xFFu);
  if (!write) *read_data = exists ? m.table[tower][raw] : 0;
  m.table_addr = (m.table_addr & 0xFF00u) | ((m.table_addr + 1u) & 0xFFu);
  return 0;
}

static int writable_request(uint32_t addr, uint32_t data) {
  request_t *request = request_of(addr);
  if (!request) return 0;
  long long c = m.q < 0 ? 0 : m.q;
  uint32_t distance = data - (uint32_t)(c + 1);
  request->value = data;
  request->pending = 1;
  if (distance < 0x80000000u) {
    request->due = c + 1 + distance;
  } else {
    request->due = c + 1;
    count(&m.live.late_requests, c, TT_CALO_IRQ_LATE_REQUEST_BIT);
  }
  return 1;
}

int tt_calo_model_apb_write(int phase, int addr, int data, int strobe) {
  advance_to(phase);
  uint32_t a = (uint32_t)addr & 0xFFFFu;
  uint32_t d = (uint32_t)data;
  uint32_t mask;
  uint32_t *field;
  int r;

  if (a & 3u) return 1;
  if ((strobe & 0xF) != 0xF) return 1;

  if (a == TT_CALO_IRQ_STATUS) {
    uint32_t clear = d & TT_CALO_IRQ_ALL & ~m.irq_set_now;
    if (m.q < 0)
      m.irq_status &= ~clear;
    else
      m.irq_clear |= clear;
    return 0;
  }
  if (a == TT_CALO_IRQ_ENABLE) {
    m.irq_enable_next = d & TT_CALO_IRQ_ALL;
    if (m.q < 0) m.irq_enable = m.irq_enable_next;
    return 0;
  }
  if (writable_request(a, d)) return 0;
  if (a == TT_CALO_EVT_RESET_VALUE) {
    m.evt_reset_value = d & TT_CALO_EVT_RESET_VALUE_MASK;
    return 0;
  }
  if (a == TT_CALO_XID_LOAD_VALUE) {
    m.xid_load_value = d & TT_CALO_XID_LOAD_VALUE_MASK;
    return 0;
  }
  if ((field = shadow_field(a, &mask)) != NULL) {
    if (mask) *field = d & mask;
    return 0;
  }
  /* A clear completed in the last cycle of w+1 lands with the window end's bits and loses to
     them. A clear completed at phase 0 of w+2 lands a cycle later and clears them. */
  if ((r = row_of(a, TT_CALO_AUTO_MASK(0))) >= 0) {
    if (r >= m.n_eta) return 0;
    if (m.q < 0)
      m.auto_mask[r] &= (uint16_t)~d;
    else
      m.auto_clear[r] |= (uint16_t)(d & 0xFFFFu);
    return 0;
  }
  if (a == TT_CALO_TABLE_ADDR) {
    m.table_addr = d & 0xFFFFu;
    return 0;
  }
  if (a == TT_CALO_TABLE_DATA) return table_access(1, d, NULL);

  /* read-only and unmapped */
  return 1;
}

int tt_calo_model_apb_read(int phase, int addr, int *data) {
  advance_to(phase);
  uint32_t a = (uint32_t)addr & 0xFFFFu;
  uint32_t value = 0;
  uint32_t mask;
  uint32_t *field;
  request_t *request;
  int r;
  *data = 0;
  m.read_alt = 0;

  if (a & 3u) return 2;

  if (counter_of(&m.snap_copy, a, &value)) {
    uint32_t old;
    counter_of(&m.snap_old, a, &old);
    *data = (int)value;
    if (m.q == m.last_snap && phase >= 0 && phase <= 1 && old != value) {
      m.read_alt = (int)old;
      return 0;
    }
    return 1;
  }
  if (a == TT_CALO_STATUS) {
    *data = (int)status_word(m.locked);
    return 1;
  }
  if (a == TT_CALO_TABLE_DATA) {
    int entry = 0;
    if (table_access(0, 0, &entry)) return 2;
    *data = entry;
    return 1;
  }

  if (a == TT_CALO_ID)
    value = TT_CALO_ID_VALUE;
  else if (a == TT_CALO_PARAMS)
    value = (uint32_t)m.n_eta | (uint32_t)m.align_depth << 8 | (uint32_t)m.ring_depth << 16 |
            (uint32_t)m.hot_log2 << 27;
  else if (a == TT_CALO_IRQ_STATUS)
    value = m.irq_status;
  else if (a == TT_CALO_IRQ_ENABLE)
    value = m.irq_enable;
  else if (a == TT_CALO_XNUM)
    value = m.q < 0 ? 0 : (uint32_t)m.q;
  else if (a == TT_CALO_XID)
    value = m.q < 0 ? 0
                    : ((uint32_t)crossing_at(m.q)->local |
                       (uint32_t)crossing_at(m.q)->evt << TT_CALO_XID_EVENT_SHIFT);
  else if ((request = request_of(a)) != NULL)
    value = request->value;
  else if (a == TT_CALO_EVT_RESET_VALUE)
    value = m.evt_reset_value;
  else if (a == TT_CALO_XID_LOAD_VALUE)
    value = m.xid_load_value;
  else if ((field = shadow_field(a, &mask)) != NULL)
    value = mask ? *field : 0;
  else if ((r = row_of(a, TT_CALO_AUTO_MASK(0))) >= 0)
    value = r < m.n_eta ? m.auto_mask[r] : 0;
  else if ((r = row_of(a, TT_CALO_HOT(0))) >= 0)
    value = r < m.n_eta ? m.hot[r] : 0;
  else if (a == TT_CALO_TABLE_ADDR)
    value = m.table_addr;
  else
    return 2;
  *data = (int)value;
  return 1;
}

int tt_calo_model_read_alt(void) { return m.read_alt; }

void tt_calo_model_lock(void) { m.locked = 1; }

int tt_calo_model_record_beat(int phase, svBitVecVal *beat256, int *last) {
  advance_to(phase);
  memset(beat256, 0, BEAT_WORDS * sizeof(svBitVecVal));
  *last = 0;
  if (m.record_count == 0) return 0;
  record_t *rec = &m.records[m.record_head];
  memcpy(beat256, rec->beat[rec->sent], BEAT_WORDS * sizeof(svBitVecVal));
  rec->sent++;
  if (rec->sent == rec->beats) {
    *last = 1;
    m.record_head = (m.record_head + 1) % RECORD_QUEUE;
    m.record_count--;
  }
  return 1;
}

/* EXPECTED OUTPUTS */
int tt_calo_model_frames(svBitVecVal *frames352) {
  memcpy(frames352, m.frames, sizeof(m.frames));
  return m.frames_valid && m.phase == 0;
}

int tt_calo_model_tready(int phase) {
  advance_to(phase);
  return m.q >= INIT_XINGS && m.fifo_start < REQ_DEPTH;
}

int tt_calo_model_irq(int phase) {
  advance_to(phase);
  return m.q >= 0 && m.irq_out;
}

/* DIAGNOSTICS */
long long tt_calo_model_crossing(void) { return m.q; }

int tt_calo_model_evt_addr(long long crossing) {
  return in_history(crossing) ? crossing_at(crossing)->evt : -1;
}

int tt_calo_model_aligned_xid(long long crossing) {
  return in_history(crossing) ? crossing_at(crossing)->aligned : -1;
}

int tt_calo_model_table(int tower, int raw) {
  if (tower < 0 || tower >= MAX_TOWERS || raw < 0 || raw > 255) return 0;
  return m.table[tower][raw];
}
