/* Jerycho-C2C reference model, flit monitors on the lanes */

#pragma GCC optimize("O2")

#include <stdlib.h>
#include "jy_model.h"
#include "jy_flit.h"

#define MAX_OWED 64

/* Link encryption at the monitors (jy_lanes_ide.c), linked only by the tests that turn it on */
#define LANES_WEAK __attribute__((weak))
LANES_WEAK int lanes_ide_flit(int side, uint32_t *words, int flit256, int all_data, unsigned seq, int new_flit,
                              int64_t first_cycle);
LANES_WEAK void lanes_ide_llcrd(int side, unsigned acks);
LANES_WEAK void lanes_ide_control(int side, const uint32_t *slot_words, int owed, int flit256, int64_t first_cycle);
LANES_WEAK void lanes_ide_session(int side);
LANES_WEAK void lanes_ide_kind(int side, int kind, int64_t messages);
LANES_WEAK int64_t lanes_ide_get(const char *name);
LANES_WEAK int lanes_ide_final(void);

/* The flit being decoded was protected, and the cycle of its first lane word */
static int ide_protected;
static int64_t ide_first_cycle;

/* A data message still owed chunks */
typedef struct {
  uint64_t hdr;
  int chunks;
  int be_chunk;
  int64_t first_cycle;
} owed_t;

/* What one transmitter has sent, as seen at its lanes */
typedef struct {
  owed_t owed[MAX_OWED];
  int owed_count;
  int owed_chunks;
  int init_sent;
  unsigned wrap;
  int64_t retryable;
  unsigned replay_left;
  int64_t sent[NUM_CLASSES];
  int64_t returned[NUM_CLASSES];
  int64_t acks;
  int64_t flits;
  int64_t protocol_flits;
  int64_t all_data_flits;
  int64_t control_flits;
  int64_t messages;
  int64_t advertised[NUM_CLASSES];
  int last_lane;
  int unsynced;
  int session;
  int64_t skipped;
  unsigned replay_seq;
  int corrupt_pending;
  unsigned recent_seq;
  int recent_replay;
  unsigned corrupt_seq;
  int64_t corrupt_last;
  int corrupt_lane;
  int corrupt_phase;
  int64_t full_class_flits;
  int64_t double_data_flits;
  int completed_in_flit[NUM_CLASSES];
  int64_t retry_reqs;
  int64_t retry_acks;
  int64_t max_unacked;
  int64_t wrap_llcrds;
  int64_t credit_llcrds;
  int64_t outage_credit_llcrds;
  int64_t cache_credits;
  int64_t index_reuse;
  int wb_due[256];
  int64_t evict_line[256];
  owed_t history[256][MAX_OWED];
  int history_count[256];
  int history_chunks[256];
} side_t;

static side_t sides[2];
static int monitors_active;

/* Kinds of flit a planned fault can wait for */
enum {
  FK_INIT, FK_PROTO, FK_ALLDATA, FK_LLCRD, FK_FRAME, FK_REQ, FK_ACK, FK_IDLE, FK_REPLAY, FK_FULL, FK_WRAP,
  FK_WRAPACK, FK_IDESTART, FK_IDEIDLE, FK_IDEMAC, FK_IDEFIRST, FK_CACHEREQ, FK_CACHERSP, FK_CACHEDATA, FK_MEMREQ,
  FK_MEMDATA, NUM_KINDS
};
static const char *const kind_names[NUM_KINDS] = {
  "init", "proto", "alldata", "llcrd", "frame", "req", "ack", "idle", "replay", "full", "wrap", "wrapack",
  "idestart", "ideidle", "idemac", "idefirst", "cachereq", "cachersp", "cachedata", "memreq", "memdata"};
static void plan_flit(int side, unsigned kinds);
static void drop_cut_at_session(int side);

/* 256-byte flit sessions, defined with the physical layer below */
static int mode256[2];
static int current_beat;
static unsigned control_base;
static void queue_flip256(int side, unsigned flit_bit);
static void rewrite_bits256(int side, unsigned low, unsigned width, unsigned value);
static void flip_crc256(int side);
static int used256;
static int burst_count;
static int sweep_count;
int lanes_check256(void);
void measure_beat_message(int side, uint64_t hdr, int64_t first_cycle, int64_t last_cycle, int beat);
void measure_rx_late(unsigned tag, int cycles);
static const uint32_t *planned_flit;
static int64_t data_start[2];
static uint64_t replay_phases[2];
static int64_t error_cycle[2] = {-1, -1};
static int64_t both_full;
static int64_t current_arrival[33];

/* Messages of the flit being decoded, each at its bit in the flit or at -1 where its last chunk completed it */
#define FLIT_MESSAGES 32
static struct {
  uint64_t hdr[FLIT_MESSAGES];
  int bit[FLIT_MESSAGES];
  int count;
} flit_messages;

/* Past a refused flit every message that a side sends is lost, until its next INIT.Param */
static int refusing[2];

/* Retryable flits that the far side had sent when this side sent its last Retry.Req, and that this side had
   sent with its last Retry.Ack, -1 for none in the session. They bound a Retry.Ack's discard count. */
static int64_t req_mark[2] = {-1, -1};
static int64_t ack_mark[2] = {-1, -1};

static void note_message(int side, uint64_t hdr, int bit) {
  if (flit_messages.count < FLIT_MESSAGES) {
    flit_messages.hdr[flit_messages.count] = hdr;
    flit_messages.bit[flit_messages.count] = bit;
    flit_messages.count++;
  }
  if (refusing[side] && side == 1 && msg_cls(hdr) >= 1 && msg_cls(hdr) <= NUM_CLASSES) {
    host_refused((int)msg_cls(hdr) - 1, hdr);
  }
}

/* Retryable flits each transmitter has sent, with the cycle, to tell what has reached the far end */
#define SENT_HISTORY 1024
static struct {
  int64_t cycle[SENT_HISTORY];
  int64_t count[SENT_HISTORY];
  unsigned next;
} sent_history[2];

/* Acknowledgments each transmitter has sent, with the cycle, to tell what has reached the far end */
#define ACK_HISTORY 1024
static struct {
  int64_t cycle[ACK_HISTORY];
  int64_t acks[ACK_HISTORY];
  unsigned next;
} ack_history[2];

static void note_acks(int side) {
  unsigned slot = ack_history[side].next++ % ACK_HISTORY;
  ack_history[side].cycle[slot] = current_arrival[32];
  ack_history[side].acks[slot] = sides[side].acks;
}

/* Acknowledgments sent by this side at or before a cycle, which is a lower bound on what has arrived */
static int64_t acks_sent_by(int side, int64_t cycle) {
  unsigned count = ack_history[side].next < ACK_HISTORY ? ack_history[side].next : ACK_HISTORY;
  for (unsigned i = 1; i <= count; i++) {
    unsigned slot = (ack_history[side].next - i) % ACK_HISTORY;
    if (ack_history[side].cycle[slot] <= cycle) return ack_history[side].acks[slot];
  }
  return 0;
}

/* Replay buffer entries in use at a transmitter, counting only acknowledgments a wire delay old */
static int64_t occupancy(int side) {
  return sides[side].retryable - acks_sent_by(!side, current_arrival[32] - model_setting("wire_cycles", 40));
}

void lanes_start(void) {
  int cache_en = (int)model_setting("cache_en", 1);
  int64_t defaults[NUM_CLASSES] = {32, 64, 64, 128, 128};
  memset(sides, 0, sizeof sides);
  for (int side = 0; side < 2; side++) {
    sides[side].wrap = 255;
    for (int c = 0; c < NUM_CLASSES; c++) {
      sides[side].advertised[c] = (c <= CI_CACHE_DATA && !cache_en) ? 0 : defaults[c];
    }
  }

  /* The host end may advertise other credits than the device */
  for (int c = 0; c < NUM_CLASSES; c++) {
    char name[32];
    snprintf(name, sizeof name, "far_credits_%d", c);
    sides[1].advertised[c] = model_setting(name, sides[1].advertised[c]);
  }
}

/* Credits: a side sends no more than the other side returned, which returns no more than it advertised */
static void check_credits(int side) {
  side_t *self = &sides[side];
  side_t *other = &sides[!side];

  /* Compare only within one link-layer session of both ends */
  if (self->session != other->session) return;
  for (int c = 0; c < NUM_CLASSES; c++) {
    if (self->sent[c] > other->returned[c]) {
      model_error("lanes: side %d sent %lld class %d messages with only %lld credits returned", side,
                  (long long)self->sent[c], c, (long long)other->returned[c]);
      other->returned[c] = self->sent[c];
    }
    if (self->returned[c] > other->sent[c] + self->advertised[c]) {
      model_error("lanes: side %d returned %lld class %d credits for %lld messages and %lld advertised", side,
                  (long long)self->returned[c], c, (long long)other->sent[c], (long long)self->advertised[c]);
      self->returned[c] = other->sent[c] + self->advertised[c];
    }
  }

  /* The replay buffer never holds more than W unacknowledged flits */
  if (occupancy(side) > self->max_unacked) self->max_unacked = occupancy(side);
  if (occupancy(side) >= (int64_t)self->wrap - 4 && occupancy(!side) >= (int64_t)other->wrap - 4) both_full++;
  if (self->retryable - other->acks > (int64_t)self->wrap) {
    model_error("lanes: side %d has %lld flits unacknowledged, above the wrap value %u", side,
                (long long)(self->retryable - other->acks), self->wrap);
  }
}

/* The retryable flit now being sent, or the next one after a Retry flit, is the one the far end asks for */
static void mark_corrupt(int side, int64_t last_cycle) {
  side_t *self = &sides[side];
  if (self->replay_left || self->corrupt_pending) return;
  self->corrupt_pending = 1;
  self->corrupt_seq = (unsigned)(self->retryable % (self->wrap + 1));
  self->corrupt_last = last_cycle;
  self->corrupt_lane = self->last_lane;
  self->corrupt_phase = (int)((error_cycle[side] - data_start[side]) % 33);
}

static void message_complete(int side, uint64_t hdr, int64_t first_cycle, int64_t last_cycle) {
  if (mode256[side]) measure_beat_message(side, hdr, first_cycle, last_cycle, current_beat);
  else measure_flit_message(side, hdr, first_cycle, last_cycle, sides[side].last_lane);
}

/* Cache tracker indices: an index taken again while its write-back is still owed to the host */
static void track_index(int side, uint64_t hdr) {
  unsigned cls = msg_cls(hdr);
  unsigned op = msg_op(hdr);
  unsigned tag = msg_tag(hdr);
  side_t *device = &sides[0];
  if (side == 1 && cls == CI_CACHE_RSP + 1 && op == OP_GO_WRITEPULL) device->wb_due[tag] = 1;
  if (side != 0) return;
  if (cls == CI_CACHE_DATA + 1 && op == OP_D2H_WB_DATA) device->wb_due[tag] = 0;
  if (cls == CI_CACHE_REQ + 1) {
    if (device->wb_due[tag] && device->evict_line[tag] != (int64_t)msg_addr(hdr)) device->index_reuse++;
    device->evict_line[tag] = (int64_t)msg_addr(hdr);
  }
}

/* One message header found in a flit */
static void take_header(int side, uint64_t hdr, unsigned bit, int be, int sz, int64_t first_cycle,
                        int64_t last_cycle, int new_flit) {
  side_t *self = &sides[side];
  unsigned cls = msg_cls(hdr);
  if (cls < 1 || cls > NUM_CLASSES) {
    model_error("lanes: side %d message %016llx has class %u", side, (unsigned long long)hdr, cls);
    return;
  }
  if (side == 1 && cls == CI_MEM_DATA + 1 && msg_op(hdr) <= OP_MEM_WR_PTL && (msg_op(hdr) == OP_MEM_WR_PTL) != be) {
    model_error("lanes: side 1 sent Mem Data opcode %u in a flit whose be is %d", msg_op(hdr), be);
  }
  if (cls == CI_CACHE_DATA + 1 || cls == CI_MEM_DATA + 1) {
    owed_t *owed;
    if (self->owed_count == MAX_OWED) {
      model_error("lanes: side %d owes data for too many messages", side);
      return;
    }
    owed = &self->owed[self->owed_count++];
    owed->hdr = hdr;
    owed->chunks = sz ? 4 : 2;
    owed->be_chunk = be;
    owed->first_cycle = first_cycle;
    self->owed_chunks += owed->chunks + be;
  } else if (new_flit) {
    message_complete(side, hdr, first_cycle, last_cycle);
  }
  if (new_flit) {
    self->sent[cls - 1]++;
    self->messages++;
    track_index(side, hdr);
    note_message(side, hdr, (int)bit);
  }
}

/* One data or byte-enable chunk */
static void take_chunk(int side, int is_be, int64_t last_cycle, int new_flit) {
  side_t *self = &sides[side];
  owed_t *owed = &self->owed[0];
  if (self->owed_count == 0) {
    model_error("lanes: side %d sent a data chunk with none owed", side);
    return;
  }
  if (is_be != (owed->chunks == 0)) {
    model_error("lanes: side %d sent a %s chunk where a %s chunk is owed", side, is_be ? "byte-enable" : "data",
                owed->chunks ? "data" : "byte-enable");
  }
  if (owed->chunks) owed->chunks--;
  else owed->be_chunk = 0;
  self->owed_chunks--;
  if (owed->chunks == 0 && !owed->be_chunk) {
    if (new_flit) message_complete(side, owed->hdr, owed->first_cycle, last_cycle);
    if (new_flit) note_message(side, owed->hdr, -1);
    if (new_flit && msg_cls(owed->hdr) >= 1 && msg_cls(owed->hdr) <= NUM_CLASSES) {
      self->completed_in_flit[msg_cls(owed->hdr) - 1]++;
    }
    memmove(&self->owed[0], &self->owed[1], (size_t)(self->owed_count - 1) * sizeof(owed_t));
    self->owed_count--;
  }
}

/* Control flits; type 3 carries the link encryption flits */
#define IDE_CONTROL_TYPE 3

