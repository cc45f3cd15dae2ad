#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include <time.h>

#include "tt_model.h"
#include "../../sw/include/tt_regs.h"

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
  uint8_t work[512];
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

static uint16_t crc_bytes(const char *text) {
  uint8_t bits[256];
  int n = 0;
  for (const char *c = text; *c; c++)
    for (int b = 7; b >= 0; b--) bits[n++] = (uint8_t)((*c >> b) & 1);
  return crc_divide(bits, n);
}

static uint64_t make_frame(uint32_t payload, uint32_t xid) {
  uint64_t head = ((uint64_t)(payload & 0xFFFFu) << 12) | (xid & 0xFFFu);
  uint8_t bits[28];
  for (int i = 0; i < 28; i++) bits[i] = (uint8_t)((head >> (27 - i)) & 1u);
  return (head << 16) | crc_divide(bits, 28);
}

/* STIMULUS */
static struct {
  int64_t now;
  int n_channels;
  uint32_t local;
  int links_on;
  int offset[16];
  int silent[16];
  int no_cache;
  uint32_t busy;
  uint32_t lumi;
  uint32_t pol;
  uint32_t (*payload)(uint32_t xid, int channel);
  int drain;
  uint64_t slot[1 << 16];
  uint64_t frame_cache[16][4096];
} tb;

static uint32_t payload_zero(uint32_t xid, int channel) {
  (void)xid;
  (void)channel;
  return 0;
}

static void start(int channels, int classes, int tokens, int depth) {
  memset(&tb, 0, sizeof(tb));
  tt_model_init(channels, classes, tokens, depth);
  tb.n_channels = channels;
  tb.links_on = 1;
  for (int c = 0; c < 16; c++) tb.offset[c] = 2;
  tb.payload = payload_zero;
  tb.drain = 1;
}

static void send_frames(void) {
  if (!tb.links_on) return;
  for (int c = 0; c < tb.n_channels; c++) {
    if (tb.silent[c]) continue;
    uint32_t xid = (tb.local - (uint32_t)tb.offset[c]) & 0xFFFu;
    if (tb.no_cache) {
      tt_model_frame(c, (long long)make_frame(tb.payload(xid, c), xid));
      continue;
    }
    if (!tb.frame_cache[c][xid]) tb.frame_cache[c][xid] = make_frame(tb.payload(xid, c), xid);
    tt_model_frame(c, (long long)tb.frame_cache[c][xid]);
  }
}

static void finish(void) {
  for (int phase = 0; phase < 9; phase++) tt_model_busy(phase, (int)tb.busy);
  tt_model_end_crossing();
  tb.slot[(tb.now + 1) & 0xFFFF] = (uint64_t)tt_model_slot();
  if (tb.drain) {
    svBitVecVal rec[4];
    while (tt_model_record_pop(rec)) tt_model_record_taken();
  }
  tb.now++;
  tb.local = (tb.local + 1) & 0xFFFu;
}

static void crossing(void) {
  tt_model_lumi((int)tb.lumi, (int)tb.pol);
  send_frames();
  finish();
}

static void run_to(int64_t q) {
  while (tb.now < q) crossing();
}

static void write_ok(uint32_t addr, uint32_t data) {
  int err = tt_model_apb_write((int)addr, (int)data);
  CHECK(err == 0, "write 0x%04x refused", addr);
}

static uint32_t read_ok(uint32_t addr) {
  int data = 0;
  int known = tt_model_apb_read((int)addr, &data);
  CHECK(known == 1, "read 0x%04x not predicted (%d)", addr, known);
  return (uint32_t)data;
}

static uint64_t read48(uint32_t addr) {
  uint64_t low = read_ok(addr);
  uint64_t high = read_ok(addr + TT_HIGH_WORD);
  return low | (high << 32);
}

static void set_class(int k, const uint32_t *mask, const uint32_t *value, uint32_t idle, int enable) {
  for (int w = 0; w < 8; w++) {
    write_ok(TT_STAGE_MASK(w), mask ? mask[w] : 0);
    write_ok(TT_STAGE_VALUE(w), value ? value[w] : 0);
  }
  write_ok(TT_STAGE_IDLE, idle);
  write_ok(TT_STAGE_ENABLE, (uint32_t)enable);
  write_ok(TT_ROW_WRITE, (uint32_t)k);
}

static void set_action(int entry, uint32_t trig, uint32_t daq, uint32_t mask) {
  write_ok(TT_ACTION_MASK(entry), mask);
  write_ok(TT_ACTION_CMD(entry), trig | (daq << 4));
}

static void swap_soon(void) {
  write_ok(TT_SWAP_AT, (uint32_t)(tb.now + 1));
  crossing();
  for (int i = 0; i < 5; i++) crossing();
}

static void snapshot_now(void) {
  write_ok(TT_SNAP_AT, (uint32_t)(tb.now + 1));
  for (int i = 0; i < 6; i++) crossing();
}

static uint32_t aligned_of(int64_t m) { return ((uint32_t)m - 4u) & 0xFFFu; }

static int slot_cmd(int64_t n) { return (int)((tb.slot[n & 0xFFFF] >> 60) & 0xF); }
static uint32_t slot_token(int64_t n) { return (uint32_t)(tb.slot[n & 0xFFFF] >> 12) & 0xFFFu; }
static uint32_t slot_xid(int64_t n) { return (uint32_t)tb.slot[n & 0xFFFF] & 0xFFFu; }

static void always_fire(uint32_t daq, uint32_t mask) {
  set_class(0, NULL, NULL, 0, 1);
  set_action(0, TT_CMD_INITIATE, daq, mask);
  write_ok(TT_FACTOR(0), 1);
}

/* CRC AND LINK ERRORS */
static void test_crc(void) {
  CHECK(crc_bytes("123456789") == 0x29B1, "reference CRC check value 0x%04x", crc_bytes("123456789"));
  CHECK(crc_bytes("A") == 0xB915, "reference CRC of A 0x%04x", crc_bytes("A"));

  start(16, 64, 4096, 32);
  run_to(1100);
  uint64_t good = make_frame(0x1234, 0x567);
  int injected = 0;
  for (int i = 0; i < 44; i++) {
    for (int j = i; j < 44; j++) {
      uint64_t bad = good ^ (1ull << i);
      if (j != i) bad ^= 1ull << j;
      tt_model_frame(5, (long long)bad);
      injected++;
      if (injected % 200 == 0) crossing();
    }
  }
  for (int i = 0; i < 44; i += 3) {
    tt_model_frame(6, (long long)(good ^ (1ull << i) ^ (1ull << ((i + 7) % 44)) ^
                                  (1ull << ((i + 19) % 44))));
    injected++;
  }
  crossing();
  snapshot_now();
  uint32_t detected = read_ok(TT_CRC_ERRORS(5)) + read_ok(TT_CRC_ERRORS(6));
  printf("crc: %d single, double and triple bit errors injected, %u detected\n", injected, detected);
  CHECK(detected == (uint32_t)injected, "CRC errors %u of %d", detected, injected);
  for (int c = 0; c < 16; c++) {
    CHECK(read_ok(TT_SLIPS(c)) == 0, "slips on channel %d", c);
    CHECK(read_ok(TT_MISSING(c)) == 0, "missing on channel %d", c);
  }
}

/* ALIGNMENT, CLASS MATCH AND RECORDS */
static uint32_t payload_every_eighth(uint32_t xid, int channel) {
  if (channel == 0) return (xid % 8 == 0) ? 0x8000u : 0x0001u;
  if (channel == 1) return (xid % 8 == 3) ? 0x8000u : 0;
  return (xid * 7u + (uint32_t)channel) & 0x7FFFu;
}

static void test_alignment(void) {
  start(16, 64, 4096, 32);
  tb.drain = 0;
  tb.payload = payload_every_eighth;
  uint32_t mask[8] = {0x8000u}, value[8] = {0x8000u};
  set_class(0, mask, value, 0, 1);
  set_action(0, TT_CMD_INITIATE, 0x9, 0x0000F00Fu);
  write_ok(TT_FACTOR(0), 1);
  swap_soon();
  run_to(1300);

  int initiates = 0, wrong = 0;
  for (int64_t n = 8; n < 1300; n++) {
    int64_t a = n - 4;
    uint32_t xid = aligned_of(a);
    int expect = a >= 1024 && xid % 8 == 0;
    if (slot_xid(n) != xid) wrong++;
    if ((slot_cmd(n) == TT_CMD_INITIATE) != expect) wrong++;
    if (expect) initiates++;
  }
  CHECK(wrong == 0, "%d slots disagree with the aligned crossing ID or the class pattern", wrong);
  CHECK(initiates == 34, "initiates %d, aligned crossings 1028 to 1292 in steps of 8", initiates);

  svBitVecVal rec[4];
  int records = 0;
  while (tt_model_record_pop(rec)) {
    uint32_t xid = (rec[0] >> 12) & 0xFFFu;
    uint32_t xnum = rec[3] >> 6;
    uint32_t trigger_word = (rec[1] >> 8) & 0x3Fu;
    uint32_t class_trigger = (rec[1] >> 14) & 1u;
    uint32_t daq = (rec[1] >> 16) & 0xFu;
    uint32_t issued = (rec[1] >> 20) | (rec[2] << 12);
    uint32_t valid = (rec[2] >> 22) | ((rec[3] & 0x3Fu) << 10);
    uint32_t event = (rec[0] >> 24) | ((rec[1] & 0xFFu) << 8);
    CHECK(xid == aligned_of(xnum), "record crossing %u has ID %u", xnum, xid);
    CHECK(event == (xnum & 0xFFFFu), "record event address %u", event);
    CHECK(trigger_word == 0 && class_trigger == 1 && daq == 9, "record class fields");
    CHECK(issued == 0x0000F00Fu, "record mask 0x%08x", issued);
    CHECK(valid == 0xFFFFu, "record channel valid 0x%04x", valid);
    CHECK((rec[0] & 0xFFFu) == (uint32_t)records + 1, "record token %u", rec[0] & 0xFFFu);
    records++;
  }
  CHECK(records == initiates, "records %d", records);
}

/* TOKENS */
static void test_tokens(void) {
  start(4, 16, 256, 4);
  always_fire(5, 0xFF);
  swap_soon();
  run_to(1500);

  uint32_t expect = 1;
  uint32_t xid_of[256] = {0};
  int order_ok = 1, run_ok = 1;
  for (int64_t n = 1024; n < 1500; n++) {
    if (slot_cmd(n) != TT_CMD_INITIATE) continue;
    if (slot_token(n) != expect) order_ok = 0;
    if (slot_xid(n) != aligned_of(n - 4)) order_ok = 0;
    if (slot_cmd(n - 1) == 1 && slot_cmd(n - 2) == 1 && slot_cmd(n - 3) == 1) run_ok = 0;
    xid_of[slot_token(n)] = slot_xid(n);
    expect++;
  }
  CHECK(order_ok, "tokens not issued as 1 to 255 in order");
  CHECK(run_ok, "run of four Initiates");
  CHECK(expect == 256, "issued %u tokens", expect - 1);
  CHECK(slot_cmd(1028) == TT_CMD_INITIATE && slot_cmd(1027) == TT_CMD_IGNORE, "first Initiate slot");
  CHECK(tt_model_free_count() == 0, "free count %d", tt_model_free_count());

  /* return two, then see them reissued in return order */
  int64_t r1 = tb.now;
  tt_model_return(TT_RET_SOURCE_L1, (int)((7u << 12) | xid_of[7]));
  tt_model_return(TT_RET_SOURCE_L2, (int)((3u << 12) | xid_of[3]));
  crossing();
  CHECK(tt_model_free_count() == 0, "returns are processed one crossing after acceptance");
  run_to(r1 + 8);
  CHECK(slot_cmd(r1 + 3) == TT_CMD_INITIATE && slot_token(r1 + 3) == 7, "token 7 reissued in slot %lld",
        (long long)(r1 + 3));
  CHECK(slot_cmd(r1 + 4) == TT_CMD_INITIATE && slot_token(r1 + 4) == 3, "token 3 reissued next");
  uint32_t new7 = slot_xid(r1 + 3), new3 = slot_xid(r1 + 4);

  /* unknown, duplicate, reclaim and a pair in one crossing */
  tt_model_return(TT_RET_SOURCE_L1, (int)((7u << 12) | xid_of[7]));
  tt_model_return(TT_RET_SOURCE_DAQ, (int)(0u << 12));
  crossing();
  tt_model_return(TT_RET_SOURCE_L2, (int)((300u << 12) | 1u));
  crossing();
  tt_model_return(TT_RET_SOURCE_DAQ, (int)((3u << 12) | new3));
  tt_model_return(TT_RET_SOURCE_L1, (int)((3u << 12) | new3));
  crossing();
  tt_model_return(TT_RET_SOURCE_RECLAIM, (int)((100u << 12) | xid_of[100]));
  tt_model_return(TT_RET_SOURCE_L2, (int)((7u << 12) | new7));
  crossing();
  crossing();
  snapshot_now();
  CHECK(read_ok(TT_RET_VALID(TT_RET_SOURCE_L1)) == 1, "L1 valid");
  CHECK(read_ok(TT_RET_VALID(TT_RET_SOURCE_L2)) == 2, "L2 valid");
  CHECK(read_ok(TT_RET_VALID(TT_RET_SOURCE_DAQ)) == 1, "DAQ valid");
  CHECK(read_ok(TT_RET_VALID(TT_RET_SOURCE_RECLAIM)) == 1, "reclaim valid");
  CHECK(read_ok(TT_RET_DUPLICATE(TT_RET_SOURCE_L1)) == 2, "L1 duplicates %u",
        read_ok(TT_RET_DUPLICATE(TT_RET_SOURCE_L1)));
  CHECK(read_ok(TT_RET_UNKNOWN(TT_RET_SOURCE_DAQ)) == 1, "DAQ unknown");
  CHECK(read_ok(TT_RET_UNKNOWN(TT_RET_SOURCE_L2)) == 1, "L2 unknown");
  CHECK(read_ok(TT_VETO_TOKEN) > 0, "token vetoes");
  CHECK(read_ok(TT_VETO_RUN) > 0, "run-of-four vetoes");
  CHECK(read_ok(TT_STALE) == 0, "stale FIFO empty with AGE_LIMIT 0");
}

