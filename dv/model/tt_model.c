#include "tt_model.h"

#include <stdio.h>
#include <string.h>

#include "../../sw/include/tt_regs.h"

/* FIXED SIZES */
#define MAX_CHANNELS TT_MAX_CHANNELS
#define MAX_CLASSES TT_MAX_CLASSES
#define WORD_LIMBS 4
#define PARTITIONS TT_PARTITIONS
#define GROUPS TT_LUMI_GROUPS
#define MAX_TOKENS 4096
#define RESP_DEPTH 256
#define HIST_DEPTH 64
#define STALE_DEPTH 16
#define INIT_XINGS 1024
#define RATE_WINDOW 65536
#define RING 16
#define INTERACTION_RING 4096
#define CFG_POOL 20
#define RECORD_RING 1024
#define EVENT_LIMIT 256
#define COUNT48 0xFFFFFFFFFFFFull
#define SWAP_BUSY_LIMIT 60
#define SNAP_BUSY_LIMIT 60
#define LUMI_BUSY_LIMIT 1024
#define LUMI_SWAP_SPACING 1024

typedef uint64_t word_t[WORD_LIMBS];

/* CONFIGURATION */
typedef struct {
  word_t mask;
  word_t value;
  uint32_t idle;
  int enable;
  uint32_t channels_read;
} class_row_t;

typedef struct {
  uint32_t trig;
  uint32_t daq;
  uint32_t mask;
} action_t;

typedef struct {
  uint32_t align_latency;
  uint32_t hot_threshold;
  uint32_t link_ctrl;
  uint32_t busy_hold;
  uint32_t minbias_factor;
  uint64_t interaction_mask;
  uint32_t min_gap;
  uint32_t bucket_size[2];
  uint32_t bucket_period[2];
  uint32_t past_window;
  uint32_t future_window;
  uint32_t age_limit;
  uint32_t nofire[MAX_CHANNELS];
  uint32_t group_mask[GROUPS];
  class_row_t row[MAX_CLASSES];
  action_t action[TT_ACTION_ROWS];
  uint32_t factor[MAX_CLASSES];
} config_t;

/* COUNTERS, GROUPED BY THE CROSSING THAT COPIES THEM TO A SNAPSHOT */
typedef struct {
  uint32_t crc[MAX_CHANNELS];
  uint32_t slips[MAX_CHANNELS];
  uint32_t missing[MAX_CHANNELS];
  uint32_t hot_events[MAX_CHANNELS];
  uint32_t stuck_events[MAX_CHANNELS];
  uint32_t glitches[PARTITIONS];
  uint32_t timing_faults;
  uint32_t late_requests;
} fault_counters_t;

typedef struct {
  uint64_t input[MAX_CLASSES];
} input_counters_t;

typedef struct {
  uint64_t raw[MAX_CLASSES];
  uint64_t accepted[MAX_CLASSES];
  uint64_t mb_raw;
  uint64_t mb_accepted;
  uint32_t veto_token;
  uint32_t veto_history;
  uint32_t veto_gap;
  uint32_t veto_bucket[2];
  uint32_t veto_run;
  uint32_t veto_response;
  uint32_t busy_suppressed;
  uint32_t initiates;
} decision_counters_t;

typedef struct {
  uint32_t ret_valid[TT_RET_SOURCES];
  uint32_t ret_unknown[TT_RET_SOURCES];
  uint32_t ret_duplicate[TT_RET_SOURCES];
  uint32_t stale_found;
  uint32_t aborts;
  uint32_t accepts;
  uint32_t resp_valid;
  uint32_t resp_bad_cmd;
  uint32_t resp_bad_token;
  uint32_t records_sent;
} port_counters_t;

typedef struct {
  fault_counters_t fault;
  input_counters_t input;
  decision_counters_t decision;
  port_counters_t port;
} counters_t;

/* PER-CROSSING STATE */
typedef struct {
  int64_t xnum;
  uint32_t local;
  uint32_t aligned;
  uint32_t event;
  int swap;
  int snap;
  int lumi_swap;
  int jump;
  int cfg;
} marker_t;

typedef struct {
  word_t word;
  word_t masked;
  uint32_t valid;
  uint32_t busy;
  int winner_valid;
  uint32_t winner;
  int minbias;
  int interaction;
} crossing_t;

typedef struct {
  int initiate;
  int class_trigger;
  uint32_t trigger_word;
  int minbias;
  uint32_t daq;
  uint32_t mask;
  uint32_t chan_valid;
} slot_t;

typedef struct {
  int64_t crossing;
  uint32_t token;
  uint32_t xid;
  uint32_t event;
  uint32_t trigger_word;
  int class_trigger;
  int minbias;
  uint32_t daq;
  uint32_t mask;
  int past;
  int future;
  uint32_t chan_valid;
  uint32_t future_window;
  uint64_t interactions_at_entry;
} record_t;

typedef struct {
  int marker;
  uint32_t cmd;
  uint32_t daq;
  uint32_t mask;
  uint32_t token;
  uint32_t xid;
} fifo_entry_t;

typedef struct {
  int armed;
  int64_t raise_at;
  uint32_t value;
} request_t;

enum { REQ_SWAP, REQ_SNAP, REQ_LUMI_SWAP, REQ_PTR_RESET, REQ_XID_LOAD, REQUESTS };

/* MODEL STATE */
static struct {
  int n_channels;
  int n_classes;
  int n_tokens;
  int depth;
  int word_bits;
  word_t width_mask;
  uint64_t class_mask;
  uint32_t channel_mask;

  int64_t q;
  int phase; /* of the cycle being reported, -1 before the lock */
  int started; /* crossing 0 reached */

  config_t pool[CFG_POOL];
  config_t shadow;
  marker_t marker[RING];
  crossing_t crossing[RING];
  slot_t slot[RING];

  /* events of the current crossing */
  struct {
    int channel;
    uint64_t frame;
  } frames[EVENT_LIMIT];
  int frame_count;
  uint32_t busy_sample[9];
  uint32_t busy_last;
  uint32_t lumi;
  uint32_t pol;
  uint64_t response[4];
  int response_count;
  struct {
    int source;
    uint32_t data;
  } returns[8];
  int return_count;
  int records_taken;
  uint32_t timing_now;
  uint32_t late_now;
  word_t auto_clear_now;

  /* events of the previous crossing, processed in this one */
  uint64_t pending_response;
  int pending_response_valid;
  struct {
    int source;
    uint32_t data;
  } pending_returns[8];
  int pending_return_count;

  /* link receiver */
  uint8_t slot_valid[MAX_CHANNELS][32];
  uint16_t slot_payload[MAX_CHANNELS][32];
  int offset_valid[MAX_CHANNELS];
  uint32_t offset[MAX_CHANNELS];
  uint32_t rate_count[MAX_CHANNELS * 16];
  word_t sw_mask;
  word_t auto_mask;
  word_t sw_mask_view;
  word_t auto_mask_view;
  word_t hot;
  word_t stuck1;
  word_t stuck0;

  /* busy filter */
  uint32_t low_run[PARTITIONS];

  /* classes, minimum bias, prescale */
  uint32_t stage_mask[8];
  uint32_t stage_value[8];
  uint32_t stage_idle;
  uint32_t stage_enable;
  uint32_t minbias_count;
  uint32_t prescale_count[MAX_CLASSES];
  uint64_t interactions[INTERACTION_RING];

  /* deadtime */
  int64_t last_initiate;
  uint32_t bucket_level[2];
  uint32_t bucket_leak[2];

  /* token pool */
  uint16_t free_list[MAX_TOKENS];
  int free_head;
  int free_count;
  uint8_t known[MAX_TOKENS];
  uint8_t outstanding[MAX_TOKENS];
  uint8_t returned[MAX_TOKENS];
  uint8_t stale[MAX_TOKENS];
  uint16_t token_xid[MAX_TOKENS];
  uint16_t issue_time[MAX_TOKENS];
  uint32_t stale_fifo[STALE_DEPTH];
  int stale_head;
  int stale_count;

  /* response FIFO */
  fifo_entry_t fifo[RESP_DEPTH];
  int fifo_head;
  int fifo_count;
  int fifo_responses;
  uint64_t slot_word;
  int resp_ahead;

  /* history queue */
  uint64_t entered;
  record_t queue[HIST_DEPTH * 4];
  int queue_head;
  int queue_count;
  uint64_t decided;
  uint64_t transferred;
  record_t closed[RECORD_RING];
  int closed_head;
  int closed_count;

  /* luminosity */
  uint64_t lumi_table[2][TT_LUMI_BINS];
  int lumi_active;
  int64_t lumi_swaps[2]; /* latest first */

  /* registers */
  uint32_t irq_enable;
  uint32_t irq_status;
  uint32_t irq_next;  /* events of the previous crossing */
  uint32_t irq_fresh; /* set at phase 0 of the current crossing */
  int irq_level; /* OR of status AND enable at the start of this cycle */
  int irq_out;   /* level of irq_o in this cycle */
  int lumi_status; /* active table as STATUS shows it */
  int64_t swap_raised;
  uint32_t read_care;
  request_t request[REQUESTS];
  uint32_t evt_reset_value;
  uint32_t xid_load_value;
  uint32_t action_mask_hold;
  int latch_valid[16];
  uint32_t latch_value[16];
  int64_t snapshots[2]; /* latest first */