static void take_control(int side, const uint32_t *flit, int retry, unsigned *kinds) {
  side_t *self = &sides[side];
  unsigned type = flit_bits(flit, 4, 4);
  unsigned subtype = flit_bits(flit, 8, 4);
  if (flit_bits(flit, 112, 16) != CTL_MARKER
      || (!mode256[side] && (!slot_is_zero(flit, 1) || !slot_is_zero(flit, 2) || !slot_is_zero(flit, 3)))) {
    model_error("lanes: side %d control flit type %u has a wrong fixed field", side, type);
  }
  if (retry != (type == CT_RETRY)) {
    model_error("lanes: side %d control type %u carries the %s CRC", side, type, retry ? "Retry" : "plain");
    return;
  }
  if (type == CT_RETRY) {
    if (subtype == RT_REQ) self->retry_reqs++;
    if (subtype == RT_REQ) req_mark[side] = sides[!side].retryable;
    if (subtype == RT_ACK) ack_mark[side] = sides[side].retryable;
    if (subtype == RT_FRAME) *kinds |= 1u << FK_FRAME;
    if (subtype == RT_REQ) *kinds |= 1u << FK_REQ;
    if (subtype == RT_IDLE) *kinds |= 1u << FK_IDLE;
    if (subtype == RT_ACK) {
      *kinds |= 1u << FK_ACK;
      self->retry_acks++;
      self->unsynced = 0;
      /* Flits the monitor has seen from Echo_Eseq on are repeats, and any later ones up to Wr_Ptr were lost
         in a retrain before they reached the lanes, so they count as new */
      unsigned echo = flit_bits(flit, 24, 8);
      unsigned seen = (unsigned)(self->retryable % (self->wrap + 1));
      self->replay_left = (seen + self->wrap + 1 - echo) % (self->wrap + 1);
      self->replay_seq = echo;

      /* An error that hit only a flit without a sequence number leaves nothing to replay and time */
      if (self->replay_left == 0) self->corrupt_pending = 0;

      /* Rewind the owed chunks to where the replay starts */
      if (self->replay_left) {
        unsigned start = echo & 255;
        self->owed_count = self->history_count[start];
        self->owed_chunks = self->history_chunks[start];
        memcpy(self->owed, self->history[start], sizeof self->owed);
      }
    }
    return;
  }
  if (self->owed_chunks) model_error("lanes: side %d sent control type %u with data owed", side, type);
  if (type == CT_INIT) {
    if (self->init_sent) model_note("lanes: side %d sent a second INIT.Param; counts restart", side);
    model_note("lanes: side %d sends INIT.Param in the flit ending at cycle %lld", side,
               (long long)current_arrival[32]);
    jy_model_set(side ? "lanes_init_at_1" : "lanes_init_at_0", model_cycle);
    memset(self->sent, 0, sizeof self->sent);
    memset(self->returned, 0, sizeof self->returned);
    self->acks = 0;
    note_acks(side);
    self->retryable = 1;
    self->init_sent = 1;
    self->session++;
    self->wrap = flit_bits(flit, 20, 8);
    refusing[side] = 0;
    drop_cut_at_session(side);
    req_mark[side] = -1;
    ack_mark[side] = -1;
    *kinds |= 1u << FK_INIT;
    if (lanes_ide_session) lanes_ide_session(side);
  } else if (type == IDE_CONTROL_TYPE && lanes_ide_control) {
    lanes_ide_control(side, flit, self->owed_chunks, mode256[side], ide_first_cycle);
    if (subtype <= 2) *kinds |= 1u << (FK_IDESTART + subtype);
  } else if (type == CT_LLCRD) {
    if (mode256[side]) model_error("lanes: side %d sent an LLCRD in a 256-byte flit session", side);
    unsigned ack = flit_bits(flit, 16, 8);
    unsigned full_ack = (ack & 0xf7) | (flit_bits(flit, 1, 1) << 3);
    if (lanes_ide_llcrd) lanes_ide_llcrd(side, full_ack);
    int64_t period = (int64_t)sides[!side].wrap + 1;
    unsigned credits = 0;
    *kinds |= 1u << FK_LLCRD;

    /* An acknowledgment at the threshold that covers the far end's last sequence number before a wrap */
    if (full_ack >= 16 && self->acks / period != (self->acks + full_ack) / period) {
      *kinds |= 1u << FK_WRAPACK;
      self->wrap_llcrds++;
    }
    self->acks += full_ack;
    note_acks(side);
    for (int c = 0; c < NUM_CLASSES; c++) {
      self->returned[c] += flit_bits(flit, 24 + 10 * c, 10);
      credits += flit_bits(flit, 24 + 10 * c, 10);
      if (c <= CI_CACHE_DATA) self->cache_credits += flit_bits(flit, 24 + 10 * c, 10);
    }
    if (full_ack == 0 && credits) self->credit_llcrds++;
    if (full_ack == 0 && credits && model_setting("in_outage", 0)) self->outage_credit_llcrds++;
  } else {
    model_error("lanes: side %d sent unknown control type %u", side, type);
  }
}

/* Protocol flit: header slot and three generic slots */
static void take_protocol(int side, const uint32_t *flit, int64_t first_cycle, int64_t last_cycle, int new_flit) {
  side_t *self = &sides[side];
  int ak = (int)flit_bits(flit, 1, 1);
  int be = (int)flit_bits(flit, 2, 1);
  int sz = (int)flit_bits(flit, 3, 1);
  int headers = 0;
  int per_class[NUM_CLASSES] = {0};
  if (!self->init_sent) model_error("lanes: side %d sent a protocol flit before INIT.Param", side);
  if (flit_bits(flit, 37, 27) || (flit_bits(flit, 36, 1) && !ide_protected)) {
    model_error("lanes: side %d flit header has reserved bits set", side);
  }
  if (new_flit) {
    self->acks += ak ? 8 : 0;
    if (ak) note_acks(side);
    for (int c = 0; c < NUM_CLASSES; c++) self->returned[c] += flit_bits(flit, 16 + 4 * c, 4);
    for (int c = 0; c <= CI_CACHE_DATA; c++) self->cache_credits += flit_bits(flit, 16 + 4 * c, 4);
  }

  for (unsigned slot = 0; slot < 4; slot++) {
    unsigned format = flit_bits(flit, 4 + 3 * slot, 3);
    if (slot == 0) {
      if (format == SF_MSG) {
        uint64_t hdr = flit_bits64(flit, 64);
        take_header(side, hdr, 64, be, sz, first_cycle, last_cycle, new_flit);
        headers++;
        if (msg_cls(hdr) >= 1 && msg_cls(hdr) <= NUM_CLASSES) per_class[msg_cls(hdr) - 1]++;
      } else if (format != SF_EMPTY || flit_bits64(flit, 64)) {
        model_error("lanes: side %d header slot has format %u", side, format);
      }
      continue;
    }
    switch (format) {
      case SF_EMPTY:
        if (!slot_is_zero(flit, slot)) model_error("lanes: side %d empty slot %u is not zero", side, slot);
        if (self->owed_chunks) model_error("lanes: side %d left slot %u empty with data owed", side, slot);
        break;
      case SF_MSG:
        if (self->owed_chunks) model_error("lanes: side %d put a header in slot %u with data owed", side, slot);
        for (unsigned half = 0; half < 2; half++) {
          uint64_t hdr = flit_bits64(flit, 128 * slot + 64 * half);
          if (msg_cls(hdr) == 0) {
            if (hdr) model_error("lanes: side %d empty half of slot %u is not zero", side, slot);
            continue;
          }
          take_header(side, hdr, 128 * slot + 64 * half, be, sz, first_cycle, last_cycle, new_flit);
          headers++;
          if (msg_cls(hdr) <= NUM_CLASSES) per_class[msg_cls(hdr) - 1]++;
        }
        break;
      case SF_DATA:
      case SF_BE:
        take_chunk(side, format == SF_BE, last_cycle, new_flit);
        break;
      default:
        model_error("lanes: side %d slot %u has format %u", side, slot, format);
        break;
    }
  }
  if (headers > 7) model_error("lanes: side %d flit carries %d headers", side, headers);
  for (int c = 0; c < NUM_CLASSES; c++) {
    if (per_class[c] > 4) model_error("lanes: side %d flit carries %d headers of class %d", side, per_class[c], c);
    if (per_class[c] == 4 && new_flit) self->full_class_flits++;
  }
}

/* Decode one 528-bit flit that a transmitter sent */
void lanes_flit(int side, const uint32_t *flit, int64_t first_cycle, int64_t last_cycle, int last_lane,
                int corrupt) {
  side_t *self = &sides[side];
  self->last_lane = last_lane;
  unsigned crc = flit_crc(flit);
  unsigned received = flit[16] & 0xffff;
  unsigned kinds = 0;
  int new_flit;
  unsigned sequence;
  uint32_t plain[FLIT_WORDS];
  monitors_active = 1;
  planned_flit = flit;
  self->flits++;
  flit_messages.count = 0;

  /* Retry flits take no sequence number and may appear anywhere */
  if (received == (crc ^ RETRY_CRC_MARK)) {
    if (corrupt) mark_corrupt(side, last_cycle);
    self->recent_seq = (unsigned)(self->retryable % (self->wrap + 1));
    self->recent_replay = self->replay_left != 0;
    if (flit_bits(flit, 0, 1) != 1) model_error("lanes: side %d flit with the Retry CRC is no control flit", side);
    take_control(side, flit, 1, &kinds);
    self->control_flits++;
    if (lanes_ide_kind) lanes_ide_kind(side, 2, self->messages);
    plan_flit(side, kinds);
    return;
  }
  if (received != crc) {
    model_error("lanes: side %d sent a flit with CRC %04x, expected %04x", side, received, crc);
    return;
  }

  /* After a retrain the flits cut off in the gearbox are unknown, so decoding waits for a Retry.Ack, which
     rewinds to a known point, or for the INIT.Param of a new session */
  if (self->unsynced) {
    if (flit_bits(flit, 0, 1) && flit_bits(flit, 4, 4) == CT_INIT && flit_bits(flit, 112, 16) == CTL_MARKER) {
      self->unsynced = 0;
      self->owed_count = 0;
      self->owed_chunks = 0;
      self->replay_left = 0;
    } else {
      self->skipped++;
      return;
    }
  }

  /* Keep the owed chunks at the start of every sequence number for a replay */
  if (self->replay_left == 0) {
    unsigned sequence = (unsigned)(self->retryable % (self->wrap + 1)) & 255;
    self->history_count[sequence] = self->owed_count;
    self->history_chunks[sequence] = self->owed_chunks;
    memcpy(self->history[sequence], self->owed, sizeof self->owed);
  }

  /* A flit corrupted on the wire is replayed; time the replay from the first copy's last word */
  if (corrupt) mark_corrupt(side, last_cycle);
  if (self->replay_left && self->corrupt_pending && self->replay_seq == self->corrupt_seq) {
    measure_replay(side, self->corrupt_last, self->corrupt_lane, last_cycle, last_lane);
    replay_phases[side] |= 1ull << self->corrupt_phase;
    self->corrupt_pending = 0;
  }
  self->recent_seq = (unsigned)(self->retryable % (self->wrap + 1));
  self->recent_replay = self->replay_left != 0;

  /* Replayed flits repeat messages that were counted once */
  new_flit = self->replay_left == 0;
  sequence = new_flit ? (unsigned)(self->retryable % (self->wrap + 1)) : self->replay_seq;
  if (!new_flit) {
    self->replay_left--;
    self->replay_seq = (self->replay_seq + 1) % (self->wrap + 1);
    kinds |= 1u << FK_REPLAY;
  } else {
    if (self->retryable > (int64_t)self->wrap && self->retryable % (self->wrap + 1) == 0) kinds |= 1u << FK_WRAP;
    self->retryable++;
    sent_history[side].cycle[sent_history[side].next % SENT_HISTORY] = last_cycle;
    sent_history[side].count[sent_history[side].next % SENT_HISTORY] = self->retryable;
    sent_history[side].next++;
  }

  /* Decrypt a protected flit before decoding it */
  ide_protected = 0;
  ide_first_cycle = first_cycle;
  if (lanes_ide_flit && (self->owed_chunks >= 4 || !flit_bits(flit, 0, 1))) {
    memcpy(plain, flit, sizeof plain);
    ide_protected = lanes_ide_flit(side, plain, 0, self->owed_chunks >= 4, sequence, new_flit, first_cycle);
    if (ide_protected) flit = plain;
    if (ide_protected & 2) kinds |= 1u << FK_IDEFIRST;
  }

  memset(self->completed_in_flit, 0, sizeof self->completed_in_flit);
  if (self->owed_chunks >= 4) {
    for (int chunk = 0; chunk < 4; chunk++) {
      owed_t *owed = &self->owed[0];
      take_chunk(side, owed->chunks == 0, last_cycle, new_flit);
    }
    self->all_data_flits++;
    if (new_flit) kinds |= 1u << FK_ALLDATA;
  } else if (flit_bits(flit, 0, 1)) {
    if (new_flit) take_control(side, flit, 0, &kinds);
    self->control_flits++;
  } else {
    take_protocol(side, flit, first_cycle, last_cycle, new_flit);
    self->protocol_flits++;
    if (new_flit) kinds |= 1u << FK_PROTO;
    for (int i = 0; i < flit_messages.count; i++) {
      unsigned cls = msg_cls(flit_messages.hdr[i]);
      if (flit_messages.bit[i] >= 0 && cls >= 1 && cls <= NUM_CLASSES) kinds |= 1u << (FK_CACHEREQ + cls - 1);
    }
    if (new_flit && occupancy(side) >= (int64_t)self->wrap - 4) kinds |= 1u << FK_FULL;
  }
  for (int c = 0; c < NUM_CLASSES; c++) {
    if (self->completed_in_flit[c] >= 2) self->double_data_flits++;
  }
  if (lanes_ide_kind && new_flit) {
    lanes_ide_kind(side, ide_protected ? 0 : (kinds >> FK_IDEMAC) & 1 ? 1 : 3, self->messages);
  }
  ide_protected = 0;
  check_credits(side);
  plan_flit(side, kinds);
}

void lanes_final(void) {
  for (int side = 0; side < 2; side++) {
    side_t *self = &sides[side];
    model_note("lanes: side %d sent %lld flits (%lld protocol, %lld all-data, %lld control), %lld messages, "
               "%lld Retry.Req, %lld Retry.Ack, %lld flits not decoded after retrains", side, (long long)self->flits,
               (long long)self->protocol_flits, (long long)self->all_data_flits, (long long)self->control_flits,
               (long long)self->messages, (long long)self->retry_reqs, (long long)self->retry_acks,
               (long long)self->skipped);
  }
  for (int side = 0; side < 2; side++) {
    model_note("lanes: side %d cover: %lld flits with four headers of one class, %lld flits completing two data "
               "messages of one class", side, (long long)sides[side].full_class_flits,
               (long long)sides[side].double_data_flits);
  }
  if (!monitors_active) model_note("lanes: the flit monitors decoded no flit");
}

/* Physical layer of one transmitter, as the far receiver sees it without skew */
#define LOCK_MARK 0xB38Fu
#define DESKEW_MARK 0xC6A5u
#define SOD_WORD 0x7E3C4DB2u
#define SCRAMBLE_TAPS 0x210125u
#define STREAM_HALVES 80

typedef struct {
  int data_mode;
  int width;
  int logical_of[32];
  int physical_of[16];
  uint32_t lfsr[16];
  uint16_t stream[STREAM_HALVES];
  int64_t arrival[STREAM_HALVES];
  int lane_of[STREAM_HALVES];
  int high_of[STREAM_HALVES];
  int64_t last_arrival[33];
  int last_lane_of[33];
  int last_high_of[33];
  int halves;
  int64_t data_words;
  uint32_t words256[64];
  int64_t cycles256[64];
  int count256;
  int64_t flits256;
  int64_t first_start;
} phy_t;

static phy_t phys[2];
static int64_t tap_cycle[2];
static void release_pending(int side, int64_t cycle);
static void start_data256(int side);
static void stop_data256(int side, int64_t cycle);
static void take_words256(int side, int64_t cycle, const svBitVecVal *words);
static int current_lane[33];
static int current_high[33];
static int error_lane[2] = {-1, -1};
static int error_high[2];