/* RESPONSE BOUND */
static void test_responses(void) {
  start(16, 64, 4096, 32);
  always_fire(1, 0xFFFFFFFFu);
  swap_soon();
  run_to(1100);

  uint32_t xid_of[4096] = {0};
  for (int64_t n = 1024; n <= 1100; n++)
    if (slot_cmd(n) == TT_CMD_INITIATE) xid_of[slot_token(n)] = slot_xid(n);

  /* one Abort with an empty FIFO */
  int64_t a = tb.now;
  tt_model_response((long long)(((uint64_t)TT_CMD_ABORT << 60) | (3ull << 56) | (0xABCDull << 24) |
                                (5ull << 12) | xid_of[5]));
  crossing();
  CHECK(tt_model_resp_ahead() == 0, "entries ahead %d", tt_model_resp_ahead());
  run_to(a + 10);
  int64_t issued = -1;
  for (int64_t n = a + 1; n <= a + 10; n++)
    if (slot_cmd(n) == TT_CMD_ABORT) issued = n;
  CHECK(issued > 0 && issued <= a + 4, "Abort accepted in %lld issued in slot %lld", (long long)a,
        (long long)issued);
  if (issued > 0) {
    CHECK(slot_token(issued) == 5 && ((tb.slot[issued & 0xFFFF] >> 24) & 0xFFFFFFFFu) == 0xABCD,
          "Abort fields");
    CHECK(slot_xid(issued) == aligned_of(issued - 4), "Abort carries the slot crossing ID");
  }

  /* a burst of 40 Accepts under saturating triggers */
  for (int64_t n = 1024; n <= tb.now; n++)
    if (slot_cmd(n) == TT_CMD_INITIATE) xid_of[slot_token(n)] = slot_xid(n);
  int64_t accepted_at[40];
  int ahead[40];
  for (int i = 0; i < 40; i++) {
    uint32_t token = 20u + (uint32_t)i;
    accepted_at[i] = tb.now;
    tt_model_response((long long)(((uint64_t)TT_CMD_ACCEPT << 60) | ((uint64_t)token << 12) | xid_of[token]));
    crossing();
    ahead[i] = tt_model_resp_ahead();
    CHECK(ahead[i] >= 0, "Accept %d expected valid", i);
  }
  run_to(tb.now + 200);
  int next = 0, late = 0, worst = 0;
  for (int64_t n = accepted_at[0]; n < tb.now && next < 40; n++) {
    if (slot_cmd(n) != TT_CMD_ACCEPT) continue;
    CHECK(slot_token(n) == 20u + (uint32_t)next, "Accept order at slot %lld", (long long)n);
    int64_t bound = accepted_at[next] + 4 + 3 * ahead[next];
    if (n > bound) late++;
    int margin = (int)(n - accepted_at[next]);
    if (margin - 4 * (ahead[next] + 1) > worst) worst = margin - 4 * (ahead[next] + 1);
    next++;
  }
  printf("responses: 40 Accepts in a burst, all issued %s, deepest queue %d\n",
         next == 40 ? "yes" : "no", ahead[39]);
  CHECK(next == 40, "only %d Accepts issued", next);
  CHECK(late == 0, "%d Accepts issued after a+4+3k", late);
  CHECK(worst <= 0, "bound 4(k+1) exceeded by %d", worst);

  /* bad command and bad token */
  tt_model_response((long long)(((uint64_t)TT_CMD_INITIATE << 60) | (30ull << 12) | xid_of[30]));
  crossing();
  CHECK(tt_model_resp_ahead() == -1, "bad command predicted valid");
  tt_model_response((long long)(((uint64_t)TT_CMD_ABORT << 60) | (30ull << 12) | ((xid_of[30] + 1) & 0xFFF)));
  crossing();
  CHECK(tt_model_resp_ahead() == -1, "bad token predicted valid");
  snapshot_now();
  CHECK(read_ok(TT_RESP_VALID) == 41, "valid responses %u", read_ok(TT_RESP_VALID));
  CHECK(read_ok(TT_RESP_BAD_CMD) == 1, "bad commands");
  CHECK(read_ok(TT_RESP_BAD_TOKEN) == 1, "bad tokens");
  CHECK(read_ok(TT_ABORTS) == 1 && read_ok(TT_ACCEPTS) == 40, "issued responses");
  CHECK(read_ok(TT_VETO_RESPONSE) > 0, "response vetoes");
}

/* RETURN WITH RESPONSES QUEUED */
static void test_marker(void) {
  start(16, 64, 256, 32);
  always_fire(1, 0x1);
  swap_soon();
  run_to(1030);
  uint32_t xid1 = slot_xid(1028);
  CHECK(slot_token(1028) == 1, "first token");

  /* stop triggering, so the free list moves only by returns */
  set_action(0, TT_CMD_IGNORE, 0, 0);
  swap_soon();
  int free_before = tt_model_free_count();
  int64_t a = tb.now;
  tt_model_response((long long)(((uint64_t)TT_CMD_ABORT << 60) | (1ull << 12) | xid1));
  tt_model_return(TT_RET_SOURCE_L1, (int)((1u << 12) | xid1));
  crossing();
  CHECK(tt_model_free_count() == free_before, "token freed before it was processed");
  crossing();
  CHECK(slot_cmd(a + 2) == TT_CMD_ABORT && slot_token(a + 2) == 1, "Abort not issued in slot a+2");
  CHECK(tt_model_free_count() == free_before, "token freed while its marker was queued");
  crossing();
  CHECK(tt_model_free_count() == free_before + 1, "token not freed when its marker reached the head");
}

/* LUMINOSITY */
static void test_lumi(void) {
  start(16, 64, 4096, 32);
  write_ok(TT_GROUP_MASK(2), 0x10);
  swap_soon();
  run_to(1100);
  tb.lumi = 10;
  tb.pol = 1;
  crossing();
  tb.lumi = 20;
  tb.pol = 2;
  crossing();
  tb.lumi = 30;
  tb.pol = 1;
  crossing();
  tb.lumi = 0;
  tb.pol = 0;
  tb.busy = 0x10;
  crossing();
  tb.lumi = 5;
  tb.pol = 1;
  tb.busy = 0;
  crossing();
  tb.lumi = 0;
  tb.pol = 0;
  run_to(1150);
  CHECK(read48(TT_LUMI_BIN(1)) == 0, "frozen table before the first swap");
  write_ok(TT_LUMI_SWAP_AT, 1200);
  int data;
  run_to(1199);
  CHECK(tt_model_apb_read((int)TT_LUMI_BIN(1), &data) == 1 && data == 0, "bin read before the swap");
  run_to(1203);
  CHECK(tt_model_apb_read((int)TT_LUMI_BIN(1), &data) == 0, "bin predicted in crossing s+3");
  run_to(1204);
  CHECK(tt_model_apb_read((int)TT_LUMI_BIN(1), &data) == 1 && data == 40, "bin 1 in crossing s+4: %d", data);
  run_to(1210);
  uint64_t b = read48(TT_LUMI_BIN(1)), c = read48(TT_LUMI_BIN(2));
  uint64_t grouped = read48(TT_LUMI_BIN((1u << 2) << 4 | 1u));
  printf("luminosity: b,c,b gives b=%llu c=%llu, grouped bin %llu\n", (unsigned long long)b,
         (unsigned long long)c, (unsigned long long)grouped);
  CHECK(b == 40 && c == 20, "b,c,b sums");
  CHECK(grouped == 5, "grouped bin");

  /* one bin across a swap, then an idle interval */
  tb.lumi = 7;
  tb.pol = 3;
  write_ok(TT_LUMI_SWAP_AT, 2250);
  run_to(2260);
  tb.lumi = 0;
  CHECK(read48(TT_LUMI_BIN(3)) == 7u * 1041u, "bin 3 over crossings 1209 to 2249: %llu",
        (unsigned long long)read48(TT_LUMI_BIN(3)));
  write_ok(TT_LUMI_SWAP_AT, 3400);
  run_to(3410);
  CHECK(read48(TT_LUMI_BIN(3)) == 7u * 9u, "bin 3 over crossings 2250 to 2258: %llu",
        (unsigned long long)read48(TT_LUMI_BIN(3)));
  CHECK(read48(TT_LUMI_BIN(1)) == 0, "bin 1 was not hit since 2250");
  write_ok(TT_LUMI_SWAP_AT, 4500);
  run_to(4510);
  CHECK(read48(TT_LUMI_BIN(3)) == 0, "bin 3 idle from 3400 to 4499");
}

/* LUMINOSITY SWAP SPACING */
/* Bit 7 is left out of the compare from crossing s+4 to s+1023 of the latest swap. */
static void status_at(int64_t q, uint32_t expect, int busy_open) {
  run_to(q);
  uint32_t status = read_ok(TT_STATUS);
  uint32_t care = (uint32_t)tt_model_read_care();
  uint32_t want_care = busy_open ? ~TT_STATUS_LUMI_BUSY : 0xFFFFFFFFu;
  CHECK(care == want_care && (status & care) == (expect & care),
        "crossing %lld: STATUS %08x compared %08x, expected %08x compared %08x", (long long)q, status, care,
        expect, want_care);
}

static void bin_at(int64_t q, uint64_t expect) {
  run_to(q);
  uint64_t sum = read48(TT_LUMI_BIN(0));
  CHECK(sum == expect, "crossing %lld: bin 0 %llu, expected %llu", (long long)q, (unsigned long long)sum,
        (unsigned long long)expect);
}