  counters_t live;
  counters_t snap;

  int protocol_errors;
} m;

/* HELPERS */
static int ring(int64_t crossing) { return (int)(crossing & (RING - 1)); }

static const config_t *cfg_of(int64_t crossing) {
  if (crossing < 0) crossing = 0;
  return &m.pool[m.marker[ring(crossing)].cfg];
}

static int word_bit(const word_t w, int bit) { return (int)((w[bit >> 6] >> (bit & 63)) & 1u); }

static void word_set(word_t w, int bit) { w[bit >> 6] |= 1ull << (bit & 63); }

static uint32_t word_get32(const word_t w, int index) {
  return (uint32_t)(w[index >> 1] >> (32 * (index & 1)));
}

static void word_put32(word_t w, int index, uint32_t value) {
  uint64_t shift = 32u * (uint64_t)(index & 1);
  w[index >> 1] = (w[index >> 1] & ~(0xFFFFFFFFull << shift)) | ((uint64_t)value << shift);
}

static uint32_t channel_payload(const word_t w, int channel) {
  return (uint32_t)(w[channel >> 2] >> (16 * (channel & 3))) & 0xFFFFu;
}

static uint16_t crc_nibble[16];

static void crc_table(void) {
  for (uint32_t n = 0; n < 16; n++) {
    uint32_t crc = n << 12;
    for (int bit = 0; bit < 4; bit++) crc = (crc & 0x8000u) ? ((crc << 1) ^ 0x1021u) : (crc << 1);
    crc_nibble[n] = (uint16_t)crc;
  }
}

/* Seven nibbles of bits 43:16, most significant first. */
static uint16_t crc16_frame(uint64_t frame) {
  uint32_t crc = 0xFFFFu;
  for (int shift = 40; shift >= 16; shift -= 4) {
    uint32_t nibble = (uint32_t)(frame >> shift) & 0xFu;
    crc = ((crc << 4) ^ crc_nibble[((crc >> 12) ^ nibble) & 0xFu]) & 0xFFFFu;
  }
  return (uint16_t)crc;
}

static void protocol_error(const char *what) {
  if (m.protocol_errors < 20) fprintf(stderr, "tt_model: crossing %lld: %s\n", (long long)m.q, what);
  m.protocol_errors++;
}

static void derive_rows(config_t *config) {
  for (int k = 0; k < MAX_CLASSES; k++) {
    class_row_t *row = &config->row[k];
    row->channels_read = 0;
    for (int c = 0; c < m.n_channels; c++)
      if (channel_payload(row->mask, c)) row->channels_read |= 1u << c;
  }
}

static int alloc_config(void) {
  for (int slot = 0; slot < CFG_POOL; slot++) {
    int used = 0;
    for (int i = 0; i < RING; i++)
      if (m.marker[i].cfg == slot) used = 1;
    if (!used) return slot;
  }
  return 0;
}

/* RESET */
static void reset_config(config_t *config) {
  memset(config, 0, sizeof(*config));
  config->align_latency = TT_ALIGN_LATENCY_RESET;
  config->hot_threshold = TT_HOT_THRESHOLD_RESET;
}

void tt_model_init(int n_channels, int n_classes, int n_tokens, int align_depth) {
  memset(&m, 0, sizeof(m));
  crc_table();
  m.n_channels = n_channels < 1 ? 1 : n_channels > MAX_CHANNELS ? MAX_CHANNELS : n_channels;
  m.n_classes = n_classes < 8 ? 8 : n_classes > MAX_CLASSES ? MAX_CLASSES : n_classes;
  m.n_tokens = n_tokens < 2 ? 2 : n_tokens > MAX_TOKENS ? MAX_TOKENS : n_tokens;
  m.depth = align_depth < 1 ? 1 : align_depth > 32 ? 32 : align_depth;
  m.word_bits = 16 * m.n_channels;
  for (int bit = 0; bit < m.word_bits; bit++) word_set(m.width_mask, bit);
  m.class_mask = m.n_classes == 64 ? ~0ull : (1ull << m.n_classes) - 1;
  m.channel_mask = (1u << m.n_channels) - 1;

  reset_config(&m.shadow);
  reset_config(&m.pool[0]);
  derive_rows(&m.pool[0]);
  for (int i = 0; i < RING; i++) m.marker[i].cfg = 0;

  m.marker[0].xnum = 0;
  m.marker[0].local = 0;
  m.marker[0].aligned = (0u - TT_ALIGN_LATENCY_RESET) & 0xFFFu;
  m.marker[0].event = 0;
  m.marker[0].jump = 1;

  for (int p = 0; p < PARTITIONS; p++) m.low_run[p] = 0xFFFFu;

  for (int t = 1; t < m.n_tokens; t++) m.free_list[t - 1] = (uint16_t)t;
  m.free_count = m.n_tokens - 1;

  m.last_initiate = -1000000;
  m.phase = -1;
  m.swap_raised = -100;
  for (int i = 0; i < 2; i++) m.snapshots[i] = m.lumi_swaps[i] = -100;
  m.resp_ahead = -1;
}

/* EVENTS */
void tt_model_bad_strobe(void) {
  if (m.q >= INIT_XINGS) m.timing_now++;
}

void tt_model_frame(int channel, long long frame44) {
  if (channel < 0 || channel >= m.n_channels || m.frame_count >= EVENT_LIMIT) {
    protocol_error("frame on an absent channel or too many frames");
    return;
  }
  m.frames[m.frame_count].channel = channel;
  m.frames[m.frame_count].frame = (uint64_t)frame44 & 0xFFFFFFFFFFFull;
  m.frame_count++;
}

/* irq_o is registered, so it shows the level taken at the start of the previous cycle. */
static void next_cycle(void) {
  m.irq_out = m.irq_level;
  m.irq_level = (m.irq_status & m.irq_enable) != 0;
}

/* Before crossing 0 the active BUSY_HOLD is its reset value 0, so only the low runs move. */
void tt_model_early_cycle(int phase, int busy32) {
  next_cycle();
  m.phase = phase < -1 ? -1 : phase > 8 ? 8 : phase;
  for (int p = 0; p < PARTITIONS; p++) {
    if (((uint32_t)busy32 >> p) & 1u)
      m.low_run[p] = 0;
    else if (m.low_run[p] < 0xFFFFu)
      m.low_run[p]++;
  }
}

void tt_model_busy(int phase, int busy32) {
  if (phase < 0 || phase > 8) return;
  next_cycle();
  m.phase = phase;
  m.started = 1;
  m.busy_sample[phase] = (uint32_t)busy32;
  for (int p = phase + 1; p < 9; p++) m.busy_sample[p] = (uint32_t)busy32;
  m.busy_last = (uint32_t)busy32;
}

void tt_model_lumi(int lumi16, int pol4) {
  m.lumi = (uint32_t)lumi16 & 0xFFFFu;
  m.pol = (uint32_t)pol4 & 0xFu;
}

void tt_model_response(long long tdata64) {
  if (m.q < INIT_XINGS) protocol_error("response accepted in the start-up interval");
  if (m.response_count >= 1) protocol_error("second response accepted in one crossing");
  if (m.response_count < 4) m.response[m.response_count++] = (uint64_t)tdata64;
}

void tt_model_return(int source, int tdata32) {
  if (m.q < INIT_XINGS) {
    protocol_error("return accepted in the start-up interval");
    return;
  }
  if (m.return_count >= 2) protocol_error("third return accepted in one crossing");
  if (m.return_count < 8) {
    m.returns[m.return_count].source = source & 3;
    m.returns[m.return_count].data = (uint32_t)tdata32;
    m.return_count++;
  }
}

void tt_model_record_taken(void) {
  m.records_taken++;
  m.live.port.records_sent++;
}

