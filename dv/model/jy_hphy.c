/* Jerycho-C2C reference model, PHY of the host end */

#pragma GCC optimize("O2")

#include <stdarg.h>
#include <stdlib.h>
#include "jy_hend.h"
#include "jy_fec.h"

/* Training words */
#define LOCK_MARK 0xB38Fu
#define LOCK_TAG 0x2Cu
#define DESKEW_MARK 0xC6A5u
#define SOD_WORD 0x7E3C4DB2u
#define IDLE_WORD 0x00000000u

/* Scrambler */
#define SCRAMBLE_TAPS 0x210125u
#define SCRAMBLE_MASK 0x7FFFFFu
#define SCRAMBLE_SEED 0x1DBFBCu
#define SCRAMBLE_STEP 0x0A1B3u

/* Sideband */
#define SB_BIT_CYCLES 8
#define SB_FRAME_BITS 61
#define SB_FIRST_BYTE 2
#define SB_BYTE_BITS 10
#define SB_MARK_BIT 8
#define SB_SEPARATOR_BIT 9
#define SB_STOP_BIT 42
#define SB_ARM_CYCLES 136
#define SB_STEADY_CYCLES 2
#define SB_READ_CYCLES (SB_STOP_BIT * SB_BIT_CYCLES + SB_BIT_CYCLES / 2 + SB_STEADY_CYCLES)
#define SB_CRC_POLY 0x07u
#define SB_CRC_INIT 0xFFu

/* Training, with the time limits in frame times */
#define LOCK_CYCLES 64
#define MAP_CYCLES 18
#define FRAME_CYCLES (SB_FRAME_BITS * SB_BIT_CYCLES)
#define HELLO_LIMIT (32 * FRAME_CYCLES)
#define STATE_LIMIT (32 * FRAME_CYCLES)
#define SOD_LIMIT (11 * FRAME_CYCLES)
#define FAILED_LIMIT (16 * FRAME_CYCLES)
#define MAX_ATTEMPTS 4
#define ALIGN_WORDS 4
#define ALIGN_MISSES 16
#define MIN_LANES 8
#define UNUSED_LANE 31

/* Sideband frame bits of HELLO and LOCK */
#define SB_CAPABLE_BIT 6
#define SB_ENABLED_BIT 7

/* Deskew */
#define DESKEW_PERIOD 16
#define DESKEW_FIRST_WAIT 64
#define DESKEW_WINDOW 32
#define DESKEW_SPREAD 7
#define DELAY_DEPTH 8

/* Gearbox, in 16-bit halves: a flit is 33, a word 32 at x16 and 16 at x8 */
#define FLIT_HALVES 33
#define STREAM_HALVES 128

#define RETRY_CRC_MARK 0x5AC3u
#define CTL_MARKER 0xC35Au

enum { DS_IDLE, DS_FIRST, DS_WINDOW, DS_DONE, DS_FAILED };

typedef struct {
  uint32_t previous;
  uint32_t current;
  unsigned shift;
  unsigned id;
  unsigned count;
  unsigned misses;
  int aligned;
  int locked;
  unsigned aligned_shift;
  unsigned aligned_id;
  int past_sod;
  int marker_valid;
  int marker_suspects;
  int64_t marker_cycle;
  unsigned marker_seq;
} rx_lane_t;

typedef struct {
  uint16_t halves[STREAM_HALVES];
  unsigned count;
} stream_t;

static struct {
  int lanes;
  uint32_t disabled;

  /* Training */
  int state;
  int64_t cycle;
  int64_t entered;
  int sent_in_state;
  int heard;
  int far_state;
  int far_report_valid;
  uint32_t far_report;
  int far_fresh;
  int attempts;
  int timeout_state;
  int width;
  int last_width;
  uint32_t own_report;
  uint32_t last_own_report;
  uint32_t last_far_report;
  int deskew_started;
  int sod_pending;
  int up;
  int far_sod;
  int64_t sod_wait_start;

  /* Lane maps */
  int tx_select[HEND_MAX_LANES];
  int tx_lane_of[16];
  int rx_map[16];
  int rx_of_tx[HEND_MAX_LANES];

  /* Receive lanes */
  rx_lane_t rx[HEND_MAX_LANES];
  uint32_t aligned_word[HEND_MAX_LANES];
  uint32_t delay_line[16][DELAY_DEPTH];
  unsigned delay[16];

  /* Deskew */
  int deskew_state;
  int64_t deskew_start;
  int64_t window_start;
  unsigned first_seq;
  int64_t arrival[16];

  /* Data mode */
  int rx_data;
  uint32_t rx_lfsr[16];
  stream_t rx_stream;
  uint32_t tx_lfsr[16];
  stream_t tx_stream;
  unsigned deskew_count;

  /* 256-byte flits: the enabled bit last sent and the far end's bits in HELLO and LOCK, the mode, and the
     beat counts from the start of data */
  int own_flit256_en;
  int own_flit256_cap;
  int far_flit256_cap;
  int far_flit256_en;
  int far_mode_heard;
  int flit256;
  unsigned tx_take;
  unsigned tx_take_half;
  uint32_t tx_beat[BEAT_WORDS];
  unsigned rx_beat_index;
  unsigned rx_half;
  uint32_t rx_beat[BEAT_WORDS];
  int64_t tx_beats;
  int64_t rx_beats;
  int64_t mode_choices;

  /* Sideband transmitter */
  uint64_t sb_frame;
  int sb_bit;
  int sb_bit_cycle;
  int64_t sb_frame_start;
  int sb_busy;
  int sb_stale;
  int fresh_last;
  int fresh_fall_owed;

  /* Stale frames: old-state frames sent on purpose after a far restart, and the check that the far end
     ignores every old-state frame */
  int stale_left;
  uint32_t stale_message;
  int stale_used;
  int stale_watch;
  int64_t genuine_start;
  int64_t lock_frame_start;
  int64_t stale_frames_sent;

  /* Sideband receiver */
  int sb_sync[2];
  int sb_high_run;
  int sb_receiving;
  int sb_count;
  uint64_t sb_bits;
  uint8_t sb_trace[SB_READ_CYCLES + 1];
  int sb_dropped_pending;
  int sb_prev_raw;
  int64_t sb_prev_cycle;
  int64_t sb_start_cycle;

  /* Counters */
  int64_t trainings;
  int64_t retrains;
  int64_t restarts;
  int64_t failed_attempts;
  int64_t train_restarts;
  int64_t alignment_losses;
  int64_t repairs;
  int64_t degrades;
  int64_t frames_sent;
  int64_t frames_received;
  int64_t frames_dropped;
  int64_t violations;
  int64_t rx_flits;
  int64_t tx_flits;
  int64_t tx_filler;
  int64_t deskew_failures;
  int64_t train_failures;
  int64_t training_bit_errors;
  int64_t far_fresh_rises;
  int64_t last_up_cycle;
  unsigned max_delay;
} phy;

static hflit_t idle_flit;
static flit256_t idle_flit256;

/* Keystream tables: the scrambler is linear, so 32 steps are a sum over the bytes of the state */
static uint32_t key_table[3][256];
static uint32_t next_table[3][256];

static const char *const state_names[] = {"RESET",  "HELLO",    "LOCK",   "REPORT", "MAP",
                                          "DESKEW", "DESKEWED", "ACTIVE", "FAILED"};

static const int prerequisite[] = {HT_RESET, HT_RESET, HT_RESET,    HT_LOCK, HT_REPORT,
                                   HT_REPORT, HT_DESKEW, HT_DESKEWED, HT_RESET};

static void violation(const char *rule, const char *format, ...) __attribute__((format(printf, 2, 3)));

static void violation(const char *rule, const char *format, ...) {
  char text[256];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  /* Print the first few only, because a broken pattern repeats every cycle */
  if (++phy.violations <= 20) model_error("hphy: %s (Lane PHY and training, %s)", text, rule);
}