/* Every running crossing adds 1 to bin 0, so a frozen table holds its running crossings. */
static void test_lumi_spacing(void) {
  const uint32_t locked = TT_STATUS_LOCKED, running = TT_STATUS_RUNNING;
  const uint32_t pending = TT_STATUS_LUMI_SWAP_PENDING, busy = TT_STATUS_LUMI_BUSY, table = TT_STATUS_LUMI_TABLE;
  start(4, 16, 256, 4);
  tb.lumi = 1;
  int data;

  /* first swap after reset, inside the start-up interval */
  run_to(3);
  write_ok(TT_LUMI_SWAP_AT, 8);
  status_at(7, locked | pending, 0);
  status_at(8, locked | busy | table, 0);

  /* due 10 crossings after the raise at 8, held to 1032 */
  run_to(10);
  write_ok(TT_LUMI_SWAP_AT, 18);
  status_at(11, locked | pending | busy | table, 0);
  status_at(12, locked | pending | table, 1);
  status_at(18, locked | pending | table, 1);
  status_at(1024, locked | running | pending | table, 1);
  CHECK(tt_model_apb_read((int)TT_LUMI_BIN(0), &data) == 1 && data == 0, "bin 0 before the held swap");
  status_at(1031, locked | running | pending | table, 1);
  status_at(1032, locked | running | busy, 0);
  run_to(1035);
  CHECK(tt_model_apb_read((int)TT_LUMI_BIN(0), &data) == 0, "bin 0 predicted in crossing s+3");
  bin_at(1036, 8);

  /* due exactly 1024 after the raise at 1032 */
  run_to(1040);
  write_ok(TT_LUMI_SWAP_AT, 2056);
  status_at(2055, locked | running | pending, 1);
  status_at(2056, locked | running | busy | table, 0);
  bin_at(2060, 1024);

  /* due after the limit, raised at its own crossing */
  write_ok(TT_LUMI_SWAP_AT, 3100);
  status_at(3079, locked | running | pending | table, 1);
  status_at(3080, locked | running | pending | table, 0);
  status_at(3099, locked | running | pending | table, 0);
  status_at(3100, locked | running | busy, 0);
  bin_at(3104, 1044);

  /* late inside the limit, held to 4124 and counted */
  run_to(3110);
  write_ok(TT_LUMI_SWAP_AT, 3000);
  status_at(3111, locked | running | pending, 1);
  CHECK((read_ok(TT_IRQ_STATUS) & TT_IRQ_LATE_REQUEST) == 0, "late bit in crossing 3111");
  run_to(3112);
  CHECK(read_ok(TT_IRQ_STATUS) & TT_IRQ_LATE_REQUEST, "late bit in crossing 3112");
  run_to(3120);
  write_ok(TT_SNAP_AT, 3121);
  run_to(3125);
  CHECK(read_ok(TT_LATE_REQUESTS) == 1, "late requests %u", read_ok(TT_LATE_REQUESTS));
  CHECK(read_ok(TT_LUMI_SWAP_AT) == 3000, "LUMI_SWAP_AT read back %u", read_ok(TT_LUMI_SWAP_AT));
  status_at(4123, locked | running | pending, 1);
  status_at(4124, locked | running | busy | table, 0);
  bin_at(4128, 1024);

  /* a held request moved later by a second write */
  run_to(4130);
  write_ok(TT_LUMI_SWAP_AT, 4140);
  status_at(4140, locked | running | pending | table, 1);
  run_to(4200);
  write_ok(TT_LUMI_SWAP_AT, 6000);
  status_at(5148, locked | running | pending | table, 0);
  status_at(5999, locked | running | pending | table, 0);
  status_at(6000, locked | running | busy, 0);
  bin_at(6004, 1876);

  /* a request moved earlier by a second write, still held */
  run_to(6010);
  write_ok(TT_LUMI_SWAP_AT, 6500);
  run_to(6020);
  write_ok(TT_LUMI_SWAP_AT, 6030);
  status_at(6500, locked | running | pending, 1);
  status_at(7023, locked | running | pending, 1);
  status_at(7024, locked | running | busy | table, 0);
  bin_at(7028, 1024);
  CHECK(tt_model_protocol_errors() == 0, "protocol errors %d", tt_model_protocol_errors());
}

/* HISTORY WINDOWS AND CREDIT */
static void check_flags(uint32_t past, uint32_t future, int expect_past, int expect_future, int span) {
  write_ok(TT_PAST_WINDOW, past);
  write_ok(TT_FUTURE_WINDOW, future);
  swap_soon();
  svBitVecVal rec[4];
  while (tt_model_record_pop(rec)) tt_model_record_taken();
  int64_t from = tb.now;
  run_to(from + span);
  int records = 0, wrong = 0;
  while (tt_model_record_pop(rec)) {
    tt_model_record_taken();
    uint32_t xnum = rec[3] >> 6;
    if ((int64_t)xnum < from + 8) continue;
    records++;
    if ((int)((rec[2] >> 20) & 1u) != expect_past || (int)((rec[2] >> 21) & 1u) != expect_future) wrong++;
  }
  CHECK(records > 5 && wrong == 0, "windows P=%u F=%u: %d of %d records wrong", past, future, wrong,
        records);
}

static void test_history(void) {
  start(16, 64, 4096, 32);
  tb.drain = 0;
  tb.payload = payload_every_eighth;
  uint32_t mask0[8] = {0x8000u}, value0[8] = {0x8000u};
  uint32_t mask1[8] = {0x80000000u}, value1[8] = {0x80000000u};
  set_class(0, mask0, value0, 0, 1);
  set_class(1, mask1, value1, 0, 0);
  set_action(0, TT_CMD_INITIATE, 0, 1);
  write_ok(TT_FACTOR(0), 1);
  write_ok(TT_INTERACTION_MASK_LO, 0x2);
  swap_soon();
  run_to(1100);

  /* closing time of window 3 */
  write_ok(TT_FUTURE_WINDOW, 3);
  swap_soon();
  svBitVecVal rec[4];
  while (aligned_of(tb.now) % 8 != 0) crossing();
  int64_t t = tb.now;
  run_to(t + 5);
  int seen = 0;
  while (tt_model_record_pop(rec)) {
    tt_model_record_taken();
    if ((rec[3] >> 6) == (uint32_t)t) seen = 1;
  }
  CHECK(!seen, "window 3 closed before crossing t+5");
  crossing();
  while (tt_model_record_pop(rec)) {
    tt_model_record_taken();
    if ((rec[3] >> 6) == (uint32_t)t) seen = 1;
  }
  CHECK(seen, "window 3 not closed in crossing t+5");

  /* a stalled stream runs out of credit after 64 records */
  write_ok(TT_FUTURE_WINDOW, 0);
  swap_soon();
  while (tt_model_record_pop(rec)) tt_model_record_taken();
  snapshot_now();
  uint32_t vetoes_before = read_ok(TT_VETO_HISTORY);
  int popped = 0;
  for (int i = 0; i < 1000; i++) {
    crossing();
    while (tt_model_record_pop(rec)) popped++;
  }
  snapshot_now();
  while (tt_model_record_pop(rec)) popped++;
  printf("history: %d records decided with the stream stalled\n", popped);
  CHECK(popped == 64, "records decided without credit: %d", popped);
  CHECK(read_ok(TT_VETO_HISTORY) > vetoes_before, "history vetoes");
  for (int i = 0; i < popped; i++) tt_model_record_taken();
  run_to(tb.now + 40);
  CHECK(tt_model_record_pop(rec) == 1, "no record after the stream resumed");
  while (tt_model_record_pop(rec)) tt_model_record_taken();

  /* interactions lie 5 crossings before and 3 after every trigger */
  check_flags(5, 3, 1, 1, 100);
  check_flags(4, 2, 0, 0, 100);
  check_flags(0, 0, 0, 0, 100);
  check_flags(0, 1, 0, 0, 100);
  check_flags(2047, 2047, 1, 1, 2400);
}

/* LINK SLIPS AND CROSSING-ID LOAD */
static void test_link(void) {
  start(4, 16, 256, 8);
  run_to(1100);
  tb.offset[1] = 3;
  run_to(1150);
  tb.offset[1] = 2;
  run_to(1200);
  tb.silent[2] = 1;
  crossing();
  tb.silent[2] = 0;
  run_to(1300);
  snapshot_now();
  CHECK(read_ok(TT_SLIPS(1)) == 2 && read_ok(TT_MISSING(1)) == 1, "one-crossing slips: %u slips %u missing",
        read_ok(TT_SLIPS(1)), read_ok(TT_MISSING(1)));
  CHECK(read_ok(TT_SLIPS(2)) == 0 && read_ok(TT_MISSING(2)) == 1, "dropped frame");
  uint32_t missing0 = read_ok(TT_MISSING(0));

  /* load the local ID; frames sent before the load must not be read */
  write_ok(TT_XID_LOAD_VALUE, 0x800);
  int64_t s = tb.now + 3;
  write_ok(TT_XID_LOAD_AT, (uint32_t)s);
  run_to(s);
  tb.local = 0x800;
  run_to(s + 20);
  snapshot_now();
  CHECK(read_ok(TT_MISSING(0)) == missing0 + 2, "missing after the load %u", read_ok(TT_MISSING(0)) - missing0);
  CHECK(read_ok(TT_SLIPS(0)) == 0, "slip after the load");
  CHECK(tt_model_aligned_xid((int)(tb.now - 1)) == (int)((tb.local - 1u - 4u) & 0xFFFu), "aligned ID after load");
}

/* BUSY FILTER */
static void busy_cycles(uint32_t high_phases) {
  tt_model_lumi(0, 0);
  send_frames();
  for (int phase = 0; phase < 9; phase++) tt_model_busy(phase, (int)((high_phases >> phase) & 1u));
  tt_model_end_crossing();
  tb.slot[(tb.now + 1) & 0xFFFF] = (uint64_t)tt_model_slot();
  tb.now++;
  tb.local = (tb.local + 1) & 0xFFFu;
  svBitVecVal rec[4];
  if (tb.drain)
    while (tt_model_record_pop(rec)) tt_model_record_taken();
}

static void next_trigger_crossing(void) {
  while (aligned_of(tb.now) % 8 != 0) crossing();
}

static void test_busy(void) {
  start(4, 16, 256, 4);
  tb.payload = payload_every_eighth;
  uint32_t mask[8] = {0x8000u}, value[8] = {0x8000u};
  set_class(0, mask, value, 0x1, 1);
  set_action(0, TT_CMD_INITIATE, 0, 0x2);
  write_ok(TT_FACTOR(0), 1);
  write_ok(TT_BUSY_HOLD, 5);
  swap_soon();
  run_to(1200);

  /* one high sample in phase 4 holds partition 0 busy past the end of the crossing */
  next_trigger_crossing();
  int64_t c = tb.now;
  busy_cycles(1u << 4);
  run_to(c + 5);
  CHECK(slot_cmd(c + 4) == TT_CMD_IGNORE, "class fired with partition 0 held busy");

  /* the same sample one crossing earlier has run out by the trigger crossing */
  while (aligned_of(tb.now + 1) % 8 != 0) crossing();
  busy_cycles(1u << 4);
  c = tb.now;
  run_to(c + 5);
  CHECK(slot_cmd(c + 4) == TT_CMD_INITIATE, "hold of 5 reached into the next crossing");

  /* a sample in phase 3 is followed by five low samples */
  next_trigger_crossing();
  c = tb.now;
  busy_cycles(1u << 3);
  run_to(c + 5);
  CHECK(slot_cmd(c + 4) == TT_CMD_INITIATE, "hold of 5 kept the line busy past phase 8");

  /* glitches: high in phases 2 and 5, then high samples after a long idle */
  busy_cycles((1u << 2) | (1u << 5));
  run_to(tb.now + 20);
  busy_cycles(1u << 0);
  busy_cycles((1u << 0) | (1u << 8));
  run_to(tb.now + 4);
  snapshot_now();
  CHECK(read_ok(TT_GLITCHES(0)) == 1, "glitches %u", read_ok(TT_GLITCHES(0)));
  CHECK(read_ok(TT_GLITCHES(1)) == 0, "glitches on partition 1");
}

/* SNAPSHOT BOUNDARIES */
static void test_snapshot(void) {
  start(4, 16, 256, 4);
  always_fire(0, 1);
  write_ok(TT_MINBIAS_FACTOR, 3);
  swap_soon();
  run_to(1200);

  /* a missing frame in crossing s-1 counts, one in crossing s does not */
  int64_t s = tb.now + 10;
  write_ok(TT_SNAP_AT, (uint32_t)s);
  run_to(s - 3);
  tb.silent[0] = 1;
  crossing();
  crossing();
  tb.silent[0] = 0;
  run_to(s + 10);
  CHECK(read_ok(TT_MISSING(0)) == 1, "missing frames in the snapshot %u", read_ok(TT_MISSING(0)));

  /* aligned counters hold crossings 1024 to s-1 */
  uint64_t raw = read48(TT_RAW(0));
  CHECK(raw == (uint64_t)(s - 1024), "raw count %llu", (unsigned long long)raw);
  uint64_t mb = read48(TT_MB_RAW);
  CHECK(mb == (uint64_t)((s - 1024) / 3), "minimum-bias requests %llu", (unsigned long long)mb);
  CHECK(read48(TT_INPUT_COUNT(0)) == (uint64_t)(s - 1024), "input count");
  CHECK(read48(TT_ACCEPTED(0)) + read_ok(TT_VETO_RUN) == (uint64_t)(s - 1024),
        "accepted plus vetoed class Initiates");

  /* Initiates count by aligned crossing. From 1024 on three of every four slots carry one and
     the fourth is vetoed as a run of four. */
  uint32_t wins = (uint32_t)(s - 1024);
  CHECK(read_ok(TT_INITIATES) == wins - wins / 4, "Initiates %u of aligned crossings before s",
        read_ok(TT_INITIATES));
  CHECK(read_ok(TT_VETO_RUN) == wins / 4, "run-of-four vetoes %u", read_ok(TT_VETO_RUN));

  /* the counters are not predicted while the copy may run */
  int data;
  write_ok(TT_SNAP_AT, (uint32_t)(tb.now + 1));
  crossing();
  CHECK(tt_model_apb_read((int)TT_INITIATES, &data) == 0, "counter predicted during the copy");
  CHECK(tt_model_apb_read((int)TT_RAW(0), &data) == 0, "low word predicted during the copy");
  CHECK(tt_model_apb_read((int)(TT_RAW(0) + TT_HIGH_WORD), &data) == 0, "high word without a latch");
}