/* STAGE A */
static void stage_a(int64_t q) {
  const marker_t *mk = &m.marker[ring(q)];
  const config_t *config = cfg_of(q);
  crossing_t *x = &m.crossing[ring(q)];
  int running = q >= INIT_XINGS;

  if (mk->jump) {
    memset(m.slot_valid, 0, sizeof(m.slot_valid));
    memset(m.offset_valid, 0, sizeof(m.offset_valid));
  }

  word_t word = {0, 0, 0, 0};
  uint32_t valid = 0;
  int index = (int)(q % m.depth);
  for (int c = 0; c < m.n_channels; c++) {
    uint32_t payload;
    if (m.slot_valid[c][index]) {
      payload = m.slot_payload[c][index];
      valid |= 1u << c;
    } else {
      payload = config->nofire[c];
      if (running) m.live.fault.missing[c]++;
    }
    m.slot_valid[c][index] = 0;
    word[c >> 2] |= (uint64_t)payload << (16 * (c & 3));
  }

  /* rate monitors */
  if (running) {
    for (int limb = 0; limb < WORD_LIMBS; limb++) {
      uint64_t bits = word[limb];
      while (bits) {
        int b = __builtin_ctzll(bits);
        m.rate_count[limb * 64 + b]++;
        bits &= bits - 1;
      }
    }
    if (((q - INIT_XINGS) & (RATE_WINDOW - 1)) == RATE_WINDOW - 1) {
      word_t hot = {0, 0, 0, 0}, stuck1 = {0, 0, 0, 0}, stuck0 = {0, 0, 0, 0};
      for (int bit = 0; bit < m.word_bits; bit++) {
        uint32_t n = m.rate_count[bit];
        if (n > config->hot_threshold) word_set(hot, bit);
        if (n == RATE_WINDOW) word_set(stuck1, bit);
        if (n == 0) word_set(stuck0, bit);
        int channel = bit / 16;
        if (word_bit(hot, bit) && !word_bit(m.hot, bit)) m.live.fault.hot_events[channel]++;
        if ((word_bit(stuck1, bit) && !word_bit(m.stuck1, bit)) ||
            (word_bit(stuck0, bit) && !word_bit(m.stuck0, bit)))
          m.live.fault.stuck_events[channel]++;
        m.rate_count[bit] = 0;
      }
      /* The window end is placed at the start of the crossing, so a clear written in this
         crossing still wins over the new automatic masks. */
      for (int limb = 0; limb < WORD_LIMBS; limb++) {
        if (config->link_ctrl & TT_LINK_CTRL_AUTO_MASK_EN) m.auto_mask[limb] |= hot[limb];
        if (config->link_ctrl & TT_LINK_CTRL_STUCK0_MASK_EN) m.auto_mask[limb] |= stuck0[limb];
        m.auto_mask[limb] &= ~m.auto_clear_now[limb];
        m.hot[limb] = hot[limb];
        m.stuck1[limb] = stuck1[limb];
        m.stuck0[limb] = stuck0[limb];
      }
    }
  }

  /* masks written in crossing q-1 and before */
  for (int limb = 0; limb < WORD_LIMBS; limb++) {
    x->masked[limb] = (m.sw_mask_view[limb] | m.auto_mask_view[limb]) & m.width_mask[limb];
    x->word[limb] = word[limb] & ~x->masked[limb];
  }
  x->valid = valid;
}

static void link_frames(int64_t q) {
  const marker_t *mk = &m.marker[ring(q)];
  int running = q >= INIT_XINGS;

  for (int i = 0; i < m.frame_count; i++) {
    int c = m.frames[i].channel;
    uint64_t frame = m.frames[i].frame;
    if (crc16_frame(frame) != (frame & 0xFFFFu)) {
      if (running) m.live.fault.crc[c]++;
      continue;
    }
    uint32_t xid = (uint32_t)(frame >> 16) & 0xFFFu;
    uint32_t payload = (uint32_t)(frame >> 28) & 0xFFFFu;
    int slip = 0;

    uint32_t offset = (mk->local - xid) & 0xFFFu;
    if (m.offset_valid[c] && m.offset[c] != offset) slip = 1;
    m.offset[c] = offset;
    m.offset_valid[c] = 1;

    uint32_t distance = (xid - mk->aligned) & 0xFFFu;
    if (distance >= 1 && distance <= (uint32_t)m.depth) {
      int index = (int)((q + (int64_t)distance) % m.depth);
      if (m.slot_valid[c][index]) {
        slip = 1;
      } else {
        m.slot_valid[c][index] = 1;
        m.slot_payload[c][index] = (uint16_t)payload;
      }
    } else {
      slip = 1;
    }
    if (slip && running) m.live.fault.slips[c]++;
  }
}

/* BUSY FILTER */
static void busy_filter(int64_t q) {
  uint32_t hold = cfg_of(q - 1)->busy_hold;
  uint32_t filtered = 0;
  int running = q >= INIT_XINGS;

  uint32_t any_high = 0;
  for (int phase = 0; phase < 9; phase++) any_high |= m.busy_sample[phase];

  for (int p = 0; p < PARTITIONS; p++) {
    uint32_t run = m.low_run[p];
    if (!((any_high >> p) & 1u)) {
      run = run + 9 > 0xFFFFu ? 0xFFFFu : run + 9;
      m.low_run[p] = run;
      if (run < hold) filtered |= 1u << p;
      continue;
    }
    int busy = 0;
    for (int phase = 0; phase < 9; phase++) {
      if ((m.busy_sample[phase] >> p) & 1u) {
        if (run > 0 && run < hold && running) m.live.fault.glitches[p]++;
        run = 0;
        busy = 1;
      } else {
        if (run < 0xFFFFu) run++;
        busy = run < hold;
      }
    }
    m.low_run[p] = run;
    if (busy) filtered |= 1u << p;
  }
  m.crossing[ring(q)].busy = filtered;
}

/* STAGE C0 */
static void class_stage(int64_t a) {
  const marker_t *mk = &m.marker[ring(a)];
  const config_t *config = cfg_of(a);
  crossing_t *x = &m.crossing[ring(a)];
  int running = a >= INIT_XINGS;

  x->winner_valid = 0;
  x->winner = 0;
  x->interaction = 0;
  for (int k = 0; k < m.n_classes; k++) {
    const class_row_t *row = &config->row[k];
    uint64_t miss = 0, masked = 0;
    for (int limb = 0; limb < WORD_LIMBS; limb++) {
      uint64_t mask = row->mask[limb] & m.width_mask[limb];
      miss |= (x->word[limb] ^ row->value[limb]) & mask;
      masked |= mask & x->masked[limb];
    }
    int clean = miss == 0 && masked == 0 && (row->channels_read & ~x->valid) == 0;
    if (!clean) continue;
    if (running) m.live.input.input[k] = (m.live.input.input[k] + 1) & COUNT48;
    if ((config->interaction_mask >> k) & 1u) x->interaction = 1;
    if (!x->winner_valid && row->enable && (row->idle & x->busy) == 0) {
      x->winner_valid = 1;
      x->winner = (uint32_t)k;
    }
  }
  if (!running) x->winner_valid = 0;

  /* minimum bias */
  x->minbias = 0;
  if (running) {
    uint32_t factor = config->minbias_factor;
    uint32_t next = m.minbias_count + 1;
    if (factor == 0) {
      m.minbias_count = 0;
    } else if (next >= factor) {
      x->minbias = 1;
      m.minbias_count = 0;
    } else {
      m.minbias_count = next;
    }
  }

  /* interaction count */
  uint64_t before = a > 0 ? m.interactions[(a - 1) & (INTERACTION_RING - 1)] : 0;
  m.interactions[a & (INTERACTION_RING - 1)] = before + (uint64_t)(running && x->interaction);

  /* luminosity */
  if (mk->lumi_swap) {
    m.lumi_active ^= 1;
    memset(m.lumi_table[m.lumi_active], 0, sizeof(m.lumi_table[0]));
  }
  if (running) {
    uint32_t group = 0;
    for (int g = 0; g < GROUPS; g++)
      if (x->busy & config->group_mask[g]) group |= 1u << g;
    uint32_t bin = (group << 4) | m.pol;
    uint64_t *sum = &m.lumi_table[m.lumi_active][bin];
    *sum = (*sum + m.lumi) & COUNT48;
  }
}

static uint64_t interactions_upto(int64_t u) {
  if (u < 0) return 0;
  return m.interactions[u & (INTERACTION_RING - 1)];
}

/* TOKEN POOL */
static void free_token(uint32_t token) {
  int tail = (m.free_head + m.free_count) % m.n_tokens;
  m.free_list[tail] = (uint16_t)token;
  m.free_count++;
  m.outstanding[token] = 0;
  m.returned[token] = 0;
  m.stale[token] = 0;
}

static uint32_t pop_token(void) {
  uint32_t token = m.free_list[m.free_head];
  m.free_head = (m.free_head + 1) % m.n_tokens;
  m.free_count--;
  return token;
}

static void fifo_push(const fifo_entry_t *entry) {
  if (m.fifo_count >= RESP_DEPTH) {
    protocol_error("response FIFO overflow");
    return;
  }
  m.fifo[(m.fifo_head + m.fifo_count) % RESP_DEPTH] = *entry;
  m.fifo_count++;
  if (!entry->marker) m.fifo_responses++;
}

static int response_valid(uint64_t word, int issue_pending, uint32_t issue_token, uint32_t issue_xid) {
  uint32_t cmd = (uint32_t)(word >> 60) & 0xFu;
  uint32_t token = (uint32_t)(word >> 12) & 0xFFFu;
  uint32_t xid = (uint32_t)word & 0xFFFu;
  if (cmd != TT_CMD_ABORT && cmd != TT_CMD_ACCEPT) return -1;
  if (token == 0 || token >= (uint32_t)m.n_tokens) return 0;
  if (issue_pending && token == issue_token) return xid == issue_xid;
  return m.outstanding[token] && !m.returned[token] && m.token_xid[token] == xid;
}