/* Scrambler */
static uint32_t scramble_seed(int lane) { return (SCRAMBLE_SEED ^ ((uint32_t)lane * SCRAMBLE_STEP)) & SCRAMBLE_MASK; }

static uint32_t keystream_slow(uint32_t *state) {
  uint32_t word = 0;
  for (int step = 0; step < 32; step++) {
    uint32_t out = (*state >> 22) & 1;
    word |= out << step;
    *state = (*state << 1) & SCRAMBLE_MASK;
    if (out) *state ^= SCRAMBLE_TAPS;
  }
  return word;
}

static uint32_t keystream(uint32_t *state) {
  uint32_t s = *state;
  uint32_t word = key_table[0][s & 0xff] ^ key_table[1][(s >> 8) & 0xff] ^ key_table[2][(s >> 16) & 0x7f];
  *state = next_table[0][s & 0xff] ^ next_table[1][(s >> 8) & 0xff] ^ next_table[2][(s >> 16) & 0x7f];
  return word;
}

static void build_key_tables(void) {
  for (int part = 0; part < 3; part++) {
    for (uint32_t value = 0; value < 256; value++) {
      uint32_t state = (value << (8 * part)) & SCRAMBLE_MASK;
      key_table[part][value] = keystream_slow(&state);
      next_table[part][value] = state;
    }
  }
}

/* Check the scrambler against the keystream check values */
static void check_keystream(void) {
  static const int lanes[3] = {0, 1, 15};
  static const uint32_t expected[3][2] = {{0x9894BD6Cu, 0xCED8C653u}, {0xDA203DECu, 0xBCBEB14Bu},
                                          {0xDA4AE584u, 0x60779F16u}};
  for (int i = 0; i < 3; i++) {
    uint32_t slow = scramble_seed(lanes[i]);
    uint32_t fast = slow;
    uint32_t first = keystream_slow(&slow);
    uint32_t second = keystream_slow(&slow);
    uint32_t first_fast = keystream(&fast);
    uint32_t second_fast = keystream(&fast);
    if (first != expected[i][0] || second != expected[i][1] || first_fast != first || second_fast != second) {
      model_error("hphy: keystream of lane %d is %08x %08x (table %08x %08x), expected %08x %08x", lanes[i], first,
                  second, first_fast, second_fast, expected[i][0], expected[i][1]);
    }
  }
}

/* Training words */
static uint32_t lock_word(unsigned lane) {
  return (LOCK_MARK << 16) | (LOCK_TAG << 10) | ((~lane & 31u) << 5) | (lane & 31u);
}

static uint32_t marker_word(unsigned seq, unsigned lane) {
  return (DESKEW_MARK << 16) | ((seq & 63u) << 10) | ((~lane & 31u) << 5) | (lane & 31u);
}

static int is_lock(uint32_t word) {
  return (word >> 16) == LOCK_MARK && ((word >> 10) & 63u) == LOCK_TAG && ((~word >> 5) & 31u) == (word & 31u);
}

static int is_marker(uint32_t word) { return (word >> 16) == DESKEW_MARK && ((~word >> 5) & 31u) == (word & 31u); }

static int bits_apart(uint32_t a, uint32_t b) { return __builtin_popcount(a ^ b); }

/* CRC-8 of the sideband message, bit 0 first */
static unsigned sideband_crc(uint32_t message) {
  unsigned crc = SB_CRC_INIT;
  for (int bit = 0; bit < 24; bit++) {
    unsigned feedback = ((crc >> 7) & 1u) ^ ((message >> bit) & 1u);
    crc = (crc << 1) & 0xffu;
    if (feedback) crc ^= SB_CRC_POLY;
  }
  return crc;
}

/* Flit CRC over the payload, bit 511 first */
static unsigned payload_crc(const hflit_t *flit) {
  unsigned crc = 0xFFFFu;
  for (int bit = 511; bit >= 0; bit--) {
    unsigned feedback = ((crc >> 15) & 1u) ^ ((flit->w[bit / 32] >> (bit % 32)) & 1u);
    crc = (crc << 1) & 0xffffu;
    if (feedback) crc ^= 0x8BB7u;
  }
  return crc;
}

static int used_lanes(void) { return phy.width; }

static int count_bits(uint32_t mask) { return __builtin_popcount(mask); }

/* The host end can use 256-byte flits once the testbench names the mode, with either enable, and when its wrap
   value in flits allows it. A test that never names the mode sends the frames of the 528-bit mode. */
static int flit256_capable(void) {
  int64_t capable = model_setting("flit256_cap", model_setting("flit256", -1) >= 0);
  return capable != 0 && hlink_flit256_capable();
}

/* Sideband message of this end */
static uint32_t sideband_message(void) {
  uint32_t message = (uint32_t)phy.state & 15u;
  message |= (uint32_t)(hlink_fresh() ? 1 : 0) << 4;
  if (phy.state >= HT_MAP && phy.state <= HT_ACTIVE) message |= (uint32_t)(phy.width == 8) << 5;
  if (phy.state >= HT_REPORT && phy.state <= HT_ACTIVE) message |= (phy.own_report & 0x3ffffu) << 6;
  if (phy.state == HT_HELLO || phy.state == HT_LOCK) {
    int capable = flit256_capable();
    message |= (uint32_t)capable << SB_CAPABLE_BIT;
    message |= (uint32_t)(capable && model_setting("flit256", 0) != 0) << SB_ENABLED_BIT;
  }
  return message | (sideband_crc(message) << 24);
}

/* Frames with the fresh flag at 0 after a reset of this end and after a fall of the flag */
#define FRESH_RESET_OWED 4
#define FRESH_FALL_OWED 3

/* Put the fresh flag of a frame into its message */
static uint32_t with_fresh(uint32_t message, int fresh) {
  message = (message & 0xffffefu) | ((uint32_t)fresh << 4);
  return message | (sideband_crc(message) << 24);
}

/* One sideband bit error costs the far receiver at most two frames, so enough frames carry the flag at 0
   that the far end still takes one of them. A fallen flag goes out as 0 in three frames, counting a frame
   that starts in the cycle of the fall, before it goes out as 1 again, so a link layer reset soon after
   INIT.Param still shows the far end a rise. A reset of the whole end owes four such frames. */
static int frame_fresh(void) {
  int fresh = hlink_fresh() && !phy.fresh_fall_owed;
  if (hlink_fresh() && phy.fresh_fall_owed) {
    model_note("hphy: fresh flag held at 0 in the frame at cycle %lld after a %s", (long long)phy.cycle,
               phy.frames_sent < FRESH_RESET_OWED ? "reset" : "fall");
  }
  if (!fresh && phy.fresh_fall_owed) phy.fresh_fall_owed--;
  return fresh;
}

/* Frame bits in send order: two start bits, four bytes each with a mark and a separator, stop, idle bits */
static uint64_t sideband_frame(uint32_t message) {
  uint64_t frame = 0;
  for (int byte = 0; byte < 4; byte++) {
    int first = SB_FIRST_BYTE + SB_BYTE_BITS * byte;
    for (int bit = 0; bit < 8; bit++) frame |= (uint64_t)((message >> (8 * byte + bit)) & 1u) << (first + bit);
    frame |= 1ull << (first + SB_MARK_BIT);
  }
  for (int bit = SB_STOP_BIT; bit < SB_FRAME_BITS; bit++) frame |= 1ull << bit;
  return frame;
}

/* Message of a received frame, or -1 when the second start bit, a mark, a separator, the stop bit or the CRC
   is wrong */