/* A bit error entered the wire behind a transmitter, in the word it sent in this cycle */
void jy_lane_error(int side, int64_t cycle, int lane, int bit) {
  phy_t *phy;
  side &= 1;
  phy = &phys[side];
  error_cycle[side] = cycle;
  error_lane[side] = lane;
  error_high[side] = bit >= 16;

  /* The word may end a flit that was decoded in this cycle already */
  for (int half = 0; half < 33; half++) {
    if (phy->last_arrival[half] == cycle && phy->last_lane_of[half] == lane && phy->last_high_of[half] == error_high[side]
        && !sides[side].recent_replay) {
      side_t *self = &sides[side];
      if (self->replay_left || self->corrupt_pending) return;
      self->corrupt_pending = 1;
      self->corrupt_seq = self->recent_seq;
      self->corrupt_last = phy->last_arrival[32];
      self->corrupt_lane = phy->last_lane_of[32];
      self->corrupt_phase = (int)((cycle - data_start[side]) % 33);
      return;
    }
  }
}

/* A bit error in the word a transmitter sends in this cycle would fall on a gearbox phase with no timed replay
   yet, and no earlier error waits for its replay. Once every phase is timed, any phase will do. */
int jy_lane_phase_open(int side, int64_t cycle) {
  int phase;
  side &= 1;
  if (!phys[side].data_mode || cycle < data_start[side] || sides[side].corrupt_pending || sides[side].replay_left) {
    return 0;
  }
  phase = (int)((cycle - data_start[side]) % 33);
  return replay_phases[side] == (1ull << 33) - 1 || !((replay_phases[side] >> phase) & 1);
}

static uint32_t scramble_seed(int lane) { return (0x1DBFBCu ^ ((uint32_t)lane * 0x0A1B3u)) & 0x7FFFFFu; }

/* Keystream of one lane word, bit 0 first */
static uint32_t keystream(uint32_t *state) {
  uint32_t word = 0;
  for (int step = 0; step < 32; step++) {
    uint32_t out = (*state >> 22) & 1;
    word |= out << step;
    *state = (*state << 1) & 0x7FFFFFu;
    if (out) *state ^= SCRAMBLE_TAPS;
  }
  return word;
}

/* Check the scrambler against the specification's keystream values */
static void check_keystream(void) {
  static const struct {
    int lane;
    uint32_t first;
    uint32_t second;
  } checks[] = {{0, 0x9894BD6Cu, 0xCED8C653u}, {1, 0xDA203DECu, 0xBCBEB14Bu}, {15, 0xDA4AE584u, 0x60779F16u}};
  for (unsigned i = 0; i < sizeof checks / sizeof checks[0]; i++) {
    uint32_t state = scramble_seed(checks[i].lane);
    uint32_t first = keystream(&state);
    uint32_t second = keystream(&state);
    if (first != checks[i].first || second != checks[i].second) {
      model_error("lanes: keystream of lane %d is %08x %08x, expected %08x %08x", checks[i].lane, first, second,
                  checks[i].first, checks[i].second);
    }
  }
}

static int is_training_word(uint32_t word) {
  unsigned mark = word >> 16;
  return word == 0 || (mark == LOCK_MARK && ((word >> 10) & 0x3f) == 0x2c) || mark == DESKEW_MARK;
}

/* Cut complete flits from the front of the stream */
static void take_flits(int side) {
  phy_t *phy = &phys[side];
  while (phy->halves >= 33) {
    uint32_t flit[FLIT_WORDS];
    for (int k = 0; k < 16; k++) flit[k] = (uint32_t)phy->stream[2 * k] | ((uint32_t)phy->stream[2 * k + 1] << 16);
    flit[16] = phy->stream[32];
    int corrupt = 0;
    for (int half = 0; half < 33; half++) {
      if (phy->arrival[half] == error_cycle[side] && phy->lane_of[half] == error_lane[side]
          && phy->high_of[half] == error_high[side]) {
        corrupt = 1;
      }
    }
    memcpy(current_arrival, phy->arrival, sizeof current_arrival);
    memcpy(current_lane, phy->lane_of, sizeof current_lane);
    memcpy(current_high, phy->high_of, sizeof current_high);
    lanes_flit(side, flit, phy->arrival[0], phy->arrival[32], phy->lane_of[32], corrupt);
    memcpy(phy->last_arrival, phy->arrival, sizeof phy->last_arrival);
    memcpy(phy->last_lane_of, phy->lane_of, sizeof phy->last_lane_of);
    memcpy(phy->last_high_of, phy->high_of, sizeof phy->last_high_of);
    memmove(phy->stream, phy->stream + 33, (size_t)(phy->halves - 33) * sizeof phy->stream[0]);
    memmove(phy->arrival, phy->arrival + 33, (size_t)(phy->halves - 33) * sizeof phy->arrival[0]);
    memmove(phy->lane_of, phy->lane_of + 33, (size_t)(phy->halves - 33) * sizeof phy->lane_of[0]);
    memmove(phy->high_of, phy->high_of + 33, (size_t)(phy->halves - 33) * sizeof phy->high_of[0]);
    phy->halves -= 33;
  }
}

/* Lane words of one transmitter, every cycle */
void jy_lane_tap(int side, int64_t cycle, const svBitVecVal *words, int lanes) {
  phy_t *phy = &phys[side & 1];
  static int checked;
  if (!checked) {
    checked = 1;
    check_keystream();
    for (int s = 0; s < 2; s++) {
      for (int lane = 0; lane < 32; lane++) phys[s].logical_of[lane] = -1;
    }
  }
  side &= 1;
  tap_cycle[side] = cycle;
  release_pending(side, cycle);

  if (!phy->data_mode) {
    int sod = 0, idle = 0;

    /* Learn the lane select from the deskew markers */
    for (int lane = 0; lane < lanes; lane++) {
      uint32_t word = words[lane];
      if ((word >> 16) == DESKEW_MARK && ((~(word >> 5)) & 31) == (word & 31)) phy->logical_of[lane] = (int)(word & 31);
      if (word == SOD_WORD) sod++;
      else if (word == 0) idle++;
    }

    /* Start of data on every used lane */
    if (sod >= 8 && sod + idle == lanes) {
      phy->width = sod >= 16 ? 16 : 8;
      for (int n = 0; n < 16; n++) phy->physical_of[n] = -1;
      for (int lane = 0; lane < lanes; lane++) {
        int logical = phy->logical_of[lane];
        if (words[lane] != SOD_WORD) continue;
        if (logical < 0 || logical >= phy->width || phy->physical_of[logical] >= 0) {
          model_error("lanes: side %d start of data on lane %d without a deskew marker naming its logical lane",
                      side, lane);
          continue;
        }
        phy->physical_of[logical] = lane;
      }
      for (int n = 0; n < phy->width; n++) phy->lfsr[n] = scramble_seed(n);
      phy->halves = 0;
      phy->data_mode = 1;
      data_start[side] = cycle + 1;
      model_note("lanes: side %d starts data at x%d, cycle %lld", side, phy->width, (long long)cycle);
      start_data256(side);
    }
    return;
  }

  /* The far end leaves data mode when every used lane shows a training word */
  {
    int training = 1;
    for (int n = 0; n < phy->width && training; n++) {
      int lane = phy->physical_of[n];
      if (lane >= 0 && !is_training_word(words[lane])) training = 0;
    }
    if (training) {
      stop_data256(side, cycle);
      sides[side].unsynced = sides[side].init_sent;
      phy->data_mode = 0;
      phy->halves = 0;
      for (int lane = 0; lane < 32; lane++) phy->logical_of[lane] = -1;
      model_note("lanes: side %d leaves data at cycle %lld", side, (long long)cycle);
      return;
    }
  }

  /* In a 256-byte flit session the beats go to their own decoder */
  if (mode256[side]) {
    take_words256(side, cycle, words);
    return;
  }

  /* Descramble and append one word */
  if (phy->halves + 2 * phy->width > STREAM_HALVES) {
    model_error("lanes: side %d stream overflow", side);
    phy->halves = 0;
  }
  for (int n = 0; n < phy->width; n++) {
    int lane = phy->physical_of[n];
    uint32_t word = (lane >= 0 ? words[lane] : 0) ^ keystream(&phy->lfsr[n]);
    phy->stream[phy->halves + 2 * n] = (uint16_t)word;
    phy->stream[phy->halves + 2 * n + 1] = (uint16_t)(word >> 16);
    phy->arrival[phy->halves + 2 * n] = cycle;
    phy->arrival[phy->halves + 2 * n + 1] = cycle;
    phy->lane_of[phy->halves + 2 * n] = lane;
    phy->lane_of[phy->halves + 2 * n + 1] = lane;
    phy->high_of[phy->halves + 2 * n] = 0;
    phy->high_of[phy->halves + 2 * n + 1] = 1;
  }
  phy->halves += 2 * phy->width;
  phy->data_words++;
  take_flits(side);
}

/* Planned faults on the wire, each waiting for one kind of flit at one transmitter */
enum { ACT_FLIP, ACT_MALFORMED, ACT_KILL, ACT_MARK, ACT_FIELD, ACT_RETRY_IDLE };

/* Fields a planned fault can set, with the flit kind that carries them and their place in slot 0 */
typedef struct {
  const char *name;
  int kind;
  unsigned low;
  unsigned width;
} field_t;

#define MESSAGE_FIELD NUM_KINDS
#define PROTO_MEM_UNKNOWN_OPCODE 4
#define UE_RETRY_ACK 11

/* Message fields are placed from the first message of the planned class in the flit */
static const field_t fields[] = {
  {"ak", FK_PROTO, 1, 1},  {"fullack", FK_LLCRD, 16, 8}, {"wrptr", FK_ACK, 16, 8},
  {"echo", FK_ACK, 24, 8}, {"freebuf", FK_ACK, 32, 8},   {"wrap", FK_INIT, 20, 8},
  {"opcode", MESSAGE_FIELD, 3, 4}, {"tag", MESSAGE_FIELD, 7, 8}, {"id", MESSAGE_FIELD, 15, 8},
  {"poison", MESSAGE_FIELD, 23, 1}, {"flag", MESSAGE_FIELD, 24, 1}, {"addr", MESSAGE_FIELD, 25, 7},
  {"toack", FK_REQ, 16, 8}, {"ctltype", FK_LLCRD, 4, 4},
};
#define NUM_FIELDS ((int)(sizeof fields / sizeof fields[0]))

#define MAX_FAULTS 16
/* A resealed 256-byte flit can change every bit of its trailer in one go */
#define MAX_ACTIONS 1024

typedef struct {
  int side;
  int kind;
  int64_t occurrence;
  int action;
  int field;
  unsigned value;
  int64_t seen;
  int64_t fired_cycle;
} fault_t;

typedef struct {
  int action;
  int lane;
  int age;
  int bit;
} wire_action_t;

static fault_t faults[MAX_FAULTS];
static int fault_count;
static wire_action_t actions[2][MAX_ACTIONS];
static int action_count[2];

/* Entries "side.kind.occurrence[.action]", separated by commas; occurrences count from the entry's arrival.
   An action "field=value" rewrites that field of the flit and keeps its CRC good. */
void jy_lane_plan(const char *text) {
  char copy[512];
  char *entry;
  char *rest;
  snprintf(copy, sizeof copy, "%s", text);
  for (entry = strtok_r(copy, ",", &rest); entry; entry = strtok_r(NULL, ",", &rest)) {
    char kind[16] = "";
    char action[16] = "flip";
    int side = -1;
    long long occurrence = 0;
    long long value = -1;
    fault_t *fault;
    if (fault_count == MAX_FAULTS) {
      model_error("lanes: more than %d planned faults", MAX_FAULTS);
      return;
    }
    if (sscanf(entry, "%d.%15[a-z].%lld.%15[a-z]=%lld", &side, kind, &occurrence, action, &value) < 3 || side < 0
        || side > 1 || occurrence < 1) {
      model_error("lanes: cannot read planned fault '%s'", entry);
      continue;
    }
    fault = &faults[fault_count];
    memset(fault, 0, sizeof *fault);
    fault->side = side;
    fault->kind = -1;
    fault->occurrence = occurrence;
    fault->fired_cycle = -1;
    fault->field = -1;
    for (int k = 0; k < NUM_KINDS; k++) {
      if (strcmp(kind, kind_names[k]) == 0) fault->kind = k;
    }
    for (int f = 0; f < NUM_FIELDS; f++) {
      if (strcmp(action, fields[f].name) == 0) fault->field = f;
    }
    if (fault->field >= 0) {
      /* A field fault needs a value that fits and a flit kind that carries the field */
      const field_t *field = &fields[fault->field];
      int kind_fits = fault->kind == field->kind || (field->kind == FK_PROTO && fault->kind == FK_FULL)
                      || (field->kind == MESSAGE_FIELD && side == 1 && fault->kind >= FK_CACHEREQ);
      fault->action = ACT_FIELD;
      fault->value = (unsigned)value;
      if (value < 0 || value >= (1ll << field->width) || !kind_fits) fault->kind = -1;
    } else if (strcmp(action, "flip") == 0) fault->action = ACT_FLIP;
    else if (strcmp(action, "malformed") == 0) fault->action = ACT_MALFORMED;
    else if (strcmp(action, "kill") == 0) fault->action = ACT_KILL;
    else if (strcmp(action, "mark") == 0) fault->action = ACT_MARK;
    else if (strcmp(action, "retryidle") == 0 && (fault->kind == FK_LLCRD || fault->kind == FK_INIT)) {
      fault->action = ACT_RETRY_IDLE;
    } else fault->kind = -1;
    if (fault->kind < 0) {
      model_error("lanes: cannot read planned fault '%s'", entry);
      continue;
    }
    model_note("lanes: planned fault %s on side %d at %s %lld", action, side, kind, occurrence);
    fault_count++;
  }
}

/* Queue a flip of one flit bit, found by its half-word's lane and arrival */
static void queue_flip(int side, unsigned flit_bit) {
  unsigned half = flit_bit / 16;
  wire_action_t *action;
  if (action_count[side] == MAX_ACTIONS) {
    model_error("lanes: too many wire actions on side %d", side);
    return;
  }
  action = &actions[side][action_count[side]++];
  action->action = ACT_FLIP;
  action->lane = current_lane[half];
  action->age = (int)(current_arrival[32] - current_arrival[half]);
  action->bit = 16 * current_high[half] + (int)(flit_bit % 16);
}

/* CRC change caused by one payload bit, which is the CRC of that bit alone from a zero start */
static unsigned crc_syndrome(unsigned payload_bit) {
  unsigned crc = 0;
  for (int bit = 511; bit >= 0; bit--) {
    unsigned feedback = ((crc >> 15) & 1) ^ ((unsigned)bit == payload_bit);
    crc = (crc << 1) & 0xffff;
    if (feedback) crc ^= CRC_POLY;
  }
  return crc;
}