static void issue_step(int64_t q) {
  slot_t *s = &m.slot[ring(q + 1)];
  if (!s->initiate) return;
  int64_t t = q - 3;
  const marker_t *mk = &m.marker[ring(t)];
  const config_t *config = cfg_of(t);

  uint32_t token = pop_token();
  m.known[token] = 1;
  m.outstanding[token] = 1;
  m.returned[token] = 0;
  m.stale[token] = 0;
  m.token_xid[token] = (uint16_t)mk->aligned;
  m.issue_time[token] = (uint16_t)((uint64_t)q >> 8);
  m.entered++;
  m.slot_word = ((uint64_t)TT_CMD_INITIATE << 60) | ((uint64_t)s->daq << 56) |
                ((uint64_t)s->mask << 24) | ((uint64_t)token << 12) | mk->aligned;

  if (m.queue_count >= HIST_DEPTH * 4) {
    protocol_error("history queue overflow");
    return;
  }
  record_t *r = &m.queue[(m.queue_head + m.queue_count) % (HIST_DEPTH * 4)];
  memset(r, 0, sizeof(*r));
  r->crossing = t;
  r->token = token;
  r->xid = mk->aligned;
  r->event = mk->event;
  r->trigger_word = s->trigger_word;
  r->class_trigger = s->class_trigger;
  r->minbias = s->minbias;
  r->daq = s->daq;
  r->mask = s->mask;
  r->chan_valid = s->chan_valid;
  uint32_t past = config->past_window;
  r->past = past > 0 && interactions_upto(t - 1) - interactions_upto(t - 1 - (int64_t)past) > 0;
  r->future_window = config->future_window;
  r->interactions_at_entry = interactions_upto(t);
  m.queue_count++;
}

static void response_step(void) {
  if (!m.pending_response_valid) return;
  uint64_t word = m.pending_response;
  int verdict = response_valid(word, 0, 0, 0);
  if (verdict < 0) {
    m.live.port.resp_bad_cmd++;
  } else if (verdict == 0) {
    m.live.port.resp_bad_token++;
  } else {
    fifo_entry_t entry;
    entry.marker = 0;
    entry.cmd = (uint32_t)(word >> 60) & 0xFu;
    entry.daq = (uint32_t)(word >> 56) & 0xFu;
    entry.mask = (uint32_t)(word >> 24);
    entry.token = (uint32_t)(word >> 12) & 0xFFFu;
    entry.xid = (uint32_t)word & 0xFFFu;
    fifo_push(&entry);
    m.live.port.resp_valid++;
  }
}

static void return_step(void) {
  for (int i = 0; i < m.pending_return_count; i++) {
    int source = m.pending_returns[i].source;
    uint32_t data = m.pending_returns[i].data;
    uint32_t token = (data >> 12) & 0xFFFu;
    uint32_t xid = data & 0xFFFu;
    if (token == 0 || token >= (uint32_t)m.n_tokens || !m.known[token]) {
      m.live.port.ret_unknown[source]++;
      continue;
    }
    if (!m.outstanding[token] || m.returned[token] || m.token_xid[token] != xid) {
      m.live.port.ret_duplicate[source]++;
      continue;
    }
    m.live.port.ret_valid[source]++;
    m.returned[token] = 1;
    if (m.fifo_count == 0) {
      free_token(token);
    } else {
      fifo_entry_t entry;
      memset(&entry, 0, sizeof(entry));
      entry.marker = 1;
      entry.token = token;
      fifo_push(&entry);
    }
  }
}

static void head_step(int64_t q) {
  slot_t *s = &m.slot[ring(q + 1)];
  uint32_t xid = m.marker[ring(q - 3)].aligned;
  if (q - 3 < 0) xid = 0;
  if (!s->initiate) m.slot_word = xid;

  if (m.fifo_count > 0) {
    fifo_entry_t *head = &m.fifo[m.fifo_head];
    if (head->marker) {
      free_token(head->token);
      m.fifo_head = (m.fifo_head + 1) % RESP_DEPTH;
      m.fifo_count--;
    } else if (!s->initiate) {
      m.slot_word = ((uint64_t)head->cmd << 60) | ((uint64_t)head->daq << 56) |
                    ((uint64_t)head->mask << 24) | ((uint64_t)head->token << 12) | xid;
      if (head->cmd == TT_CMD_ABORT)
        m.live.port.aborts++;
      else
        m.live.port.accepts++;
      m.fifo_head = (m.fifo_head + 1) % RESP_DEPTH;
      m.fifo_count--;
      m.fifo_responses--;
    }
  }
}

static void age_scan(int64_t q) {
  if (q < INIT_XINGS) return;
  uint32_t token = (uint32_t)(q % m.n_tokens);
  if (token == 0) return;
  uint32_t limit = cfg_of(q - 3)->age_limit;
  if (limit == 0) return;
  if (!m.outstanding[token] || m.returned[token] || m.stale[token]) return;
  uint32_t age = ((uint32_t)((uint64_t)q >> 8) - m.issue_time[token]) & 0xFFFFu;
  if (age <= limit) return;
  if (m.stale_count >= STALE_DEPTH) return;
  m.stale[token] = 1;
  m.stale_fifo[(m.stale_head + m.stale_count) % STALE_DEPTH] = (token << 12) | m.token_xid[token];
  m.stale_count++;
  m.live.port.stale_found++;
}

/* STAGE C1 */
static void decision_stage(int64_t q) {
  int64_t a = q - 2;
  int64_t n = q + 2;
  slot_t *s = &m.slot[ring(n)];
  memset(s, 0, sizeof(*s));
  if (a < INIT_XINGS) return;

  const config_t *config = cfg_of(a);
  const crossing_t *x = &m.crossing[ring(a)];
  decision_counters_t *count = &m.live.decision;

  /* prescale */
  int passed = 0;
  if (x->winner_valid) {
    uint32_t k = x->winner;
    count->raw[k] = (count->raw[k] + 1) & COUNT48;
    uint32_t next = (m.prescale_count[k] + 1) & 0xFFFFFFu;
    uint32_t factor = config->factor[k];
    if (factor != 0 && next >= factor) {
      passed = 1;
      m.prescale_count[k] = 0;
    } else {
      m.prescale_count[k] = next;
    }
  }
  if (x->minbias) count->mb_raw = (count->mb_raw + 1) & COUNT48;

  /* bucket leak */
  for (int i = 0; i < 2; i++) {
    uint32_t period = config->bucket_period[i];
    if (period == 0) {
      m.bucket_level[i] = 0;
      m.bucket_leak[i] = 0;
      continue;
    }
    m.bucket_leak[i]++;
    if (m.bucket_leak[i] >= period) {
      m.bucket_leak[i] = 0;
      if (m.bucket_level[i] > 0) m.bucket_level[i]--;
    }
  }

  /* candidates */
  int candidate = 0, class_trigger = 0, suppressed = 0;
  uint32_t daq = 0, mask = 0;
  if (passed) {
    const action_t *entry = &config->action[x->winner];
    if (entry->trig == TT_CMD_INITIATE) {
      mask = entry->mask & ~x->busy;
      if (mask) {
        candidate = 1;
        class_trigger = 1;
        daq = entry->daq;
      } else {
        suppressed = 1;
      }
    }
  }
  if (!candidate && x->minbias) {
    const action_t *entry = &config->action[TT_ACTION_MINBIAS];
    if (entry->trig == TT_CMD_INITIATE) {
      mask = entry->mask & ~x->busy;
      if (mask) {
        candidate = 1;
        daq = entry->daq;
      } else {
        suppressed = 1;
      }
    }
  }
  if (!candidate) {
    if (suppressed) count->busy_suppressed++;
    return;
  }

  /* deadtime and resources */
  int init1 = m.slot[ring(n - 1)].initiate;
  int init2 = m.slot[ring(n - 2)].initiate;
  int init3 = m.slot[ring(n - 3)].initiate;
  int veto = 0;
  if (m.free_count == 0) {
    count->veto_token++;
    veto = 1;
  }
  if (m.decided - m.transferred >= HIST_DEPTH) {
    count->veto_history++;
    veto = 1;
  }
  if (n - m.last_initiate - 1 < (int64_t)config->min_gap) {
    count->veto_gap++;
    veto = 1;
  }
  for (int i = 0; i < 2; i++) {
    if (config->bucket_period[i] != 0 && m.bucket_level[i] >= config->bucket_size[i]) {
      count->veto_bucket[i]++;
      veto = 1;
    }
  }
  if (init1 && init2 && init3) {
    count->veto_run++;
    veto = 1;
  }
  if (m.fifo_responses > 0 && init1 && init2) {
    count->veto_response++;
    veto = 1;
  }
  if (veto) return;

  s->initiate = 1;
  s->class_trigger = class_trigger;
  s->trigger_word = class_trigger ? x->winner : 0;
  s->minbias = x->minbias;
  s->daq = daq;
  s->mask = mask;
  s->chan_valid = x->valid;
  count->initiates++;
  if (class_trigger)
    count->accepted[x->winner] = (count->accepted[x->winner] + 1) & COUNT48;
  else
    count->mb_accepted = (count->mb_accepted + 1) & COUNT48;
  for (int i = 0; i < 2; i++)
    if (config->bucket_period[i] != 0) m.bucket_level[i]++;
  m.last_initiate = n;
  m.decided++;
}

