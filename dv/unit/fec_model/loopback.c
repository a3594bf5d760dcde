/* Loopbacks of host-end link layers and of whole host ends in 256-byte flits */

#include <stdarg.h>
#include <stdlib.h>
#include "../../model/jy_hend.h"
#include "../../model/jy_fec.h"

/* Testbench entry points, with C linkage for C++ builds */
#ifdef __cplusplus
extern "C" {
#endif
int jy_hlink_loopback(int seed);
int jy_hend_pair(int seed, int scenario);
#ifdef __cplusplus
}
#endif

#define WIRE_CYCLES 48
#define LOOP_CYCLES 60000
#define TRAFFIC_CYCLES 45000
#define MAX_EXPECTED 4096
#define RETRAIN_CYCLES 200
#define PAIR_WIRE 40
#define PAIR_DEPTH 64
#define PAIR_SKEW 6
#define PAIR_CYCLES 60000
#define MAX_BURST 25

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

  /* Paired host ends: the mode option of each, lanes with skew and dead lanes toward each end, and the
     sideband */
  int enable[2];
  uint32_t lanes[2][PAIR_DEPTH][HEND_MAX_LANES];
  int sideband[2][PAIR_DEPTH];
  unsigned skew[2][HEND_MAX_LANES];
  uint32_t dead[2];
  int burst_lane;
  unsigned burst_left;
  int64_t bursts;
  int64_t burst_cycle;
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
  if (strcmp(name, "flit256") == 0) return loop.enable[loop.end];
  return fallback;
}

void jy_lane_plan(const char *text) { (void)text; }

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