static int64_t sideband_unframe(uint64_t bits) {
  uint32_t message = 0;
  if (((bits >> 1) & 1u) || !((bits >> SB_STOP_BIT) & 1u)) return -1;
  for (int byte = 0; byte < 4; byte++) {
    int first = SB_FIRST_BYTE + SB_BYTE_BITS * byte;
    if (!((bits >> (first + SB_MARK_BIT)) & 1u) || ((bits >> (first + SB_SEPARATOR_BIT)) & 1u)) return -1;
    message |= (uint32_t)((bits >> first) & 0xffu) << (8 * byte);
  }
  if ((message >> 24) != sideband_crc(message & 0xffffffu)) return -1;
  return message;
}

static void enter_state(int state) {
  if (phy.state == HT_ACTIVE && state != HT_ACTIVE) hlink_tx_stop();
  if (state != phy.state) {
    model_note("hphy: training %s -> %s at cycle %lld", state_names[phy.state], state_names[state],
               (long long)phy.cycle);
  }
  phy.state = state;
  phy.entered = phy.cycle;
  phy.sent_in_state = 0;
}

static void go_down(void) {
  if (phy.up) {
    phy.up = 0;
    hlink_phy_down();
  }
}

static void leave_data(void) {
  phy.rx_data = 0;
  phy.rx_stream.count = 0;
  phy.rx_beat_index = 0;
  phy.rx_half = 0;
  for (int p = 0; p < phy.lanes; p++) phy.rx[p].past_sod = 0;
}

/* Start training again from HELLO */
static void restart(const char *why) {
  model_note("hphy: restart from HELLO at cycle %lld: %s", (long long)phy.cycle, why);
  go_down();
  leave_data();
  enter_state(HT_HELLO);
  phy.heard = 0;
  phy.far_state = HT_RESET;
  phy.far_report_valid = 0;
  phy.deskew_started = 0;
  phy.deskew_state = DS_IDLE;
  phy.sod_pending = 0;
  phy.far_sod = 0;
  phy.far_mode_heard = 0;
  for (int p = 0; p < phy.lanes; p++) {
    phy.rx[p].count = 0;
    phy.rx[p].misses = 0;
    phy.rx[p].aligned = 0;
    phy.rx[p].marker_valid = 0;
    phy.rx[p].marker_suspects = 0;
  }
}

/* A time limit expired: note the state, and count the restart when training goes back to HELLO */
static void expire(int back_to_hello) {
  phy.timeout_state = phy.state;
  if (back_to_hello) phy.train_restarts++;
}

static void enter_failed(const char *why) {
  restart(why);
  enter_state(HT_FAILED);
  phy.attempts = 0;
  phy.train_failures++;
}

static void fail_attempt(const char *why, int expired) {
  phy.failed_attempts++;
  phy.attempts++;
  model_note("hphy: training attempt %d failed in %s at cycle %lld: %s", phy.attempts, state_names[phy.state],
             (long long)phy.cycle, why);
  if (expired) expire(phy.attempts < MAX_ATTEMPTS);
  if (phy.attempts >= MAX_ATTEMPTS) {
    enter_failed(why);
    if (!model_setting("hend_train_fail_ok", 0)) model_error("hphy: training failed after %d attempts", MAX_ATTEMPTS);
    return;
  }
  restart(why);
}

/* Lane maps: logical lanes go to the good transmit lanes in ascending order until the width is filled */
static void lane_order(uint32_t report, int *order) {
  int n = 0;
  for (int t = 0; t < phy.lanes && n < phy.width; t++) {
    if ((report >> t) & 1u) order[n++] = t;
  }
  for (; n < 16; n++) order[n] = -1;
}

static void build_maps(void) {
  int order[16];
  for (int p = 0; p < HEND_MAX_LANES; p++) phy.tx_select[p] = UNUSED_LANE;
  lane_order(phy.far_report, order);
  for (int n = 0; n < 16; n++) {
    phy.tx_lane_of[n] = order[n];
    if (order[n] >= 0) phy.tx_select[order[n]] = n;
  }
  lane_order(phy.own_report, order);
  for (int n = 0; n < 16; n++) phy.rx_map[n] = order[n] >= 0 ? phy.rx_of_tx[order[n]] : -1;
}

/* Compare a report with the transmit lanes that the testbench left alive */
static void check_report(const char *whose, uint32_t report, const char *dead_setting) {
  uint32_t alive;
  int64_t cut_end = model_setting("lanes_cut_end", -1);
  if (!model_setting("lane_reports_known", 0) && !model_setting("hend_check_reports", 0)) return;

  /* A judgment within the lane cut, or the far end's up to two frames after it, sees no lanes */
  if (cut_end >= 0 && phy.cycle >= model_setting("lanes_cut_start", 0)
      && phy.cycle < cut_end + 2 * FRAME_CYCLES + LOCK_CYCLES) {
    model_note("hphy: %s report %05x at cycle %lld not checked, the lanes were cut", whose, report,
               (long long)phy.cycle);
    return;
  }
  alive = ~(uint32_t)model_setting(dead_setting, 0) & ((1u << phy.lanes) - 1);
  if (report != alive) {
    violation("Lane judgment and lane maps", "%s report %05x at cycle %lld, but the live transmit lanes are %05x",
              whose, report, (long long)phy.cycle, alive);
  }
}

/* Judge the receive lanes at the end of LOCK */
static void judge_lanes(void) {
  phy.own_report = 0;
  for (int t = 0; t < HEND_MAX_LANES; t++) phy.rx_of_tx[t] = -1;
  for (int p = 0; p < phy.lanes; p++) {
    rx_lane_t *lane = &phy.rx[p];
    unsigned id = lane->aligned_id;
    if (!lane->aligned || !lane->locked || ((phy.disabled >> p) & 1u)) continue;
    if (id >= (unsigned)phy.lanes) {
      violation("Training words", "receive lane %d carries lock words with lane number %u, but the far end has %d "
                "lanes", p, id, phy.lanes);
      continue;
    }
    if (phy.rx_of_tx[id] >= 0) {
      model_note("hphy: receive lanes %d and %d both carry transmit lane %u, lane %d is used", phy.rx_of_tx[id], p, id,
                 phy.rx_of_tx[id]);
      continue;
    }
    phy.rx_of_tx[id] = p;
    phy.own_report |= 1u << id;
  }
  model_note("hphy: receive lanes judged at cycle %lld, report %05x (%d lanes)", (long long)phy.cycle,
             phy.own_report, count_bits(phy.own_report));
  check_report("own", phy.own_report, "lanes_dead_to_far");
}

/* Width from both reports, or failure */
static void decide_width(void) {
  int own = count_bits(phy.own_report);
  int far = count_bits(phy.far_report);
  check_report("far end's", phy.far_report, "lanes_dead_to_dev");
  if (own < MIN_LANES || far < MIN_LANES) {
    model_note("hphy: reports of %d and %d lanes, training fails", own, far);
    enter_failed("fewer than 8 good lanes");
    if (!model_setting("hend_train_fail_ok", 0)) {
      model_error("hphy: training failed with %d good receive lanes and %d reported by the far end", own, far);
    }
    return;
  }
  phy.width = (own < 16 || far < 16) ? 8 : 16;
  enter_state(HT_MAP);
  build_maps();
}

/* The far end restarted while this end sent states whose prerequisite is REPORT or later. Those frames are
   stale to the far end, so it may leave HELLO on them but must not leave LOCK before the first LOCK frame that
   this end sends after its own restart. A LOCK or REPORT frame sent here within three frame times may have
   reached the far end after its restart and let it on, so the check waits for a clearer case. Optionally
   repeat the old state for a few frames to stretch the wait. */
static void watch_stale(void) {
  int frames = (int)model_setting("hend_stale_frames", 0);
  if (prerequisite[phy.state] < HT_REPORT || phy.cycle - phy.lock_frame_start <= 3 * FRAME_CYCLES) return;
  phy.stale_watch = 1;
  phy.genuine_start = -1;
  if (frames > 0 && !phy.stale_used) {
    phy.stale_used = 1;
    phy.stale_left = frames;
    phy.stale_message = sideband_message();
    model_note("hphy: %d %s frames follow the restart at cycle %lld", frames, state_names[phy.state],
               (long long)phy.cycle);
  }
}