/* HISTORY CLOSING */
static void close_step(int64_t q) {
  if (m.queue_count == 0) return;
  record_t *r = &m.queue[m.queue_head];
  if (q - 2 < r->crossing + (int64_t)r->future_window) return;
  r->future = r->future_window > 0 && interactions_upto(q - 2) - r->interactions_at_entry > 0;
  if (m.closed_count >= RECORD_RING) {
    protocol_error("closed records not taken");
    m.closed_head = (m.closed_head + 1) % RECORD_RING;
    m.closed_count--;
  }
  m.closed[(m.closed_head + m.closed_count) % RECORD_RING] = *r;
  m.closed_count++;
  m.queue_head = (m.queue_head + 1) % (HIST_DEPTH * 4);
  m.queue_count--;
}

/* SNAPSHOTS */
static void capture_fault(void) { m.snap.fault = m.live.fault; }
static void capture_input(void) { m.snap.input = m.live.input; }
static void capture_decision(void) { m.snap.decision = m.live.decision; }
static void capture_port(void) { m.snap.port = m.live.port; }

/* COUNTER MOVES */
void tt_model_counter_move(int kind, int index, long long value) {
  decision_counters_t *d = &m.live.decision;
  int in_range = index >= 0 && index < m.n_classes;
  uint64_t *counter = NULL;
  switch (kind) {
    case TT_MODEL_RAW: counter = in_range ? &d->raw[index] : NULL; break;
    case TT_MODEL_ACCEPTED: counter = in_range ? &d->accepted[index] : NULL; break;
    case TT_MODEL_MB_RAW: counter = &d->mb_raw; break;
    case TT_MODEL_MB_ACCEPTED: counter = &d->mb_accepted; break;
    case TT_MODEL_INPUT_COUNT: counter = in_range ? &m.live.input.input[index] : NULL; break;
    default: break;
  }
  if (counter) *counter = (*counter + (uint64_t)value) & COUNT48;
}

/* STICKY FAULT BITS */
static uint32_t any_step(const uint32_t *before, const uint32_t *after, int count, uint32_t bit) {
  for (int i = 0; i < count; i++)
    if (before[i] != after[i]) return bit;
  return 0;
}

/* Bits of every counter that stepped between the two copies. */
static uint32_t fault_bits(const counters_t *before, const counters_t *after) {
  const fault_counters_t *f0 = &before->fault, *f1 = &after->fault;
  const port_counters_t *p0 = &before->port, *p1 = &after->port;
  const decision_counters_t *d0 = &before->decision, *d1 = &after->decision;
  uint32_t bits = 0;
  if (f0->timing_faults != f1->timing_faults) bits |= TT_IRQ_TIMING;
  if (f0->late_requests != f1->late_requests) bits |= TT_IRQ_LATE_REQUEST;
  bits |= any_step(f0->crc, f1->crc, MAX_CHANNELS, TT_IRQ_CRC_ERROR);
  bits |= any_step(f0->slips, f1->slips, MAX_CHANNELS, TT_IRQ_SLIP);
  bits |= any_step(f0->missing, f1->missing, MAX_CHANNELS, TT_IRQ_MISSING_FRAME);
  bits |= any_step(f0->hot_events, f1->hot_events, MAX_CHANNELS, TT_IRQ_HOT_BIT);
  bits |= any_step(f0->stuck_events, f1->stuck_events, MAX_CHANNELS, TT_IRQ_STUCK_BIT);
  bits |= any_step(f0->glitches, f1->glitches, PARTITIONS, TT_IRQ_BUSY_GLITCH);
  bits |= any_step(p0->ret_unknown, p1->ret_unknown, TT_RET_SOURCES, TT_IRQ_UNKNOWN_RETURN);
  bits |= any_step(p0->ret_duplicate, p1->ret_duplicate, TT_RET_SOURCES, TT_IRQ_DUPLICATE_RETURN);
  if (p0->resp_bad_cmd != p1->resp_bad_cmd || p0->resp_bad_token != p1->resp_bad_token)
    bits |= TT_IRQ_INVALID_RESP;
  if (p0->stale_found != p1->stale_found) bits |= TT_IRQ_STALE_TOKEN;
  if (d0->veto_gap != d1->veto_gap || d0->veto_bucket[0] != d1->veto_bucket[0] ||
      d0->veto_bucket[1] != d1->veto_bucket[1] || d0->veto_run != d1->veto_run ||
      d0->veto_response != d1->veto_response)
    bits |= TT_IRQ_DEADTIME_VETO;
  if (d0->veto_token != d1->veto_token) bits |= TT_IRQ_TOKEN_VETO;
  if (d0->veto_history != d1->veto_history) bits |= TT_IRQ_HISTORY_VETO;
  return bits;
}

/* NEXT CROSSING MARKER */

/* A luminosity swap is held until 1024 crossings after the previous one, except the first
   after reset. Late requests are held the same way. */
static int64_t raise_crossing(int index) {
  int64_t at = m.request[index].raise_at;
  int64_t previous = m.lumi_swaps[0];
  if (index == REQ_LUMI_SWAP && previous >= 0 && at < previous + LUMI_SWAP_SPACING)
    at = previous + LUMI_SWAP_SPACING;
  return at;
}

static void next_marker(int64_t next) {
  const marker_t *previous = &m.marker[ring(next - 1)];
  marker_t *mk = &m.marker[ring(next)];
  int raised[REQUESTS];
  for (int r = 0; r < REQUESTS; r++) {
    raised[r] = m.request[r].armed && raise_crossing(r) <= next;
    if (raised[r]) m.request[r].armed = 0;
  }

  mk->cfg = previous->cfg;
  if (raised[REQ_SWAP]) {
    int slot = alloc_config();
    m.pool[slot] = m.shadow;
    derive_rows(&m.pool[slot]);
    mk->cfg = slot;
  }
  mk->xnum = next;
  mk->swap = raised[REQ_SWAP];
  mk->snap = raised[REQ_SNAP];
  mk->lumi_swap = raised[REQ_LUMI_SWAP];
  mk->local = raised[REQ_XID_LOAD] ? m.xid_load_value : (previous->local + 1u) & 0xFFFu;
  mk->event = raised[REQ_PTR_RESET] ? m.evt_reset_value : (previous->event + 1u) & 0xFFFFu;
  mk->aligned = (mk->local - m.pool[mk->cfg].align_latency) & 0xFFFu;
  mk->jump = mk->aligned != ((previous->aligned + 1u) & 0xFFFu);
  if (mk->snap) {
    m.snapshots[1] = m.snapshots[0];
    m.snapshots[0] = next;
  }
  if (mk->lumi_swap) {
    m.lumi_swaps[1] = m.lumi_swaps[0];
    m.lumi_swaps[0] = next;
    m.lumi_status ^= 1;
  }
  if (mk->swap) m.swap_raised = next;
}

/* CROSSING */
void tt_model_end_crossing(void) {
  int64_t q = m.q;
  static counters_t before;
  before = m.live;

  /* fault counters of crossings before q */
  if (m.marker[ring(q)].snap) capture_fault();
  m.live.fault.timing_faults += m.timing_now;
  m.live.fault.late_requests += m.late_now;

  /* stage A and busy filter of crossing q */
  stage_a(q);
  link_frames(q);
  busy_filter(q);

  /* stage C0 of crossing q-1 */
  if (q >= 1) {
    if (m.marker[ring(q - 1)].snap) capture_input();
    class_stage(q - 1);
  }

  /* order of events, steps 1 to 5 */
  m.slot_word = 0;
  issue_step(q);
  response_step();
  return_step();
  head_step(q);
  age_scan(q);

  /* step 6, stage C1 of crossing q-2 */
  if (q >= 2 && m.marker[ring(q - 2)].snap) capture_decision();
  decision_stage(q);

  /* step 7 */
  close_step(q);

  m.transferred += (uint64_t)m.records_taken;
  if (q >= 2 && m.marker[ring(q - 2)].snap) capture_port();

  /* response bound */
  m.resp_ahead = -1;
  if (m.response_count > 0) {
    const slot_t *s = &m.slot[ring(q + 2)];
    uint32_t issue_token = m.free_count > 0 ? m.free_list[m.free_head] : 0;
    uint32_t issue_xid = m.marker[ring(q - 2)].aligned;
    if (response_valid(m.response[0], s->initiate, issue_token, issue_xid) > 0)
      m.resp_ahead = m.fifo_count;
  }

  /* hand over to crossing q+1 */
  m.pending_response_valid = m.response_count > 0;
  m.pending_response = m.response[0];
  m.pending_return_count = m.return_count;
  memcpy(m.pending_returns, m.returns, sizeof(m.returns));
  m.frame_count = 0;
  m.response_count = 0;
  m.return_count = 0;
  m.records_taken = 0;
  m.timing_now = 0;
  m.late_now = 0;
  memset(m.auto_clear_now, 0, sizeof(word_t));
  for (int phase = 0; phase < 9; phase++) m.busy_sample[phase] = m.busy_last;
  memcpy(m.sw_mask_view, m.sw_mask, sizeof(word_t));
  memcpy(m.auto_mask_view, m.auto_mask, sizeof(word_t));

  /* sticky bits of the events of crossing q, visible from phase 0 of q+2 */
  m.irq_fresh = m.irq_next;
  m.irq_status |= m.irq_fresh;
  m.irq_next = fault_bits(&before, &m.live);

  next_marker(q + 1);
  m.q = q + 1;
  m.phase = 0;
}

/* RESULTS */
long long tt_model_slot(void) { return (long long)m.slot_word; }