/* HIGH-WORD LATCH */
static void test_latch(void) {
  start(4, 16, 256, 4);
  swap_soon();
  run_to(1100);
  write_ok(TT_LUMI_SWAP_AT, 1200);
  run_to(1200);
  tb.lumi = 0xFFFF;
  tb.pol = 5;
  run_to(1200 + 65600);
  tb.lumi = 0x1234;
  tb.pol = 6;
  crossing();
  tb.lumi = 0;
  tb.pol = 0;
  int64_t s = tb.now + 2;
  write_ok(TT_LUMI_SWAP_AT, (uint32_t)s);
  run_to(s + 4);

  uint64_t five = read48(TT_LUMI_BIN(5)), six = read48(TT_LUMI_BIN(6));
  CHECK(five >> 32 == 1 && six == 0x1234, "bins 5 and 6: %llx %llx", (unsigned long long)five,
        (unsigned long long)six);
  read_ok(TT_LUMI_BIN(5));
  CHECK(read_ok(TT_LUMI_BIN(6) + TT_HIGH_WORD) == 1, "bin 6 high word after the low word of bin 5");
  CHECK(read_ok(TT_LUMI_BIN(7) + TT_HIGH_WORD) == 1, "latch held over a second high-word read");
  read_ok(TT_LUMI_BIN(6));
  CHECK(read_ok(TT_LUMI_BIN(5) + TT_HIGH_WORD) == 0, "bin 5 high word after the low word of bin 6");

  /* bin 600 is on the next page, whose latch is its own */
  read_ok(TT_LUMI_BIN(5));
  read_ok(TT_LUMI_BIN(600));
  CHECK(read_ok(TT_LUMI_BIN(6) + TT_HIGH_WORD) == 1, "page of bin 5 after a low-word read of bin 600");
  CHECK(read_ok(TT_LUMI_BIN(601) + TT_HIGH_WORD) == 0, "page of bin 600 after a low-word read of bin 5");

  /* a low word read while either table may show leaves the latch unknown */
  write_ok(TT_LUMI_SWAP_AT, (uint32_t)(s + 1100));
  run_to(s + 1100);
  int data;
  CHECK(tt_model_apb_read((int)TT_LUMI_BIN(5), &data) == 0, "low word predicted during the swap");
  CHECK(tt_model_apb_read((int)(TT_LUMI_BIN(6) + TT_HIGH_WORD), &data) == 0,
        "high word predicted from an unknown latch");
}

/* PRESCALE AND MINIMUM BIAS */
static void test_prescale(void) {
  start(4, 16, 256, 4);
  set_class(0, NULL, NULL, 0, 1);
  set_action(0, TT_CMD_INITIATE, 2, 0x1);
  set_action(TT_ACTION_MINBIAS, TT_CMD_INITIATE, 7, 0x4);
  write_ok(TT_FACTOR(0), 5);
  write_ok(TT_MINBIAS_FACTOR, 1000);
  swap_soon();
  run_to(1100);

  int fired = 0;
  for (int64_t n = 1028; n < 1100; n++) fired += slot_cmd(n) == TT_CMD_INITIATE;
  CHECK(fired == 72 / 5, "factor 5 gave %d Initiates in 72 slots", fired);

  /* lowering both factors takes effect at the swap crossing */
  write_ok(TT_FACTOR(0), 0);
  write_ok(TT_MINBIAS_FACTOR, 2);
  int64_t s = tb.now + 1;
  swap_soon();
  run_to(s + 20);
  CHECK(slot_cmd(s + 4) == TT_CMD_INITIATE && ((tb.slot[(s + 4) & 0xFFFF] >> 56) & 0xF) == 7,
        "minimum bias did not fire at the swap crossing");
  int minbias = 0, classes = 0;
  for (int64_t n = s + 4; n < s + 20; n++) {
    if (slot_cmd(n) != TT_CMD_INITIATE) continue;
    if (((tb.slot[n & 0xFFFF] >> 56) & 0xF) == 7) minbias++; else classes++;
  }
  CHECK(classes == 0 && minbias == 8, "after the swap: %d class and %d minimum-bias Initiates", classes,
        minbias);
}

/* REGISTER MAP */
static void test_registers(void) {
  start(8, 32, 1024, 16);
  int data;
  uint32_t id = read_ok(TT_ID);
  CHECK(id == TT_ID_VALUE, "ID %08x", id);
  CHECK(TT_ID_MAGIC_FIELD(id) == TT_ID_MAGIC, "ID %08x magic %04x", id, TT_ID_MAGIC_FIELD(id));
  CHECK(TT_ID_MAJOR(id) == TT_VERSION_MAJOR && TT_ID_MINOR(id) == TT_VERSION_MINOR,
        "ID %08x reads version %u.%u, expected %u.%u", id, TT_ID_MAJOR(id), TT_ID_MINOR(id),
        TT_VERSION_MAJOR, TT_VERSION_MINOR);
  CHECK(read_ok(TT_PARAMS) == (8u | (32u << 8) | (10u << 16) | (16u << 24)), "PARAMS");
  CHECK(tt_model_apb_write(TT_ID, 1) == 1, "write to ID accepted");
  CHECK(tt_model_apb_write(0x0008, 1) == 1, "unmapped write accepted");
  CHECK(tt_model_apb_read(0x0008, &data) == 2, "unmapped read accepted");
  CHECK(tt_model_apb_read(0x1240, &data) == 2, "unmapped link read accepted");
  CHECK(tt_model_apb_read(0x4110, &data) == 2, "unmapped token read accepted");
  CHECK(tt_model_apb_write_strobe(TT_MIN_GAP, 5, 0x7) == 1, "partial strobe accepted");
  CHECK(read_ok(TT_MIN_GAP) == 0, "partial strobe wrote");
  CHECK(tt_model_apb_write(TT_ACTION_CMD(3), TT_CMD_ABORT) == 1, "illegal action entry accepted");
  CHECK(tt_model_apb_read(TT_XNUM, &data) == 1 && data == 0, "XNUM before crossing 0");
  CHECK(read_ok(TT_ALIGN_LATENCY) == 4 && read_ok(TT_HOT_THRESHOLD) == 0x10000, "reset values");

  uint32_t mask[8] = {1, 2, 3, 4, 5, 6, 7, 8}, value[8] = {8, 7, 6, 5, 4, 3, 2, 1};
  set_class(9, mask, value, 0xF0F0, 1);
  set_class(10, NULL, NULL, 0, 0);
  write_ok(TT_ROW_READ, 9);
  CHECK(read_ok(TT_STAGE_MASK(3)) == 4 && read_ok(TT_STAGE_VALUE(0)) == 8, "row read back");
  CHECK(read_ok(TT_STAGE_MASK(4)) == 0, "mask word beyond the word width");
  CHECK(read_ok(TT_STAGE_IDLE) == 0xF0F0 && read_ok(TT_STAGE_ENABLE) == 1, "row idle and enable");
  CHECK(read_ok(TT_ROW_WRITE) == 0, "write-only register");

  set_action(7, TT_CMD_INITIATE, 0xA, 0x12345678);
  set_action(8, TT_CMD_IGNORE, 0x3, 0x11);
  CHECK(read_ok(TT_ACTION_CMD(7)) == 0xA1, "action command");
  CHECK(read_ok(TT_ACTION_MASK(7)) == 0x12345678, "action mask latch");

  run_to(1100);
  write_ok(TT_SWAP_AT, 50);
  crossing();
  run_to(1110);
  write_ok(TT_SNAP_AT, 1110);
  run_to(1120);
  CHECK(read_ok(TT_LATE_REQUESTS) == 2, "late requests %u", read_ok(TT_LATE_REQUESTS));
  CHECK(read_ok(TT_SWAP_AT) == 50, "request register read back");
}

/* ALIGNMENT RING ACROSS THE ID WRAP */
static uint32_t payload_xid(uint32_t xid, int channel) {
  (void)channel;
  return xid;
}

/* A frame presented in crossing c carries x = L(c) - offset, and A(c) = L(c) - 4, so its
   distance is 4 - offset. Channel 0 sits at distance 2, channel 1 at the depth (last slot of the
   window), channel 2 one beyond the window, and channel 3 at distance 0 (already read). */
static void test_ring(void) {
  static const int depths[] = {4, 5, 7, 24, 32};
  for (int i = 0; i < 5; i++) {
    int depth = depths[i];
    start(4, 16, 4096, depth);
    tb.payload = payload_xid;
    tb.offset[0] = 2;
    tb.offset[1] = 4 - depth;
    tb.offset[2] = 3 - depth;
    tb.offset[3] = 4;
    uint32_t mask[8] = {0x00070007u}, value[8] = {0x00050005u};
    set_class(0, mask, value, 0, 1);
    set_action(0, TT_CMD_INITIATE, 0, 0x1);
    write_ok(TT_FACTOR(0), 1);
    swap_soon();

    /* L wraps at crossing 4096 and A at 4100 */
    int64_t s = 4400;
    write_ok(TT_SNAP_AT, (uint32_t)s);
    run_to(s + 5);
    uint32_t span = (uint32_t)(s - 1024);
    CHECK(read_ok(TT_SLIPS(0)) == 0 && read_ok(TT_MISSING(0)) == 0,
          "depth %d, distance 2: %u slips %u missing", depth, read_ok(TT_SLIPS(0)), read_ok(TT_MISSING(0)));
    CHECK(read_ok(TT_SLIPS(1)) == 0 && read_ok(TT_MISSING(1)) == 0,
          "depth %d, distance at the depth: %u slips %u missing", depth, read_ok(TT_SLIPS(1)),
          read_ok(TT_MISSING(1)));
    CHECK(read_ok(TT_SLIPS(2)) == span && read_ok(TT_MISSING(2)) == span,
          "depth %d, beyond the window: %u slips %u missing", depth, read_ok(TT_SLIPS(2)),
          read_ok(TT_MISSING(2)));
    CHECK(read_ok(TT_SLIPS(3)) == span && read_ok(TT_MISSING(3)) == span,
          "depth %d, distance 0: %u slips %u missing", depth, read_ok(TT_SLIPS(3)),
          read_ok(TT_MISSING(3)));

    /* channels 0 and 1 carry their own ID, so the class sees A(m) mod 8 = 5 when both align */
    int wrong = 0, initiates = 0;
    for (int64_t n = 1028; n < s; n++) {
      int expect = aligned_of(n - 4) % 8 == 5;
      if ((slot_cmd(n) == TT_CMD_INITIATE) != expect) wrong++;
      initiates += expect;
    }
    CHECK(wrong == 0 && initiates > 400, "depth %d: %d of %d slots wrong across the wrap", depth, wrong,
          (int)(s - 1028));
  }
}

/* BUSY SUPPRESSION */
static void test_busy_suppressed(void) {
  start(4, 16, 4096, 4);
  set_class(0, NULL, NULL, 0, 1);
  set_action(0, TT_CMD_INITIATE, 0, 0x1);
  set_action(TT_ACTION_MINBIAS, TT_CMD_INITIATE, 7, 0x2);
  write_ok(TT_FACTOR(0), 1);
  write_ok(TT_MINBIAS_FACTOR, 1);
  swap_soon();
  run_to(1200);

  /* busy 0x1 empties the class mask, 0x3 both masks, 0x2 only the minimum-bias mask */
  tb.busy = 0x1;
  run_to(1210);
  tb.busy = 0x3;
  run_to(1220);
  tb.busy = 0x2;
  run_to(1230);
  tb.busy = 0;
  run_to(1240);
  snapshot_now();
  CHECK(read_ok(TT_BUSY_SUPPRESSED) == 10, "busy suppressions %u, expected one in each of 10 crossings",
        read_ok(TT_BUSY_SUPPRESSED));

  int wrong = 0, minbias = 0, classes = 0;
  for (int64_t m = 1200; m < 1230; m++) {
    int64_t n = m + 4;
    uint64_t word = tb.slot[n & 0xFFFF];
    uint32_t daq = (uint32_t)(word >> 56) & 0xFu, mask = (uint32_t)(word >> 24);
    if (m >= 1210 && m < 1220) {
      if (slot_cmd(n) != TT_CMD_IGNORE) wrong++;
    } else if (slot_cmd(n) == TT_CMD_INITIATE) {
      if (m < 1210) {
        minbias++;
        if (daq != 7 || mask != 0x2) wrong++;
      } else {
        classes++;
        if (daq != 0 || mask != 0x1) wrong++;
      }
    }
  }
  CHECK(wrong == 0, "%d slots wrong around busy suppression", wrong);
  CHECK(minbias == 8 && classes == 8, "%d minimum-bias and %d class Initiates, expected 8 and 8", minbias,
        classes);
  CHECK(slot_cmd(1224) == TT_CMD_INITIATE, "class Initiate after the suppressed crossings");

  /* with the class never passing, only the minimum-bias entry can be suppressed */
  write_ok(TT_FACTOR(0), 0);
  swap_soon();
  run_to(1300);
  tb.busy = 0x2;
  run_to(1310);
  tb.busy = 0x1;
  run_to(1320);
  tb.busy = 0;
  snapshot_now();
  CHECK(read_ok(TT_BUSY_SUPPRESSED) == 20, "busy suppressions %u after the minimum-bias case",
        read_ok(TT_BUSY_SUPPRESSED));
  int ignored = 0, other = 0;
  for (int64_t m = 1300; m < 1320; m++) {
    int64_t n = m + 4;
    if (m < 1310)
      ignored += slot_cmd(n) == TT_CMD_IGNORE;
    else if (slot_cmd(n) == TT_CMD_INITIATE && ((tb.slot[n & 0xFFFF] >> 56) & 0xFu) != 7)
      other++;
  }
  CHECK(ignored == 10 && other == 0, "%d of 10 suppressed slots Ignore, %d class Initiates", ignored, other);
}