/* The far end's LOCK needs a LOCK frame sent here after the restart, which reaches its receiver a wire delay
   after its stop bit. The far frame's start is seen here a wire delay late. */
static void check_stale_taken(int far) {
  int64_t wire = model_setting("wire_cycles", 40) + 3;
  int64_t earliest;
  if (!phy.stale_watch || far < HT_REPORT) return;
  phy.stale_watch = 0;
  earliest = phy.genuine_start + SB_STOP_BIT * SB_BIT_CYCLES + SB_BIT_CYCLES / 2 + 2 * wire - 2 * SB_BIT_CYCLES;
  if (phy.genuine_start < 0 || phy.sb_start_cycle < earliest) {
    violation("Training, Sequence", "far end left LOCK in a frame that started at cycle %lld, before it could have "
              "received a LOCK frame sent here after the restart (first one started at cycle %lld), so it took a "
              "stale frame", (long long)(phy.sb_start_cycle - wire), (long long)phy.genuine_start);
  } else {
    model_note("hphy: far end ignored the stale frames and left LOCK after this end's LOCK frames");
  }
}

/* Sideband frame from the far end */
static void far_frame(uint32_t message) {
  int raw = (int)(message & 15u);
  int far = raw == HT_FAILED ? HT_RESET : raw;
  int fresh = (int)((message >> 4) & 1u);
  int x8 = (int)((message >> 5) & 1u);
  uint32_t report = (message >> 6) & 0x3ffffu;

  phy.frames_received++;
  if (raw > HT_FAILED) {
    violation("Sideband", "frame with state %d, which the state table does not have", raw);
    return;
  }

  /* Mode bits of HELLO and LOCK. The 528-bit mode left bits 23:6 of these frames undefined, so they are checked
     only where this end can use the mode. */
  if (raw == HT_HELLO || raw == HT_LOCK) {
    phy.far_flit256_cap = (int)((message >> SB_CAPABLE_BIT) & 1u);
    phy.far_flit256_en = (int)((message >> SB_ENABLED_BIT) & 1u);
    if (flit256_capable() && ((message >> 8) & 0xffffu)) {
      violation("256-byte flits, Mode selection", "%s frame with reserved bits 23:8 set (%06x)", state_names[raw],
                message & 0xffffffu);
    } else if (flit256_capable() && phy.far_flit256_en && !phy.far_flit256_cap) {
      violation("256-byte flits, Mode selection", "%s frame enables the mode without the capable bit",
                state_names[raw]);
    }
  }

  /* Consecutive frames show every state that the far end passed, unless a frame was lost. A frame whose start
     bit a wire error hid leaves no trace but the gap. */
  if (phy.cycle - phy.sb_prev_cycle > SB_FRAME_BITS * SB_BIT_CYCLES + SB_BIT_CYCLES) phy.sb_dropped_pending = 1;
  if (phy.sb_prev_raw >= 0 && !phy.sb_dropped_pending && raw != phy.sb_prev_raw && raw != phy.sb_prev_raw + 1
      && raw != HT_RESET && raw != HT_HELLO && raw != HT_FAILED) {
    violation("Training, Sequence", "far end frames went from %s to %s, skipping a state",
              state_names[phy.sb_prev_raw], state_names[raw]);
  }
  phy.sb_dropped_pending = 0;
  phy.sb_prev_raw = raw;
  phy.sb_prev_cycle = phy.cycle;

  /* Fresh flag rising */
  if (fresh && !phy.far_fresh) {
    phy.far_fresh_rises++;
    model_note("hphy: far end link layer fresh at cycle %lld", (long long)phy.cycle);
    hlink_far_fresh();
  }
  phy.far_fresh = fresh;

  check_stale_taken(far);

  if (phy.state == HT_RESET || phy.state == HT_FAILED) return;

  /* HELLO ends on any valid frame, whatever state it shows */
  if (phy.state == HT_HELLO) phy.heard = 1;
  if (raw == HT_HELLO || raw == HT_LOCK) phy.far_mode_heard = 1;

  /* A state sent before the far end heard of a restart here */
  if (prerequisite[raw] > phy.state) return;

  /* The far end restarted */
  if (far < prerequisite[phy.state]) {
    watch_stale();
    phy.restarts++;
    if (phy.state == HT_ACTIVE) phy.retrains++;
    restart("the far end restarted");
    phy.far_state = far;
    phy.heard = 1;
    phy.far_mode_heard = raw == HT_HELLO || raw == HT_LOCK;
    return;
  }

  phy.far_state = far;
  if (far >= HT_REPORT) {
    phy.far_report = report;
    phy.far_report_valid = 1;
  }
  if (far >= HT_MAP && phy.state >= HT_MAP && x8 != (phy.width == 8)) {
    violation("Training, Sequence", "far end chose x%d and this end x%d from the same two reports (%05x, %05x)",
              x8 ? 8 : 16, phy.width, phy.own_report, phy.far_report);
    fail_attempt("the far end's width differs", 0);
  }
}

/* Sideband transmitter: frames back to back, each with the state at its start */
static int sideband_tx(void) {
  int level;
  int fresh;

  /* Note every fall of the fresh flag */
  if (phy.fresh_last && !hlink_fresh() && phy.fresh_fall_owed < FRESH_FALL_OWED) phy.fresh_fall_owed = FRESH_FALL_OWED;
  phy.fresh_last = hlink_fresh();

  if (phy.state == HT_RESET) return 1;
  if (!phy.sb_busy) {
    fresh = frame_fresh();
    phy.sb_stale = phy.stale_left > 0;
    if (phy.sb_stale) {
      phy.stale_left--;
      phy.stale_frames_sent++;
      phy.sb_frame = sideband_frame(with_fresh(phy.stale_message, fresh));
    } else {
      uint32_t message = sideband_message();
      phy.sb_frame = sideband_frame(with_fresh(message, fresh));
      if (phy.state == HT_HELLO || phy.state == HT_LOCK) {
        phy.own_flit256_cap = (int)((message >> SB_CAPABLE_BIT) & 1u);
        phy.own_flit256_en = (int)((message >> SB_ENABLED_BIT) & 1u);
      }
      if (phy.state == HT_LOCK || phy.state == HT_REPORT) phy.lock_frame_start = phy.cycle;
      if (phy.stale_watch && phy.genuine_start < 0 && phy.state >= HT_LOCK && phy.state <= HT_ACTIVE) {
        phy.genuine_start = phy.cycle;
      }
    }
    phy.sb_frame_start = phy.cycle;
    phy.sb_bit = 0;
    phy.sb_bit_cycle = 0;
    phy.sb_busy = 1;
  }
  level = (int)((phy.sb_frame >> phy.sb_bit) & 1u);
  if (++phy.sb_bit_cycle == SB_BIT_CYCLES) {
    phy.sb_bit_cycle = 0;
    if (++phy.sb_bit == SB_FRAME_BITS) {
      phy.sb_busy = 0;
      phy.frames_sent++;
      /* A frame that started in the entry cycle still carries the old state */
      if (phy.sb_frame_start > phy.entered && !phy.sb_stale) phy.sent_in_state = 1;
    }
  }
  return level;
}

/* The line must hold its value from 2 cycles before to 2 cycles after every sample of a frame */
static int sideband_steady(void) {
  for (int sample = SB_BIT_CYCLES / 2; sample <= SB_READ_CYCLES - SB_STEADY_CYCLES; sample += SB_BIT_CYCLES) {
    for (int t = sample - SB_STEADY_CYCLES; t <= sample + SB_STEADY_CYCLES; t++) {
      if (phy.sb_trace[t] != phy.sb_trace[sample]) return 0;
    }
  }
  return 1;
}