/* Set bits of the flit just decoded to a value and flip the CRC bits they change */
static void rewrite_bits(int side, unsigned low, unsigned width, unsigned value) {
  unsigned syndrome = 0;
  if (mode256[side]) {
    rewrite_bits256(side, control_base + low, width, value);
    return;
  }
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = low + i;
    unsigned old = (planned_flit[bit / 32] >> (bit % 32)) & 1;
    if (old == ((value >> i) & 1)) continue;
    queue_flip(side, bit);
    syndrome ^= crc_syndrome(bit);
  }
  for (unsigned k = 0; k < 16; k++) {
    if ((syndrome >> k) & 1) queue_flip(side, 512 + k);
  }
}

/* Every message of a refused flit, and every one still owed chunks, is lost with the link */
static void refuse_flit(int side) {
  refusing[side] = 1;
  for (int i = 0; i < flit_messages.count; i++) {
    host_refused((int)msg_cls(flit_messages.hdr[i]) - 1, flit_messages.hdr[i]);
  }
  for (int i = 0; i < sides[side].owed_count; i++) {
    host_refused((int)msg_cls(sides[side].owed[i].hdr) - 1, sides[side].owed[i].hdr);
  }
}

/* First message of the planned class in this flit that the planned value changes, or -1. A flit without one
   is not counted, so that opcode=0 of memdata finds a MEM_WR_PTL and opcode=1 a MEM_WR. */
static int message_to_rewrite(const fault_t *fault) {
  const field_t *field = &fields[fault->field];
  unsigned cls = (unsigned)(fault->kind - FK_CACHEREQ + 1);
  uint64_t mask = ((1ull << field->width) - 1) << field->low;
  for (int i = 0; i < flit_messages.count; i++) {
    uint64_t hdr = flit_messages.hdr[i];
    if (flit_messages.bit[i] < 0 || msg_cls(hdr) != cls) continue;
    if ((hdr & mask) != ((uint64_t)fault->value << field->low)) return i;
  }
  return -1;
}

/* Rewrite a field of the first message of the planned class that it changes, and predict the device's outcome */
static void rewrite_message(int side, const fault_t *fault) {
  const field_t *field = &fields[fault->field];
  unsigned cls = (unsigned)(fault->kind - FK_CACHEREQ + 1);
  uint64_t mask = ((1ull << field->width) - 1) << field->low;
  int i = message_to_rewrite(fault);
  uint64_t hdr;
  uint64_t faulty;
  int be = (int)flit_bits(planned_flit, 2, 1);
  int sz = (int)flit_bits(planned_flit, 3, 1);
  unsigned cause;
  if (i < 0) {
    model_error("lanes: side %d flit has no class %u message for the planned %s", side, cls, field->name);
    return;
  }
  hdr = flit_messages.hdr[i];
  faulty = (hdr & ~mask) | ((uint64_t)fault->value << field->low);
  rewrite_bits(side, (unsigned)flit_messages.bit[i] + field->low, field->width, fault->value);
  cause = device_message_cause((int)cls - 1, faulty, sz, be);
  model_note("lanes: side %d message %016llx sent as %016llx in a flit with be %d sz %d, expected outcome cause %u",
             side, (unsigned long long)hdr, (unsigned long long)faulty, be, sz, cause);
  jy_model_set("fault_cause", cause);
  jy_model_set("fault_info", cause ? (int64_t)(faulty & 0xffffffffu) : 0);
  if (cause) {
    /* A refused write must lose an AXI write that was still expected, so that its AW fails the test */
    int write = (int)cls - 1 == CI_MEM_DATA;
    if (write && !device_axi_expected(1, msg_tag(hdr))) {
      model_error("lanes: refused write of tag %u had no AXI write expected", msg_tag(hdr));
    }
    refuse_flit(side);
    if (write && device_axi_expected(1, msg_tag(hdr))) {
      model_error("lanes: refused write of tag %u is still expected at AXI", msg_tag(hdr));
    }
  } else if (device_drops_memory((int)cls - 1, faulty)) {
    host_dropped((int)cls - 1, hdr);
    jy_model_set("fault_proto", PROTO_MEM_UNKNOWN_OPCODE);
  }
}

/* Turn a Retry.Req into a Retry.Ack that sets the far receiver's discard count to the planned value. The
   Retry.Ack claims the write pointer that the far end has reached and no free entries, so only Echo_Eseq can
   break a rule. The spans come from the flits seen at this transmitter, so a test must keep clear of their
   edges by more than the flits on the wire. */
static void req_to_ack(int side, unsigned discard) {
  side_t *self = &sides[side];
  unsigned period = self->wrap + 1;
  unsigned pointer = (unsigned)(self->retryable % period);
  unsigned echo = (pointer + period - discard % period) % period;
  int64_t since_ack = self->retryable - (ack_mark[side] >= 0 ? ack_mark[side] : 0);
  int64_t request_span = req_mark[!side] >= 0 ? self->retryable - req_mark[!side] : 256;
  int64_t span = since_ack < 256 ? since_ack : 256;
  unsigned cause = 0;
  if (request_span > 256) request_span = 256;
  if ((int64_t)discard < request_span || (int64_t)discard > span) cause = UE_RETRY_ACK;
  model_note("lanes: side %d Retry.Req sent as a Retry.Ack with Wr_Ptr %u, Echo_Eseq %u, discard count %u, "
             "request span %lld, span %lld, expected outcome cause %u", side, pointer, echo, discard,
             (long long)request_span, (long long)span, cause);
  rewrite_bits(side, 8, 4, RT_ACK);
  rewrite_bits(side, 16, 8, pointer);
  rewrite_bits(side, 24, 8, echo);
  rewrite_bits(side, 32, 8, 0);
  rewrite_bits(side, 40, 5, 0);
  jy_model_set("fault_cause", cause);
  jy_model_set("fault_info", cause ? (int64_t)((echo << 16) | (pointer << 8) | pointer) : 0);
  jy_model_set("fault_span", since_ack);
}

/* Rewrite one field; Full_Ack is split around the zero bit 3 of Acknowledge, with its bit 3 in Ak */
static void rewrite_field(int side, const fault_t *fault) {
  const field_t *field = &fields[fault->field];
  model_note("lanes: side %d %s set to %u", side, field->name, fault->value);
  if (field->kind == MESSAGE_FIELD) {
    rewrite_message(side, fault);
  } else if (mode256[side] && strcmp(field->name, "ak") == 0) {
    /* The trailer carries the whole acknowledgment count */
    rewrite_bits256(side, 1792 + 8, 8, fault->value);
  } else if (strcmp(field->name, "toack") == 0) {
    req_to_ack(side, fault->value);
  } else if (strcmp(field->name, "fullack") == 0) {
    rewrite_bits(side, 1, 1, (fault->value >> 3) & 1);
    rewrite_bits(side, 16, 3, fault->value & 7);
    rewrite_bits(side, 20, 4, fault->value >> 4);
  } else {
    rewrite_bits(side, field->low, field->width, fault->value);
  }
}

static void plan_flit(int side, unsigned kinds) {
  for (int i = 0; i < fault_count; i++) {
    fault_t *fault = &faults[i];
    if (fault->side != side || fault->fired_cycle >= 0 || !((kinds >> fault->kind) & 1)) continue;
    if (fault->action == ACT_FIELD && fields[fault->field].kind == MESSAGE_FIELD && message_to_rewrite(fault) < 0) {
      continue;
    }
    if (++fault->seen < fault->occurrence) continue;
    fault->fired_cycle = current_arrival[32];
    model_note("lanes: fault on side %d at %s %lld, flit ending at cycle %lld", side, kind_names[fault->kind],
               (long long)fault->occurrence, (long long)current_arrival[32]);
    if (fault->action == ACT_FLIP && mode256[side]) {
      flip_crc256(side);
    } else if (fault->action == ACT_FLIP) {
      /* Flip a CRC bit, so the payload stays legal and only the CRC check fails */
      queue_flip(side, 512 + model_below_in(RS_LANES, 16));
    } else if (fault->action == ACT_MALFORMED && mode256[side]) {
      /* Set the reserved bit 1 of the flit header and seal the flit again */
      if (fault->kind != FK_PROTO && fault->kind != FK_FULL) model_error("lanes: malformed fault needs a protocol flit");
      rewrite_bits256(side, 1792 + 1, 1, 1);
    } else if (fault->action == ACT_MALFORMED) {
      /* Set a reserved flit header bit and correct the CRC, so the flit passes the CRC and breaks the format */
      unsigned syndrome = crc_syndrome(40);
      if (fault->kind != FK_PROTO && fault->kind != FK_FULL) model_error("lanes: malformed fault needs a protocol flit");
      queue_flip(side, 40);
      for (unsigned k = 0; k < 16; k++) {
        if ((syndrome >> k) & 1) queue_flip(side, 512 + k);
      }
    } else if (fault->action == ACT_FIELD) {
      rewrite_field(side, fault);
    } else if (fault->action == ACT_RETRY_IDLE) {
      /* Make slot 0 a Retry.Idle control slot and keep the plain CRC of the retryable flit */
      rewrite_bits(side, 1, 1, 0);
      rewrite_bits(side, 4, 8, CT_RETRY | RT_IDLE << 4);
      for (unsigned low = 16; low < 112; low += 32) rewrite_bits(side, low, 32, 0);
    } else if (fault->action == ACT_KILL && action_count[side] < MAX_ACTIONS) {
      actions[side][action_count[side]].action = ACT_KILL;
      actions[side][action_count[side]].lane = -1;
      action_count[side]++;
    }
  }
}

/* Next wire action for the testbench: 0 none, 1 flip a bit of the word sent age cycles ago, 2 kill a lane */
int jy_lane_action(int side, int *lane, int *age, int *bit) {
  wire_action_t action;
  side &= 1;
  if (action_count[side] == 0) return 0;
  action = actions[side][0];
  memmove(&actions[side][0], &actions[side][1], (size_t)(action_count[side] - 1) * sizeof action);
  action_count[side]--;
  *lane = action.lane;
  *age = action.age;
  *bit = action.bit;
  return action.action == ACT_KILL ? 2 : 1;
}

/* Retryable flits of a side that the far end has had time to receive, and the side's wrap value */
int64_t lanes_delivered(int side) {
  int64_t cutoff = model_cycle - model_setting("wire_cycles", 40) - 10;
  unsigned count = sent_history[side].next < SENT_HISTORY ? sent_history[side].next : SENT_HISTORY;
  for (unsigned i = 1; i <= count; i++) {
    unsigned slot = (sent_history[side].next - i) % SENT_HISTORY;
    if (sent_history[side].cycle[slot] <= cutoff) return sent_history[side].count[slot];
  }
  return 0;
}

unsigned lanes_wrap(int side) { return sides[side].wrap; }

int64_t lanes_wrap_llcrds(int side) { return sides[side].wrap_llcrds; }

/* Planned faults that never fired, and the cover points that a test asks for */
int lanes_check_plan(void) {
  int failed = 0;
  for (int i = 0; i < fault_count; i++) {
    if (faults[i].fired_cycle < 0) {
      model_error("lanes: planned fault on side %d at %s %lld never fired (%lld seen)", faults[i].side,
                  kind_names[faults[i].kind], (long long)faults[i].occurrence, (long long)faults[i].seen);
      failed = 1;
    }
  }
  for (int side = 0; side < 2; side++) {
    side_t *self = &sides[side];
    model_note("lanes: side %d cover: at most %lld flits unacknowledged (wrap %u), %lld LLCRDs at the threshold "
               "across the far end's wrap, %lld credit-only LLCRDs (%lld in an outage), %lld cache-class credits "
               "returned", side, (long long)self->max_unacked, self->wrap, (long long)self->wrap_llcrds,
               (long long)self->credit_llcrds, (long long)self->outage_credit_llcrds, (long long)self->cache_credits);
  }
  model_note("lanes: cover: %lld cache tracker indices taken for another line while a write-back was owed",
             (long long)sides[0].index_reuse);
  for (int side = 0; side < 2; side++) {
    int phases = __builtin_popcountll(replay_phases[side]);
    model_note("lanes: side %d cover: replays timed from bit errors at %d of the 33 gearbox phases", side, phases);
    if (phases < model_setting("expect_phases", 0)) {
      model_error("lanes: side %d replays were timed from %d gearbox phases, the test needs %lld", side, phases,
                  (long long)model_setting("expect_phases", 0));
      failed = 1;
    }
  }
  model_note("lanes: cover: %lld flits sent while both ends had at most 4 replay entries beyond the empty one free",
             (long long)both_full);
  if (model_setting("expect_full", 0) && both_full == 0) {
    model_error("lanes: the two replay buffers were never nearly full at the same time");
    failed = 1;
  }
  if (model_setting("expect_full", 0)) {
    for (int side = 0; side < 2; side++) {
      if (sides[side].max_unacked < (int64_t)sides[side].wrap - 4) {
        model_error("lanes: side %d never had more than %lld flits unacknowledged, the test needs %u", side,
                    (long long)sides[side].max_unacked, sides[side].wrap - 4);
        failed = 1;
      }
    }
  }
  if (model_setting("expect_wrap_ack", 0) && sides[0].wrap_llcrds + sides[1].wrap_llcrds == 0) {
    model_error("lanes: no LLCRD at the Ack Force Threshold acknowledged flits across a sequence wrap");
    failed = 1;
  }
  /* 1: the device must send credit-only LLCRDs during an outage, 2: both ends must */
  if ((model_setting("expect_credit_llcrd", 0) >= 1 && sides[0].outage_credit_llcrds == 0)
      || (model_setting("expect_credit_llcrd", 0) >= 2 && sides[1].outage_credit_llcrds == 0)) {
    model_error("lanes: too few ends sent credit-only LLCRDs during the outage");
    failed = 1;
  }
  if (model_setting("expect_cache_credits", 0) && sides[1].cache_credits == 0) {
    model_error("lanes: the host end returned no cache-class credit");
    failed = 1;
  }
  if (model_setting("expect_reuse", 0) && sides[0].index_reuse == 0) {
    model_error("lanes: no cache tracker index was reused while its write-back was owed");
    failed = 1;
  }
  if (used256 || burst_count || sweep_count) failed |= lanes_check256();
  if (lanes_ide_final) failed |= lanes_ide_final();
  return failed;
}

/* Link encryption counts of the monitors, -1 where the test does not link them */
#ifdef __cplusplus
extern "C" {
#endif
int64_t jy_lane_ide_get(const char *name);
#ifdef __cplusplus
}
#endif

int64_t jy_lane_ide_get(const char *name) { return lanes_ide_get ? lanes_ide_get(name) : -1; }

/* Logical lane that a transmit lane has carried since the last start of data, 31 for none, -1 out of data */
int jy_lane_select(int side, int lane) {
  phy_t *phy = &phys[side & 1];
  if (!phy->data_mode) return -1;
  for (int n = 0; n < phy->width; n++) {
    if (phy->physical_of[n] == lane) return n;
  }
  return 31;
}

/* 256-byte flits */
#define F256_WORDS 64
#define F256_BYTES 256
#define F256_TRAILER 1792u
#define F256_CRC 1920u
#define CRC64_POLY 0x42F0E1EBA9EA3693ull
#define RETRY_CRC64_MARK 0x5AC396E10F87C3A5ull
#define ERROR_FLITS 16
#define MAX_PENDING 4096
#define MAX_BURSTS 32
#define MAX_SWEEPS 4