/* PRESCALE FACTOR 0 AND BUCKET LEAK */
static void test_prescale_zero(void) {
  start(4, 16, 4096, 4);
  set_class(0, NULL, NULL, 0, 1);
  set_action(0, TT_CMD_INITIATE, 0, 0x1);
  write_ok(TT_FACTOR(0), 0);
  swap_soon();
  run_to(1050);

  /* 76 wins at factor 0 (aligned 1024 to 1099) leave the counter at 76, so the next win passes */
  write_ok(TT_FACTOR(0), 50);
  write_ok(TT_SWAP_AT, 1100);
  run_to(1200);
  int wrong = 0;
  for (int64_t n = 1028; n < 1200; n++) {
    int expect = n == 1104 || n == 1154;
    if ((slot_cmd(n) == TT_CMD_INITIATE) != expect) wrong++;
  }
  CHECK(wrong == 0, "factor 0 then 50: %d slots wrong (Initiates expected in 1104 and 1154)", wrong);
  snapshot_now();
  CHECK(read48(TT_RAW(0)) == 1201 - 1024, "raw wins %llu", (unsigned long long)read48(TT_RAW(0)));
  CHECK(read48(TT_ACCEPTED(0)) == 3, "accepted %llu (passes at 1100, 1150, 1200)",
        (unsigned long long)read48(TT_ACCEPTED(0)));
}

static void test_bucket(void) {
  start(4, 16, 4096, 4);
  always_fire(0, 0x1);
  write_ok(TT_BUCKET0_SIZE, 1);
  write_ok(TT_BUCKET0_PERIOD, 1000);
  swap_soon();
  run_to(1050);

  /* The leak counter is at 76 when the period drops to 10, so it leaks at once. */
  write_ok(TT_BUCKET0_PERIOD, 10);
  write_ok(TT_SWAP_AT, 1100);
  run_to(1200);
  snapshot_now();
  int wrong = 0;
  for (int64_t n = 1028; n < 1205; n++) {
    int expect = n == 1028 || (n >= 1104 && (n - 1104) % 10 == 0);
    if ((slot_cmd(n) == TT_CMD_INITIATE) != expect) wrong++;
  }
  CHECK(wrong == 0, "bucket leak at or above the period: %d slots wrong", wrong);
  CHECK(read_ok(TT_VETO_BUCKET0) == 75 + 90, "bucket vetoes %u (1025 to 1099, then 9 of 10)",
        read_ok(TT_VETO_BUCKET0));
  CHECK(read_ok(TT_INITIATES) == 12, "Initiates %u", read_ok(TT_INITIATES));
}

/* BUSY FILTER RESET STATE */
static void test_busy_reset(void) {
  start(4, 16, 4096, 4);
  set_class(0, NULL, NULL, 0x1, 1);
  set_action(0, TT_CMD_INITIATE, 0, 0x2);
  write_ok(TT_FACTOR(0), 1);
  write_ok(TT_BUSY_HOLD, 0xFFFF);
  swap_soon();
  run_to(1100);

  /* fewer than 65535 low samples since reset, yet the line is idle */
  CHECK(slot_cmd(1028) == TT_CMD_INITIATE && slot_cmd(1098) == TT_CMD_INITIATE,
        "partition 0 not idle after reset");

  /* The first high sample after reset is no glitch, a second one 89 samples later is. */
  busy_cycles(1u << 0);
  run_to(1110);
  busy_cycles(1u << 0);
  run_to(1120);
  snapshot_now();
  CHECK(read_ok(TT_GLITCHES(0)) == 1, "glitches %u", read_ok(TT_GLITCHES(0)));
  CHECK(slot_cmd(1104) == TT_CMD_IGNORE && slot_cmd(1124) == TT_CMD_IGNORE, "held busy line let the class fire");
}

/* LIVE REGISTERS */
#define SWAP_BUSY_LIMIT 64

/* One crossing with every phase reported, and a callback before the accesses of each phase. */
static void phased_crossing(void (*at_phase)(int phase)) {
  tt_model_lumi(0, 0);
  send_frames();
  for (int phase = 0; phase < 9; phase++) {
    tt_model_busy(phase, (int)tb.busy);
    if (at_phase) at_phase(phase);
  }
  tt_model_end_crossing();
  tb.slot[(tb.now + 1) & 0xFFFF] = (uint64_t)tt_model_slot();
  tb.now++;
  tb.local = (tb.local + 1) & 0xFFFu;
}

static int irq_trace[9];

static void bad_frame_at_phase(int phase) {
  if (phase == 4) tt_model_frame(1, (long long)(make_frame(0x55, 0x123) ^ 0x4u));
}

/* The CRC bit is set at phase 0. A clear in that cycle loses, one at phase 1 wins, and irq_o
   follows one cycle behind the register. The run-of-four vetoes keep the deadtime bit set. */
static void clear_crc_at_phase(int phase) {
  irq_trace[phase] = tt_model_irq();
  if (phase == 0) {
    CHECK(read_ok(TT_IRQ_STATUS) & TT_IRQ_CRC_ERROR, "CRC bit at phase 0");
    write_ok(TT_IRQ_STATUS, TT_IRQ_CRC_ERROR);
  }
  if (phase == 1) {
    CHECK(read_ok(TT_IRQ_STATUS) & TT_IRQ_CRC_ERROR, "clear in the cycle of the set won");
    write_ok(TT_IRQ_STATUS, TT_IRQ_CRC_ERROR);
  }
  if (phase == 2) CHECK((read_ok(TT_IRQ_STATUS) & TT_IRQ_CRC_ERROR) == 0, "clear at phase 1 lost");
}

static void test_live(void) {
  start(4, 16, 256, 4);
  tb.drain = 0;

  /* before the lock, the locking strobe cycle and the eight cycles after it */
  tt_model_early_cycle(-1, 0);
  CHECK(read_ok(TT_STATUS) == 0, "STATUS before the lock %08x", read_ok(TT_STATUS));
  CHECK(read_ok(TT_XNUM) == 0 && read_ok(TT_XID) == 0, "XNUM and XID before crossing 0");
  int data;
  CHECK(tt_model_apb_read((int)TT_FREE_COUNT, &data) == 2 && tt_model_apb_read((int)TT_ALLOCATED_COUNT, &data) == 2,
        "token counts read before the lock");
  tt_model_early_cycle(0, 0);
  CHECK(read_ok(TT_STATUS) == 0, "locked in the cycle of the locking strobe");
  tt_model_early_cycle(1, 0);
  CHECK(read_ok(TT_STATUS) == TT_STATUS_LOCKED, "not locked after the strobe");
  for (int phase = 2; phase < 9; phase++) tt_model_early_cycle(phase, 0);
  always_fire(3, 0xFF);
  write_ok(TT_SWAP_AT, 10);

  /* request pending up to crossing 9, busy from 10 */
  run_to(5);
  CHECK(read_ok(TT_XNUM) == 5 && read_ok(TT_XID) == ((5u << 16) | 5u), "XNUM and XID in crossing 5");
  CHECK(read_ok(TT_STATUS) == (TT_STATUS_LOCKED | TT_STATUS_SWAP_PENDING), "pending %08x", read_ok(TT_STATUS));
  run_to(9);
  CHECK(read_ok(TT_STATUS) == (TT_STATUS_LOCKED | TT_STATUS_SWAP_PENDING), "pending in crossing 9");
  run_to(10);
  CHECK(read_ok(TT_STATUS) == (TT_STATUS_LOCKED | TT_STATUS_SWAP_BUSY), "busy at the raise %08x",
        read_ok(TT_STATUS));
  run_to(13);
  CHECK(read_ok(TT_STATUS) == (TT_STATUS_LOCKED | TT_STATUS_SWAP_BUSY), "busy in crossing 13");
  CHECK(tt_model_read_care() == -1, "busy bit left out in crossing 13");
  run_to(14);
  uint32_t status = read_ok(TT_STATUS);
  CHECK((uint32_t)tt_model_read_care() == ~TT_STATUS_SWAP_BUSY && (status & ~TT_STATUS_SWAP_BUSY) == TT_STATUS_LOCKED,
        "busy bit compared in crossing 14");
  run_to(10 + SWAP_BUSY_LIMIT);
  CHECK(read_ok(TT_STATUS) == TT_STATUS_LOCKED && tt_model_read_care() == -1, "busy at the limit");

  /* nothing is counted or flagged in the start-up interval */
  write_ok(TT_IRQ_ENABLE, TT_IRQ_ALL);
  tt_model_frame(0, (long long)(make_frame(0x55, 0x123) ^ 0x1u));
  crossing();
  crossing();
  CHECK(read_ok(TT_IRQ_STATUS) == 0 && tt_model_irq() == 0, "CRC bit in the start-up interval");

  /* Slot 1028 is issued in crossing 1027, then 1029 and 1030. Slot 1031 is the fourth in a row. */
  run_to(1023);
  CHECK(read_ok(TT_STATUS) == TT_STATUS_LOCKED, "running in crossing 1023");
  run_to(1024);
  CHECK(read_ok(TT_STATUS) == (TT_STATUS_LOCKED | TT_STATUS_RUNNING), "running in crossing 1024");
  run_to(1027);
  CHECK(read_ok(TT_FREE_COUNT) == 255 && read_ok(TT_HIST_OCCUPANCY) == 0, "counts in crossing 1027");
  static const uint32_t free_at[] = {254, 253, 252, 252, 251};
  static const uint32_t queued_at[] = {1, 2, 3, 3, 4};
  for (int i = 0; i < 5; i++) {
    run_to(1028 + i);
    CHECK(read_ok(TT_FREE_COUNT) == free_at[i] && read_ok(TT_ALLOCATED_COUNT) == 256 - free_at[i],
          "crossing %d: free %u", 1028 + i, read_ok(TT_FREE_COUNT));
    CHECK(read_ok(TT_HIST_OCCUPANCY) == queued_at[i], "crossing %d: queue %u", 1028 + i,
          read_ok(TT_HIST_OCCUPANCY));
  }

  /* An Abort of token 2 accepted in 1035 is appended in 1036. Slots 1036 and 1037 are Initiates,
     so the response rule vetoes 1038, and the Abort leaves in step 4 of 1037. */
  run_to(1035);
  tt_model_response((long long)(((uint64_t)TT_CMD_ABORT << 60) | (2u << 12) | aligned_of(1025)));
  crossing();
  CHECK(read_ok(TT_RESP_OCCUPANCY) == 0, "response counted before step 2");
  crossing();
  CHECK(read_ok(TT_RESP_OCCUPANCY) == 1, "response not counted in crossing 1037");
  crossing();
  CHECK(read_ok(TT_RESP_OCCUPANCY) == 0 && slot_cmd(1038) == TT_CMD_ABORT, "Abort in slot 1038");

  /* bad CRC in crossing 1040, set at phase 0 of 1042, irq_o high from phase 1 */
  run_to(1040);
  write_ok(TT_IRQ_ENABLE, TT_IRQ_CRC_ERROR);
  phased_crossing(bad_frame_at_phase);
  CHECK((read_ok(TT_IRQ_STATUS) & TT_IRQ_CRC_ERROR) == 0, "CRC bit in crossing 1041");
  crossing();
  phased_crossing(clear_crc_at_phase);
  CHECK(irq_trace[0] == 0 && irq_trace[1] == 1 && irq_trace[2] == 1 && irq_trace[3] == 0,
        "irq_o %d%d%d%d in phases 0 to 3", irq_trace[0], irq_trace[1], irq_trace[2], irq_trace[3]);

  /* late request in 1045 shows from 1047 on, and the deadtime bit of the run-of-four vetoes */
  run_to(1045);
  write_ok(TT_SNAP_AT, 5);
  crossing();
  CHECK((read_ok(TT_IRQ_STATUS) & TT_IRQ_LATE_REQUEST) == 0, "late bit in the crossing after the write");
  crossing();
  CHECK(read_ok(TT_IRQ_STATUS) == (TT_IRQ_LATE_REQUEST | TT_IRQ_DEADTIME_VETO), "IRQ_STATUS %08x",
        read_ok(TT_IRQ_STATUS));
}