int tt_model_record_pop(svBitVecVal *rec128) {
  if (m.closed_count == 0) return 0;
  const record_t *r = &m.closed[m.closed_head];
  m.closed_head = (m.closed_head + 1) % RECORD_RING;
  m.closed_count--;

  uint64_t low = (uint64_t)r->token | ((uint64_t)r->xid << 12) | ((uint64_t)r->event << 24) |
                 ((uint64_t)r->trigger_word << 40) | ((uint64_t)r->class_trigger << 46) |
                 ((uint64_t)r->minbias << 47) | ((uint64_t)r->daq << 48) |
                 ((uint64_t)(r->mask & 0xFFFu) << 52);
  uint64_t high = (uint64_t)(r->mask >> 12) | ((uint64_t)r->past << 20) |
                  ((uint64_t)r->future << 21) | ((uint64_t)(r->chan_valid & 0xFFFFu) << 22) |
                  ((uint64_t)((uint64_t)r->crossing & 0x3FFFFFFu) << 38);
  rec128[0] = (uint32_t)low;
  rec128[1] = (uint32_t)(low >> 32);
  rec128[2] = (uint32_t)high;
  rec128[3] = (uint32_t)(high >> 32);
  return 1;
}

int tt_model_free_count(void) { return m.free_count; }

int tt_model_resp_ahead(void) { return m.resp_ahead; }

long long tt_model_crossing(void) { return (long long)m.q; }

int tt_model_aligned_xid(int crossing) {
  if (crossing < 0 || crossing > m.q || m.q - crossing >= RING) return -1;
  return (int)m.marker[ring(crossing)].aligned;
}

int tt_model_protocol_errors(void) { return m.protocol_errors; }

int tt_model_read_care(void) { return (int)m.read_care; }

int tt_model_irq(void) { return m.irq_out; }

/* REGISTER MAP */
enum access { UNMAPPED, RW, RO, WO, W1C, RC };

enum predict { EXACT, SNAPSHOT, WINDOW_FLAGS, LUMI };

typedef struct {
  enum access access;
  enum predict predict;
  uint32_t value;
  int counter48;
} regread_t;

static int in_array(uint32_t addr, uint32_t first, uint32_t stride, int count, int *index) {
  if (addr < first || addr >= first + stride * (uint32_t)count) return 0;
  if ((addr - first) % stride) return 0;
  *index = (int)((addr - first) / stride);
  return 1;
}

static int in_counter48(uint32_t addr, uint32_t first, int count, int *index) {
  return in_array(addr & ~TT_HIGH_WORD, first, 8u, count, index);
}

static uint32_t half48(uint64_t value, uint32_t addr) {
  return (addr & TT_HIGH_WORD) ? (uint32_t)(value >> 32) : (uint32_t)value;
}

static uint32_t mask_word(const word_t w, int index) {
  return word_get32(w, index) & word_get32(m.width_mask, index);
}

static uint32_t *cfg_field(uint32_t addr, uint32_t *field_mask) {
  config_t *s = &m.shadow;
  static uint32_t absent;
  int i;
  absent = 0;
  *field_mask = 0xFFFFFFFFu;
  if (in_array(addr, TT_NOFIRE(0), 4u, MAX_CHANNELS, &i)) {
    *field_mask = i < m.n_channels ? TT_NOFIRE_MASK : 0;
    return i < m.n_channels ? &s->nofire[i] : &absent;
  }
  if (in_array(addr, TT_GROUP_MASK(0), 4u, GROUPS, &i)) return &s->group_mask[i];
  switch (addr) {
    case TT_ALIGN_LATENCY: *field_mask = TT_ALIGN_LATENCY_MASK; return &s->align_latency;
    case TT_HOT_THRESHOLD: *field_mask = TT_HOT_THRESHOLD_MASK; return &s->hot_threshold;
    case TT_LINK_CTRL:
      *field_mask = TT_LINK_CTRL_AUTO_MASK_EN | TT_LINK_CTRL_STUCK0_MASK_EN;
      return &s->link_ctrl;
    case TT_BUSY_HOLD: *field_mask = TT_BUSY_HOLD_MASK; return &s->busy_hold;
    case TT_MINBIAS_FACTOR: *field_mask = TT_MINBIAS_FACTOR_MASK; return &s->minbias_factor;
    case TT_MIN_GAP: *field_mask = TT_MIN_GAP_MASK; return &s->min_gap;
    case TT_BUCKET0_SIZE: *field_mask = TT_BUCKET_SIZE_MASK; return &s->bucket_size[0];
    case TT_BUCKET0_PERIOD: *field_mask = TT_BUCKET_PERIOD_MASK; return &s->bucket_period[0];
    case TT_BUCKET1_SIZE: *field_mask = TT_BUCKET_SIZE_MASK; return &s->bucket_size[1];
    case TT_BUCKET1_PERIOD: *field_mask = TT_BUCKET_PERIOD_MASK; return &s->bucket_period[1];
    case TT_PAST_WINDOW: *field_mask = TT_WINDOW_MASK; return &s->past_window;
    case TT_FUTURE_WINDOW: *field_mask = TT_WINDOW_MASK; return &s->future_window;
    case TT_AGE_LIMIT: *field_mask = TT_AGE_LIMIT_MASK; return &s->age_limit;
    default: return NULL;
  }
}

/* A busy bit is set in crossings s to s+3 of its raise and clear from s+limit on. In between
   it is not compared. */
static void busy_bit(uint32_t *value, int64_t raised, int64_t limit, uint32_t bit) {
  if (raised < 0 || m.q < raised) return;
  if (m.q < raised + 4)
    *value |= bit;
  else if (m.q < raised + limit)
    m.read_care &= ~bit;
}

static uint32_t status_value(void) {
  uint32_t value = 0;
  if (m.started || m.phase >= 1) value |= TT_STATUS_LOCKED;
  if (m.q >= INIT_XINGS) value |= TT_STATUS_RUNNING;
  if (m.request[REQ_SWAP].armed) value |= TT_STATUS_SWAP_PENDING;
  if (m.request[REQ_SNAP].armed) value |= TT_STATUS_SNAP_PENDING;
  if (m.request[REQ_LUMI_SWAP].armed) value |= TT_STATUS_LUMI_SWAP_PENDING;
  if (m.request[REQ_PTR_RESET].armed) value |= TT_STATUS_PTR_RESET_PENDING;
  if (m.request[REQ_XID_LOAD].armed) value |= TT_STATUS_XID_LOAD_PENDING;
  busy_bit(&value, m.swap_raised, SWAP_BUSY_LIMIT, TT_STATUS_SWAP_BUSY);
  busy_bit(&value, m.snapshots[0], SNAP_BUSY_LIMIT, TT_STATUS_SNAP_BUSY);
  busy_bit(&value, m.lumi_swaps[0], LUMI_BUSY_LIMIT, TT_STATUS_LUMI_BUSY);
  if (m.lumi_status) value |= TT_STATUS_LUMI_TABLE;
  return value;
}

static regread_t decode_regs(uint32_t addr) {
  regread_t r = {RW, EXACT, 0, 0};
  const fault_counters_t *fault = &m.snap.fault;
  uint32_t field_mask;
  uint32_t *field = cfg_field(addr, &field_mask);
  if (field) {
    r.value = *field & field_mask;
    return r;
  }
  switch (addr) {
    case TT_INTERACTION_MASK_LO: r.value = (uint32_t)m.shadow.interaction_mask; return r;
    case TT_INTERACTION_MASK_HI: r.value = (uint32_t)(m.shadow.interaction_mask >> 32); return r;
    case TT_ID: r.access = RO; r.value = TT_ID_VALUE; return r;
    case TT_PARAMS: {
      uint32_t log2 = 0;
      while ((1u << log2) < (uint32_t)m.n_tokens) log2++;
      r.access = RO;
      r.value = ((uint32_t)m.n_channels << TT_PARAMS_CHANNELS_SHIFT) |
                ((uint32_t)m.n_classes << TT_PARAMS_CLASSES_SHIFT) |
                (log2 << TT_PARAMS_TOKENS_LOG2_SHIFT) | ((uint32_t)m.depth << TT_PARAMS_ALIGN_DEPTH_SHIFT);
      return r;
    }
    case TT_STATUS: r.access = RO; r.value = status_value(); return r;
    case TT_XNUM: r.access = RO; r.value = m.started ? (uint32_t)m.q : 0; return r;
    case TT_XID: {
      const marker_t *mk = &m.marker[ring(m.q)];
      r.access = RO;
      r.value = m.started ? (mk->event << TT_XID_EVENT_SHIFT) | mk->local : 0;
      return r;
    }
    case TT_IRQ_STATUS: r.access = W1C; r.value = m.irq_status; return r;
    case TT_IRQ_ENABLE: r.value = m.irq_enable; return r;
    case TT_SWAP_AT: r.value = m.request[REQ_SWAP].value; return r;
    case TT_SNAP_AT: r.value = m.request[REQ_SNAP].value; return r;
    case TT_LUMI_SWAP_AT: r.value = m.request[REQ_LUMI_SWAP].value; return r;
    case TT_PTR_RESET_AT: r.value = m.request[REQ_PTR_RESET].value; return r;
    case TT_XID_LOAD_AT: r.value = m.request[REQ_XID_LOAD].value; return r;
    case TT_EVT_RESET_VALUE: r.value = m.evt_reset_value; return r;
    case TT_XID_LOAD_VALUE: r.value = m.xid_load_value; return r;
    case TT_TIMING_FAULTS: r.access = RO; r.predict = SNAPSHOT; r.value = fault->timing_faults; return r;
    case TT_LATE_REQUESTS: r.access = RO; r.predict = SNAPSHOT; r.value = fault->late_requests; return r;
    default: r.access = UNMAPPED; return r;
  }
}