static uint8_t gf_exp[512];
static uint8_t gf_log[256];

static void gf_start(void) {
  unsigned x = 1;
  if (gf_exp[0]) return;
  for (int i = 0; i < 255; i++) {
    gf_exp[i] = (uint8_t)x;
    gf_log[x] = (uint8_t)i;
    x <<= 1;
    if (x & 0x100) x ^= 0x11D;
  }
  for (int i = 255; i < 512; i++) gf_exp[i] = gf_exp[i - 255];
}

static unsigned gf_mul(unsigned a, unsigned b) {
  if (a == 0 || b == 0) return 0;
  return gf_exp[gf_log[a] + gf_log[b]];
}

static unsigned flit256_byte(const uint32_t *flit, unsigned index) { return (flit[index / 4] >> (8 * (index % 4))) & 0xff; }

/* CRC-64 over bytes 0 to 239, flit bit 0 first, no reflection and no final XOR */
static uint64_t flit256_crc(const uint32_t *flit) {
  uint64_t crc = ~0ull;
  for (unsigned i = 0; i < F256_CRC; i++) {
    unsigned feedback = (unsigned)(crc >> 63) ^ ((flit[i / 32] >> (i % 32)) & 1);
    crc <<= 1;
    if (feedback) crc ^= CRC64_POLY;
  }
  return crc;
}

/* Check bytes of the four codewords: remainder of D(x) x^2 by x^2 + 3x + 2, first symbol highest */
static void flit256_check(const uint32_t *flit, uint8_t *check) {
  gf_start();
  for (unsigned c = 0; c < 4; c++) {
    unsigned high = 0;
    unsigned low = 0;
    for (unsigned j = 0; j < 62; j++) {
      unsigned feedback = flit256_byte(flit, 4 * j + c) ^ high;
      high = low ^ gf_mul(feedback, 3);
      low = gf_mul(feedback, 2);
    }
    check[c] = (uint8_t)high;
    check[c + 4] = (uint8_t)low;
  }
}

/* Set the CRC and the check bytes of a flit whose bytes 0 to 239 are final */
static void flit256_seal(uint32_t *flit, int retry) {
  uint8_t check[8];
  flit_set_bits64(flit, F256_CRC, flit256_crc(flit) ^ (retry ? RETRY_CRC64_MARK : 0));
  flit256_check(flit, check);
  for (unsigned k = 0; k < 8; k++) flit_set_bits(flit, 8 * (248 + k), 8, check[k]);
}

/* The flit carries its own check bytes and either CRC */
static int flit256_sealed(const uint32_t *flit, const uint8_t *check) {
  uint64_t crc = flit256_crc(flit);
  uint64_t received = flit_bits64(flit, F256_CRC);
  for (unsigned k = 0; k < 8; k++) {
    if (check[k] != flit256_byte(flit, 248 + k)) return 0;
  }
  return received == crc || received == (crc ^ RETRY_CRC64_MARK);
}

/* The flit being decoded, with the cycle of each of its words */
static struct {
  const uint32_t *flit;
  int64_t cycle[F256_WORDS];
  int64_t index;
  uint32_t rewritten[F256_WORDS];
  int rewrite;
  int retry;
  int kind_control;
} current256;

/* Wire errors placed on each transmitter's flits, by flit count since its start of data */
typedef struct {
  int64_t index;
  uint8_t bytes[F256_BYTES];
} flit_errors_t;
static flit_errors_t flit_errors[2][ERROR_FLITS];

/* Flips of words not yet sent */
typedef struct {
  int64_t cycle;
  int lane;
  int bit;
} pending_flip_t;
static pending_flip_t pending[2][MAX_PENDING];
static int pending_count[2];

/* Outcomes at each receiver, by the side whose flits they are */
static struct {
  int64_t corrected;
  int64_t uncorrectable;
  int64_t uncorrectable_retryable;
  int64_t replays_timed;
  int64_t log;
  int late;
  int64_t retry_idles_full;
  int64_t retry_idles_owed;
  int64_t ack_only;
  int64_t empty_with_owed;
  int64_t beats_one_class;
  int64_t beats_two_classes;
  int64_t beats_double_data;
  unsigned cut_beats;
  unsigned rx_phases;
} fec[2];

/* Acknowledgments of the host end held back from the device, for a full replay buffer */
static struct {
  int64_t at;
  int64_t idles;
  int active;
  int done;
  unsigned held;
  int64_t started;
} ack_hold = {-1, 16, 0, 0, 0, 0};

/* A flit that the end of data cut short, kept until the flit with its sequence number comes after a Retry.Ack */
static struct {
  int pending;
  int words;
  uint32_t sent[F256_WORDS];
  unsigned seq;
  int replayed;
  int before_init;
  int acked;
  int init_committed;
  int64_t cycle;
} cut[2];

/* A new session in the 528-bit mode ends a 256-byte flit cut before it, unless a Retry.Ack already asked for it */
static void drop_cut_at_session(int side) {
  if (!cut[side].acked) cut[side].pending = 0;
}

/* Cut flits by kind, each with a mask of the beats at which they were cut */
static struct {
  int64_t replayed;
  int64_t retry;
  int64_t init;
  int64_t owed;
  int64_t recovered;
  int64_t error;
  int64_t error_replayed;
  int64_t frames_broken;
  unsigned recovered_beats;
  unsigned replayed_beats;
  unsigned retry_frames;
  unsigned owed_beats;
  int owed_most;
} cuts[2];
static int frames_in_row[2];
static int window_frames;
static int window_closed;
static int cut_slot = -1;
static int cut_owed;

/* The last protocol flit of each transmitter, to check the flit in progress when its link layer went into error */
static struct {
  int64_t first;
  int64_t last;
  int64_t beat_cycle[4];
  unsigned ack;
  unsigned credits;
  unsigned header_beats;
  int new_flit;
  int checked;
} last_protocol[2];

static void publish256(int side) {
  char name[40];
  snprintf(name, sizeof name, "lanes_fec_corr_%d", side);
  jy_model_set(name, fec[side].corrected);
  snprintf(name, sizeof name, "lanes_fec_uncorr_%d", side);
  jy_model_set(name, fec[side].uncorrectable);
  snprintf(name, sizeof name, "lanes_fec_log_%d", side);
  jy_model_set(name, fec[side].log);
}

static void push_action(int side, int lane, int age, int bit) {
  if (action_count[side] == MAX_ACTIONS) {
    model_error("lanes: too many wire actions on side %d", side);
    return;
  }
  if (age >= (int)model_setting("wire_cycles", 40)) {
    model_error("lanes: a planned flip on side %d is %d cycles old and has left the wire", side, age);
    return;
  }
  actions[side][action_count[side]].action = ACT_FLIP;
  actions[side][action_count[side]].lane = lane;
  actions[side][action_count[side]].age = age;
  actions[side][action_count[side]].bit = bit;
  action_count[side]++;
}

static void release_pending(int side, int64_t cycle) {
  int kept = 0;
  for (int i = 0; i < pending_count[side]; i++) {
    pending_flip_t *flip = &pending[side][i];
    if (flip->cycle <= cycle) push_action(side, flip->lane, (int)(cycle - flip->cycle), flip->bit);
    else pending[side][kept++] = *flip;
  }
  pending_count[side] = kept;
}

/* Flip bit `bit` of the word that a transmitter sends on a physical lane in a cycle, now or later. Where the
   lane carries a logical lane of a 256-byte flit session, the flip is booked against its flit byte. */
static void flip_lane_bit(int side, int lane, int64_t cycle, unsigned bit) {
  phy_t *phy = &phys[side];
  if (phy->data_mode && mode256[side] && cycle >= data_start[side]) {
    for (int n = 0; n < phy->width; n++) {
      if (phy->physical_of[n] != lane) continue;
      int64_t word = (cycle - data_start[side]) * phy->width + n;
      int64_t index = word / F256_WORDS;
      unsigned byte = (unsigned)(4 * (word % F256_WORDS) + bit / 8);
      flit_errors_t *errors = &flit_errors[side][index % ERROR_FLITS];
      if (errors->index != index) {
        memset(errors->bytes, 0, sizeof errors->bytes);
        errors->index = index;
      }
      errors->bytes[byte] ^= (uint8_t)(1u << (bit % 8));
    }
  }
  if (cycle <= tap_cycle[side]) {
    push_action(side, lane, (int)(tap_cycle[side] - cycle), (int)bit);
  } else if (pending_count[side] < MAX_PENDING) {
    pending[side][pending_count[side]].cycle = cycle;
    pending[side][pending_count[side]].lane = lane;
    pending[side][pending_count[side]].bit = (int)bit;
    pending_count[side]++;
  } else {
    model_error("lanes: too many planned flips on side %d", side);
  }
}

/* Stream bit `offset` of a lane counted from bit 0 of its word in `cycle`, so bit i of the word of cycle t is
   stream bit 32t + i */
static void flip_stream_bit(int side, int lane, int64_t cycle, unsigned offset) {
  flip_lane_bit(side, lane, cycle + offset / 32, offset % 32);
}

/* Place a byte error on a byte of the flit being decoded */
static void flip_byte256(int side, unsigned byte, unsigned value) {
  phy_t *phy = &phys[side];
  unsigned word = byte / 4;
  int lane = phy->physical_of[word % (unsigned)phy->width];
  for (unsigned k = 0; k < 8; k++) {
    if ((value >> k) & 1) flip_lane_bit(side, lane, current256.cycle[word], 8 * (byte % 4) + k);
  }
}

/* Flip one bit of the flit being decoded, as the rewrite of a field needs */
static void queue_flip256(int side, unsigned flit_bit) {
  phy_t *phy = &phys[side];
  unsigned word = flit_bit / 32;
  int lane = phy->physical_of[word % (unsigned)phy->width];
  push_action(side, lane, (int)(tap_cycle[side] - current256.cycle[word]), (int)(flit_bit % 32));
}

static void rewrite_bits256(int side, unsigned low, unsigned width, unsigned value) {
  (void)side;
  if (!current256.rewrite) memcpy(current256.rewritten, current256.flit, sizeof current256.rewritten);
  current256.rewrite = 1;
  flit_set_bits(current256.rewritten, low, width, value);
}

/* Seal the rewritten flit again and send the bits that changed */
static void finish_rewrite256(int side) {
  if (!current256.rewrite) return;
  flit256_seal(current256.rewritten, current256.retry);
  for (unsigned bit = 0; bit < 2048; bit++) {
    unsigned old = (current256.flit[bit / 32] >> (bit % 32)) & 1;
    unsigned now = (current256.rewritten[bit / 32] >> (bit % 32)) & 1;
    if (old != now) queue_flip256(side, bit);
  }
  current256.rewrite = 0;
}

/* A CRC error that the FEC cannot correct: one bit in each of two CRC bytes of one codeword */
static void flip_crc256(int side) {
  unsigned codeword = model_below_in(RS_LANES, 4);
  flip_byte256(side, 240 + codeword, 1u << model_below_in(RS_LANES, 8));
  flip_byte256(side, 244 + codeword, 1u << model_below_in(RS_LANES, 8));
}

/* Bursts on one lane, and sweeps of error patterns over many flits */
enum { SW_BYTES, SW_BURSTS, SW_DOUBLE, SW_TRAILER, SW_TRAILER_DOUBLE, SW_SPREAD, NUM_SWEEP_TYPES };
static const char *const sweep_names[NUM_SWEEP_TYPES] = {"bytes", "bursts", "double", "trailer", "trailer2",
                                                         "spread"};

typedef struct {
  int side;
  int physical;
  int lane;
  int length;
  int offset;
  int kind;
  int64_t occurrence;
  int64_t seen;
  int done;
} burst_t;
static burst_t bursts[MAX_BURSTS];

typedef struct {
  int side;
  int type;
  int64_t count;
  int64_t gap;
  int lane;
  int64_t done[2];
  int64_t next_cycle;
  uint8_t offsets[2][256];
  int width[2];
} sweep_t;
static sweep_t sweeps[MAX_SWEEPS];

/* Entries "side.LANE.length.offset.when", LANE l<n> for a logical lane or p<n> for a physical one, and when
   either "cycle.N" (N cycles after the transmitter's first start of data) or "KIND.N" (the Nth flit of KIND) */
void jy_lane_bursts(const char *text) {
  char copy[1024];
  char *entry;
  char *rest;
  snprintf(copy, sizeof copy, "%s", text);
  for (entry = strtok_r(copy, ",", &rest); entry; entry = strtok_r(NULL, ",", &rest)) {
    burst_t burst;
    char which = 0;
    char kind[16] = "";
    long long occurrence = 0;
    memset(&burst, 0, sizeof burst);
    burst.kind = -2;
    if (burst_count == MAX_BURSTS
        || sscanf(entry, "%d.%c%d.%d.%d.%15[a-z].%lld", &burst.side, &which, &burst.lane, &burst.length,
                  &burst.offset, kind, &occurrence) != 7
        || burst.side < 0 || burst.side > 1 || (which != 'l' && which != 'p') || burst.length < 1
        || burst.length > 32 || burst.offset < 0 || occurrence < 0) {
      model_error("lanes: cannot read burst '%s'", entry);
      continue;
    }
    burst.physical = which == 'p';
    burst.occurrence = occurrence;
    if (strcmp(kind, "cycle") == 0) burst.kind = -1;
    for (int k = 0; k < NUM_KINDS; k++) {
      if (strcmp(kind, kind_names[k]) == 0) burst.kind = k;
    }
    if (burst.kind == -2 || (burst.kind >= 0 && occurrence < 1)) {
      model_error("lanes: cannot read burst '%s'", entry);
      continue;
    }
    model_note("lanes: planned burst of %d bits at offset %d on side %d %s lane %d at %s %lld", burst.length,
               burst.offset, burst.side, burst.physical ? "physical" : "logical", burst.lane, kind, occurrence);
    bursts[burst_count++] = burst;
  }
}

/* Entries "side.TYPE.count.gap[.lane]": count flits, each the first new protocol flit at least gap cycles after
   the last one, side 2 alternating from the host end's */
void jy_lane_sweeps(const char *text) {
  char copy[512];
  char *entry;
  char *rest;
  snprintf(copy, sizeof copy, "%s", text);
  for (entry = strtok_r(copy, ",", &rest); entry; entry = strtok_r(NULL, ",", &rest)) {
    sweep_t sweep;
    char type[16] = "";
    long long count = 0;
    long long gap = 0;
    int fields;
    memset(&sweep, 0, sizeof sweep);
    sweep.type = -1;
    fields = sscanf(entry, "%d.%15[a-z0-9].%lld.%lld.%d", &sweep.side, type, &count, &gap, &sweep.lane);
    for (int t = 0; t < NUM_SWEEP_TYPES; t++) {
      if (strcmp(type, sweep_names[t]) == 0) sweep.type = t;
    }
    if (sweep_count == MAX_SWEEPS || fields < 4 || sweep.side < 0 || sweep.side > 2 || sweep.type < 0 || count < 1
        || gap < 0 || sweep.lane < 0 || sweep.lane > 15) {
      model_error("lanes: cannot read sweep '%s'", entry);
      continue;
    }
    sweep.count = count;
    sweep.gap = gap;
    model_note("lanes: planned sweep of %lld %s errors on side %d, %lld cycles apart", count, type, sweep.side, gap);
    sweeps[sweep_count++] = sweep;
  }
}