/* Sideband receiver: armed after 136 high cycles, it takes the first low cycle as the start, checks it 4 cycles
   later and samples bit n at 4 + 8n cycles. It stops reading 2 cycles after the stop bit sample, and the high
   count restarts from 0 then or after a failed start check. */
static void sideband_rx(int wire) {
  int line = phy.sb_sync[1];
  phy.sb_sync[1] = phy.sb_sync[0];
  phy.sb_sync[0] = wire;

  if (!phy.sb_receiving) {
    if (line) {
      phy.sb_high_run++;
    } else {
      if (phy.sb_high_run >= SB_ARM_CYCLES) {
        phy.sb_receiving = 1;
        phy.sb_start_cycle = phy.cycle;
        phy.sb_count = 0;
        phy.sb_bits = 0;
        phy.sb_trace[0] = 0;
      }
      phy.sb_high_run = 0;
    }
    return;
  }

  phy.sb_count++;
  phy.sb_trace[phy.sb_count] = (uint8_t)line;
  if (phy.sb_count == SB_BIT_CYCLES / 2) {
    if (line) phy.sb_receiving = 0;
  } else if ((phy.sb_count - SB_BIT_CYCLES / 2) % SB_BIT_CYCLES == 0) {
    phy.sb_bits |= (uint64_t)line << ((phy.sb_count - SB_BIT_CYCLES / 2) / SB_BIT_CYCLES);
  } else if (phy.sb_count == SB_READ_CYCLES) {
    int64_t message = sideband_steady() ? sideband_unframe(phy.sb_bits) : -1;
    phy.sb_receiving = 0;
    if (message >= 0) {
      far_frame((uint32_t)message);
    } else {
      phy.frames_dropped++;
      phy.sb_dropped_pending = 1;
      model_note("hphy: sideband frame dropped at cycle %lld (bits %011llx%s)", (long long)phy.cycle,
                 (unsigned long long)phy.sb_bits, sideband_steady() ? "" : ", unsteady");
    }
  }
}

/* Word alignment: the word that ends in the current input word, shifted by 1 to 32 bits */
static uint32_t window_word(const rx_lane_t *lane, unsigned shift) {
  uint64_t pair = ((uint64_t)lane->current << 32) | lane->previous;
  return (uint32_t)(pair >> shift);
}

static void align_lane(rx_lane_t *lane) {
  uint32_t word = window_word(lane, lane->shift);

  /* Aligned: only the own offset counts, and 16 misses in a row end the alignment */
  if (lane->aligned) {
    if (word == lock_word(lane->id)) {
      lane->misses = 0;
    } else if (++lane->misses == ALIGN_MISSES) {
      lane->aligned = 0;
      lane->count = 0;
      lane->misses = 0;
      phy.alignment_losses++;
    }
    return;
  }

  /* Search: four lock words in a row at one offset with one lane number */
  if (lane->count && is_lock(word) && (word & 31u) == lane->id) {
    lane->count++;
  } else {
    lane->count = 0;
    for (unsigned shift = 1; shift <= 32; shift++) {
      word = window_word(lane, shift);
      if (is_lock(word)) {
        lane->shift = shift;
        lane->id = word & 31u;
        lane->count = 1;
        break;
      }
    }
  }
  if (lane->count >= ALIGN_WORDS) {
    lane->aligned = 1;
    lane->misses = 0;
    lane->aligned_shift = lane->shift;
    lane->aligned_id = lane->id;
  }
}

/* Markers come every 16 cycles and count up by one. A wire error upsets at most two comparisons with the
   marker before, so only three in a row count. */
static void check_marker_sequence(int p, uint32_t word) {
  rx_lane_t *lane = &phy.rx[p];
  unsigned seq = (word >> 10) & 63u;
  if (lane->marker_valid) {
    int64_t apart = phy.cycle - lane->marker_cycle;
    if (apart % DESKEW_PERIOD != 0) {
      violation("Training words", "receive lane %d shows deskew markers %lld cycles apart", p, (long long)apart);
    } else if (((lane->marker_seq + (unsigned)(apart / DESKEW_PERIOD)) & 63u) != seq) {
      phy.training_bit_errors++;
      if (++lane->marker_suspects == 3) {
        violation("Training words", "receive lane %d shows deskew marker %u %lld cycles after marker %u", p, seq,
                  (long long)apart, lane->marker_seq);
      }
    } else {
      lane->marker_suspects = 0;
    }
  }
  lane->marker_valid = 1;
  lane->marker_cycle = phy.cycle;
  lane->marker_seq = seq;
}

/* A training word on a good receive lane must be one of the patterns of the far end */
static void check_training_word(int p, uint32_t word) {
  rx_lane_t *lane = &phy.rx[p];
  unsigned id = lane->aligned_id;
  int logical = -1;
  if (lane->past_sod) return;

  /* The far end sends data on every used lane after its start of data, whether or not this end saw it */
  if (bits_apart(word, SOD_WORD) <= 1) {
    for (int q = 0; q < phy.lanes; q++) {
      phy.rx[q].past_sod = 1;
      phy.rx[q].marker_valid = 0;
      phy.rx[q].marker_suspects = 0;
    }
    return;
  }
  for (int n = 0; n < used_lanes(); n++) {
    if (phy.rx_map[n] == p) logical = n;
  }
  if (word == IDLE_WORD) {
    lane->marker_valid = 0;
    lane->marker_suspects = 0;
  }
  if (word == IDLE_WORD || word == lock_word(id)) return;
  if (is_lock(word) && bits_apart(word, lock_word(id)) > 1) {
    violation("Training words", "receive lane %d shows lock words with lane number %u after aligning to %u", p,
              word & 31u, id);
    return;
  }
  if (is_marker(word) && (phy.state < HT_MAP || (logical >= 0 && (word & 31u) == (unsigned)logical))) {
    check_marker_sequence(p, word);
    return;
  }
  if (is_marker(word)) {
    violation("Training words", "receive lane %d (transmit lane %u) shows a deskew marker for logical lane %u, the "
              "lane maps give %d", p, id, word & 31u, logical);
    return;
  }

  /* One flipped bit is a wire error, not the far end's fault */
  if (bits_apart(word, IDLE_WORD) <= 1 || bits_apart(word, lock_word(id)) <= 1 || bits_apart(word, SOD_WORD) <= 1
      || ((word >> 16) ^ DESKEW_MARK) == 0 || __builtin_popcount((word >> 16) ^ DESKEW_MARK) == 1) {
    phy.training_bit_errors++;
    return;
  }
  violation("Training words", "receive lane %d (transmit lane %u) shows %08x, which is no training word", p, id,
            word);
}