static regread_t decode_link(uint32_t addr) {
  regread_t r = {RO, SNAPSHOT, 0, 0};
  const fault_counters_t *fault = &m.snap.fault;
  int i;
  if (in_array(addr, TT_SW_MASK(0), 4u, TT_MASK_WORDS, &i)) {
    r.access = RW;
    r.predict = EXACT;
    r.value = mask_word(m.sw_mask, i);
    return r;
  }
  r.predict = WINDOW_FLAGS;
  if (in_array(addr, TT_AUTO_MASK(0), 4u, TT_MASK_WORDS, &i)) {
    r.access = W1C;
    r.value = mask_word(m.auto_mask, i);
    return r;
  }
  if (in_array(addr, TT_HOT(0), 4u, TT_MASK_WORDS, &i)) { r.value = mask_word(m.hot, i); return r; }
  if (in_array(addr, TT_STUCK1(0), 4u, TT_MASK_WORDS, &i)) { r.value = mask_word(m.stuck1, i); return r; }
  if (in_array(addr, TT_STUCK0(0), 4u, TT_MASK_WORDS, &i)) { r.value = mask_word(m.stuck0, i); return r; }
  r.predict = SNAPSHOT;
  const uint32_t *counter = NULL;
  if (in_array(addr, TT_CRC_ERRORS(0), 4u, MAX_CHANNELS, &i)) counter = fault->crc;
  else if (in_array(addr, TT_SLIPS(0), 4u, MAX_CHANNELS, &i)) counter = fault->slips;
  else if (in_array(addr, TT_MISSING(0), 4u, MAX_CHANNELS, &i)) counter = fault->missing;
  else if (in_array(addr, TT_HOT_EVENTS(0), 4u, MAX_CHANNELS, &i)) counter = fault->hot_events;
  else if (in_array(addr, TT_STUCK_EVENTS(0), 4u, MAX_CHANNELS, &i)) counter = fault->stuck_events;
  if (!counter) {
    r.access = UNMAPPED;
    return r;
  }
  r.value = i < m.n_channels ? counter[i] : 0;
  return r;
}

static regread_t decode_class(uint32_t addr) {
  regread_t r = {RW, EXACT, 0, 0};
  int i;
  if (in_array(addr, TT_STAGE_MASK(0), 4u, 8, &i)) { r.value = m.stage_mask[i]; return r; }
  if (in_array(addr, TT_STAGE_VALUE(0), 4u, 8, &i)) { r.value = m.stage_value[i]; return r; }
  if (in_array(addr, TT_GLITCHES(0), 4u, PARTITIONS, &i)) {
    r.access = RO;
    r.predict = SNAPSHOT;
    r.value = m.snap.fault.glitches[i];
    return r;
  }
  switch (addr) {
    case TT_STAGE_IDLE: r.value = m.stage_idle; return r;
    case TT_STAGE_ENABLE: r.value = m.stage_enable; return r;
    case TT_ROW_WRITE:
    case TT_ROW_READ: r.access = WO; return r;
    default: r.access = UNMAPPED; return r;
  }
}

static regread_t decode_prescale(uint32_t addr) {
  regread_t r = {RO, SNAPSHOT, 0, 1};
  const decision_counters_t *d = &m.snap.decision;
  int k;
  if (in_array(addr, TT_FACTOR(0), 4u, MAX_CLASSES, &k)) {
    r.access = RW;
    r.predict = EXACT;
    r.counter48 = 0;
    r.value = k < m.n_classes ? m.shadow.factor[k] : 0;
    return r;
  }
  if (in_counter48(addr, TT_RAW(0), MAX_CLASSES, &k)) {
    r.value = half48(k < m.n_classes ? d->raw[k] : 0, addr);
  } else if (in_counter48(addr, TT_ACCEPTED(0), MAX_CLASSES, &k)) {
    r.value = half48(k < m.n_classes ? d->accepted[k] : 0, addr);
  } else if (in_counter48(addr, TT_MB_RAW, 1, &k)) {
    r.value = half48(d->mb_raw, addr);
  } else if (in_counter48(addr, TT_MB_ACCEPTED, 1, &k)) {
    r.value = half48(d->mb_accepted, addr);
  } else {
    r.access = UNMAPPED;
  }
  return r;
}

static regread_t decode_token(uint32_t addr) {
  regread_t r = {RO, SNAPSHOT, 0, 0};
  const port_counters_t *port = &m.snap.port;
  int s;
  if (in_array(addr, TT_RET_VALID(0), 4u, TT_RET_SOURCES, &s)) { r.value = port->ret_valid[s]; return r; }
  if (in_array(addr, TT_RET_UNKNOWN(0), 4u, TT_RET_SOURCES, &s)) { r.value = port->ret_unknown[s]; return r; }
  if (in_array(addr, TT_RET_DUPLICATE(0), 4u, TT_RET_SOURCES, &s)) {
    r.value = port->ret_duplicate[s];
    return r;
  }
  switch (addr) {
    case TT_STALE_FOUND: r.value = port->stale_found; return r;
    case TT_RECLAIM: r.access = WO; r.predict = EXACT; return r;
    case TT_STALE:
      r.access = RC;
      r.predict = EXACT;
      r.value = m.stale_count ? TT_STALE_VALID | m.stale_fifo[m.stale_head] : 0;
      return r;
    case TT_FREE_COUNT: r.predict = EXACT; r.value = (uint32_t)m.free_count; return r;
    case TT_ALLOCATED_COUNT: r.predict = EXACT; r.value = (uint32_t)(m.n_tokens - m.free_count); return r;
    default: r.access = UNMAPPED; return r;
  }
}

static regread_t decode_cmd(uint32_t addr) {
  regread_t r = {RO, SNAPSHOT, 0, 0};
  const port_counters_t *port = &m.snap.port;
  const decision_counters_t *d = &m.snap.decision;
  int e;
  if (in_array(addr, TT_ACTION_CMD(0), 8u, TT_ACTION_ROWS, &e)) {
    r.access = RW;
    r.predict = EXACT;
    r.value = (m.shadow.action[e].trig << TT_ACTION_TRIG_SHIFT) | (m.shadow.action[e].daq << TT_ACTION_DAQ_SHIFT);
    return r;
  }
  if (in_array(addr, TT_ACTION_MASK(0), 8u, TT_ACTION_ROWS, &e)) {
    r.access = RW;
    r.predict = EXACT;
    r.value = m.action_mask_hold;
    return r;
  }
  switch (addr) {
    case TT_INITIATES: r.value = d->initiates; return r;
    case TT_ABORTS: r.value = port->aborts; return r;
    case TT_ACCEPTS: r.value = port->accepts; return r;
    case TT_RESP_VALID: r.value = port->resp_valid; return r;
    case TT_RESP_BAD_CMD: r.value = port->resp_bad_cmd; return r;
    case TT_RESP_BAD_TOKEN: r.value = port->resp_bad_token; return r;
    case TT_VETO_TOKEN: r.value = d->veto_token; return r;
    case TT_VETO_HISTORY: r.value = d->veto_history; return r;
    case TT_VETO_GAP: r.value = d->veto_gap; return r;
    case TT_VETO_BUCKET0: r.value = d->veto_bucket[0]; return r;
    case TT_VETO_BUCKET1: r.value = d->veto_bucket[1]; return r;
    case TT_VETO_RUN: r.value = d->veto_run; return r;
    case TT_VETO_RESPONSE: r.value = d->veto_response; return r;
    case TT_BUSY_SUPPRESSED: r.value = d->busy_suppressed; return r;
    case TT_RESP_OCCUPANCY: r.predict = EXACT; r.value = (uint32_t)m.fifo_count; return r;
    default: r.access = UNMAPPED; return r;
  }
}

static regread_t decode_history(uint32_t addr) {
  regread_t r = {RO, EXACT, 0, 0};
  if (addr == TT_HIST_OCCUPANCY) {
    r.value = (uint32_t)(m.entered - m.transferred);
    return r;
  }
  if (addr == TT_RECORDS_SENT) {
    r.predict = SNAPSHOT;
    r.value = m.snap.port.records_sent;
    return r;
  }
  r.access = UNMAPPED;
  return r;
}

static regread_t decode_lumi(uint32_t addr) {
  regread_t r = {RO, SNAPSHOT, 0, 1};
  int i;
  if (in_counter48(addr, TT_INPUT_COUNT(0), MAX_CLASSES, &i)) {
    r.value = half48(i < m.n_classes ? m.snap.input.input[i] : 0, addr);
    return r;
  }
  if (in_counter48(addr, TT_LUMI_BIN(0), TT_LUMI_BINS, &i)) {
    r.predict = LUMI;
    r.value = half48(m.lumi_table[m.lumi_active ^ 1][i], addr);
    return r;
  }
  r.access = UNMAPPED;
  return r;
}