/* Low samples before crossing 0 count once a swap raises the hold. Partition 0 goes low ten
   cycles before crossing 0, so with hold 65535 from crossing 2 it is busy while
   10 + 9(m+1) < 65535, up to aligned crossing 7279. */
static void test_busy_early(void) {
  start(4, 16, 256, 4);
  tt_model_early_cycle(-1, 0x1);
  for (int cycle = 0; cycle < 10; cycle++) tt_model_early_cycle(cycle < 1 ? -1 : cycle - 1, 0);
  set_class(0, NULL, NULL, 0x1, 1);
  set_action(0, TT_CMD_INITIATE, 0, 0x2);
  write_ok(TT_FACTOR(0), 1);
  write_ok(TT_BUSY_HOLD, 0xFFFF);
  write_ok(TT_SWAP_AT, 1);
  run_to(7290);
  CHECK(slot_cmd(7283) == TT_CMD_IGNORE && slot_cmd(7284) == TT_CMD_INITIATE,
        "first Initiate of the early-released partition: slots %d %d", slot_cmd(7283), slot_cmd(7284));
}

/* Request registers written before crossing 0 count as written in crossing 0. The cycle of the
   locking strobe is phase 0, and the after-lock case writes PTR_RESET_AT two cycles later. */
static void early_case(uint32_t value, int after_lock, int64_t raise) {
  const uint32_t pending = TT_STATUS_SWAP_PENDING | TT_STATUS_LUMI_SWAP_PENDING | TT_STATUS_PTR_RESET_PENDING |
                           TT_STATUS_XID_LOAD_PENDING;
  const uint32_t raised = TT_STATUS_SWAP_BUSY | TT_STATUS_LUMI_BUSY | TT_STATUS_LUMI_TABLE;
  start(4, 16, 256, 4);
  for (int cycle = 0; cycle < 60; cycle++) tt_model_early_cycle(-1, 0);
  write_ok(TT_EVT_RESET_VALUE, 0x1234);
  write_ok(TT_XID_LOAD_VALUE, 0x777);
  if (!after_lock) write_ok(TT_PTR_RESET_AT, value);
  write_ok(TT_XID_LOAD_AT, value);
  write_ok(TT_LUMI_SWAP_AT, value);
  write_ok(TT_SWAP_AT, value);
  for (int phase = 0; phase < 9; phase++) {
    tt_model_early_cycle(phase, 0);
    if (after_lock && phase == 2) write_ok(TT_PTR_RESET_AT, value);
  }
  for (int64_t q = 0; q < 4; q++) {
    run_to(q);
    uint32_t step = (uint32_t)(q - raise);
    uint32_t xid = q < raise ? ((uint32_t)q << TT_XID_EVENT_SHIFT) | (uint32_t)q
                             : ((0x1234u + step) << TT_XID_EVENT_SHIFT) | ((0x777u + step) & 0xFFFu);
    uint32_t status = TT_STATUS_LOCKED | (q < raise ? pending : raised);
    CHECK(read_ok(TT_XID) == xid, "requests %08x: XID %08x in crossing %lld, expected %08x", value,
          read_ok(TT_XID), (long long)q, xid);
    CHECK(read_ok(TT_STATUS) == status, "requests %08x: STATUS %08x in crossing %lld, expected %08x", value,
          read_ok(TT_STATUS), (long long)q, status);
  }
  CHECK(read_ok(TT_SWAP_AT) == value && read_ok(TT_PTR_RESET_AT) == value, "requests %08x read back", value);

  /* no late request counted or flagged in the start-up interval */
  run_to(1030);
  snapshot_now();
  CHECK(read_ok(TT_LATE_REQUESTS) == 0 && (read_ok(TT_IRQ_STATUS) & TT_IRQ_LATE_REQUEST) == 0,
        "requests %08x: late requests %u, IRQ_STATUS %08x", value, read_ok(TT_LATE_REQUESTS),
        read_ok(TT_IRQ_STATUS));
}

static void test_early_requests(void) {
  early_case(0, 0, 1);
  early_case(0xFFFFFFFFu, 0, 1);
  early_case(0, 1, 1);
  early_case(1, 0, 1);
  early_case(2, 0, 2);
}

/* SNAPSHOT TABLE */
static void take_record(void) {
  svBitVecVal rec[4];
  CHECK(tt_model_record_pop(rec) == 1, "record missing in crossing %lld", (long long)tb.now);
  tt_model_record_taken();
}

static void counted_faults(uint32_t ptr_reset_at) {
  uint64_t good = make_frame(0x1234, 0x567);
  uint32_t xid = (tb.local - 2u) & 0xFFFu;
  tt_model_bad_strobe();
  CHECK(tt_model_apb_write(TT_PTR_RESET_AT, (int)ptr_reset_at) == 0, "late request refused");
  tt_model_frame(0, (long long)(good ^ 1u));
  tt_model_frame(1, (long long)make_frame(0, xid));
}

/* Tokens 1 to 4 are issued at port crossings 1027 to 1029 and 1031 (issue time 4). With
   AGE_LIMIT 1 the scans of crossing 1537 (token 1) and 1538 (token 2) find them stale. The
   snapshot is at s = 1535, so port events of crossings up to 1537 count and those of 1538 do
   not. */
static void test_snapshot_table(void) {
  start(4, 16, 256, 4);
  tb.drain = 0;
  set_class(0, NULL, NULL, 0, 1);
  set_action(0, TT_CMD_INITIATE, 0, 0x1);
  write_ok(TT_FACTOR(0), 1);
  write_ok(TT_AGE_LIMIT, 1);
  write_ok(TT_BUSY_HOLD, 5);
  write_ok(TT_SWAP_AT, 1000);
  run_to(1010);
  set_action(0, TT_CMD_IGNORE, 0, 0);
  write_ok(TT_SWAP_AT, 1029);
  run_to(1040);
  uint32_t xid_of[5] = {0};
  for (int64_t n = 1028; n < 1040; n++)
    if (slot_cmd(n) == TT_CMD_INITIATE) xid_of[slot_token(n)] = slot_xid(n);
  CHECK(slot_token(1028) == 1 && slot_token(1029) == 2 && slot_token(1030) == 3 && slot_token(1032) == 4 &&
            slot_cmd(1031) == TT_CMD_IGNORE && slot_cmd(1033) == TT_CMD_IGNORE,
        "four tokens in slots 1028 to 1030 and 1032");
  CHECK(xid_of[4] == aligned_of(1028), "crossing ID of token 4");

  const int64_t s = 1535;
  run_to(1500);
  write_ok(TT_SNAP_AT, (uint32_t)s);
  run_to(s - 3);
  tb.silent[2] = 1;
  crossing();
  crossing();
  tb.silent[2] = 0;

  /* crossing s-1 counts, crossing s does not */
  int data;
  CHECK(tt_model_apb_read((int)TT_TIMING_FAULTS, &data) == 1 && data == 0, "counter before the snapshot");
  counted_faults(5);
  busy_cycles((1u << 0) | (1u << 2));
  counted_faults(6);
  tt_model_response((long long)(((uint64_t)TT_CMD_INITIATE << 60) | (3ull << 12) | xid_of[3]));
  busy_cycles((1u << 0) | (1u << 2));

  /* crossing s+1: processed in s+2 */
  tt_model_response((long long)(((uint64_t)TT_CMD_ABORT << 60) | (3ull << 12) | xid_of[3]));
  tt_model_return(TT_RET_SOURCE_DAQ, (int)((3u << 12) | xid_of[3]));
  tt_model_return(TT_RET_SOURCE_L2, (int)(200u << 12));
  crossing();

  /* crossing s+2: processed in s+3 */
  take_record();
  tt_model_response((long long)(((uint64_t)TT_CMD_ACCEPT << 60) | (4ull << 12) | xid_of[4]));
  tt_model_return(TT_RET_SOURCE_L1, (int)((4u << 12) | xid_of[4]));
  tt_model_return(TT_RET_SOURCE_L2, (int)(201u << 12));
  crossing();

  /* crossing s+3 */
  CHECK(tt_model_apb_read((int)TT_INITIATES, &data) == 0, "counter predicted in crossing s+3");
  CHECK(tt_model_apb_read((int)TT_TIMING_FAULTS, &data) == 0, "fault counter predicted in crossing s+3");
  take_record();
  tt_model_response((long long)(((uint64_t)TT_CMD_ABORT << 60) | (1ull << 12) | ((xid_of[1] + 1u) & 0xFFFu)));
  crossing();
  take_record();
  take_record();
  CHECK(slot_cmd(s + 3) == TT_CMD_ABORT && slot_token(s + 3) == 3, "Abort in slot s+3");
  CHECK(tt_model_apb_read((int)TT_INITIATES, &data) == 1 && data == 4, "Initiates %d in crossing s+4", data);

  CHECK(read_ok(TT_TIMING_FAULTS) == 1, "timing faults %u", read_ok(TT_TIMING_FAULTS));
  CHECK(read_ok(TT_LATE_REQUESTS) == 1, "late requests %u", read_ok(TT_LATE_REQUESTS));
  CHECK(read_ok(TT_CRC_ERRORS(0)) == 1, "CRC errors %u", read_ok(TT_CRC_ERRORS(0)));
  CHECK(read_ok(TT_SLIPS(1)) == 1, "slips %u", read_ok(TT_SLIPS(1)));
  CHECK(read_ok(TT_MISSING(2)) == 1, "missing %u", read_ok(TT_MISSING(2)));
  CHECK(read_ok(TT_GLITCHES(0)) == 1, "glitches %u", read_ok(TT_GLITCHES(0)));
  CHECK(read48(TT_RAW(0)) == (uint64_t)(s - 1024), "raw %llu", (unsigned long long)read48(TT_RAW(0)));
  CHECK(read48(TT_INPUT_COUNT(0)) == (uint64_t)(s - 1024), "input count");
  CHECK(read48(TT_ACCEPTED(0)) == 4 && read_ok(TT_VETO_RUN) == 1, "accepted and run vetoes");
  CHECK(read_ok(TT_INITIATES) == 4, "Initiates %u", read_ok(TT_INITIATES));
  CHECK(read_ok(TT_RESP_BAD_CMD) == 1, "bad commands %u", read_ok(TT_RESP_BAD_CMD));
  CHECK(read_ok(TT_RESP_VALID) == 1, "valid responses %u", read_ok(TT_RESP_VALID));
  CHECK(read_ok(TT_RESP_BAD_TOKEN) == 0, "bad tokens %u", read_ok(TT_RESP_BAD_TOKEN));
  CHECK(read_ok(TT_ABORTS) == 1 && read_ok(TT_ACCEPTS) == 0, "Aborts %u, Accepts %u", read_ok(TT_ABORTS),
        read_ok(TT_ACCEPTS));
  CHECK(read_ok(TT_RET_VALID(TT_RET_SOURCE_DAQ)) == 1 && read_ok(TT_RET_VALID(TT_RET_SOURCE_L1)) == 0,
        "valid returns");
  CHECK(read_ok(TT_RET_UNKNOWN(TT_RET_SOURCE_L2)) == 1, "unknown returns %u",
        read_ok(TT_RET_UNKNOWN(TT_RET_SOURCE_L2)));
  CHECK(read_ok(TT_STALE_FOUND) == 1, "stale tokens %u", read_ok(TT_STALE_FOUND));
  CHECK(read_ok(TT_RECORDS_SENT) == 1, "records sent %u", read_ok(TT_RECORDS_SENT));

  /* a later snapshot holds the rest */
  run_to(1560);
  snapshot_now();
  CHECK(read_ok(TT_TIMING_FAULTS) == 2 && read_ok(TT_LATE_REQUESTS) == 2, "faults after s");
  CHECK(read_ok(TT_CRC_ERRORS(0)) == 2 && read_ok(TT_SLIPS(1)) == 2 && read_ok(TT_MISSING(2)) == 2,
        "link faults after s");
  CHECK(read_ok(TT_GLITCHES(0)) == 2, "glitches after s");
  CHECK(read_ok(TT_RESP_VALID) == 2 && read_ok(TT_RESP_BAD_TOKEN) == 1, "responses after s");
  CHECK(read_ok(TT_ACCEPTS) == 1, "Accepts after s");
  CHECK(read_ok(TT_RET_VALID(TT_RET_SOURCE_L1)) == 1 && read_ok(TT_RET_UNKNOWN(TT_RET_SOURCE_L2)) == 2,
        "returns after s");
  CHECK(read_ok(TT_STALE_FOUND) == 2, "stale tokens after s %u", read_ok(TT_STALE_FOUND));
  CHECK(read_ok(TT_RECORDS_SENT) == 4, "records after s");
  CHECK(read_ok(TT_STALE) == (TT_STALE_VALID | (1u << 12) | xid_of[1]), "first stale entry");
  CHECK(read_ok(TT_STALE) == (TT_STALE_VALID | (2u << 12) | xid_of[2]), "second stale entry");
  CHECK(read_ok(TT_STALE) == 0, "stale FIFO empty");
}