/* Deskew on the logical lanes */
static void deskew_step(const uint32_t *words) {
  int width = used_lanes();
  if (phy.deskew_state == DS_FIRST) {
    for (int n = 0; n < width; n++) {
      if (is_marker(words[n])) {
        phy.first_seq = (words[n] >> 10) & 63u;
        phy.window_start = phy.cycle;
        phy.deskew_state = DS_WINDOW;
        for (int k = 0; k < 16; k++) phy.arrival[k] = -1;
        break;
      }
    }
    if (phy.deskew_state == DS_FIRST && phy.cycle - phy.deskew_start >= DESKEW_FIRST_WAIT) {
      phy.deskew_state = DS_FAILED;
      model_note("hphy: no deskew marker within %d cycles", DESKEW_FIRST_WAIT);
    }
    return;
  }
  if (phy.deskew_state != DS_WINDOW) return;

  {
    int arrived = 0;
    int64_t earliest = INT64_MAX;
    int64_t latest = -1;
    for (int n = 0; n < width; n++) {
      uint32_t word = words[n];
      if (phy.arrival[n] < 0 && is_marker(word) && ((word >> 10) & 63u) == ((phy.first_seq + 1) & 63u)) {
        if ((word & 31u) != (unsigned)n) {
          violation("Receive path, Deskew", "logical lane %d got a deskew marker for logical lane %u", n, word & 31u);
          phy.deskew_state = DS_FAILED;
          return;
        }
        phy.arrival[n] = phy.cycle;
      }
      if (phy.arrival[n] >= 0) {
        arrived++;
        if (phy.arrival[n] < earliest) earliest = phy.arrival[n];
        if (phy.arrival[n] > latest) latest = phy.arrival[n];
      }
    }
    if (arrived < width) {
      if (phy.cycle - phy.window_start >= DESKEW_WINDOW) {
        phy.deskew_state = DS_FAILED;
        model_note("hphy: %d of %d lanes missed deskew marker %u", width - arrived, width, (phy.first_seq + 1) & 63u);
      }
      return;
    }
    if (latest - earliest > DESKEW_SPREAD) {
      phy.deskew_state = DS_FAILED;
      model_note("hphy: deskew markers spread over %lld cycles", (long long)(latest - earliest));
      return;
    }
    for (int n = 0; n < width; n++) {
      phy.delay[n] = (unsigned)(latest - phy.arrival[n]);
      if (phy.delay[n] > phy.max_delay) phy.max_delay = phy.delay[n];
    }
    phy.deskew_state = DS_DONE;
    model_note("hphy: deskewed at cycle %lld, spread %lld cycles", (long long)phy.cycle,
               (long long)(latest - earliest));
  }
}

/* Receive beats of 256-byte flits: one per cycle at x16, the low and high halves in two cycles at x8 */
static void receive_beats(const uint32_t *words) {
  int width = used_lanes();
  for (int n = 0; n < width; n++) phy.rx_beat[width * (int)phy.rx_half + n] = words[n] ^ keystream(&phy.rx_lfsr[n]);
  if (width == 8 && phy.rx_half == 0) {
    phy.rx_half = 1;
    return;
  }
  phy.rx_half = 0;
  phy.rx_beats++;
  hlink_rx_beat(phy.rx_beat, phy.rx_beat_index, phy.cycle);
  phy.rx_beat_index = (phy.rx_beat_index + 1) % BEATS_PER_FLIT256;
}

/* Receive flits whose every bit arrived in data words */
static void receive_data(const uint32_t *words) {
  int width = used_lanes();
  stream_t *stream = &phy.rx_stream;
  if (phy.flit256) {
    receive_beats(words);
    return;
  }
  for (int n = 0; n < width; n++) {
    uint32_t word = words[n] ^ keystream(&phy.rx_lfsr[n]);
    stream->halves[stream->count + 2 * n] = (uint16_t)word;
    stream->halves[stream->count + 2 * n + 1] = (uint16_t)(word >> 16);
  }
  stream->count += 2 * (unsigned)width;
  while (stream->count >= FLIT_HALVES) {
    hflit_t flit;
    for (int k = 0; k < 16; k++) {
      flit.w[k] = (uint32_t)stream->halves[2 * k] | ((uint32_t)stream->halves[2 * k + 1] << 16);
    }
    flit.w[16] = stream->halves[32];
    stream->count -= FLIT_HALVES;
    memmove(stream->halves, stream->halves + FLIT_HALVES, stream->count * sizeof stream->halves[0]);
    phy.rx_flits++;
    hlink_rx_flit(&flit, phy.cycle);
  }
}

static void receive(const uint32_t *rx_words, uint32_t rx_lock) {
  int width = used_lanes();
  int align = phy.state == HT_HELLO || phy.state == HT_LOCK;
  uint32_t words[16];

  /* Aligned word of every lane */
  for (int p = 0; p < phy.lanes; p++) {
    rx_lane_t *lane = &phy.rx[p];
    lane->locked = (int)((rx_lock >> p) & 1u);
    lane->previous = lane->current;
    lane->current = rx_words[p];
    if (align) align_lane(lane);
    phy.aligned_word[p] = window_word(lane, lane->aligned_shift);
  }
  if (align || phy.state < HT_REPORT || phy.state == HT_FAILED) return;

  /* Training words on the good lanes while the far end is not sending data */
  for (int p = 0; p < phy.lanes && !phy.rx_data; p++) {
    unsigned id = phy.rx[p].aligned_id;
    if (id < HEND_MAX_LANES && phy.rx_of_tx[id] == p) check_training_word(p, phy.aligned_word[p]);
  }
  if (phy.state < HT_DESKEW) return;

  /* Logical lanes through the delay line */
  for (int n = 0; n < width; n++) {
    unsigned slot = (unsigned)(phy.cycle & (DELAY_DEPTH - 1));
    phy.delay_line[n][slot] = phy.rx_map[n] >= 0 ? phy.aligned_word[phy.rx_map[n]] : 0;
    words[n] = phy.delay_line[n][(phy.cycle - phy.delay[n]) & (DELAY_DEPTH - 1)];
  }

  if (phy.deskew_state == DS_FIRST || phy.deskew_state == DS_WINDOW) {
    for (int n = 0; n < width; n++) words[n] = phy.delay_line[n][phy.cycle & (DELAY_DEPTH - 1)];
    deskew_step(words);
    return;
  }
  if (phy.deskew_state != DS_DONE) return;

  if (phy.rx_data == 1) {
    int sod = 0;
    phy.rx_data = 2;
    for (int n = 0; n < width; n++) sod += words[n] == SOD_WORD;
    if (sod == width) {
      violation("Transmit patterns", "start of data on every used lane for a second cycle");
    }
  }
  if (!phy.rx_data) {
    int sod = 0;
    for (int n = 0; n < width; n++) sod += words[n] == SOD_WORD;
    if (sod == width) {
      phy.rx_data = 1;
      phy.far_sod = 1;
      phy.rx_stream.count = 0;
      phy.rx_beat_index = 0;
      phy.rx_half = 0;
      for (int n = 0; n < width; n++) phy.rx_lfsr[n] = scramble_seed(n);
      for (int p = 0; p < phy.lanes; p++) phy.rx[p].past_sod = 1;
      model_note("hphy: start of data from the far end at cycle %lld", (long long)phy.cycle);
    } else if (sod) {
      int near = 0;
      for (int n = 0; n < width; n++) near += bits_apart(words[n], SOD_WORD) <= 1;
      if (near < width) {
        violation("Receive path, Start of data and data mode", "start of data on %d of %d deskewed lanes at once",
                  sod, width);
      }
    }
    return;
  }

  /* The far end stopped: every used lane shows a lock or idle word */
  {
    int training = 1;
    for (int n = 0; n < width && training; n++) {
      if (words[n] != IDLE_WORD && !is_lock(words[n])) training = 0;
    }
    if (training) {
      model_note("hphy: far end left data mode at cycle %lld, %u halves of a flit dropped", (long long)phy.cycle,
                 phy.rx_stream.count);
      go_down();
      leave_data();
      phy.far_sod = 0;
      phy.sod_wait_start = phy.cycle;
      return;
    }
  }
  receive_data(words);
}

/* Transmit beats of 256-byte flits, bypassing the gearbox: a beat per cycle at x16, or its low half on lanes
   0 to 7 and then its high half at x8. While the PHY is down the filler is Retry.Idle, beat by beat, once the
   link layer's flit in progress has gone out whole. */