/* Beat index of the word that a transmitter sends in its last tapped cycle, -1 out of data */
int jy_lane_beat(int side) {
  phy_t *phy = &phys[side & 1];
  if (!phy->data_mode || tap_cycle[side & 1] < data_start[side & 1]) return -1;
  return (int)(((tap_cycle[side & 1] - data_start[side & 1]) * phy->width / 16) % 4);
}

/* Replayed flits still to come from a transmitter in bits 7:0, Retry.Frame flits just sent in a row in bits 11:8,
   and chunks owed after its last flit in bits 19:12 */
int jy_lane_flit_state(int side) {
  side_t *self = &sides[side & 1];
  unsigned replays = self->unsynced ? 0 : self->replay_left < 255 ? self->replay_left : 255;
  unsigned owed = self->unsynced ? 0 : self->owed_chunks < 255 ? (unsigned)self->owed_chunks : 255;
  return (int)(replays | (unsigned)(frames_in_row[side & 1] & 15) << 8 | owed << 12);
}

/* One burst of `length` bits from stream bit `offset` of a lane, counted from its word in `cycle`. A sweep
   passes random inner bits, and a planned burst flips every bit. */
static void place_burst(int side, int lane, int64_t cycle, int offset, int length, int random_inside) {
  for (int k = 0; k < length; k++) {
    if (random_inside && k > 0 && k < length - 1 && !model_percent_in(RS_LANES, 50)) continue;
    flip_stream_bit(side, lane, cycle, (unsigned)(offset + k));
  }
}

static int burst_lane(const burst_t *burst) {
  phy_t *phy = &phys[burst->side];
  if (burst->physical) return burst->lane;
  if (burst->lane >= phy->width) return -1;
  return phy->physical_of[burst->lane];
}

/* Bursts planned on the flit being decoded */
static void plan_bursts256(int side, unsigned kinds) {
  for (int i = 0; i < burst_count; i++) {
    burst_t *burst = &bursts[i];
    int lane;
    if (burst->side != side || burst->done || burst->kind < 0 || !((kinds >> burst->kind) & 1)) continue;
    if (++burst->seen < burst->occurrence) continue;
    burst->done = 1;
    lane = burst_lane(burst);
    if (lane < 0) {
      model_error("lanes: burst on side %d has no lane %d at x%d", side, burst->lane, phys[side].width);
      continue;
    }

    /* The flit starts on every lane in the cycle of its first word */
    place_burst(side, lane, current256.cycle[0], burst->offset, burst->length, 0);
    model_note("lanes: burst of %d bits at offset %d on side %d lane %d, flit ending at cycle %lld", burst->length,
               burst->offset, side, lane, (long long)current256.cycle[F256_WORDS - 1]);
  }
}

/* Bursts planned at a cycle */
static void plan_cycle_bursts(int side, int64_t cycle) {
  for (int i = 0; i < burst_count; i++) {
    burst_t *burst = &bursts[i];
    int lane;
    if (burst->side != side || burst->done || burst->kind != -1) continue;
    if (cycle < phys[side].first_start + burst->occurrence) continue;
    burst->done = 1;
    lane = burst_lane(burst);
    if (lane < 0) {
      model_error("lanes: burst on side %d has no lane %d at x%d", side, burst->lane, phys[side].width);
      continue;
    }
    place_burst(side, lane, cycle, burst->offset, burst->length, 0);
    model_note("lanes: burst of %d bits at offset %d on side %d lane %d from cycle %lld", burst->length,
               burst->offset, side, lane, (long long)cycle);
  }
}

/* Two bad bytes in codeword `codeword`, the first in `beat` or among symbols low to high */
static void place_double(int side, unsigned codeword, unsigned low, unsigned high) {
  unsigned first = low + model_below_in(RS_LANES, high - low + 1);
  unsigned second = low + model_below_in(RS_LANES, high - low);
  if (second >= first) second++;
  if (high - low + 1 < 2 || second > high) second = first == 63 ? 0 : 63;
  flip_byte256(side, 4 * first + codeword, 1 + model_below_in(RS_LANES, 255));
  flip_byte256(side, 4 * second + codeword, 1 + model_below_in(RS_LANES, 255));
}

/* The next error pattern of each sweep that waits for this side's new protocol flit */
static void plan_sweeps256(int side, unsigned kinds, int *beat) {
  phy_t *phy = &phys[side];
  *beat = -1;
  if (!((kinds >> FK_PROTO) & 1)) return;
  for (int i = 0; i < sweep_count; i++) {
    sweep_t *sweep = &sweeps[i];
    int64_t step;
    int target_side = sweep->side == 2 ? (int)((sweep->done[0] + sweep->done[1]) % 2 == 0) : sweep->side;
    int uncorrectable = sweep->type == SW_DOUBLE || sweep->type == SW_TRAILER_DOUBLE;
    if (target_side != side || sweep->done[side] + (sweep->side == 2 ? sweep->done[!side] : 0) >= sweep->count
        || tap_cycle[side] < sweep->next_cycle) {
      continue;
    }
    if (uncorrectable && (sides[side].corrupt_pending || sides[side].replay_left || sides[!side].replay_left)) continue;
    step = sweep->done[side]++;
    sweep->next_cycle = tap_cycle[side] + sweep->gap;
    switch (sweep->type) {
      case SW_BYTES:
        /* Every byte with a single bit, then every byte with a random value */
        flip_byte256(side, (unsigned)(step % F256_BYTES),
                     step < F256_BYTES ? 1u << (step % 8) : 1 + model_below_in(RS_LANES, 255));
        break;
      case SW_BURSTS: {
        /* Bursts of 25 bits at every offset of the lane, then of random lengths up to 25 */
        int lane_bits = 32 * F256_WORDS / phy->width;
        int offset = (int)(step % lane_bits);
        int length = step < lane_bits ? 25 : 1 + (int)model_below_in(RS_LANES, 25);
        if (step < lane_bits) {
          sweep->offsets[side][offset] = 1;
          sweep->width[side] = step == 0 || sweep->width[side] == phy->width ? phy->width : -1;
        }
        place_burst(side, phy->physical_of[sweep->lane % phy->width], current256.cycle[0], offset, length,
                    step >= lane_bits);
        break;
      }
      case SW_DOUBLE: {
        /* Each codeword in turn, with its first bad byte in each beat in turn */
        unsigned codeword = (unsigned)(step % 4);
        *beat = (int)((step / 4) % 4);
        place_double(side, codeword, 16 * (unsigned)*beat, 16 * (unsigned)*beat + 15);
        break;
      }
      case SW_TRAILER:
        flip_byte256(side, 224 + (unsigned)(step % 32), 1 + model_below_in(RS_LANES, 255));
        break;
      case SW_SPREAD:
        /* One bit of byte 37k mod 256, which steps through every beat and codeword in turn */
        flip_byte256(side, (unsigned)((37 * step) % F256_BYTES), 1u << (step % 8));
        break;
      default:
        /* Two bytes of one codeword within the trailer, symbols 56 to 63 */
        place_double(side, (unsigned)(step % 4), 56, 63);
        *beat = 3;
        break;
    }
  }
}

/* Outcome of the errors placed on the flit being decoded: 0 none, 1 corrected, 2 uncorrectable */
static int evaluate256(int side, int64_t *log) {
  flit_errors_t *errors = &flit_errors[side][current256.index % ERROR_FLITS];
  unsigned bad[4] = {0};
  int first_byte[4] = {-1, -1, -1, -1};
  unsigned cw_err = 0;
  int outcome = 0;
  if (errors->index != current256.index) return 0;
  for (unsigned byte = 0; byte < F256_BYTES; byte++) {
    if (!errors->bytes[byte]) continue;
    bad[byte % 4]++;
    if (first_byte[byte % 4] < 0) first_byte[byte % 4] = (int)byte;
    cw_err |= 1u << (byte % 4);
  }
  if (!cw_err) return 0;
  outcome = 1;
  for (int c = 0; c < 4; c++) {
    if (bad[c] > 1) outcome = 2;
  }

  /* FEC_LOG: the byte of the lowest codeword that needed a correction, or UNCORR */
  *log = (1ll << 31) | ((int64_t)cw_err << 8);
  if (outcome == 2) {
    *log |= 1ll << 30;
  } else {
    for (int c = 0; c < 4; c++) {
      if (first_byte[c] >= 0) {
        *log |= first_byte[c];
        break;
      }
    }
  }
  return outcome;
}

/* Book the outcome of the errors on the flit just decoded */
static void finish256(int side, unsigned kinds, int error_beat) {
  side_t *self = &sides[side];
  int64_t log = 0;
  int outcome;
  plan_flit(side, kinds);
  plan_bursts256(side, kinds);
  finish_rewrite256(side);
  outcome = evaluate256(side, &log);
  if (outcome) {
    if (fec[side].corrected + fec[side].uncorrectable == 0) fec[side].log = log;
    if (outcome == 1) fec[side].corrected++;
    else fec[side].uncorrectable++;
    publish256(side);
  }

  /* Time the replay of an uncorrectable flit, from its last word at the receiver */
  if (outcome == 2 && !self->recent_replay && !self->corrupt_pending && !self->replay_left) {
    int64_t skew_max = 0;
    char name[32];
    self->corrupt_pending = 1;
    self->corrupt_seq = self->recent_seq;
    self->corrupt_last = current256.cycle[F256_WORDS - 1];
    self->corrupt_lane = self->last_lane;
    self->corrupt_phase = error_beat >= 0 ? error_beat : 0;
    if (!current256.retry) fec[side].uncorrectable_retryable++;
    snprintf(name, sizeof name, "skew_to_%s_%d", side ? "dev" : "far", self->last_lane);
    skew_max = model_setting(name, 0);
    fec[side].rx_phases |= 1u << ((current256.cycle[F256_WORDS - 1] + model_setting("wire_cycles", 40) + skew_max
                                   - data_start[!side]) & 3);
  }

  /* A corrected flit and every flit behind it until a control flit may reach the ports 2 cycles later */
  if (outcome == 1) fec[side].late = 1;
  if (fec[side].late && side == 1) {
    for (int i = 0; i < flit_messages.count; i++) {
      uint64_t hdr = flit_messages.hdr[i];
      if (flit_messages.bit[i] >= 0 && msg_cls(hdr) == CI_MEM_REQ_RSP + 1 && msg_op(hdr) == OP_MEM_RD) {
        measure_rx_late(msg_tag(hdr), 2);
      }
    }
  }
  if (current256.kind_control) fec[side].late = 0;
}

/* The beat just decoded: message and data limits per class */
static void close_beat(int side, const int *per_class, int headers, int new_flit) {
  side_t *self = &sides[side];
  int full = 0;
  if (headers > 8) model_error("lanes: side %d beat carries %d messages", side, headers);
  for (int c = 0; c < NUM_CLASSES; c++) {
    if (per_class[c] > 4) model_error("lanes: side %d beat carries %d messages of class %d", side, per_class[c], c);
    if (per_class[c] == 4) full++;
    if (self->completed_in_flit[c] > 2) {
      model_error("lanes: side %d beat completes %d data messages of class %d", side, self->completed_in_flit[c], c);
    }
    if (self->completed_in_flit[c] == 2 && new_flit) fec[side].beats_double_data++;
  }
  if (full >= 1 && new_flit) fec[side].beats_one_class++;
  if (full >= 2 && new_flit) fec[side].beats_two_classes++;
  memset(self->completed_in_flit, 0, sizeof self->completed_in_flit);
}

/* Protocol flit: 14 generic slots and the header in unit 14 */
static void take_protocol256(int side, const uint32_t *flit, int new_flit, unsigned *kinds) {
  side_t *self = &sides[side];
  const uint32_t *header = flit + F256_TRAILER / 32;
  int be = (int)flit_bits(header, 2, 1);
  int sz = (int)flit_bits(header, 3, 1);
  unsigned ack = flit_bits(header, 8, 8);
  unsigned credits = 0;
  int content = 0;
  int per_class[NUM_CLASSES] = {0};
  int headers = 0;
  int64_t last_cycle = current256.cycle[F256_WORDS - 1];
  if (!self->init_sent) model_error("lanes: side %d sent a protocol flit before INIT.Param", side);
  if (flit_bits(header, 1, 1) || flit_bits(header, 5, 3) || (flit_bits(header, 4, 1) && !ide_protected)
      || flit_bits(header, 58, 6) || flit_bits(header, 114, 14)) {
    model_error("lanes: side %d flit header has reserved bits set", side);
  }

  memset(self->completed_in_flit, 0, sizeof self->completed_in_flit);
  for (int c = 0; c < NUM_CLASSES; c++) credits += flit_bits(header, 64 + 10 * c, 10);
  last_protocol[side].first = current256.cycle[0];
  last_protocol[side].last = last_cycle;
  for (int m = 0; m < 4; m++) last_protocol[side].beat_cycle[m] = current256.cycle[16 * m];
  last_protocol[side].ack = ack;
  last_protocol[side].credits = credits;
  last_protocol[side].header_beats = 0;
  last_protocol[side].new_flit = new_flit;

  for (unsigned slot = 0; slot < 14; slot++) {
    unsigned format = flit_bits(header, 16 + 3 * slot, 3);
    int64_t first_cycle;
    if (slot % 4 == 0) {
      if (slot) close_beat(side, per_class, headers, new_flit);
      memset(per_class, 0, sizeof per_class);
      headers = 0;
      current_beat = (int)(slot / 4);
    }
    first_cycle = current256.cycle[16 * current_beat];
    if ((int)slot == cut_slot) cut_owed = self->owed_chunks;
    switch (format) {
      case SF_EMPTY:
        if (!slot_is_zero(flit, slot)) model_error("lanes: side %d empty slot %u is not zero", side, slot);
        if (self->owed_chunks && new_flit) fec[side].empty_with_owed++;
        break;
      case SF_MSG:
        if (self->owed_chunks) model_error("lanes: side %d put a header in slot %u with data owed", side, slot);
        for (unsigned half = 0; half < 2; half++) {
          uint64_t hdr = flit_bits64(flit, 128 * slot + 64 * half);
          if (msg_cls(hdr) == 0) {
            if (hdr) model_error("lanes: side %d empty half of slot %u is not zero", side, slot);
            continue;
          }
          take_header(side, hdr, 128 * slot + 64 * half, be, sz, first_cycle, last_cycle, new_flit);
          content = 1;
          headers++;
          last_protocol[side].header_beats |= 1u << current_beat;
          if (msg_cls(hdr) <= NUM_CLASSES) per_class[msg_cls(hdr) - 1]++;
        }
        break;
      case SF_DATA:
      case SF_BE:
        take_chunk(side, format == SF_BE, last_cycle, new_flit);
        content = 1;
        break;
      default:
        model_error("lanes: side %d slot %u has format %u", side, slot, format);
        break;
    }
  }
  close_beat(side, per_class, headers, new_flit);
  if (flit_bits(header, 16 + 3 * 14, 6)) model_error("lanes: side %d flit header has reserved bits set", side);

  /* Hold back the host end's acknowledgments, leaving one in a flit that carries nothing else, or give the held
     ones back */
  if (side == 1 && new_flit && (ack_hold.active || (ack_hold.done && ack_hold.held))) {
    unsigned sent = ack;
    if (ack_hold.active) {
      unsigned kept = !content && !credits && ack ? 1 : 0;
      ack_hold.held += ack - kept;
      ack = kept;
    } else {
      unsigned room = 255 - ack;
      unsigned back = ack_hold.held < room ? ack_hold.held : room;
      ack += back;
      ack_hold.held -= back;
    }
    if (ack != sent) rewrite_bits256(side, F256_TRAILER + 8, 8, ack);
  }

  /* Acknowledgments and credit returns of the trailer */
  if (new_flit) {
    int64_t period = (int64_t)sides[!side].wrap + 1;
    if (ack >= 16 && self->acks / period != (self->acks + ack) / period) {
      *kinds |= 1u << FK_WRAPACK;
      self->wrap_llcrds++;
    }
    self->acks += ack;
    if (ack) note_acks(side);
    for (int c = 0; c < NUM_CLASSES; c++) {
      unsigned returned = flit_bits(header, 64 + 10 * c, 10);
      self->returned[c] += returned;
      if (c <= CI_CACHE_DATA) self->cache_credits += returned;
    }
  }

  /* A flit with no message or chunk carries acknowledgments or credits, and only with room for an LLCRD */
  if (!content && new_flit) {
    int64_t free_before = (int64_t)self->wrap + 2 - occupancy(side);
    fec[side].ack_only++;
    if (!ack && !credits) model_error("lanes: side %d sent a protocol flit with nothing to carry", side);
    if (free_before < (ack ? 2 : 4)) {
      model_error("lanes: side %d sent a flit of only %s with %lld replay entries free", side,
                  ack ? "acknowledgments" : "credits", (long long)free_before);
    }
  }
}

