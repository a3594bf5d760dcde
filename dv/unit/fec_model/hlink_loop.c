/* Loopback of two host-end link layers in 256-byte flits */

#include <stdarg.h>
#include <stdlib.h>
#include "../../model/jy_hend.h"
#include "../../model/jy_fec.h"

#define WIRE_CYCLES 48
#define LOOP_CYCLES 60000
#define TRAFFIC_CYCLES 45000
#define MAX_EXPECTED 4096
#define RETRAIN_CYCLES 200

int64_t model_cycle;

static struct {
  uint64_t random;
  int errors;
  int end;
  int64_t cycle;

  /* Messages offered, sent and not yet received, per end and class */
  port_msg_t offer[2][NUM_CLASSES];
  int offered[2][NUM_CLASSES];
  port_msg_t expected[2][NUM_CLASSES][MAX_EXPECTED];
  int head[2][NUM_CLASSES];
  int count[2][NUM_CLASSES];
  int64_t sent[2];
  int64_t received[2];
  int traffic[2];

  /* Beats on the wire toward each end */
  uint32_t wire[2][WIRE_CYCLES][BEAT_WORDS];
  int wire_valid[2][WIRE_CYCLES];
  unsigned wire_index[2][WIRE_CYCLES];
  unsigned tx_index[2];
  int up;
  int64_t down_until;
  int retrains;
  int retrain_requests;
  int64_t corrupted_bytes;
  int64_t uncorrectable_sent;
} loop;

static uint64_t loop_random(void) {
  loop.random ^= loop.random >> 12;
  loop.random ^= loop.random << 25;
  loop.random ^= loop.random >> 27;
  return loop.random * 0x2545f4914f6cdd1dull;
}

static unsigned loop_below(unsigned limit) { return (unsigned)((loop_random() >> 16) % limit); }

/* Model services that the link layer uses */
void model_error(const char *format, ...) {
  va_list args;
  printf("ERROR: loopback end %d cycle %lld: ", loop.end, (long long)loop.cycle);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  loop.errors++;
}