/* Retrains that the retry limit of either link layer asked for since the last look */
static int reinit_requests(void) {
  int64_t total = 0;
  int asked;
  for (int end = 0; end < 2; end++) {
    hlink_select(end);
    total += hlink_get("phy_reinits");
  }
  asked = total > loop.retrain_requests;
  loop.retrain_requests = (int)total;
  return asked;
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
    if (reinit_requests() && loop.up) {
      retrain("asked by the retry limit");
    } else if (loop.up && loop.cycle == next_retrain) {
      retrain("planned");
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

/* Second host end, built from the same sources under other names */
void far_hphy_start(void);
void far_hphy_tick(int64_t cycle, const uint32_t *rx_words, uint32_t rx_lock, int sb_rx, uint32_t *tx_words,
                   int *sb_tx);
int far_hphy_up(void);
void far_hphy_retrain(void);
int64_t far_hphy_get(const char *name);
void far_hlink_start(void);
void far_hlink_tick(int64_t cycle);
int far_hlink_up(void);
int64_t far_hlink_get(const char *name);

static int64_t end_phy(int end, const char *name) { return end ? far_hphy_get(name) : hphy_get(name); }

static int64_t end_link(int end, const char *name) { return end ? far_hlink_get(name) : hlink_get(name); }

static int end_up(int end) { return end ? far_hlink_up() : hlink_up(); }

/* A burst of up to 25 bits on one lane of the host end's transmitter, carried into the next word of the lane.
   Bursts start at least two flits apart at x8, so no flit sees two of them. */
static void burst(uint32_t *words, int start_new) {
  if (loop.burst_left == 0 && start_new && loop.cycle - loop.burst_cycle > 2 * 2 * BEATS_PER_FLIT256) {
    loop.burst_cycle = loop.cycle;
    unsigned start = loop_below(32);
    loop.burst_lane = (int)loop_below(16);
    loop.burst_left = 1 + loop_below(MAX_BURST);
    loop.bursts++;
    for (unsigned bit = start; bit < 32 && loop.burst_left; bit++, loop.burst_left--) {
      if (bit == start || loop.burst_left == 1 || loop_below(2)) words[loop.burst_lane] ^= 1u << bit;
    }
    return;
  }
  for (unsigned bit = 0; bit < 32 && loop.burst_left; bit++, loop.burst_left--) {
    if (loop.burst_left == 1 || loop_below(2)) words[loop.burst_lane] ^= 1u << bit;
  }
}

/*
 * Two host ends joined lane by lane with a wire delay, lane skew and the sideband. Scenario 0 enables the mode
 * at both ends and runs bursts at x16, a retrain in traffic, and bursts at x8 after three lanes toward the
 * far end die. Scenario 1 enables it at one end only, so the link must come up in the 528-bit mode.
 */
int jy_hend_pair(int seed, int scenario) {
  int64_t retrain_at = 22000, kill_at = 34000, traffic_end = 50000;
  int64_t cycle;
  int want = scenario == 0;
  memset(&loop, 0, sizeof loop);
  loop.random = 0x9e3779b97f4a7c15ull ^ (uint64_t)(seed + 7) * 0xbf58476d1ce4e5b9ull;
  loop.enable[0] = 1;
  loop.enable[1] = scenario == 0;
  for (int end = 0; end < 2; end++) {
    for (int p = 0; p < HEND_MAX_LANES; p++) loop.skew[end][p] = loop_below(PAIR_SKEW + 1);
  }
  printf("pair: two host ends, mode enabled at %s, %d-cycle wire, lane skew up to %d\n",
         scenario == 0 ? "both" : "one end only", PAIR_WIRE, PAIR_SKEW);

  loop.end = 0;
  hphy_start();
  hlink_select(0);
  hlink_start();
  loop.end = 1;
  far_hphy_start();
  far_hlink_start();

  for (cycle = 1; cycle < PAIR_CYCLES; cycle++) {
    int up = end_up(0) && end_up(1) && hphy_up() && far_hphy_up();
    int quiet = (cycle > retrain_at - 300 && cycle < retrain_at) || (cycle > kill_at - 300 && cycle < kill_at);
    loop.cycle = cycle;
    model_cycle = cycle;
    loop.traffic[0] = up && cycle < traffic_end;
    loop.traffic[1] = up && cycle < traffic_end;

    if (cycle == retrain_at) {
      printf("pair: retrain of the first end at cycle %lld\n", (long long)cycle);
      loop.end = 0;
      hphy_retrain();
    }
    if (cycle == kill_at) {
      printf("pair: three lanes toward the second end die at cycle %lld\n", (long long)cycle);
      loop.dead[1] = (1u << 1) | (1u << 5) | (1u << 9);
    }

    for (int end = 0; end < 2; end++) {
      uint32_t rx[HEND_MAX_LANES], tx[HEND_MAX_LANES];
      uint32_t lock = (1u << HEND_MAX_LANES) - 1;
      int sb_tx;
      unsigned slot = (unsigned)(cycle % PAIR_DEPTH);
      loop.end = end;
      for (int p = 0; p < HEND_MAX_LANES; p++) {
        int64_t sent = cycle - PAIR_WIRE - loop.skew[end][p];
        rx[p] = sent > 0 ? loop.lanes[!end][sent % PAIR_DEPTH][p] : 0;
        if ((loop.dead[end] >> p) & 1u) {
          rx[p] = 0;
          lock &= ~(1u << p);
        }
      }
      {
        int64_t sent = cycle - PAIR_WIRE;
        int sb_rx = sent > 0 ? loop.sideband[!end][sent % PAIR_DEPTH] : 1;
        if (end) {
          far_hphy_tick(cycle, rx, lock, sb_rx, tx, &sb_tx);
          far_hlink_tick(cycle);
        } else {
          hphy_tick(cycle, rx, lock, sb_rx, tx, &sb_tx);
          hlink_select(0);
          hlink_tick(cycle);
        }
      }

      /* Bursts on the first end's lanes while both are up and no retrain is near */
      if (end == 0 && up && !quiet && cycle < traffic_end) burst(tx, loop_below(100) < 2);
      memcpy(loop.lanes[end][slot], tx, sizeof tx);
      loop.sideband[end][slot] = sb_tx;
    }
    if (cycle > traffic_end + 2000 && !pending()) break;
  }

  /* Every message delivered, the mode as chosen, and the bursts corrected without a retry */
  for (int end = 0; end < 2; end++) {
    loop.end = end;
    printf("pair: end %d sent %lld and received %lld messages, link %s, %s flits at x%lld, %lld mode choices, "
           "%lld trainings, %lld corrected, %lld uncorrectable, %lld CRC errors, %lld flits finished early\n", end,
           (long long)loop.sent[end], (long long)loop.received[end], end_up(end) ? "active" : "down",
           end_phy(end, "flit256") ? "256-byte" : "528-bit", (long long)end_phy(end, "width"),
           (long long)end_phy(end, "mode_choices"), (long long)end_phy(end, "trainings"),
           (long long)end_link(end, "fec_corrected"), (long long)end_link(end, "fec_uncorrectable"),
           (long long)end_link(end, "crc_errors"), (long long)end_link(end, "finished_early"));
    if (!end_up(end)) model_error("link layer not active at the end");
    if (end_phy(end, "flit256") != want || end_link(end, "flit256") != want) {
      model_error("mode %lld at the PHY and %lld at the link layer, expected %d", (long long)end_phy(end, "flit256"),
                  (long long)end_link(end, "flit256"), want);
    }
    if (end_phy(end, "trainings") < 3) model_error("only %lld trainings", (long long)end_phy(end, "trainings"));
    if (end_phy(end, "mode_choices") != 1) {
      model_error("mode chosen %lld times, where retrains must keep it", (long long)end_phy(end, "mode_choices"));
    }
  }
  if (end_phy(0, "width") != 8) model_error("the link did not degrade to x8");
  if (want && end_link(1, "fec_corrected") == 0) model_error("no burst corrected at the second end");
  if (want && end_link(1, "fec_uncorrectable") != 0) model_error("a burst of at most 25 bits was not corrected");
  if (pending()) model_error("%d messages sent and never delivered", pending());
  if (loop.sent[0] < 5000 || loop.sent[1] < 5000) model_error("too little traffic");
  printf("pair: %lld bursts of up to %d bits on one lane, %d error(s)\n", (long long)loop.bursts, MAX_BURST,
         loop.errors);
  return loop.errors;
}