static void transmit_beats(uint32_t *tx_words) {
  int width = used_lanes();
  unsigned index = phy.tx_take % BEATS_PER_FLIT256;
  unsigned half = width == 8 ? phy.tx_take_half : 0;
  if (half == 0) {
    if (phy.up || (index != 0 && hlink_tx_in_flit())) {
      hlink_tx_beat(phy.tx_beat, index);
      phy.tx_beats++;
    } else {
      memcpy(phy.tx_beat, &idle_flit256.w[BEAT_WORDS * index], sizeof phy.tx_beat);
      phy.tx_filler++;
    }
  }
  for (int n = 0; n < width; n++) {
    tx_words[phy.tx_lane_of[n]] = phy.tx_beat[width * (int)half + n] ^ keystream(&phy.tx_lfsr[n]);
  }
  if (width == 8 && half == 0) {
    phy.tx_take_half = 1;
    return;
  }
  phy.tx_take_half = 0;
  phy.tx_take++;
}

/* Transmit: training patterns, or the gearbox with the scrambler */
static void transmit(uint32_t *tx_words) {
  int width = used_lanes();
  int word_halves = 2 * width;
  stream_t *stream = &phy.tx_stream;

  for (int p = 0; p < phy.lanes; p++) tx_words[p] = IDLE_WORD;
  switch (phy.state) {
    case HT_HELLO:
    case HT_LOCK:
    case HT_REPORT:
    case HT_MAP:
      for (int p = 0; p < phy.lanes; p++) tx_words[p] = lock_word((unsigned)p);
      phy.deskew_count = 0;
      return;
    case HT_DESKEW:
    case HT_DESKEWED:
      for (int p = 0; p < phy.lanes; p++) {
        int logical = phy.tx_select[p];
        if (logical >= width) continue;
        tx_words[p] = phy.deskew_count % DESKEW_PERIOD == 0
                          ? marker_word(phy.deskew_count / DESKEW_PERIOD, (unsigned)logical)
                          : lock_word((unsigned)p);
      }
      phy.deskew_count++;
      return;
    case HT_ACTIVE:
      break;
    default:
      return;
  }

  if (phy.sod_pending) {
    phy.sod_pending = 0;
    for (int n = 0; n < width; n++) tx_words[phy.tx_lane_of[n]] = SOD_WORD;
    for (int n = 0; n < width; n++) phy.tx_lfsr[n] = scramble_seed(n);
    stream->count = 0;
    phy.tx_take = 0;
    phy.tx_take_half = 0;
    return;
  }
  if (phy.flit256) {
    transmit_beats(tx_words);
    return;
  }

  /* Take a flit when the residue is shorter than a word */
  if (stream->count < (unsigned)word_halves) {
    hflit_t flit;
    if (phy.up) {
      hlink_tx_flit(&flit);
      phy.tx_flits++;
    } else {
      flit = idle_flit;
      phy.tx_filler++;
    }
    for (int k = 0; k < 16; k++) {
      stream->halves[stream->count + 2 * k] = (uint16_t)flit.w[k];
      stream->halves[stream->count + 2 * k + 1] = (uint16_t)(flit.w[k] >> 16);
    }
    stream->halves[stream->count + 32] = (uint16_t)flit.w[16];
    stream->count += FLIT_HALVES;
  }
  for (int n = 0; n < width; n++) {
    uint32_t word = (uint32_t)stream->halves[2 * n] | ((uint32_t)stream->halves[2 * n + 1] << 16);
    tx_words[phy.tx_lane_of[n]] = word ^ keystream(&phy.tx_lfsr[n]);
  }
  stream->count -= (unsigned)word_halves;
  memmove(stream->halves, stream->halves + word_halves, stream->count * sizeof stream->halves[0]);
}

/* Training ends: count repair and degrade */
static void training_done(void) {
  int spare_in_use = 0;
  for (int n = 0; n < 16; n++) {
    if (phy.tx_lane_of[n] >= 16 || (phy.rx_map[n] >= 0 && phy.rx[phy.rx_map[n]].aligned_id >= 16)) spare_in_use = 1;
  }
  phy.trainings++;
  phy.attempts = 0;
  if (phy.width == 16 && spare_in_use
      && (phy.own_report != phy.last_own_report || phy.far_report != phy.last_far_report)) {
    phy.repairs++;
  }
  if (phy.width == 8 && phy.last_width == 16) phy.degrades++;
  phy.last_width = phy.width;
  phy.last_own_report = phy.own_report;
  phy.last_far_report = phy.far_report;
  phy.last_up_cycle = phy.cycle;
  model_note("hphy: link up at x%d at cycle %lld, receive report %05x, far report %05x", phy.width,
             (long long)phy.cycle, phy.own_report, phy.far_report);
}

/* Mode of the session, chosen only for a fresh link layer and kept through retrains, repairs and degrades */
static void choose_mode(void) {
  if (!hlink_fresh()) return;
  hlink_set_flit256(phy.own_flit256_en && phy.far_flit256_en);
  phy.flit256 = hlink_flit256();
  phy.mode_choices++;
  model_note("hphy: %s flits chosen at cycle %lld (own enabled bit %d, far end's %d)",
             phy.flit256 ? "256-byte" : "528-bit", (long long)phy.cycle, phy.own_flit256_en, phy.far_flit256_en);
}

/* Training state machine, after the frame and lane inputs of this cycle */
static void train(uint32_t rx_lock) {
  int64_t in_state = phy.cycle - phy.entered;
  switch (phy.state) {
    case HT_HELLO:
      if (phy.heard && phy.sent_in_state) {
        enter_state(HT_LOCK);
      } else if (in_state >= HELLO_LIMIT) {
        expire(1);
        restart("HELLO reached its time limit");
      }
      break;
    case HT_LOCK:
      /* With the mode enabled, LOCK waits for the far end's mode bits */
      if (phy.far_state >= HT_LOCK && in_state >= LOCK_CYCLES && phy.sent_in_state
          && (!phy.own_flit256_en || phy.far_mode_heard)) {
        judge_lanes();
        enter_state(HT_REPORT);
      } else if (in_state >= STATE_LIMIT) {
        fail_attempt("LOCK reached its time limit", 1);
      }
      break;
    case HT_REPORT:
      if (phy.far_report_valid && phy.sent_in_state) decide_width();
      else if (in_state >= STATE_LIMIT) fail_attempt("REPORT reached its time limit", 1);
      break;
    case HT_MAP:
      if (in_state >= MAP_CYCLES && phy.sent_in_state) enter_state(HT_DESKEW);
      break;
    case HT_DESKEW:
      if (!phy.deskew_started && phy.far_state >= HT_DESKEW) {
        phy.deskew_started = 1;
        phy.deskew_state = DS_FIRST;
        phy.deskew_start = phy.cycle;
        leave_data();
      }
      if (phy.deskew_state == DS_FAILED) {
        phy.deskew_failures++;
        fail_attempt("deskew failed", 0);
      } else if (phy.deskew_state == DS_DONE && phy.sent_in_state) {
        enter_state(HT_DESKEWED);
        choose_mode();
      } else if (in_state >= STATE_LIMIT) {
        fail_attempt("DESKEW reached its time limit", 1);
      }
      break;
    case HT_DESKEWED:
      if (phy.far_state >= HT_DESKEWED && phy.sent_in_state) {
        enter_state(HT_ACTIVE);
        phy.attempts = 0;
        phy.sod_pending = 1;
        phy.sod_wait_start = phy.cycle;
      } else if (in_state >= STATE_LIMIT) {
        fail_attempt("DESKEWED reached its time limit", 1);
      }
      break;
    case HT_ACTIVE:
      for (int n = 0; n < used_lanes(); n++) {
        int p = phy.rx_map[n];
        if (p >= 0 && !((rx_lock >> p) & 1u)) {
          phy.retrains++;
          restart("a mapped receive lane lost lock");
          return;
        }
      }
      if (!phy.up && phy.far_sod && !phy.sod_pending) {
        phy.up = 1;
        training_done();
        hlink_phy_up();
      } else if (!phy.far_sod && phy.cycle - phy.sod_wait_start >= SOD_LIMIT) {
        fail_attempt("no start of data from the far end within the time limit", 1);
      }
      break;
    case HT_FAILED:
      if (in_state >= FAILED_LIMIT) {
        expire(1);
        restart("FAILED reached its time limit");
      }
      break;
    default:
      break;
  }
}