void model_note(const char *format, ...) {
  va_list args;
  if (getenv("LOOP_VERBOSE") == NULL && strncmp(format, "fec:", 4) != 0) return;
  printf("model: ");
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

int64_t model_setting(const char *name, int64_t fallback) {
  if (strcmp(name, "llrb_depth") == 0) return 256;
  return fallback;
}

void jy_lane_plan(const char *text) { (void)text; }

void hphy_retrain(void) { loop.retrain_requests++; }

/* Host agent of each end: random messages of every class, opcode 0, which both message sets define */
int host_next(int index, port_msg_t *msg) {
  int end = loop.end;
  if (!loop.traffic[end] || loop.count[end][index] >= MAX_EXPECTED - 8) return 0;
  if (!loop.offered[end][index]) {
    port_msg_t *offer = &loop.offer[end][index];
    int data = index == CI_CACHE_DATA || index == CI_MEM_DATA;
    if (loop_below(100) >= 30) return 0;
    memset(offer, 0, sizeof *offer);
    offer->hdr = msg_make((unsigned)index, 0, loop_below(256), loop_below(256), loop_below(2), loop_below(2),
                          loop_random() & ((1ull << 39) - 1));
    if (data) {
      offer->full = (int)loop_below(2);
      offer->be_en = (int)loop_below(2);
      offer->be = offer->be_en ? loop_random() : 0;
      for (int i = 0; i < LINE_WORDS; i++) offer->data.w[i] = (uint32_t)loop_random();
    }
    loop.offered[end][index] = 1;
  }
  *msg = loop.offer[end][index];
  return 1;
}

void host_sent(int index) {
  int end = loop.end;
  int tail = (loop.head[end][index] + loop.count[end][index]) % MAX_EXPECTED;
  loop.expected[end][index][tail] = loop.offer[end][index];
  loop.count[end][index]++;
  loop.offered[end][index] = 0;
  loop.sent[end]++;
}

int host_rx_stall(int index) {
  (void)index;
  return loop_below(100) < 10;
}

/* A message delivered at this end must be the oldest one the other end sent in its class */
void host_receive(int index, const port_msg_t *msg) {
  int from = !loop.end;
  port_msg_t *want;
  uint64_t carried, mask;
  loop.received[loop.end]++;
  if (!loop.count[from][index]) {
    model_error("class %d message %016llx delivered, none was sent", index, (unsigned long long)msg->hdr);
    return;
  }
  want = &loop.expected[from][index][loop.head[from][index]];
  loop.head[from][index] = (loop.head[from][index] + 1) % MAX_EXPECTED;
  loop.count[from][index]--;
  if (msg->hdr != want->hdr) {
    model_error("class %d delivered %016llx where %016llx was sent", index, (unsigned long long)msg->hdr,
                (unsigned long long)want->hdr);
    return;
  }
  if (index != CI_CACHE_DATA && index != CI_MEM_DATA) return;
  carried = want->full ? ~0ull : (msg_flag(want->hdr) ? 0xffffffff00000000ull : 0xffffffffull);
  mask = want->be_en ? want->be & carried : carried;
  if (msg->be != mask || !line_equal_masked(&msg->data, &want->data, mask)) {
    model_error("class %d message %016llx delivered with wrong data or byte enables", index,
                (unsigned long long)msg->hdr);
  }
}

int line_equal_masked(const line_t *a, const line_t *b, uint64_t byte_mask) {
  for (int byte = 0; byte < 64; byte++) {
    unsigned shift = 8 * (byte % 4);
    if (!((byte_mask >> byte) & 1)) continue;
    if (((a->w[byte / 4] >> shift) & 0xff) != ((b->w[byte / 4] >> shift) & 0xff)) return 0;
  }
  return 1;
}

/* Damage a beat on the wire: one bad byte often, and now and then two bytes of one codeword */
static void damage(uint32_t *beat, unsigned index) {
  unsigned roll = loop_below(1000);
  flit256_t view;
  (void)index;
  if (roll >= 60) return;
  memset(&view, 0, sizeof view);
  memcpy(view.w, beat, BEAT_WORDS * sizeof(uint32_t));
  if (roll < 50) {
    unsigned b = loop_below(64);
    flit256_set_byte(&view, b, flit256_byte(&view, b) ^ (1 + loop_below(255)));
    loop.corrupted_bytes++;
  } else {
    unsigned c = loop_below(4);
    unsigned first = loop_below(16);
    unsigned second = (first + 1 + loop_below(15)) % 16;
    flit256_set_byte(&view, 4 * first + c, flit256_byte(&view, 4 * first + c) ^ (1 + loop_below(255)));
    flit256_set_byte(&view, 4 * second + c, flit256_byte(&view, 4 * second + c) ^ (1 + loop_below(255)));
    loop.uncorrectable_sent++;
  }
  memcpy(beat, view.w, BEAT_WORDS * sizeof(uint32_t));
}

/* Both PHYs go down together, the beats in flight are lost, and the stream starts again at beat 0 */
static void retrain(const char *why) {
  printf("loopback: retrain at cycle %lld, %s\n", (long long)loop.cycle, why);
  loop.retrains++;
  loop.up = 0;
  loop.down_until = loop.cycle + RETRAIN_CYCLES;
  memset(loop.wire_valid, 0, sizeof loop.wire_valid);
  for (int end = 0; end < 2; end++) {
    loop.end = end;
    hlink_select(end);
    hlink_phy_down();
  }
}

static int pending(void) {
  int total = 0;
  for (int end = 0; end < 2; end++) {
    for (int c = 0; c < NUM_CLASSES; c++) total += loop.count[end][c];
  }
  return total;
}

int jy_hlink_loopback(int seed) {
  int64_t next_retrain = 7000;
  memset(&loop, 0, sizeof loop);
  loop.random = 0x9e3779b97f4a7c15ull ^ (uint64_t)seed * 0xbf58476d1ce4e5b9ull;
  if (!loop.random) loop.random = 1;

  for (int end = 0; end < 2; end++) {
    loop.end = end;
    hlink_select(end);
    hlink_start();
    hlink_set_flit256(1);
    hlink_phy_up();
    loop.traffic[end] = 1;
  }
  loop.up = 1;
  printf("loopback: two link layers in 256-byte flits, %d-cycle wire, %d cycles\n", WIRE_CYCLES, LOOP_CYCLES);

  for (loop.cycle = 1; loop.cycle < LOOP_CYCLES; loop.cycle++) {
    unsigned slot = (unsigned)(loop.cycle % WIRE_CYCLES);
    model_cycle = loop.cycle;

    /* Quiet one end for a while, so the other sends acknowledgments and credits alone */
    loop.traffic[0] = loop.cycle < TRAFFIC_CYCLES;
    loop.traffic[1] = loop.cycle < TRAFFIC_CYCLES && (loop.cycle / 5000) % 3 != 1;

    /* Retrain now and then, and on a request of either end */
    if (loop.up && (loop.cycle == next_retrain || loop.retrain_requests)) {
      retrain(loop.retrain_requests ? "asked by the retry limit" : "planned");
      loop.retrain_requests = 0;
      next_retrain += 9000 + loop_below(997);
    }
    if (!loop.up && loop.cycle >= loop.down_until) {
      loop.up = 1;
      for (int end = 0; end < 2; end++) {
        loop.end = end;
        loop.tx_index[end] = 0;
        hlink_select(end);
        hlink_phy_up();
      }
    }

    for (int end = 0; end < 2; end++) {
      loop.end = end;
      hlink_select(end);

      /* Beat arriving at this end, sent a wire delay ago */
      if (loop.wire_valid[end][slot]) {
        hlink_rx_beat(loop.wire[end][slot], loop.wire_index[end][slot], loop.cycle);
        loop.wire_valid[end][slot] = 0;
      }

      /* Beat leaving this end toward the other */
      if (loop.up) {
        uint32_t beat[BEAT_WORDS];
        unsigned index = loop.tx_index[end];
        hlink_tx_beat(beat, index);
        if (loop.cycle < TRAFFIC_CYCLES) damage(beat, index);
        memcpy(loop.wire[!end][slot], beat, sizeof beat);
        loop.wire_valid[!end][slot] = 1;
        loop.wire_index[!end][slot] = index;
        loop.tx_index[end] = (index + 1) % BEATS_PER_FLIT256;
      }
      hlink_tick(loop.cycle);
    }
    if (loop.cycle > TRAFFIC_CYCLES + 2000 && !pending()) break;
  }

  /* Every message delivered, both ends active, and each mechanism exercised */
  {
    static const char *const counters[] = {"fec_corrected", "fec_uncorrectable", "crc_errors", "retries",
                                           "replayed", "finished_early", "ack_only_sent", "idle_unsent",
                                           "partial_dropped", "discarded"};
    for (int end = 0; end < 2; end++) {
      loop.end = end;
      hlink_select(end);
      printf("loopback: end %d sent %lld and received %lld messages, link %s", end, (long long)loop.sent[end],
             (long long)loop.received[end], hlink_up() ? "active" : "down");
      for (unsigned i = 0; i < sizeof counters / sizeof counters[0]; i++) {
        printf(", %s %lld", counters[i], (long long)hlink_get(counters[i]));
      }
      printf("\n");
      if (!hlink_up()) model_error("link layer not active at the end");
      if (!hlink_flit256()) model_error("link layer left the mode");
      for (unsigned i = 0; i < 6; i++) {
        if (hlink_get(counters[i]) == 0) model_error("no %s in the whole run", counters[i]);
      }
    }
    if (pending()) model_error("%d messages sent and never delivered", pending());
    if (loop.sent[0] < 10000 || loop.sent[1] < 5000) model_error("too little traffic");
    printf("loopback: %d retrains, %lld bytes corrupted alone, %lld flits with two bad bytes in one codeword, %d "
           "error(s)\n", loop.retrains, (long long)loop.corrupted_bytes, (long long)loop.uncorrectable_sent,
           loop.errors);
  }
  hlink_select(0);
  return loop.errors;
}