/* RATE MONITORS */
#define WINDOW_END(k) (1024 + 65536 * (int64_t)(k) + 65535)

/* Every bit toggles with the ID parity (32768 ones a window) except: channel 0 bit 0 is one in
   windows 0 and 1, channel 1 bit 3 is zero outside window 1, channel 2 bit 5 is one in window 1. */
static uint32_t payload_windows(uint32_t xid, int channel) {
  int64_t m = tb.now + 2;
  int window = m < 1024 ? -1 : (int)((m - 1024) / 65536);
  uint32_t payload = (xid & 1u) ? 0xFFFFu : 0;
  if (channel == 0 && window <= 1) payload |= 0x1u;
  if (channel == 1 && window != 1) payload &= ~0x8u;
  if (channel == 2 && window == 1) payload |= 0x20u;
  return payload;
}

static void check_flags_at(int64_t q, uint32_t hot0, uint32_t hot1, uint32_t stuck1_0, uint32_t stuck1_1,
                           uint32_t stuck0_0, uint32_t auto0, uint32_t auto1) {
  run_to(q);
  CHECK(read_ok(TT_HOT(0)) == hot0 && read_ok(TT_HOT(1)) == hot1, "crossing %lld: hot %08x %08x", (long long)q,
        read_ok(TT_HOT(0)), read_ok(TT_HOT(1)));
  CHECK(read_ok(TT_STUCK1(0)) == stuck1_0 && read_ok(TT_STUCK1(1)) == stuck1_1, "crossing %lld: stuck1",
        (long long)q);
  CHECK(read_ok(TT_STUCK0(0)) == stuck0_0 && read_ok(TT_STUCK0(1)) == 0, "crossing %lld: stuck0 %08x",
        (long long)q, read_ok(TT_STUCK0(0)));
  CHECK(read_ok(TT_AUTO_MASK(0)) == auto0 && read_ok(TT_AUTO_MASK(1)) == auto1, "crossing %lld: auto %08x %08x",
        (long long)q, read_ok(TT_AUTO_MASK(0)), read_ok(TT_AUTO_MASK(1)));
}

static void check_events(int64_t q, uint32_t hot0, uint32_t hot2, uint32_t stuck0, uint32_t stuck1,
                         uint32_t stuck2) {
  run_to(q);
  CHECK(read_ok(TT_HOT_EVENTS(0)) == hot0 && read_ok(TT_HOT_EVENTS(2)) == hot2 && read_ok(TT_HOT_EVENTS(1)) == 0,
        "crossing %lld: hot events %u %u", (long long)q, read_ok(TT_HOT_EVENTS(0)), read_ok(TT_HOT_EVENTS(2)));
  CHECK(read_ok(TT_STUCK_EVENTS(0)) == stuck0 && read_ok(TT_STUCK_EVENTS(1)) == stuck1 &&
            read_ok(TT_STUCK_EVENTS(2)) == stuck2 && read_ok(TT_STUCK_EVENTS(3)) == 0,
        "crossing %lld: stuck events %u %u %u", (long long)q, read_ok(TT_STUCK_EVENTS(0)),
        read_ok(TT_STUCK_EVENTS(1)), read_ok(TT_STUCK_EVENTS(2)));
}

static void test_rate(void) {
  start(4, 16, 4096, 4);
  tb.payload = payload_windows;
  tb.no_cache = 1;
  uint32_t mask[8] = {0x1u}, value[8] = {0x1u};
  set_class(0, mask, value, 0, 1);
  write_ok(TT_HOT_THRESHOLD, 40000);
  write_ok(TT_LINK_CTRL, TT_LINK_CTRL_AUTO_MASK_EN | TT_LINK_CTRL_STUCK0_MASK_EN);
  swap_soon();
  int data;

  /* window 0 */
  write_ok(TT_SNAP_AT, (uint32_t)WINDOW_END(0));
  run_to(WINDOW_END(0));
  CHECK(tt_model_apb_read((int)TT_HOT(0), &data) == 0, "flags predicted in the window-end crossing");
  crossing();
  CHECK(tt_model_apb_read((int)TT_AUTO_MASK(0), &data) == 0, "masks predicted in the crossing after");
  check_flags_at(WINDOW_END(0) + 2, 0x1u, 0, 0x1u, 0, 0x1u << 19, 0x1u | (0x1u << 19), 0);
  check_events(WINDOW_END(0) + 4, 0, 0, 0, 0, 0);
  CHECK(read48(TT_INPUT_COUNT(0)) == 65535, "clean matches before the first window end");

  /* window 1: channel 2 bit 5 becomes hot, channel 0 bit 0 stays hot and is not new. A clear of
     AUTO_MASK written in the window-end crossing wins over the new mask. */
  write_ok(TT_SNAP_AT, (uint32_t)(WINDOW_END(1) + 1));
  run_to(WINDOW_END(1));
  write_ok(TT_AUTO_MASK(1), 0x1u << 5);
  crossing();
  check_flags_at(WINDOW_END(1) + 2, 0x1u, 0x1u << 5, 0x1u, 0x1u << 5, 0, 0x1u | (0x1u << 19), 0);
  write_ok(TT_AUTO_MASK(0), 0x1u << 19);
  check_events(WINDOW_END(1) + 5, 1, 1, 1, 1, 1);
  CHECK(read_ok(TT_AUTO_MASK(0)) == 0x1u, "clear of a mask bit");
  CHECK(read48(TT_INPUT_COUNT(0)) == 65536, "bit 0 masked through window 1: %llu",
        (unsigned long long)read48(TT_INPUT_COUNT(0)));

  /* window 2: channel 1 bit 3 is stuck at zero again, which is new since window 1 cleared it */
  write_ok(TT_SNAP_AT, (uint32_t)WINDOW_END(2));
  check_events(WINDOW_END(2) + 4, 1, 1, 1, 1, 1);
  check_flags_at(WINDOW_END(2) + 4, 0, 0, 0, 0, 0x1u << 19, 0x1u | (0x1u << 19), 0);
  write_ok(TT_SNAP_AT, (uint32_t)(WINDOW_END(2) + 5));
  check_events(WINDOW_END(2) + 9, 1, 1, 1, 2, 1);
}

/* START-UP ACCESS */
static void refused_at_phase(int phase) {
  int data = -1;
  if (phase != 8) return;
  CHECK(tt_model_apb_read((int)TT_FREE_COUNT, &data) == 2 && data == 0, "FREE_COUNT in crossing 1023");
  CHECK(tt_model_apb_read((int)TT_STALE, &data) == 2, "STALE in crossing 1023");
  CHECK(tt_model_apb_write((int)TT_RECLAIM, 0x1000) == 1, "RECLAIM in crossing 1023");
  CHECK(tt_model_apb_read((int)TT_INPUT_COUNT(0), &data) == 2, "INPUT_COUNT in crossing 1023");
  CHECK(tt_model_apb_write((int)TT_INPUT_COUNT(0), 1) == 1, "INPUT_COUNT written in crossing 1023");
  CHECK(tt_model_apb_read((int)TT_LUMI_BIN(0), &data) == 2, "LUMI_BIN in crossing 1023");
  CHECK(tt_model_apb_write((int)TT_LUMI_BIN(0), 1) == 1, "LUMI_BIN written in crossing 1023");
  CHECK(read_ok(TT_STATUS) == TT_STATUS_LOCKED, "STATUS in crossing 1023");
  CHECK(tt_model_protocol_errors() == 0, "protocol errors before the refused reclaim");
  tt_model_return(TT_RET_SOURCE_RECLAIM, 0x1000);
  CHECK(tt_model_protocol_errors() == 1, "reclaim in crossing 1023 not flagged");
}

static void test_startup(void) {
  start(4, 16, 256, 4);
  int data = -1;

  /* before the lock and before crossing 0 */
  tt_model_early_cycle(-1, 0);
  CHECK(tt_model_apb_read((int)TT_ALLOCATED_COUNT, &data) == 2 && data == 0, "ALLOCATED_COUNT before the lock");
  CHECK(tt_model_apb_write((int)TT_RECLAIM, 0x1000) == 1, "RECLAIM before the lock");
  CHECK(tt_model_apb_read((int)TT_LUMI_BIN(9), &data) == 2, "LUMI_BIN before the lock");
  for (int phase = 0; phase < 9; phase++) tt_model_early_cycle(phase, 0);
  CHECK(tt_model_apb_read((int)TT_INPUT_COUNT(1) + (int)TT_HIGH_WORD, &data) == 2, "INPUT_COUNT before crossing 0");
  CHECK(read_ok(TT_RESP_OCCUPANCY) == 0 && read_ok(TT_HIST_OCCUPANCY) == 0 && read48(TT_RAW(0)) == 0,
        "pages 3, 5 and 6 before crossing 0");

  /* last cycle of crossing 1023, with a return the block could not have taken */
  run_to(1023);
  phased_crossing(refused_at_phase);
  CHECK(tb.now == 1024, "crossing %lld", (long long)tb.now);

  /* first cycle of crossing 1024 */
  CHECK(read_ok(TT_STATUS) == (TT_STATUS_LOCKED | TT_STATUS_RUNNING), "STATUS in crossing 1024");
  CHECK(read_ok(TT_FREE_COUNT) == 255 && read_ok(TT_ALLOCATED_COUNT) == 1, "token counts in crossing 1024");
  CHECK(tt_model_apb_read((int)TT_STALE, &data) == 1 && data == 0, "STALE in crossing 1024");
  CHECK(read48(TT_INPUT_COUNT(0)) == 0, "INPUT_COUNT in crossing 1024");
  CHECK(read48(TT_LUMI_BIN(0)) == 0, "LUMI_BIN in crossing 1024");
  CHECK(tt_model_apb_write((int)TT_INPUT_COUNT(0), 1) == 1, "INPUT_COUNT written in crossing 1024");
  CHECK(tt_model_apb_write((int)TT_LUMI_BIN(0), 1) == 1, "LUMI_BIN written in crossing 1024");
  CHECK(tt_model_apb_write((int)TT_RECLAIM, 0x2000) == 0, "RECLAIM refused in crossing 1024");
  tt_model_return(TT_RET_SOURCE_RECLAIM, 0x2000);

  /* Token 2 is unknown, classified in step 3 of 1025 and flagged from 1027 on. */
  run_to(1026);
  CHECK(read_ok(TT_FREE_COUNT) == 255 && read_ok(TT_ALLOCATED_COUNT) == 1, "token counts in crossing 1026");
  CHECK((read_ok(TT_IRQ_STATUS) & TT_IRQ_UNKNOWN_RETURN) == 0, "unknown return bit in crossing 1026");
  run_to(1027);
  CHECK(read_ok(TT_IRQ_STATUS) & TT_IRQ_UNKNOWN_RETURN, "unknown return bit in crossing 1027");
  snapshot_now();
  CHECK(read_ok(TT_RET_UNKNOWN(TT_RET_SOURCE_RECLAIM)) == 1 && read_ok(TT_RET_VALID(TT_RET_SOURCE_RECLAIM)) == 0 &&
            read_ok(TT_RET_DUPLICATE(TT_RET_SOURCE_RECLAIM)) == 0,
        "reclaim counters %u %u %u", read_ok(TT_RET_UNKNOWN(TT_RET_SOURCE_RECLAIM)),
        read_ok(TT_RET_VALID(TT_RET_SOURCE_RECLAIM)), read_ok(TT_RET_DUPLICATE(TT_RET_SOURCE_RECLAIM)));
}