void hphy_reset(void) {
  int lanes = phy.lanes;
  memset(&phy, 0, sizeof phy);
  phy.lanes = lanes;
  phy.disabled = (uint32_t)model_setting("hend_lane_disable", 0);
  phy.state = HT_RESET;
  phy.width = 16;
  phy.far_fresh = 1;
  phy.sb_prev_raw = -1;
  phy.sb_sync[0] = 1;
  phy.sb_sync[1] = 1;

  /* Send the fresh flag at 0 in the first four frames, so the far end sees a rise after every reset. A reset
     that cuts a frame leaves the far receiver unarmed for the first frame after it, and one bit error can
     cost two more. */
  phy.fresh_last = 1;
  phy.fresh_fall_owed = FRESH_RESET_OWED;

  /* After reset the previous training counts as x16 on every lane */
  phy.last_width = 16;
  phy.last_own_report = (1u << phy.lanes) - 1;
  phy.last_far_report = phy.last_own_report;
  for (int p = 0; p < HEND_MAX_LANES; p++) {
    phy.tx_select[p] = p < 16 ? p : UNUSED_LANE;
    phy.rx_of_tx[p] = -1;
    phy.rx[p].aligned_shift = 32;
  }
  for (int n = 0; n < 16; n++) {
    phy.tx_lane_of[n] = n;
    phy.rx_map[n] = -1;
  }
}

void hphy_start(void) {
  phy.lanes = 16 + (int)model_setting("spare_lanes", 2);
  if (phy.lanes > HEND_MAX_LANES) phy.lanes = HEND_MAX_LANES;
  build_key_tables();
  check_keystream();
  /* A lane sending lock words must align at one offset only */
  for (unsigned lane = 0; lane < HEND_MAX_LANES; lane++) {
    uint64_t pair = ((uint64_t)lock_word(lane) << 32) | lock_word(lane);
    for (unsigned shift = 1; shift < 32; shift++) {
      if (is_lock((uint32_t)(pair >> shift))) {
        model_error("hphy: lock word of lane %u rotated by %u passes", lane, shift);
      }
    }
  }
  if (sideband_crc(0x000012u) != 0xFCu) {
    model_error("hphy: sideband CRC of LOCK with the fresh flag is %02x, expected fc", sideband_crc(0x000012u));
  }

  /* Check that frames decode, and that no run of ones inside a frame reaches the arming count */
  for (uint32_t body = 0; body < (1u << 24); body += 0x10101u) {
    uint32_t message = body | (sideband_crc(body) << 24);
    uint64_t frame = sideband_frame(message);
    int run = 0;
    if (sideband_unframe(frame) != (int64_t)message) {
      model_error("hphy: sideband frame of %08x does not decode", message);
    }
    for (int bit = 0; bit <= SB_STOP_BIT; bit++) {
      run = ((frame >> bit) & 1u) ? run + 1 : 0;
      if (run * SB_BIT_CYCLES >= SB_ARM_CYCLES) model_error("hphy: sideband frame of %08x arms a receiver", message);
    }
  }

  /* Retry.Idle filler with the retry CRC mark */
  memset(&idle_flit, 0, sizeof idle_flit);
  idle_flit.w[0] = 1u | (1u << 4);
  idle_flit.w[3] = CTL_MARKER << 16;
  idle_flit.w[16] = payload_crc(&idle_flit) ^ RETRY_CRC_MARK;
  flit256_retry_idle(&idle_flit256);
  hphy_reset();
}

void hphy_tick(int64_t cycle, const uint32_t *rx_words, uint32_t rx_lock, int sb_rx, uint32_t *tx_words, int *sb_tx) {
  phy.cycle = cycle;
  *sb_tx = sideband_tx();
  sideband_rx(sb_rx);
  receive(rx_words, rx_lock);
  train(rx_lock);
  transmit(tx_words);

  /* Spend one cycle in RESET, so no frame carries it */
  if (phy.state == HT_RESET) enter_state(HT_HELLO);
}

int hphy_up(void) { return phy.up; }

int hphy_state(void) { return phy.state; }

int hphy_width(void) { return phy.width; }

/* Retrain from HELLO in every state, on a PHY reinitialization request or LL_Reset, also the way out of FAILED */
void hphy_retrain(void) {
  model_note("hphy: retrain requested in %s at cycle %lld", state_names[phy.state], (long long)phy.cycle);
  if (phy.state == HT_ACTIVE) phy.retrains++;
  phy.attempts = 0;
  restart("retrain requested");
}

int64_t hphy_get(const char *name) {
  static const struct {
    const char *name;
    int64_t *value;
  } counters[] = {{"trainings", &phy.trainings},
                  {"retrains", &phy.retrains},
                  {"restarts", &phy.restarts},
                  {"failed_attempts", &phy.failed_attempts},
                  {"train_restarts", &phy.train_restarts},
                  {"alignment_losses", &phy.alignment_losses},
                  {"train_failures", &phy.train_failures},
                  {"repairs", &phy.repairs},
                  {"degrades", &phy.degrades},
                  {"frames_sent", &phy.frames_sent},
                  {"frames_received", &phy.frames_received},
                  {"frames_dropped", &phy.frames_dropped},
                  {"violations", &phy.violations},
                  {"rx_flits", &phy.rx_flits},
                  {"tx_flits", &phy.tx_flits},
                  {"tx_filler", &phy.tx_filler},
                  {"deskew_failures", &phy.deskew_failures},
                  {"training_bit_errors", &phy.training_bit_errors},
                  {"far_fresh_rises", &phy.far_fresh_rises},
                  {"stale_frames_sent", &phy.stale_frames_sent},
                  {"last_up_cycle", &phy.last_up_cycle},
                  {"tx_beats", &phy.tx_beats},
                  {"rx_beats", &phy.rx_beats},
                  {"mode_choices", &phy.mode_choices}};
  for (unsigned i = 0; i < sizeof counters / sizeof counters[0]; i++) {
    if (strcmp(name, counters[i].name) == 0) return *counters[i].value;
  }
  if (strcmp(name, "up") == 0) return phy.up;
  if (strcmp(name, "timeout_state") == 0) return phy.timeout_state;
  if (strcmp(name, "state") == 0) return phy.state;
  if (strcmp(name, "width") == 0) return phy.width;
  if (strcmp(name, "own_report") == 0) return phy.own_report;
  if (strcmp(name, "far_report") == 0) return phy.far_report;
  if (strcmp(name, "far_state") == 0) return phy.far_state;
  if (strcmp(name, "max_delay") == 0) return phy.max_delay;
  if (strcmp(name, "rx_data") == 0) return phy.rx_data;
  if (strcmp(name, "flit256") == 0) return phy.flit256;
  if (strcmp(name, "flit256_cap") == 0) return phy.own_flit256_cap;
  if (strcmp(name, "flit256_en") == 0) return phy.own_flit256_en;
  if (strcmp(name, "far_flit256_cap") == 0) return phy.far_flit256_cap;
  if (strcmp(name, "far_flit256_en") == 0) return phy.far_flit256_en;
  if (strncmp(name, "rx_map_", 7) == 0) {
    int n = atoi(name + 7);
    return n >= 0 && n < 16 ? phy.rx_map[n] : -1;
  }
  if (strncmp(name, "tx_select_", 10) == 0) {
    int p = atoi(name + 10);
    return p >= 0 && p < HEND_MAX_LANES ? phy.tx_select[p] : -1;
  }
  model_error("hphy: no status named %s", name);
  return -1;
}