/* At the device's next INIT.Param after its link layer went into error, with the error interrupt at cycle `at`: the
   flit on the lanes then was finished with no new message in the later beats and no acknowledgment or credit, and
   no protocol flit began after it */
static void check_error_flit(int side, int64_t at) {
  int in_progress = last_protocol[side].first <= at && last_protocol[side].last >= at;
  if (last_protocol[side].checked) return;
  last_protocol[side].checked = 1;
  model_note("lanes: side %d went into error with the interrupt at cycle %lld, its last protocol flit on the lanes "
             "from cycle %lld to %lld, acknowledging %u and returning %u credits, headers in beats %x", side,
             (long long)at, (long long)last_protocol[side].first, (long long)last_protocol[side].last,
             last_protocol[side].ack, last_protocol[side].credits, last_protocol[side].header_beats);
  if (last_protocol[side].first > at) {
    model_error("lanes: side %d began a protocol flit at cycle %lld, after its error interrupt at cycle %lld", side,
                (long long)last_protocol[side].first, (long long)at);
  }
  if (!in_progress) {
    if (model_setting("expect_error_flit", 0)) {
      model_error("lanes: side %d had no protocol flit on its lanes when its error interrupt rose", side);
    }
    return;
  }
  cuts[side].error++;
  if (!last_protocol[side].new_flit) cuts[side].error_replayed++;
  if (last_protocol[side].new_flit && (last_protocol[side].ack || last_protocol[side].credits)) {
    model_error("lanes: side %d finished the flit in progress at its error with %u acknowledgments and %u credits in "
                "its trailer", side, last_protocol[side].ack, last_protocol[side].credits);
  }
  for (int m = 0; m < 4; m++) {
    if (last_protocol[side].new_flit && last_protocol[side].beat_cycle[m] > at
        && ((last_protocol[side].header_beats >> m) & 1)) {
      model_error("lanes: side %d placed a new message in beat %d of the flit in progress at its error, sent at cycle "
                  "%lld after the interrupt", side, m, (long long)last_protocol[side].beat_cycle[m]);
    }
  }
}

/* The flit with a cut flit's sequence number after a Retry.Ack: the cut flit replayed, or a new flit where the cut
   flit was not retryable */
static void resolve_cut(int side, int match, const uint32_t *control) {
  int content = 0;
  int beat = cut[side].words / 16;
  int init = current256.kind_control && ctl_type(control) == CT_INIT;
  for (int k = 0; k < cut[side].words; k++) content |= cut[side].sent[k] != 0;
  cut[side].pending = 0;
  model_note("lanes: side %d sequence number %u after the restart %s the %d words sent before the cut%s", side,
             cut[side].seq, match ? "repeats" : "differs from", cut[side].words, content ? "" : ", which were zero");
  if (!match) {
    if (content) {
      model_error("lanes: side %d sent sequence number %u after the restart, but not the flit cut with it at "
                  "cycle %lld", side, cut[side].seq, (long long)cut[side].cycle);
    }
    return;
  }
  /* Zero words prove nothing, because the lane transmitter fills with Retry.Idle beats */
  if (!content && !(init && cut[side].init_committed)) return;
  cuts[side].recovered++;
  cuts[side].recovered_beats |= 1u << beat;
  if (init) cuts[side].init++;
  model_note("lanes: side %d sends again the %s flit cut at beat %d at cycle %lld, sequence number %u", side,
             init ? "INIT.Param" : cut[side].replayed ? "replayed" : "protocol", beat, (long long)cut[side].cycle,
             cut[side].seq);
}

/* Chunks owed at the first beat that the cut dropped, from the flit sent again */
static void cut_owed_check(int side) {
  if (cut_slot < 0) return;
  model_note("lanes: side %d owed %d chunks at beat %d of the cut flit", side, cut_owed, cut_slot / 4);
  if (cut_owed > 0) {
    cuts[side].owed++;
    cuts[side].owed_beats |= 1u << (cut_slot / 4);
    if (cut_owed > cuts[side].owed_most) cuts[side].owed_most = cut_owed;
  }
  cut_slot = -1;
}

/* Decode one 256-byte flit that a transmitter sent */
static void lanes_flit256(int side, const uint32_t *flit, int64_t index) {
  side_t *self = &sides[side];
  const uint32_t *control = flit + F256_TRAILER / 32;
  uint64_t crc = flit256_crc(flit);
  uint64_t received = flit_bits64(flit, F256_CRC);
  uint8_t check[8];
  unsigned kinds = 0;
  int new_flit;
  int error_beat = -1;
  int64_t skew_max = -1;
  unsigned sequence;
  uint32_t plain[F256_WORDS];

  monitors_active = 1;
  current256.flit = flit;
  planned_flit = control;
  current256.index = index;
  current256.rewrite = 0;
  current256.kind_control = (int)flit_bits(control, 0, 1);
  current256.retry = received == (crc ^ RETRY_CRC64_MARK);
  current_arrival[32] = current256.cycle[F256_WORDS - 1];
  self->flits++;
  flit_messages.count = 0;

  /* Every lane carries the last word, so the most skewed one arrives last */
  for (int n = 0; n < phys[side].width; n++) {
    char name[32];
    int lane = phys[side].physical_of[n];
    snprintf(name, sizeof name, "skew_to_%s_%d", side ? "dev" : "far", lane);
    if (model_setting(name, 0) > skew_max) {
      skew_max = model_setting(name, 0);
      self->last_lane = lane;
    }
  }

  /* A session that does not start with a sealed 256-byte flit is not decoded further */
  flit256_check(flit, check);
  if (index == 0 && !flit256_sealed(flit, check)) {
    model_error("lanes: side %d starts its session without a sealed 256-byte flit, so the two ends disagree on "
                "the flit size", side);
    phys[side].flits256 = -1;
    return;
  }
  for (unsigned k = 0; k < 8; k++) {
    if (check[k] != flit256_byte(flit, 248 + k)) {
      model_error("lanes: side %d sent check byte %u as %02x, expected %02x", side, 248 + k, flit256_byte(flit, 248 + k),
                  check[k]);
      return;
    }
  }
  if (current256.kind_control) {
    for (unsigned word = 0; word < F256_TRAILER / 32; word++) {
      if (flit[word]) {
        model_error("lanes: side %d control flit has a slot that is not zero", side);
        break;
      }
    }
  }

  /* Retry flits take no sequence number and may appear anywhere */
  if (current256.retry) {
    self->recent_seq = (unsigned)(self->retryable % (self->wrap + 1));
    self->recent_replay = self->replay_left != 0;
    if (!current256.kind_control) model_error("lanes: side %d flit with the Retry CRC is no control flit", side);
    control_base = F256_TRAILER;
    take_control(side, control, 1, &kinds);

    /* A run of fewer than four Retry.Frame flits ends where a Retry flit in progress was finished as Retry.Idle */
    if (frames_in_row[side] && frames_in_row[side] < 4 && ((kinds >> FK_IDLE) & 1)) {
      cuts[side].frames_broken++;
      model_note("lanes: side %d sends Retry.Idle after %d Retry.Frame flits", side, frames_in_row[side]);
    }
    frames_in_row[side] = (kinds >> FK_FRAME) & 1 ? frames_in_row[side] + 1 : 0;
    if ((kinds >> FK_REQ) & 1) {
      jy_model_set(side ? "lanes_req_at_1" : "lanes_req_at_0", current256.cycle[F256_WORDS - 1]);
    }

    /* Retry.Frame flits of the device after the cycle a test watches from, until its link layer restarts */
    if (side == 0 && ((kinds >> FK_FRAME) & 1) && !window_closed && model_setting("window_at", 0) > 0
        && current256.cycle[0] > model_setting("window_at", 0)) {
      window_frames++;
    }
    if (((kinds >> FK_ACK) & 1) && cut[side].pending && !cut[side].acked) {
      cut[side].acked = 1;
      cut[side].init_committed = cut[side].before_init && !self->init_sent && flit_bits(control, 16, 8) == 1;
    }
    if (((kinds >> FK_IDLE) & 1) && occupancy(side) >= (int64_t)self->wrap - 3) {
      fec[side].retry_idles_full++;

      /* Count those sent while this side owed the far end acknowledgments for flits it had received */
      if (lanes_delivered(!side) > self->acks) fec[side].retry_idles_owed++;
    }
    self->control_flits++;
    if (lanes_ide_kind) lanes_ide_kind(side, 2, self->messages);
    finish256(side, kinds, -1);
    control_base = 0;
    return;
  }
  if (received != crc) {
    model_error("lanes: side %d sent a flit with CRC %016llx, expected %016llx", side, (unsigned long long)received,
                (unsigned long long)crc);
    return;
  }
  frames_in_row[side] = 0;

  /* After a retrain decoding waits for a Retry.Ack or the INIT.Param of a new session */
  if (self->unsynced) {
    if (current256.kind_control && flit_bits(control, 4, 4) == CT_INIT && flit_bits(control, 112, 16) == CTL_MARKER) {
      self->unsynced = 0;
      self->owed_count = 0;
      self->owed_chunks = 0;
      self->replay_left = 0;
    } else {
      self->skipped++;
      return;
    }
  }

  /* End the device's watched window, check its flit in progress at an error and drop a cut flit at a new session */
  if (current256.kind_control && ctl_type(control) == CT_INIT) {
    if (side == 0 && model_setting("window_at", 0) > 0) window_closed = 1;
    int64_t error_at = side == 0 ? model_setting("device_error_at", 0) : 0;
    if (error_at > 0) check_error_flit(side, error_at);
    if (!cut[side].acked) cut[side].pending = 0;
  }

  /* After a Retry.Ack the flit with a cut flit's sequence number must repeat it */
  if (cut[side].pending && cut[side].acked
      && (self->replay_left ? self->replay_seq : (unsigned)(self->retryable % (self->wrap + 1))) == cut[side].seq) {
    int match = memcmp(flit, cut[side].sent, (size_t)cut[side].words * sizeof flit[0]) == 0;
    resolve_cut(side, match, control);
    if (match && !current256.kind_control) cut_slot = 4 * (cut[side].words / 16);
  }

  /* Keep the owed chunks at the start of every sequence number for a replay */
  if (self->replay_left == 0) {
    unsigned sequence = (unsigned)(self->retryable % (self->wrap + 1)) & 255;
    self->history_count[sequence] = self->owed_count;
    self->history_chunks[sequence] = self->owed_chunks;
    memcpy(self->history[sequence], self->owed, sizeof self->owed);
  }
  if (self->replay_left && self->corrupt_pending && self->replay_seq == self->corrupt_seq) {
    measure_replay(side, self->corrupt_last, self->corrupt_lane, current256.cycle[F256_WORDS - 1], self->last_lane);
    replay_phases[side] |= 1ull << self->corrupt_phase;
    fec[side].replays_timed++;
    self->corrupt_pending = 0;
  }
  self->recent_seq = (unsigned)(self->retryable % (self->wrap + 1));
  self->recent_replay = self->replay_left != 0;

  /* Replayed flits repeat messages that were counted once */
  new_flit = self->replay_left == 0;
  sequence = new_flit ? (unsigned)(self->retryable % (self->wrap + 1)) : self->replay_seq;
  if (!new_flit) {
    self->replay_left--;
    self->replay_seq = (self->replay_seq + 1) % (self->wrap + 1);
    kinds |= 1u << FK_REPLAY;
  } else {
    if (self->retryable > (int64_t)self->wrap && self->retryable % (self->wrap + 1) == 0) kinds |= 1u << FK_WRAP;
    self->retryable++;
    sent_history[side].cycle[sent_history[side].next % SENT_HISTORY] = current256.cycle[F256_WORDS - 1];
    sent_history[side].count[sent_history[side].next % SENT_HISTORY] = self->retryable;
    sent_history[side].next++;
  }

  /* Decrypt a protected flit before decoding it */
  ide_protected = 0;
  ide_first_cycle = current256.cycle[0];
  if (lanes_ide_flit && !current256.kind_control) {
    memcpy(plain, flit, sizeof plain);
    ide_protected = lanes_ide_flit(side, plain, 1, 0, sequence, new_flit, current256.cycle[0]);
    if (ide_protected & 2) kinds |= 1u << FK_IDEFIRST;
  }

  if (current256.kind_control) {
    control_base = F256_TRAILER;
    if (new_flit) take_control(side, control, 0, &kinds);
    self->control_flits++;
  } else {
    take_protocol256(side, ide_protected ? plain : flit, new_flit, &kinds);
    cut_owed_check(side);
    self->protocol_flits++;
    if (new_flit) kinds |= 1u << FK_PROTO;
    for (int i = 0; i < flit_messages.count; i++) {
      unsigned cls = msg_cls(flit_messages.hdr[i]);
      if (flit_messages.bit[i] >= 0 && cls >= 1 && cls <= NUM_CLASSES) kinds |= 1u << (FK_CACHEREQ + cls - 1);
    }
    if (new_flit && occupancy(side) >= (int64_t)self->wrap - 4) kinds |= 1u << FK_FULL;
  }
  if (lanes_ide_kind && new_flit) {
    lanes_ide_kind(side, ide_protected ? 0 : (kinds >> FK_IDEMAC) & 1 ? 1 : 3, self->messages);
  }
  ide_protected = 0;
  check_credits(side);
  if (new_flit) plan_sweeps256(side, kinds, &error_beat);
  finish256(side, kinds, error_beat);
  control_base = 0;
}