/* REGISTER MAP EDGES */
static void test_register_edges(void) {
  start(8, 32, 1024, 16);
  run_to(1024);
  int data;

  /* unaligned addresses */
  CHECK(tt_model_apb_write(TT_MIN_GAP + 1, 5) == 1, "unaligned write accepted");
  CHECK(tt_model_apb_write(TT_MIN_GAP + 2, 5) == 1, "unaligned write accepted");
  CHECK(read_ok(TT_MIN_GAP) == 0, "unaligned write took effect");
  CHECK(tt_model_apb_read(TT_ID + 1, &data) == 2, "unaligned read accepted");
  CHECK(tt_model_apb_read((int)(TT_RAW(0) + 3u), &data) == 2, "unaligned counter read accepted");

  /* read-only and read-pops registers refuse writes */
  static const uint32_t read_only[] = {TT_PARAMS,       TT_STATUS,         TT_XNUM,         TT_XID,
                                       TT_TIMING_FAULTS, TT_LATE_REQUESTS, TT_HOT(0),       TT_STUCK1(1),
                                       TT_STUCK0(2),    TT_CRC_ERRORS(0),  TT_GLITCHES(5),  TT_RAW(0),
                                       TT_MB_ACCEPTED + TT_HIGH_WORD,      TT_STALE,        TT_FREE_COUNT,
                                       TT_ALLOCATED_COUNT, TT_STALE_FOUND, TT_INITIATES,    TT_BUSY_SUPPRESSED,
                                       TT_RESP_OCCUPANCY, TT_HIST_OCCUPANCY, TT_RECORDS_SENT, TT_INPUT_COUNT(3),
                                       TT_LUMI_BIN(4095) + TT_HIGH_WORD};
  for (size_t i = 0; i < sizeof(read_only) / sizeof(read_only[0]); i++)
    CHECK(tt_model_apb_write((int)read_only[i], 1) == 1, "write to read-only 0x%04x accepted", read_only[i]);

  /* page ends */
  static const uint32_t unmapped[] = {0x0020, 0x005C, 0x0068, 0x013C, 0x01A0, 0x10A0, 0x1240, 0x2048,
                                      0x2088, 0x2180, 0x3510, 0x4010, 0x4110, 0x4164, 0x5208, 0x5438,
                                      0x5444, 0x6008, 0x7200};
  for (size_t i = 0; i < sizeof(unmapped) / sizeof(unmapped[0]); i++) {
    CHECK(tt_model_apb_read((int)unmapped[i], &data) == 2, "read of unmapped 0x%04x accepted", unmapped[i]);
    CHECK(tt_model_apb_write((int)unmapped[i], 0) == 1, "write to unmapped 0x%04x accepted", unmapped[i]);
  }

  /* registers beyond 8 channels and 32 classes read zero and ignore writes */
  write_ok(TT_NOFIRE(12), 0xBEEF);
  CHECK(read_ok(TT_NOFIRE(12)) == 0, "NOFIRE of an absent channel");
  write_ok(TT_NOFIRE(7), 0xBEEF);
  CHECK(read_ok(TT_NOFIRE(7)) == 0xBEEF, "NOFIRE of the last channel");
  write_ok(TT_SW_MASK(3), 0xFFFFFFFFu);
  write_ok(TT_SW_MASK(4), 0xFFFFFFFFu);
  CHECK(read_ok(TT_SW_MASK(3)) == 0xFFFFFFFFu && read_ok(TT_SW_MASK(4)) == 0, "software mask words");
  CHECK(read_ok(TT_AUTO_MASK(7)) == 0 && read_ok(TT_HOT(6)) == 0, "flag words beyond the word");
  CHECK(read_ok(TT_CRC_ERRORS(15)) == 0 && read_ok(TT_STUCK_EVENTS(8)) == 0, "counters of absent channels");
  write_ok(TT_FACTOR(40), 7);
  write_ok(TT_FACTOR(31), 7);
  CHECK(read_ok(TT_FACTOR(40)) == 0 && read_ok(TT_FACTOR(31)) == 7, "factors");
  CHECK(read48(TT_RAW(63)) == 0 && read48(TT_ACCEPTED(40)) == 0 && read48(TT_INPUT_COUNT(32)) == 0,
        "counters of absent classes");
  write_ok(TT_INTERACTION_MASK_LO, 0xFFFFFFFFu);
  write_ok(TT_INTERACTION_MASK_HI, 0xFFFFFFFFu);
  CHECK(read_ok(TT_INTERACTION_MASK_LO) == 0xFFFFFFFFu && read_ok(TT_INTERACTION_MASK_HI) == 0,
        "interaction mask beyond 32 classes");
  write_ok(TT_STAGE_MASK(5), 0xFFFFFFFFu);
  write_ok(TT_STAGE_VALUE(7), 0xFFFFFFFFu);
  CHECK(read_ok(TT_STAGE_MASK(5)) == 0 && read_ok(TT_STAGE_VALUE(7)) == 0, "staging words beyond the word");
  uint32_t mask[8] = {1, 2, 3, 4}, value[8] = {4, 3, 2, 1};
  set_class(40, mask, value, 0xFF, 1);
  set_class(20, mask, value, 0xFF, 1);
  write_ok(TT_ROW_READ, 40);
  CHECK(read_ok(TT_STAGE_MASK(0)) == 0 && read_ok(TT_STAGE_IDLE) == 0 && read_ok(TT_STAGE_ENABLE) == 0,
        "row of an absent class");
  write_ok(TT_ROW_READ, 20);
  CHECK(read_ok(TT_STAGE_MASK(3)) == 4 && read_ok(TT_STAGE_IDLE) == 0xFF, "row of a present class");

  /* all 65 action entries exist */
  set_action(50, TT_CMD_INITIATE, 0x5, 0xCAFE);
  set_action(TT_ACTION_MINBIAS, TT_CMD_INITIATE, 0x6, 0xF00D);
  CHECK(read_ok(TT_ACTION_CMD(50)) == 0x51 && read_ok(TT_ACTION_MASK(50)) == 0xCAFE, "action entry 50");
  CHECK(read_ok(TT_ACTION_CMD(64)) == 0x61 && read_ok(TT_ACTION_MASK(64)) == 0xF00D, "action entry 64");
}

/* COUNTER MOVES */
static void test_counter_move(void) {
  start(4, 16, 256, 4);
  run_to(1100);
  snapshot_now();
  uint64_t input_before = read48(TT_INPUT_COUNT(3));
  uint64_t control_before = read48(TT_INPUT_COUNT(4));

  tt_model_counter_move(TT_MODEL_RAW, 2, 0xFFFFFFFFll);
  tt_model_counter_move(TT_MODEL_ACCEPTED, 2, 0x100000005ll);
  tt_model_counter_move(TT_MODEL_MB_RAW, 0, 0xFFFFFFFFFFFFll);
  tt_model_counter_move(TT_MODEL_MB_ACCEPTED, 0, 7);
  tt_model_counter_move(TT_MODEL_MB_ACCEPTED, 0, 0xFFFFFFFFFFFFll);
  tt_model_counter_move(TT_MODEL_INPUT_COUNT, 3, 0xFFFFFFF0ll);
  tt_model_counter_move(TT_MODEL_RAW, 16, 9);
  tt_model_counter_move(TT_MODEL_ACCEPTED, -1, 9);
  tt_model_counter_move(5, 0, 9);
  CHECK(read48(TT_RAW(2)) == 0, "RAW[2] moved before a snapshot");

  snapshot_now();
  uint64_t raw = read48(TT_RAW(2));
  uint64_t accepted = read48(TT_ACCEPTED(2));
  uint64_t mb_raw = read48(TT_MB_RAW);
  uint64_t mb_accepted = read48(TT_MB_ACCEPTED);
  uint64_t input_step = read48(TT_INPUT_COUNT(3)) - input_before;
  uint64_t control_step = read48(TT_INPUT_COUNT(4)) - control_before;
  printf("counter move: RAW[2] %012llx, ACCEPTED[2] %012llx, MB_RAW %012llx, MB_ACCEPTED %012llx\n",
         (unsigned long long)raw, (unsigned long long)accepted, (unsigned long long)mb_raw,
         (unsigned long long)mb_accepted);
  CHECK(raw == 0xFFFFFFFFull, "RAW[2] %012llx", (unsigned long long)raw);
  CHECK(accepted == 0x100000005ull, "ACCEPTED[2] %012llx", (unsigned long long)accepted);
  CHECK(mb_raw == 0xFFFFFFFFFFFFull, "MB_RAW %012llx", (unsigned long long)mb_raw);
  CHECK(mb_accepted == 6, "MB_ACCEPTED %012llx, the second move wraps", (unsigned long long)mb_accepted);
  CHECK(input_step - control_step == 0xFFFFFFF0ull, "INPUT_COUNT[3] stepped %llx more than class 4",
        (unsigned long long)(input_step - control_step));
  for (int k = 0; k < 16; k++) {
    if (k == 2) continue;
    CHECK(read48(TT_RAW(k)) == 0 && read48(TT_ACCEPTED(k)) == 0, "class %d moved", k);
  }
  CHECK(read48(TT_RAW(16)) == 0, "RAW[16] beyond the classes moved");
}

/* THROUGHPUT */
static uint32_t lfsr = 0x12345u;
static uint32_t random32(void) {
  lfsr ^= lfsr << 13;
  lfsr ^= lfsr >> 17;
  lfsr ^= lfsr << 5;
  return lfsr;
}

static uint32_t payload_random(uint32_t xid, int channel) {
  return (xid * 2654435761u + (uint32_t)channel * 40503u) >> 16;
}

static void test_speed(void) {
  start(16, 64, 4096, 32);
  tb.drain = 0;
  tb.payload = payload_random;
  for (int k = 0; k < 64; k++) {
    uint32_t mask[8] = {0}, value[8] = {0};
    mask[k % 8] = 0x3u << (k % 29);
    value[k % 8] = 0x1u << (k % 29);
    set_class(k, mask, value, 0, 1);
    set_action(k, TT_CMD_INITIATE, (uint32_t)k & 0xF, 0xFFFFFFFFu);
    write_ok(TT_FACTOR(k), 1u + (uint32_t)k % 5);
  }
  write_ok(TT_MIN_GAP, 1);
  write_ok(TT_AGE_LIMIT, 4);
  swap_soon();

  clock_t begin = clock();
  svBitVecVal rec[4];
  static uint32_t held[4096];
  int held_count = 0;
  uint32_t reclaim = 0;
  const int64_t crossings = 1000000;
  while (tb.now < crossings) {
    tb.busy = random32() & random32() & random32();
    if (slot_cmd(tb.now) == TT_CMD_INITIATE && (random32() & 63))
      held[held_count++] = (uint32_t)(tb.slot[tb.now & 0xFFFF] & 0xFFFFFFu);
    if (held_count > 0 && (random32() & 1)) {
      uint32_t pick = random32() % (uint32_t)held_count;
      tt_model_return((int)(random32() % 3), (int)held[pick]);
      held[pick] = held[--held_count];
    }
    if (reclaim) {
      tt_model_return(TT_RET_SOURCE_RECLAIM, (int)(reclaim & 0xFFFFFFu));
      reclaim = 0;
    } else if ((random32() & 7) == 0) {
      int data;
      if (tt_model_apb_read((int)TT_STALE, &data) == 1 && ((uint32_t)data & TT_STALE_VALID))
        reclaim = (uint32_t)data;
    }
    if (tb.now > 1100 && (random32() & 15) == 0)
      tt_model_response((long long)(((uint64_t)(2 + (random32() & 1)) << 60) |
                                    ((uint64_t)(random32() & 0xFFF) << 12)));
    crossing();
    while ((random32() & 1) && tt_model_record_pop(rec)) tt_model_record_taken();
  }
  double seconds = (double)(clock() - begin) / CLOCKS_PER_SEC;
  printf("speed: %lld crossings in %.2f s of model time\n", (long long)crossings, seconds);
  CHECK(seconds < 60.0, "model too slow: %.1f s", seconds);
  CHECK(tt_model_protocol_errors() == 0, "protocol errors %d", tt_model_protocol_errors());
  snapshot_now();
  printf("speed: %u Initiates, %u stale tokens found\n", read_ok(TT_INITIATES), read_ok(TT_STALE_FOUND));
  CHECK(read_ok(TT_INITIATES) > 100000, "too few Initiates in the random run");
}

int main(void) {
  test_crc();
  test_alignment();
  test_tokens();
  test_responses();
  test_marker();
  test_lumi();
  test_lumi_spacing();
  test_startup();
  test_history();
  test_link();
  test_busy();
  test_snapshot();
  test_latch();
  test_prescale();
  test_registers();
  test_ring();
  test_busy_suppressed();
  test_prescale_zero();
  test_bucket();
  test_busy_reset();
  test_live();
  test_busy_early();
  test_early_requests();
  test_snapshot_table();
  test_rate();
  test_register_edges();
  test_counter_move();
  test_speed();
  printf("%d checks, %d failed\n", checks, failures);
  printf("%s\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