/* Token and luminosity pages end every access with pslverr until crossing 1024, also before
   the lock. */
static int refused(uint32_t address) {
  uint32_t page = address / TT_PAGE_SIZE;
  return m.q < INIT_XINGS &&
         (page == TT_PAGE_TOKEN / TT_PAGE_SIZE || page >= TT_PAGE_LUMI / TT_PAGE_SIZE);
}

/* Registers of absent channels and classes are mapped and read as zero. */
static regread_t decode(uint32_t addr) {
  regread_t unmapped = {UNMAPPED, EXACT, 0, 0};
  if (addr & 3u) return unmapped;
  switch (addr & ~(TT_PAGE_SIZE - 1u)) {
    case TT_PAGE_REGS: return decode_regs(addr);
    case TT_PAGE_LINK: return decode_link(addr);
    case TT_PAGE_CLASS: return decode_class(addr);
    case TT_PAGE_PRESCALE: return decode_prescale(addr);
    case TT_PAGE_TOKEN: return decode_token(addr);
    case TT_PAGE_CMD: return decode_cmd(addr);
    case TT_PAGE_HISTORY: return decode_history(addr);
    default: return decode_lumi(addr);
  }
}

/* Reads completed in crossings s to s+3 of a snapshot or luminosity swap may see either copy. */
static int copying(const int64_t at[2], int64_t span) {
  for (int i = 0; i < 2; i++)
    if (m.q >= at[i] && m.q < at[i] + span) return 1;
  return 0;
}

static int settled(enum predict predict) {
  switch (predict) {
    case EXACT: return 1;
    case SNAPSHOT: return !copying(m.snapshots, TT_SNAP_SETTLE_XINGS);
    case WINDOW_FLAGS: {
      int64_t position = (m.q - INIT_XINGS) & (RATE_WINDOW - 1);
      return m.q < INIT_XINGS + RATE_WINDOW - 1 || (position != RATE_WINDOW - 1 && position != 0);
    }
    case LUMI: return !copying(m.lumi_swaps, TT_LUMI_SETTLE_XINGS);
  }
  return 0;
}

int tt_model_apb_read(int addr, int *data) {
  uint32_t address = (uint32_t)addr & 0xFFFFu;
  m.read_care = 0xFFFFFFFFu;
  regread_t r = decode(address);
  int e;
  *data = 0;
  if (r.access == UNMAPPED || refused(address)) return 2;
  if (r.access == WO) return 1;

  int known = settled(r.predict);
  if (r.counter48) {
    uint32_t page = address >> 12;
    if (!(address & TT_HIGH_WORD)) {
      m.latch_valid[page] = known;
      m.latch_value[page] = decode(address | TT_HIGH_WORD).value;
    } else {
      /* Any high word of the page returns the latch, also that of another register. */
      if (!m.latch_valid[page]) return 0;
      r.value = m.latch_value[page];
      known = 1;
    }
  }

  if (r.access == RC && m.stale_count) {
    m.stale_head = (m.stale_head + 1) % STALE_DEPTH;
    m.stale_count--;
  }
  if (in_array(address, TT_ACTION_CMD(0), 8u, TT_ACTION_ROWS, &e)) m.action_mask_hold = m.shadow.action[e].mask;

  if (!known) return 0;
  *data = (int)r.value;
  return 1;
}

static void arm_request(int index, uint32_t target) {
  request_t *r = &m.request[index];
  int64_t earliest = m.q + 1;
  int32_t delta = (int32_t)(target - (uint32_t)earliest);
  if (delta < 0) {
    delta = 0;
    if (m.q >= INIT_XINGS) m.late_now++;
  }
  r->value = target;
  r->armed = 1;
  r->raise_at = earliest + delta;
}

static void row_write(uint32_t k) {
  if (k >= (uint32_t)m.n_classes) return;
  class_row_t *row = &m.shadow.row[k];
  for (int w = 0; w < 8; w++) {
    word_put32(row->mask, w, m.stage_mask[w]);
    word_put32(row->value, w, m.stage_value[w]);
  }
  row->idle = m.stage_idle;
  row->enable = (int)(m.stage_enable & TT_STAGE_ENABLE_BIT);
}

static void row_read(uint32_t k) {
  class_row_t empty;
  memset(&empty, 0, sizeof(empty));
  const class_row_t *row = k < (uint32_t)m.n_classes ? &m.shadow.row[k] : &empty;
  for (int w = 0; w < 8; w++) {
    m.stage_mask[w] = word_get32(row->mask, w);
    m.stage_value[w] = word_get32(row->value, w);
  }
  m.stage_idle = row->idle;
  m.stage_enable = (uint32_t)row->enable;
}

int tt_model_apb_write(int addr, int data) { return tt_model_apb_write_strobe(addr, data, 0xF); }

int tt_model_apb_write_strobe(int addr, int data, int strobe) {
  uint32_t address = (uint32_t)addr & 0xFFFFu;
  uint32_t value = (uint32_t)data;
  regread_t r = decode(address);
  uint32_t field_mask;
  uint32_t *field;
  int i;
  if (r.access == UNMAPPED || r.access == RO || r.access == RC) return 1;
  if ((strobe & 0xF) != 0xF || refused(address)) return 1;

  if ((field = cfg_field(address, &field_mask)) != NULL) {
    *field = value & field_mask;
    return 0;
  }
  if (in_array(address, TT_SW_MASK(0), 4u, TT_MASK_WORDS, &i)) {
    word_put32(m.sw_mask, i, value & word_get32(m.width_mask, i));
    return 0;
  }
  if (in_array(address, TT_AUTO_MASK(0), 4u, TT_MASK_WORDS, &i)) {
    word_put32(m.auto_mask, i, word_get32(m.auto_mask, i) & ~value);
    word_put32(m.auto_clear_now, i, word_get32(m.auto_clear_now, i) | value);
    return 0;
  }
  if (in_array(address, TT_STAGE_MASK(0), 4u, 8, &i)) {
    m.stage_mask[i] = value & word_get32(m.width_mask, i);
    return 0;
  }
  if (in_array(address, TT_STAGE_VALUE(0), 4u, 8, &i)) {
    m.stage_value[i] = value & word_get32(m.width_mask, i);
    return 0;
  }
  if (in_array(address, TT_FACTOR(0), 4u, MAX_CLASSES, &i)) {
    if (i < m.n_classes) m.shadow.factor[i] = value & TT_FACTOR_MASK;
    return 0;
  }
  if (in_array(address, TT_ACTION_MASK(0), 8u, TT_ACTION_ROWS, &i)) {
    m.action_mask_hold = value;
    return 0;
  }
  if (in_array(address, TT_ACTION_CMD(0), 8u, TT_ACTION_ROWS, &i)) {
    uint32_t trig = (value & TT_ACTION_TRIG_MASK) >> TT_ACTION_TRIG_SHIFT;
    if (trig != TT_CMD_IGNORE && trig != TT_CMD_INITIATE) return 1;
    m.shadow.action[i].trig = trig;
    m.shadow.action[i].daq = (value & TT_ACTION_DAQ_MASK) >> TT_ACTION_DAQ_SHIFT;
    m.shadow.action[i].mask = m.action_mask_hold;
    return 0;
  }

  switch (address) {
    case TT_INTERACTION_MASK_LO:
      m.shadow.interaction_mask = ((m.shadow.interaction_mask & ~0xFFFFFFFFull) | value) & m.class_mask;
      break;
    case TT_INTERACTION_MASK_HI:
      m.shadow.interaction_mask =
          ((m.shadow.interaction_mask & 0xFFFFFFFFull) | ((uint64_t)value << 32)) & m.class_mask;
      break;
    case TT_IRQ_ENABLE: m.irq_enable = value & TT_IRQ_ALL; break;
    case TT_IRQ_STATUS: m.irq_status &= ~(value & ~(m.phase == 0 ? m.irq_fresh : 0u)); break;
    case TT_SWAP_AT: arm_request(REQ_SWAP, value); break;
    case TT_SNAP_AT: arm_request(REQ_SNAP, value); break;
    case TT_LUMI_SWAP_AT: arm_request(REQ_LUMI_SWAP, value); break;
    case TT_PTR_RESET_AT: arm_request(REQ_PTR_RESET, value); break;
    case TT_XID_LOAD_AT: arm_request(REQ_XID_LOAD, value); break;
    case TT_EVT_RESET_VALUE: m.evt_reset_value = value & TT_EVT_RESET_VALUE_MASK; break;
    case TT_XID_LOAD_VALUE: m.xid_load_value = value & TT_XID_LOAD_VALUE_MASK; break;
    case TT_STAGE_IDLE: m.stage_idle = value; break;
    case TT_STAGE_ENABLE: m.stage_enable = value & TT_STAGE_ENABLE_BIT; break;
    case TT_ROW_WRITE: row_write(value & TT_ROW_CLASS_MASK); break;
    case TT_ROW_READ: row_read(value & TT_ROW_CLASS_MASK); break;
    default: break;
  }
  return 0;
}