/* Start of data: the session's flit size, and a clean slate for the flits of this transmitter */
static void start_data256(int side) {
  phy_t *phy = &phys[side];
  mode256[side] = (int)model_setting("lanes_flit256", 0);
  phy->count256 = 0;
  phy->flits256 = 0;
  if (!phy->first_start) phy->first_start = data_start[side];
  for (int i = 0; i < ERROR_FLITS; i++) flit_errors[side][i].index = -1;
  if (mode256[side]) model_note("lanes: side %d sends 256-byte flits", side);
  used256 |= mode256[side];
  if (side == 1 && ack_hold.at < 0) {
    ack_hold.at = model_setting("ack_hold_at", -1);
    ack_hold.idles = model_setting("ack_hold_idles", 16);
  }
}

/* Out of data: a flit cut short stays unknown, and flips of words that were never sent are dropped */
static void stop_data256(int side, int64_t cycle) {
  phy_t *phy = &phys[side];
  if (mode256[side] && phy->count256) {
    side_t *self = &sides[side];
    int beats = phy->count256 / 16;
    int content = 0;
    fec[side].cut_beats |= 1u << beats;
    model_note("lanes: side %d stops sending data after %d words of a flit (beat %d) at cycle %lld", side,
               phy->count256, beats, (long long)cycle);

    /* Keep the words sent, unless an earlier cut still waits for its Retry.Ack */
    for (int k = 0; k < phy->count256; k++) content |= phy->words256[k] != 0;
    if (!self->unsynced) {
      cut[side].pending = 1;
      cut[side].words = phy->count256;
      memcpy(cut[side].sent, phy->words256, sizeof cut[side].sent);
      cut[side].replayed = self->replay_left != 0;
      cut[side].seq = cut[side].replayed ? self->replay_seq : (unsigned)(self->retryable % (self->wrap + 1));
      cut[side].before_init = !self->init_sent;
      cut[side].acked = 0;
      cut[side].init_committed = 0;
      cut[side].cycle = cycle;
      model_note("lanes: side %d cut flit has sequence number %u%s", side, cut[side].seq,
                 cut[side].replayed ? ", in a replay" : "");
      if (cut[side].replayed) {
        cuts[side].replayed++;
        cuts[side].replayed_beats |= 1u << beats;
      }
    }

    /* Retry.Frame flits come four in a row and then a Retry.Req or Retry.Ack, so a flit after one is a Retry flit */
    if (frames_in_row[side] && !content) {
      cuts[side].retry++;
      cuts[side].retry_frames |= 1u << frames_in_row[side];
      model_note("lanes: side %d cuts a Retry flit after %d Retry.Frame flits", side, frames_in_row[side]);
    }
  }
  frames_in_row[side] = 0;
  if (side == 0 && model_setting("window_at", 0) > 0) window_closed = 1;
  phy->count256 = 0;
  pending_count[side] = 0;
}

/* Descramble one cycle's words into the flit in progress */
static void take_words256(int side, int64_t cycle, const svBitVecVal *words) {
  phy_t *phy = &phys[side];
  plan_cycle_bursts(side, cycle);
  for (int n = 0; n < phy->width; n++) {
    int lane = phy->physical_of[n];
    phy->words256[phy->count256] = (lane >= 0 ? words[lane] : 0) ^ keystream(&phy->lfsr[n]);
    phy->cycles256[phy->count256] = cycle;
    phy->count256++;
  }
  phy->data_words++;

  /* Hold back the host end's acknowledgments from the planned cycle until the device has sent enough
     Retry.Idle flits with a full buffer, then give them back */
  if (side == 1 && ack_hold.at >= 0 && !ack_hold.active && !ack_hold.done && cycle >= phy->first_start + ack_hold.at) {
    ack_hold.active = 1;
    ack_hold.started = cycle;
    model_note("lanes: the host end's acknowledgments are held back from cycle %lld", (long long)cycle);
  }
  if (side == 1 && ack_hold.active
      && (fec[0].retry_idles_full >= ack_hold.idles || cycle - ack_hold.started > 50000)) {
    ack_hold.active = 0;
    ack_hold.done = 1;
    model_note("lanes: %u held acknowledgments go back from cycle %lld, after %lld Retry.Idle flits with a full "
               "buffer", ack_hold.held, (long long)cycle, (long long)fec[0].retry_idles_full);
  }

  if (phy->count256 == F256_WORDS) {
    memcpy(current256.cycle, phy->cycles256, sizeof current256.cycle);
    if (phy->flits256 >= 0) lanes_flit256(side, phy->words256, phy->flits256);
    if (phy->flits256 >= 0) phy->flits256++;
    phy->count256 = 0;
  }
}

/* Cut flits: each one that held messages was sent again, and the kinds of cut that a test asks for happened */
static int check_cuts(void) {
  static const char *const names[] = {"a flit in a replay", "a Retry flit", "INIT.Param", "a flit with chunks owed",
                                      "a flit sent again after the restart", "a Retry.Frame run ended early",
                                      "a replayed flit in progress at an error"};
  int64_t want = model_setting("expect_cut", 0);
  int64_t beat = model_setting("expect_cut_beat", -1);
  int64_t frames = model_setting("expect_cut_frames", -1);
  int failed = 0;
  for (int side = 0; side < 2; side++) {
    int content = 0;
    model_note("lanes: side %d cover: cut flits sent again %lld (beats %x), cuts in a replay %lld (beats %x), Retry "
               "flits cut %lld (after Retry.Frame runs %x), INIT.Param cut %lld, flits cut with chunks owed %lld (beats "
               "%x, at most %d), flits in progress at an error %lld (%lld replayed), Retry.Frame runs ended early "
               "%lld", side, (long long)cuts[side].recovered,
               cuts[side].recovered_beats, (long long)cuts[side].replayed, cuts[side].replayed_beats,
               (long long)cuts[side].retry, cuts[side].retry_frames, (long long)cuts[side].init,
               (long long)cuts[side].owed, cuts[side].owed_beats, cuts[side].owed_most, (long long)cuts[side].error,
               (long long)cuts[side].error_replayed, (long long)cuts[side].frames_broken);
    for (int k = 0; cut[side].pending && k < cut[side].words; k++) content |= cut[side].sent[k] != 0;
    if (content) {
      model_error("lanes: side %d never sent again the flit cut at cycle %lld", side, (long long)cut[side].cycle);
      failed = 1;
    }
  }

  if (model_setting("expect_window", 0)) {
    model_note("lanes: cover: %d Retry.Frame flits from the device after cycle %lld until its link layer restarted",
               window_frames, (long long)model_setting("window_at", 0));
  }
  if (model_setting("expect_window", 0) && (model_setting("window_at", 0) == 0 || !window_closed || window_frames)) {
    model_error("lanes: the device sent %d Retry.Frame flits after cycle %lld before its link layer restarted%s",
                window_frames, (long long)model_setting("window_at", 0), window_closed ? "" : ", which it never did");
    failed = 1;
  }
  if (model_setting("expect_error_flit", 0) && cuts[0].error == 0) {
    model_error("lanes: no flit of the device was in progress on its lanes at its error");
    failed = 1;
  }

  /* The device's flits must show each kind of cut asked for, at the beat asked for */
  for (int kind = 0; kind < 7; kind++) {
    int64_t counts[] = {cuts[0].replayed,  cuts[0].retry,         cuts[0].init,          cuts[0].owed,
                        cuts[0].recovered, cuts[0].frames_broken, cuts[0].error_replayed};
    unsigned beats[] = {cuts[0].replayed_beats, cuts[0].retry_frames, ~0u, cuts[0].owed_beats,
                        cuts[0].recovered_beats, ~0u, ~0u};
    int64_t place = kind == 1 ? frames : beat;
    if (!((want >> kind) & 1)) continue;
    if (counts[kind] == 0 || (place >= 0 && !((beats[kind] >> place) & 1))) {
      model_error("lanes: the device's lanes show no cut of %s%s", names[kind],
                  place >= 0 && beats[kind] != ~0u ? " at the place asked for" : "");
      failed = 1;
    }
  }
  return failed;
}

/* Checks and cover points of the 256-byte mode at the end of the test */
int lanes_check256(void) {
  int failed = 0;
  for (int side = 0; side < 2; side++) {
    model_note("lanes: side %d cover: %lld flits corrected and %lld uncorrectable at the far receiver (%lld of them "
               "retryable, %lld replays timed), %lld beats with four messages of one class, %lld with four of two "
               "classes, %lld completing two data messages of one class, %lld flits of only acknowledgments or "
               "credits, %lld Retry.Idle flits with a full buffer, %lld empty slots with data owed, cut flits after "
               "beats %x, receive phases %x", side, (long long)fec[side].corrected, (long long)fec[side].uncorrectable,
               (long long)fec[side].uncorrectable_retryable, (long long)fec[side].replays_timed,
               (long long)fec[side].beats_one_class, (long long)fec[side].beats_two_classes,
               (long long)fec[side].beats_double_data, (long long)fec[side].ack_only,
               (long long)fec[side].retry_idles_full, (long long)fec[side].empty_with_owed, fec[side].cut_beats,
               fec[side].rx_phases);
  }
  failed |= check_cuts();
  for (int i = 0; i < burst_count; i++) {
    if (!bursts[i].done) {
      model_error("lanes: planned burst %d on side %d never placed", i, bursts[i].side);
      failed = 1;
    }
  }
  for (int i = 0; i < sweep_count; i++) {
    int64_t done = sweeps[i].done[0] + sweeps[i].done[1];
    /* A burst sweep must cover every bit offset of a lane in a flit at one width */
    for (int side = 0; side < 2 && sweeps[i].type == SW_BURSTS; side++) {
      int covered = 0;
      int lane_bits = sweeps[i].width[side] > 0 ? 32 * F256_WORDS / sweeps[i].width[side] : 0;
      if (sweeps[i].done[side] == 0) continue;
      for (int offset = 0; offset < 256; offset++) covered += sweeps[i].offsets[side][offset];
      model_note("lanes: cover: bursts of 25 bits on side %d's lanes at %d of the %d bit offsets of a lane at x%d",
                 side, covered, lane_bits, sweeps[i].width[side]);
      if (lane_bits == 0 || covered < lane_bits) {
        model_error("lanes: bursts on side %d's lanes covered %d bit offsets of a lane, at x%d", side, covered,
                    sweeps[i].width[side]);
        failed = 1;
      }
    }
    model_note("lanes: sweep of %s errors placed %lld of %lld", sweep_names[sweeps[i].type], (long long)done,
               (long long)sweeps[i].count);
    if (done < sweeps[i].count) {
      model_error("lanes: sweep of %s errors placed only %lld of %lld", sweep_names[sweeps[i].type], (long long)done,
                  (long long)sweeps[i].count);
      failed = 1;
    }
  }

  /* Corrections need no retry, and every uncorrectable flit is caught and replayed */
  if (model_setting("expect_no_retry", 0)) {
    int pass = !sides[0].retry_reqs && !sides[1].retry_reqs && !fec[0].uncorrectable && !fec[1].uncorrectable;
    model_note("measure: %lld and %lld flits toward the host end and the device with one bad byte per codeword, "
               "%lld and %lld Retry.Req, target every one corrected with no retry: %s", (long long)fec[0].corrected,
               (long long)fec[1].corrected, (long long)sides[1].retry_reqs, (long long)sides[0].retry_reqs,
               pass ? "PASS" : "FAIL");
    if (!pass) {
      model_error("lanes: %lld and %lld Retry.Req flits sent where every error is corrected",
                  (long long)sides[0].retry_reqs, (long long)sides[1].retry_reqs);
      failed = 1;
    }
  }
  if (model_setting("expect_retried", 0)) {
    int pass = 1;
    for (int side = 0; side < 2; side++) {
      pass &= fec[side].replays_timed >= fec[side].uncorrectable_retryable
              && sides[!side].retry_reqs >= fec[side].uncorrectable;
    }
    model_note("measure: %lld and %lld uncorrectable flits toward the host end and the device, %lld and %lld "
               "Retry.Req, %lld and %lld replays, target every one caught and retried: %s",
               (long long)fec[0].uncorrectable, (long long)fec[1].uncorrectable, (long long)sides[1].retry_reqs,
               (long long)sides[0].retry_reqs, (long long)fec[0].replays_timed, (long long)fec[1].replays_timed,
               pass ? "PASS" : "FAIL");
    for (int side = 0; side < 2; side++) {
      if (fec[side].replays_timed < fec[side].uncorrectable_retryable
          || sides[!side].retry_reqs < fec[side].uncorrectable) {
        model_error("lanes: side %d had %lld uncorrectable flits, %lld of them retryable, but %lld replays and %lld "
                    "Retry.Req from the far end", side, (long long)fec[side].uncorrectable,
                    (long long)fec[side].uncorrectable_retryable, (long long)fec[side].replays_timed,
                    (long long)sides[!side].retry_reqs);
        failed = 1;
      }
    }
  }
  if (model_setting("expect_fec", 0) && fec[0].corrected + fec[1].corrected + fec[0].uncorrectable
                                                + fec[1].uncorrectable == 0) {
    model_error("lanes: no flit met a wire error");
    failed = 1;
  }
  /* Full beats must reach the device's receive queues, so only the host end's beats count */
  if (model_setting("expect_beat_full", 0) >= 1) {
    model_note("lanes: cover: %lld beats toward the device with four messages of one class, %lld with four of each "
               "of two classes", (long long)fec[1].beats_one_class, (long long)fec[1].beats_two_classes);
  }
  if (model_setting("expect_beat_full", 0) >= 1 && fec[1].beats_one_class == 0) {
    model_error("lanes: no beat toward the device carried four messages of one class");
    failed = 1;
  }
  if (model_setting("expect_beat_full", 0) >= 2 && fec[1].beats_two_classes == 0) {
    model_error("lanes: no beat toward the device carried four messages of each of two classes");
    failed = 1;
  }
  if (model_setting("ack_hold_at", -1) >= 0) {
    model_note("lanes: cover: %lld Retry.Idle flits from the device with a full buffer, %lld of them while it owed "
               "acknowledgments", (long long)fec[0].retry_idles_full, (long long)fec[0].retry_idles_owed);
  }
  if (model_setting("ack_hold_at", -1) >= 0 && fec[0].retry_idles_owed == 0) {
    model_error("lanes: the device sent no Retry.Idle flit with a full buffer while it owed acknowledgments");
    failed = 1;
  }
  if (model_setting("ack_hold_at", -1) >= 0 && fec[0].retry_idles_full < model_setting("ack_hold_idles", 16)) {
    model_error("lanes: the device sent %lld Retry.Idle flits with a full buffer while acknowledgments were held, "
                "the test needs %lld", (long long)fec[0].retry_idles_full, (long long)model_setting("ack_hold_idles", 16));
    failed = 1;
  }
  if (ack_hold.held) {
    model_error("lanes: %u held acknowledgments were never given back", ack_hold.held);
    failed = 1;
  }
  return failed;
}
