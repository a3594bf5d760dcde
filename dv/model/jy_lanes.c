/* Jerycho-C2C reference model, flit monitors on the lanes */

#pragma GCC optimize("O2")

#include <stdlib.h>
#include "jy_model.h"

#define FLIT_WORDS 17
#define CRC_POLY 0x8BB7u
#define CRC_INIT 0xFFFFu
#define RETRY_CRC_MARK 0x5AC3u
#define CTL_MARKER 0xC35Au
#define MAX_OWED 64

enum { SF_EMPTY, SF_MSG, SF_DATA, SF_BE };
enum { CT_LLCRD, CT_RETRY, CT_INIT };
enum { RT_IDLE, RT_REQ, RT_ACK, RT_FRAME };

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
  int64_t full_class_flits;
  int64_t double_data_flits;
  int completed_in_flit[NUM_CLASSES];
  int64_t retry_reqs;
  int64_t retry_acks;
  owed_t history[256][MAX_OWED];
  int history_count[256];
  int history_chunks[256];
} side_t;

static side_t sides[2];
static int monitors_active;

/* Bits of a flit held as 32-bit words, word k = bits 32k+31..32k */
static unsigned flit_bits(const uint32_t *flit, unsigned low, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = low + i;
    value |= (uint64_t)((flit[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return (unsigned)value;
}

static uint64_t flit_bits64(const uint32_t *flit, unsigned low) {
  return (uint64_t)flit_bits(flit, low, 32) | ((uint64_t)flit_bits(flit, low + 32, 32) << 32);
}

static int slot_is_zero(const uint32_t *flit, unsigned slot) {
  for (unsigned k = 4 * slot; k < 4 * slot + 4; k++) {
    if (flit[k]) return 0;
  }
  return 1;
}

/* CRC over the payload, bit 511 first */
static unsigned flit_crc(const uint32_t *flit) {
  unsigned crc = CRC_INIT;
  for (int bit = 511; bit >= 0; bit--) {
    unsigned feedback = ((crc >> 15) & 1) ^ ((flit[bit / 32] >> (bit % 32)) & 1);
    crc = (crc << 1) & 0xffff;
    if (feedback) crc ^= CRC_POLY;
  }
  return crc;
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
}

static void message_complete(int side, uint64_t hdr, int64_t first_cycle, int64_t last_cycle) {
  measure_flit_message(side, hdr, first_cycle, last_cycle, sides[side].last_lane);
}

/* One message header found in a flit */
static void take_header(int side, uint64_t hdr, int be, int sz, int64_t first_cycle, int64_t last_cycle,
                        int new_flit) {
  side_t *self = &sides[side];
  unsigned cls = msg_cls(hdr);
  if (cls < 1 || cls > NUM_CLASSES) {
    model_error("lanes: side %d message %016llx has class %u", side, (unsigned long long)hdr, cls);
    return;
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
    if (new_flit && msg_cls(owed->hdr) >= 1 && msg_cls(owed->hdr) <= NUM_CLASSES) {
      self->completed_in_flit[msg_cls(owed->hdr) - 1]++;
    }
    memmove(&self->owed[0], &self->owed[1], (size_t)(self->owed_count - 1) * sizeof(owed_t));
    self->owed_count--;
  }
}

/* Control flits */
static void take_control(int side, const uint32_t *flit, int retry) {
  side_t *self = &sides[side];
  unsigned type = flit_bits(flit, 4, 4);
  unsigned subtype = flit_bits(flit, 8, 4);
  if (flit_bits(flit, 112, 16) != CTL_MARKER || !slot_is_zero(flit, 1) || !slot_is_zero(flit, 2)
      || !slot_is_zero(flit, 3)) {
    model_error("lanes: side %d control flit type %u has a wrong fixed field", side, type);
  }
  if (retry != (type == CT_RETRY)) {
    model_error("lanes: side %d control type %u carries the %s CRC", side, type, retry ? "Retry" : "plain");
    return;
  }
  if (type == CT_RETRY) {
    if (subtype == RT_REQ) self->retry_reqs++;
    if (subtype == RT_ACK) {
      self->retry_acks++;
      self->unsynced = 0;
      /* Flits the monitor has seen from Echo_Eseq on are repeats, and any later ones up to Wr_Ptr were lost
         in a retrain before they reached the lanes, so they count as new */
      unsigned echo = flit_bits(flit, 24, 8);
      unsigned seen = (unsigned)(self->retryable % (self->wrap + 1));
      self->replay_left = (seen + self->wrap + 1 - echo) % (self->wrap + 1);
      self->replay_seq = echo;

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
    memset(self->sent, 0, sizeof self->sent);
    memset(self->returned, 0, sizeof self->returned);
    self->acks = 0;
    self->retryable = 1;
    self->init_sent = 1;
    self->session++;
    self->wrap = flit_bits(flit, 20, 8);
  } else if (type == CT_LLCRD) {
    unsigned ack = flit_bits(flit, 16, 8);
    unsigned full_ack = (ack & 0xf7) | (flit_bits(flit, 1, 1) << 3);
    self->acks += full_ack;
    for (int c = 0; c < NUM_CLASSES; c++) self->returned[c] += flit_bits(flit, 24 + 10 * c, 10);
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
  if (flit_bits(flit, 36, 28)) model_error("lanes: side %d flit header has reserved bits set", side);
  if (new_flit) {
    self->acks += ak ? 8 : 0;
    for (int c = 0; c < NUM_CLASSES; c++) self->returned[c] += flit_bits(flit, 16 + 4 * c, 4);
  }

  for (unsigned slot = 0; slot < 4; slot++) {
    unsigned format = flit_bits(flit, 4 + 3 * slot, 3);
    if (slot == 0) {
      if (format == SF_MSG) {
        uint64_t hdr = flit_bits64(flit, 64);
        take_header(side, hdr, be, sz, first_cycle, last_cycle, new_flit);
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
          take_header(side, hdr, be, sz, first_cycle, last_cycle, new_flit);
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
  int new_flit;
  monitors_active = 1;
  self->flits++;

  /* Retry flits take no sequence number and may appear anywhere */
  if (received == (crc ^ RETRY_CRC_MARK)) {
    if (corrupt) mark_corrupt(side, last_cycle);
    self->recent_seq = (unsigned)(self->retryable % (self->wrap + 1));
    self->recent_replay = self->replay_left != 0;
    if (flit_bits(flit, 0, 1) != 1) model_error("lanes: side %d flit with the Retry CRC is no control flit", side);
    take_control(side, flit, 1);
    self->control_flits++;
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
    self->corrupt_pending = 0;
  }
  self->recent_seq = (unsigned)(self->retryable % (self->wrap + 1));
  self->recent_replay = self->replay_left != 0;

  /* Replayed flits repeat messages that were counted once */
  new_flit = self->replay_left == 0;
  if (!new_flit) {
    self->replay_left--;
    self->replay_seq = (self->replay_seq + 1) % (self->wrap + 1);
  } else {
    self->retryable++;
  }

  memset(self->completed_in_flit, 0, sizeof self->completed_in_flit);
  if (self->owed_chunks >= 4) {
    for (int chunk = 0; chunk < 4; chunk++) {
      owed_t *owed = &self->owed[0];
      take_chunk(side, owed->chunks == 0, last_cycle, new_flit);
    }
    self->all_data_flits++;
  } else if (flit_bits(flit, 0, 1)) {
    if (new_flit) take_control(side, flit, 0);
    self->control_flits++;
  } else {
    take_protocol(side, flit, first_cycle, last_cycle, new_flit);
    self->protocol_flits++;
  }
  for (int c = 0; c < NUM_CLASSES; c++) {
    if (self->completed_in_flit[c] >= 2) self->double_data_flits++;
  }
  check_credits(side);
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
  int64_t last_arrival[33];
  int last_lane_of[33];
  int halves;
  int64_t data_words;
} phy_t;

static phy_t phys[2];
static int64_t error_cycle[2] = {-1, -1};
static int error_lane[2] = {-1, -1};

/* A bit error entered the wire behind a transmitter, in the word it sent in this cycle */
void jy_lane_error(int side, int64_t cycle, int lane) {
  phy_t *phy;
  side &= 1;
  phy = &phys[side];
  error_cycle[side] = cycle;
  error_lane[side] = lane;

  /* The word may end a flit that was decoded in this cycle already */
  for (int half = 0; half < 33; half++) {
    if (phy->last_arrival[half] == cycle && phy->last_lane_of[half] == lane && !sides[side].recent_replay) {
      side_t *self = &sides[side];
      if (self->replay_left || self->corrupt_pending) return;
      self->corrupt_pending = 1;
      self->corrupt_seq = self->recent_seq;
      self->corrupt_last = phy->last_arrival[32];
      self->corrupt_lane = phy->last_lane_of[32];
      return;
    }
  }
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
      if (phy->arrival[half] == error_cycle[side] && phy->lane_of[half] == error_lane[side]) corrupt = 1;
    }
    lanes_flit(side, flit, phy->arrival[0], phy->arrival[32], phy->lane_of[32], corrupt);
    memcpy(phy->last_arrival, phy->arrival, sizeof phy->last_arrival);
    memcpy(phy->last_lane_of, phy->lane_of, sizeof phy->last_lane_of);
    memmove(phy->stream, phy->stream + 33, (size_t)(phy->halves - 33) * sizeof phy->stream[0]);
    memmove(phy->arrival, phy->arrival + 33, (size_t)(phy->halves - 33) * sizeof phy->arrival[0]);
    memmove(phy->lane_of, phy->lane_of + 33, (size_t)(phy->halves - 33) * sizeof phy->lane_of[0]);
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
      model_note("lanes: side %d starts data at x%d, cycle %lld", side, phy->width, (long long)cycle);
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
      sides[side].unsynced = sides[side].init_sent;
      phy->data_mode = 0;
      phy->halves = 0;
      for (int lane = 0; lane < 32; lane++) phy->logical_of[lane] = -1;
      model_note("lanes: side %d leaves data at cycle %lld", side, (long long)cycle);
      return;
    }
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
  }
  phy->halves += 2 * phy->width;
  phy->data_words++;
  take_flits(side);
}
