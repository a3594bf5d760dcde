/* Jerycho-C2C reference model, link layer of the host end */

#pragma GCC optimize("O2")

#include <stddef.h>
#include <stdlib.h>
#include "jy_hend.h"
#include "jy_flit.h"
#include "jy_fec.h"
#define IDE_WEAK
#include "jy_ide.h"

/* The host agent learns what the wire attacker changed; a test without the host agent links without it */
void host_attacked(int index, const port_msg_t *msg, unsigned chunk, unsigned bit) __attribute__((weak));

/* Faults planned on training states follow the PHY of the host end, which a loopback of two link layers leaves out */
#pragma weak hphy_state
static int (*const phy_state_of)(void) = hphy_state;

#define LLRB_MAX 256
#define RETRY_FRAMES 4
#define RETRY_TIMEOUT 512
#define RETRY_LIMIT 8
#define REINIT_LIMIT 4
#define DEFAULT_WRAP 9
#define MIN_WRAP 22
#define LINK_VERSION 1
#define TX_QUEUE_DEPTH 4
#define OWED_RING 16
#define RX_PIPE 8
#define RX_QUEUE_DEPTH 1024
#define REQ_HISTORY 4
#define CREDIT_MAX 1023
#define FLIT256_MAX (LLRB_MAX / 4)
#define FLIT256_WRAP 63
#define TRAILER_ACK_MAX 255

/*
 * Pipeline delays of the host end, matching the stage budgets of the device.
 * A message taken from the host agent in cycle t is assigned to slots in t+1,
 * built with its CRC into the flit register in t+2 and taken by the gearbox
 * into the lane register in t+3 at the earliest.
 */
#define TX_TAKE_DELAY 3
/* A flit out of the gearbox in cycle c is CRC-checked and sequenced in c+1 */
#define RX_CHECK_DELAY 1
/* Its messages are slot-decoded in the next cycle and pass a two-cycle port register */
#define RX_DELIVER_DELAY 3
/* A 256-byte flit adds a cycle for the syndromes, and a correction two more */
#define RX_FEC_DELAY 1
#define RX_CORRECT_DELAY 2

/* Source of a 256-byte flit, chosen at beat 0 */
enum { SRC_FILLED, SRC_REPLAY, SRC_INIT, SRC_PACK };
enum { TX256_NONE, TX256_FIXED, TX256_PACK };

enum { LL_DOWN, LL_INIT, LL_ACTIVE, LL_ERROR };
enum { LR_NORMAL, LR_REQ, LR_WAIT };
enum { SEQ_NONE, SEQ_REQ, SEQ_ACK };
enum { INIT_NOT_RDY, INIT_PARAM_EX, INIT_CRD_STALL, INIT_DONE };

/* Uncorrectable causes, numbered as in the error status register */
enum {
  UE_NONE, UE_EARLY_PROTO, UE_SECOND_INIT, UE_UNKNOWN_CTL, UE_NO_CREDIT, UE_MALFORMED, UE_REQ_RANGE,
  UE_REINIT_LIMIT, UE_TRAIN_FAIL, UE_FAR_RESET, UE_ACK_RANGE, UE_RETRY_ACK, UE_WRAP_VALUE
};

/* Kinds of flit a planned fault waits for, counted at this end's transmitter, then the moments that INIT.Param
   becomes due and the entries into the training states from HELLO to ACTIVE */
enum {
  HK_INIT, HK_PROTO, HK_ALLDATA, HK_LLCRD, HK_FRAME, HK_REQ, HK_ACK, HK_IDLE, HK_REPLAY, HK_IDESTART, HK_IDEIDLE,
  HK_IDEMAC, HK_DUE, HK_HELLO, HK_LOCK, HK_REPORT, HK_MAP, HK_DESKEW, HK_DESKEWED, HK_ACTIVE, NUM_HKINDS
};
static const char *const hkind_names[NUM_HKINDS] = {"init", "proto", "alldata", "llcrd", "frame", "req", "ack", "idle",
                                                    "replay", "idestart", "ideidle", "idemac", "due", "hello", "lock",
                                                    "report", "map", "deskew", "deskewed", "active"};
enum { HA_CRC, HA_ACK, HA_ECHO, HA_FREEBUF, HA_WRPTR, HA_WRAP, HA_DROP, HA_RESET, HA_LLRESET, HA_HOLD, HA_RETRAIN };
static const char *const haction_names[] = {"crc", "ack", "echo", "freebuf", "wrptr", "wrap", "drop", "reset",
                                            "llreset", "hold", "retrain"};

#define MAX_HFAULTS 16
#define RESET_HOLD_CYCLES 4500

typedef struct {
  int kind;
  int64_t occurrence;
  int action;
  int64_t value;
  int has_value;
  int64_t seen;
  int64_t fired_cycle;
  int reached;
} hfault_t;

/* A message waiting in a transmit class queue */
typedef struct {
  port_msg_t msg;
  int64_t taken;
} tx_entry_t;

/* A data message whose chunks are still owed */
typedef struct {
  port_msg_t msg;
  int next;
  int data_chunks;
  int be_chunk;
} tx_owed_t;

/* A data message being gathered on receive */
typedef struct {
  port_msg_t msg;
  int got;
  int data_chunks;
  int be_chunk;
} rx_owed_t;

/* A message waiting for its port */
typedef struct {
  port_msg_t msg;
  int64_t due;
} rx_entry_t;

typedef struct {
  hflit_t flit;
  int64_t cycle;
} rx_pipe_t;

/* A checked 256-byte flit waiting in the receive hold */
typedef struct {
  flit256_t flit;
  fec_result_t result;
  int64_t cycle;
} rx256_pipe_t;

typedef struct {
  /* Settings */
  int cache_en;
  int far_cache_en;
  unsigned wrap;
  int64_t advertised[NUM_CLASSES];
  int64_t device_advertised[NUM_CLASSES];
  unsigned ack_threshold;
  unsigned flush_time;
  unsigned expect_far_wrap;
  unsigned wrap528;
  int flit256_capable;

  /* Link layer state */
  int64_t cycle;
  int state;
  int phy_up;
  int fresh;
  int64_t fell_cycle;
  int far_restarted;
  int reset_due;
  int64_t reset_cycle;
  int64_t down_until;

  /* Planned LL_Reset, INIT.Param hold and retrain, and the training state they follow */
  int ll_reset_due;
  int64_t ll_reset_cycle;
  int ll_reset_fault;
  int retrain_due;
  int64_t retrain_mark;
  int await_phy;
  int64_t init_mark;
  int64_t init_hold_until;
  int retrain_planned;
  int64_t retrain_cycle;
  int train_state;
  int init_sent;
  int init_received;
  int init_due;
  int good_flits;
  int64_t session;
  int ue_cause;
  int last_cause;
  int64_t uncorrectable;

  /* Transmit: replay buffer and sequence numbers */
  hflit_t replay[LLRB_MAX];
  unsigned wr_seq;
  unsigned unacked;

  /* Transmit: Retry sequences, replay and the local retry state machine */
  int sequence;
  int frames_sent;
  int ack_due;
  unsigned ack_echo;
  unsigned ack_num_retry;
  int replaying;
  unsigned replay_seq;
  unsigned replay_end;
  int local;
  int req_due;
  unsigned num_retry;
  unsigned num_phy_reinit;
  int64_t timer;
  unsigned req_eseq[REQ_HISTORY];
  unsigned req_retry[REQ_HISTORY];
  unsigned req_count;

  /* Transmit: class queues, credits and owed chunks */
  tx_entry_t tx_queue[NUM_CLASSES][TX_QUEUE_DEPTH];
  int tx_head[NUM_CLASSES];
  int tx_count[NUM_CLASSES];
  int64_t tx_credit[NUM_CLASSES];
  tx_owed_t tx_owed[OWED_RING];
  int tx_owed_head;
  int tx_owed_count;
  int tx_owed_chunks;

  /* Transmit: acknowledgments and credits to return */
  unsigned ack_pending;
  int64_t rx_return[NUM_CLASSES];
  int64_t flush_count;

  /* Receive: sequence numbers and retry */
  unsigned far_wrap;
  unsigned eseq;
  unsigned discard;
  unsigned span;
  int after_frame;
  hflit_t rx_copy[LLRB_MAX];
  rx_pipe_t rx_pipe[RX_PIPE];
  int rx_pipe_head;
  int rx_pipe_count;

  /* Receive: owed chunks, queues and credits */
  rx_owed_t rx_owed[OWED_RING];
  int rx_owed_head;
  int rx_owed_count;
  int rx_owed_chunks;
  rx_entry_t rx_queue[NUM_CLASSES][RX_QUEUE_DEPTH];
  int rx_head[NUM_CLASSES];
  int rx_count[NUM_CLASSES];

  /* Session counts for the credit checks */
  int64_t credits_granted[NUM_CLASSES];
  int64_t messages_received[NUM_CLASSES];
  int64_t messages_sent[NUM_CLASSES];
  int64_t credits_received[NUM_CLASSES];

  /* Statistics */
  int64_t flits_sent;
  int64_t flits_received;
  int64_t crc_errors;
  int64_t retries;
  int64_t timeouts;
  int64_t phy_reinits;
  int64_t reqs_received;
  int64_t acks_received;
  int64_t replayed;
  int64_t discarded;
  int64_t far_resets;
  int64_t llcrds_sent;
  int64_t delivered[NUM_CLASSES];
  int64_t kind_sent[NUM_HKINDS];

  /* 256-byte flits: the mode of the session, and the replay and receive copies of its flits */
  int flit256;
  flit256_t replay256[FLIT256_MAX];
  flit256_t rx_copy256[FLIT256_MAX];

  /* 256-byte flits: the flit being sent, built beat by beat when the packer fills it */
  int tx256;
  unsigned tx_beat;
  int tx_cut;
  flit256_t tx_flit;
  int tx_content;
  int tx_messages;
  int tx_data_set;
  int tx_sz;
  int tx_be;
  int64_t beat_cycle;
  unsigned beat_index;

  /* 256-byte flits: beats gathered on receive, and the hold that releases checked flits in order */
  flit256_t rx_flit;
  unsigned rx_beats;
  rx256_pipe_t rx256_pipe[RX_PIPE];
  int rx256_head;
  int rx256_count;
  int64_t rx_hold_free;
  unsigned rx_beat_delay;

  /* 256-byte flits: counters */
  int64_t fec_corrected;
  int64_t fec_uncorrectable;
  int64_t partial_dropped;
  int64_t idle_unsent;
  int64_t ack_only_sent;
  int64_t finished_early;

  /* Planned faults */
  hfault_t faults[MAX_HFAULTS];
  int fault_count;
} hlink_t;

/* The host end uses the first instance, and the loopback test of the mode runs two against each other */
static hlink_t hlink_states[2];
static hlink_t *hl = &hlink_states[0];

void hlink_select(int end) { hl = &hlink_states[end & 1]; }

/* The message whose chunk a slot of the flit being built carries */
typedef struct {
  int index;
  port_msg_t msg;
  unsigned chunk;
  int is_be;
} chunk_owner_t;

/* Link encryption of each instance. It sits beside the link layer state, so that a start of the link layer keeps
   what a test set before it. */
typedef struct {
  int enabled;
  ide_tx_t tx;
  ide_rx_t rx;
  int cause;
  uint32_t info;
  int64_t errors;
  ide_verdict_t held;
  int hold_acks;
  int64_t gap_returns;

  /* Wire attacker */
  int64_t attack;
  int64_t attack_seen;
  int attack_now;
  int attack_bit;
  int64_t attacks;
  uint64_t attack_epoch;
  uint64_t attack_flit;
  int attack_class;
  unsigned attack_tag;
  unsigned attack_chunk;
  chunk_owner_t owners[FLIT256_SLOTS];
} hide_t;

static hide_t hide_states[2];

static hide_t *hide(void) { return &hide_states[hl - hlink_states]; }

static void ide_clear(int link_clear);
static int ide_rx_keyed(void);
static unsigned acks_to_send(void);
static int ide_place(int data_header);
static int ide_llcrd_waits(void);
static void ide_gap_return(void);
static void ide_chunk_owner(unsigned slot);
static void ide_protect528(hflit_t *flit, int all_data);
static void ide_attack528(hflit_t *flit, int all_data);
static int ide_control528(hflit_t *flit);
static int ide_fixed256(void);
static int ide_mac256(void);
static void ide_encrypt_beat(unsigned first, unsigned last);
static void ide_protect256(void);
static void ide_attack_beat(uint32_t *beat, unsigned index);
static void ide_tick(void);
static const uint32_t *ide_receive(const uint32_t *words, int all_data, uint32_t *plain, int *clear);
static void ide_receive_clear(int clear);
static void ide_receive_control(const uint32_t *words, int check_slots);
static int ide_gap_allows(const uint32_t *words);
static int ide_final(void);

static const char *const class_names[NUM_CLASSES] = {"Cache Req", "Cache Rsp", "Cache Data", "Mem Req_Rsp",
                                                     "Mem Data"};

/* Sequence arithmetic */
static unsigned seq_next(unsigned seq, unsigned wrap) { return seq >= wrap ? 0 : seq + 1; }

static unsigned seq_distance(unsigned to, unsigned from, unsigned wrap) {
  return to >= from ? to - from : to + wrap + 1 - from;
}

static unsigned oldest_unacked(void) { return (hl->wr_seq + hl->wrap + 1 - hl->unacked) % (hl->wrap + 1); }

static unsigned free_entries(void) { return hl->wrap + 1 - hl->unacked; }

static int is_data_class(int index) { return index == CI_CACHE_DATA || index == CI_MEM_DATA; }

static int message_chunks(int full, int be_en) { return (full ? 4 : 2) + (be_en ? 1 : 0); }

/* Uncorrectable event at this end */
static void go_error(int cause, const char *rule) {
  hl->uncorrectable++;
  hl->last_cause = cause;
  if (!hl->ue_cause) hl->ue_cause = cause;
  model_error("hlink: uncorrectable event %d, %s", cause, rule);
  hl->state = LL_ERROR;
  ide_clear(1);
}

/* Clear everything a link-layer session holds */
static void clear_session(void) {
  hl->init_sent = 0;
  hl->init_received = 0;
  hl->init_due = 0;
  hl->good_flits = 0;
  hl->wr_seq = 0;
  hl->unacked = 0;
  hl->sequence = SEQ_NONE;
  hl->frames_sent = 0;
  hl->ack_due = 0;
  hl->replaying = 0;
  hl->local = LR_NORMAL;
  hl->req_due = 0;
  hl->num_retry = 0;
  hl->num_phy_reinit = 0;
  hl->timer = 0;
  hl->req_count = 0;
  memset(hl->tx_head, 0, sizeof hl->tx_head);
  memset(hl->tx_count, 0, sizeof hl->tx_count);
  memset(hl->tx_credit, 0, sizeof hl->tx_credit);
  hl->tx_owed_head = 0;
  hl->tx_owed_count = 0;
  hl->tx_owed_chunks = 0;
  hl->ack_pending = 0;
  memset(hl->rx_return, 0, sizeof hl->rx_return);
  hl->flush_count = 0;
  hl->far_wrap = DEFAULT_WRAP;
  hl->eseq = 0;
  hl->discard = 0;
  hl->span = 0;
  hl->after_frame = 0;
  hl->rx_owed_head = 0;
  hl->rx_owed_count = 0;
  hl->rx_owed_chunks = 0;
  memset(hl->rx_head, 0, sizeof hl->rx_head);
  memset(hl->rx_count, 0, sizeof hl->rx_count);
  memset(hl->credits_granted, 0, sizeof hl->credits_granted);
  memset(hl->messages_received, 0, sizeof hl->messages_received);
  memset(hl->messages_sent, 0, sizeof hl->messages_sent);
  memset(hl->credits_received, 0, sizeof hl->credits_received);
  hl->session++;
}

static void finish_flit256(int messages_allowed);

static void enter_down(void) {
  finish_flit256(0);
  clear_session();
  hl->state = LL_DOWN;
  hl->fresh = 1;
  hl->far_restarted = 0;
}

void hlink_start(void) {
  static const int64_t defaults[NUM_CLASSES] = {32, 64, 64, 128, 128};
  int64_t depth;
  hfault_t faults[MAX_HFAULTS];
  int fault_count = hl->fault_count;

  /* Keep a plan read before the start */
  memcpy(faults, hl->faults, sizeof faults);
  memset(hl, 0, sizeof *hl);
  memcpy(hl->faults, faults, sizeof faults);
  hl->fault_count = fault_count;

  hl->cache_en = (int)model_setting("cache_en", 1);
  hl->far_cache_en = (int)model_setting("far_cache_en", hl->cache_en);
  depth = model_setting("far_llrb_depth", LLRB_MAX);
  if (depth < MIN_WRAP + 1 || depth > LLRB_MAX) {
    model_error("hlink: replay buffer depth %lld outside %d to %d", (long long)depth, MIN_WRAP + 1, LLRB_MAX);
    depth = LLRB_MAX;
  }
  hl->wrap = (unsigned)depth - 1;
  hl->wrap528 = hl->wrap;

  /* The mode needs a wrap value of at least 22 in flits of four rows */
  hl->flit256_capable = depth / 4 - 1 >= MIN_WRAP;
  for (int c = 0; c < NUM_CLASSES; c++) {
    char name[32];
    int cache = c <= CI_CACHE_DATA;
    snprintf(name, sizeof name, "far_credits_%d", c);
    hl->advertised[c] = model_setting(name, cache && !hl->far_cache_en ? 0 : defaults[c]);
    if (hl->advertised[c] > CREDIT_MAX) hl->advertised[c] = CREDIT_MAX;
    if (hl->advertised[c] > RX_QUEUE_DEPTH) hl->advertised[c] = RX_QUEUE_DEPTH;
    snprintf(name, sizeof name, "credits_%d", c);
    hl->device_advertised[c] = model_setting(name, cache && !hl->cache_en ? 0 : defaults[c]);
  }
  hl->ack_threshold = (unsigned)model_setting("far_ack_force_threshold", 0x10);
  hl->flush_time = (unsigned)model_setting("far_flush_timer", 0x20);
  hl->expect_far_wrap = (unsigned)model_setting("llrb_depth", 0);
  if (hl->expect_far_wrap) hl->expect_far_wrap--;
  model_note("hlink: host end with %u replay entries, credits %lld %lld %lld %lld %lld, Ack Force Threshold %u, "
             "flush timer %u", hl->wrap + 1, (long long)hl->advertised[0], (long long)hl->advertised[1],
             (long long)hl->advertised[2], (long long)hl->advertised[3], (long long)hl->advertised[4],
             hl->ack_threshold, hl->flush_time);
  hlink_reset();
}

void hlink_reset(void) {
  hl->phy_up = 0;
  hl->rx_pipe_count = 0;
  hl->rx256_count = 0;
  hl->rx_beats = 0;
  hl->rx_hold_free = 0;
  hl->tx256 = TX256_NONE;
  hl->tx_beat = 0;
  hl->tx_cut = 0;
  hl->flit256 = 0;
  hl->wrap = hl->wrap528;
  hl->ue_cause = UE_NONE;
  hl->retrain_due = 0;
  hl->await_phy = 0;
  hl->fell_cycle = -1;
  enter_down();
  ide_clear(0);
}

static int action_fits(int action, int kind) {
  switch (action) {
    case HA_CRC: return kind < HK_DUE;
    case HA_ACK: return kind == HK_LLCRD;
    case HA_WRAP: return kind == HK_INIT;
    case HA_RESET: return kind == HK_INIT;
    case HA_LLRESET: return kind == HK_INIT || kind >= HK_DUE;
    case HA_HOLD: return kind == HK_DUE;
    case HA_RETRAIN: return kind > HK_DUE;
    case HA_DROP: return kind == HK_FRAME || kind == HK_REQ || kind == HK_ACK || kind == HK_IDLE;
    default: return kind == HK_ACK;
  }
}

/* Planned faults: entries "kind.occurrence.action[=value]" separated by commas */
void hlink_plan(const char *text) {
  char copy[512];
  char *entry;
  char *rest;
  snprintf(copy, sizeof copy, "%s", text);
  for (entry = strtok_r(copy, ",", &rest); entry; entry = strtok_r(NULL, ",", &rest)) {
    char kind[16] = "";
    char action[16] = "";
    long long occurrence = 0;
    long long value = 0;
    int fields = sscanf(entry, " %15[a-z].%lld.%15[a-z]=%lli", kind, &occurrence, action, &value);
    hfault_t *fault;
    if (hl->fault_count == MAX_HFAULTS) {
      model_error("hlink: more than %d planned faults", MAX_HFAULTS);
      return;
    }
    fault = &hl->faults[hl->fault_count];
    memset(fault, 0, sizeof *fault);
    fault->kind = -1;
    fault->action = -1;
    fault->fired_cycle = -1;
    fault->occurrence = occurrence;
    fault->value = value;
    fault->has_value = fields == 4;
    for (int k = 0; k < NUM_HKINDS; k++) {
      if (strcmp(kind, hkind_names[k]) == 0) fault->kind = k;
    }
    for (int a = 0; a < (int)(sizeof haction_names / sizeof haction_names[0]); a++) {
      if (strcmp(action, haction_names[a]) == 0) fault->action = a;
    }
    if (fields < 3 || occurrence < 1 || fault->kind < 0 || fault->action < 0) {
      model_error("hlink: cannot read planned fault '%s'", entry);
      continue;
    }

    if (!action_fits(fault->action, fault->kind)) {
      model_error("hlink: planned fault '%s' names an action that flit kind does not carry", entry);
      continue;
    }

    /* Corrupt on the wire, so that the flit monitor sees a good CRC leave this end */
    if (fault->action == HA_CRC) {
      char wire[48];
      snprintf(wire, sizeof wire, "1.%s.%lld", kind, occurrence);
      jy_lane_plan(wire);
      continue;
    }
    model_note("hlink: planned fault %s at host %s %lld", action, kind, occurrence);
    hl->fault_count++;
  }
}

void jy_hlink_plan(const char *text) { hlink_plan(text); }

/* Find the fault planned for this flit, if any, and count the flit */
static hfault_t *fault_for(int kind) {
  hfault_t *found = NULL;
  hl->kind_sent[kind]++;
  for (int i = 0; i < hl->fault_count; i++) {
    hfault_t *fault = &hl->faults[i];
    if (fault->kind != kind || fault->fired_cycle >= 0) continue;
    if (++fault->seen < fault->occurrence) continue;
    fault->fired_cycle = hl->cycle + 1;
    model_note("hlink: fault %s at host %s %lld, cycle %lld", haction_names[fault->action], hkind_names[kind],
               (long long)fault->occurrence, (long long)fault->fired_cycle);
    if (!found) found = fault;
  }
  return found;
}

/* Schedule what a fault on INIT.Param, on its becoming due or on a training state asks for */
static void plan_action(hfault_t *fault, int64_t cycle) {
  switch (fault->action) {
    case HA_LLRESET:
      hl->ll_reset_due = 1;
      hl->ll_reset_cycle = cycle + fault->value;
      hl->ll_reset_fault = (int)(fault - hl->faults);
      break;
    case HA_HOLD: hl->init_hold_until = cycle + fault->value; break;
    case HA_RETRAIN:
      hl->retrain_planned = 1;
      hl->retrain_cycle = cycle + fault->value;
      break;
    default: break;
  }
}

/* Count a moment that faults of this kind wait for, and act on every fault that it fires */
static void plan_point(int kind, int64_t cycle) {
  for (int i = 0; i < hl->fault_count; i++) {
    hfault_t *fault = &hl->faults[i];
    if (fault->kind != kind || fault->fired_cycle >= 0) continue;
    if (++fault->seen < fault->occurrence) continue;
    fault->fired_cycle = cycle;
    model_note("hlink: fault %s at host %s %lld, cycle %lld", haction_names[fault->action], hkind_names[kind],
               (long long)fault->occurrence, (long long)cycle);
    plan_action(fault, cycle);
  }
}

/* Control flits */
static void control_header(hflit_t *flit, unsigned type, unsigned subtype) {
  memset(flit, 0, sizeof *flit);
  flit_set_bits(flit->w, 0, 1, 1);
  flit_set_bits(flit->w, 4, 4, type);
  flit_set_bits(flit->w, 8, 4, subtype);
  flit_set_bits(flit->w, 112, 16, CTL_MARKER);
}

static void seal(hflit_t *flit, int retry) {
  unsigned crc = flit_crc(flit->w);
  flit->w[16] = retry ? crc ^ RETRY_CRC_MARK : crc;
}

/* Take the next sequence number for a retryable flit as it is sent */
static unsigned take_seq(void) {
  unsigned seq = hl->wr_seq;
  if (hl->unacked >= hl->wrap) {
    model_error("hlink: replay buffer overrun, %u flits unacknowledged with wrap value %u", hl->unacked, hl->wrap);
  }
  hl->wr_seq = seq_next(hl->wr_seq, hl->wrap);
  hl->unacked++;
  return seq;
}

/* Write a retryable flit to the replay buffer as it is sent */
static void store(const hflit_t *flit) { hl->replay[take_seq()] = *flit; }

static void send_retry(hflit_t *flit, unsigned subtype) {
  static const int kinds[] = {HK_IDLE, HK_REQ, HK_ACK, HK_FRAME};
  hfault_t *fault;
  control_header(flit, CT_RETRY, subtype);
  if (subtype == RT_REQ) {
    unsigned slot = hl->req_count++ % REQ_HISTORY;
    hl->req_eseq[slot] = hl->eseq;
    hl->req_retry[slot] = hl->num_retry;
    flit_set_bits(flit->w, 16, 8, hl->eseq);
    flit_set_bits(flit->w, 24, 5, hl->num_retry);
    flit_set_bits(flit->w, 29, 5, hl->num_phy_reinit);
  } else if (subtype == RT_ACK) {
    flit_set_bits(flit->w, 16, 8, hl->wr_seq);
    flit_set_bits(flit->w, 24, 8, hl->ack_echo);
    flit_set_bits(flit->w, 32, 8, hl->wrap - hl->unacked);
    flit_set_bits(flit->w, 40, 5, hl->ack_num_retry);
  }
  fault = fault_for(kinds[subtype]);
  if (fault && fault->action == HA_ECHO && subtype == RT_ACK) flit_set_bits(flit->w, 24, 8, (uint64_t)fault->value);
  if (fault && fault->action == HA_FREEBUF && subtype == RT_ACK) flit_set_bits(flit->w, 32, 8, (uint64_t)fault->value);
  if (fault && fault->action == HA_WRPTR && subtype == RT_ACK) flit_set_bits(flit->w, 16, 8, (uint64_t)fault->value);
  seal(flit, 1);
  if (fault && fault->action == HA_DROP) {
    control_header(flit, CT_RETRY, RT_IDLE);
    seal(flit, 1);
  }
}

/* INIT.Param with sequence number 0 */
static void send_init(hflit_t *flit) {
  hfault_t *fault;
  control_header(flit, CT_INIT, 1);
  flit_set_bits(flit->w, 16, 4, LINK_VERSION);
  flit_set_bits(flit->w, 20, 8, hl->wrap);
  fault = fault_for(HK_INIT);
  if (fault && fault->action == HA_WRAP) flit_set_bits(flit->w, 20, 8, (uint64_t)fault->value);
  if (fault && fault->action == HA_RESET) {
    hl->reset_due = 1;
    hl->reset_cycle = hl->cycle + fault->value;
  }
  if (fault && fault->action == HA_LLRESET) plan_action(fault, hl->cycle + 1);
  seal(flit, 0);
  store(flit);
  hl->init_mark = hl->flits_sent;
  hl->init_sent = 1;
  hl->init_due = 0;
  hl->fresh = 0;
  hl->fell_cycle = hl->cycle + 1;
}

/* LLCRD with every pending acknowledgment and credit */
static void send_llcrd(hflit_t *flit) {
  unsigned full_ack = acks_to_send() > 255 ? 255 : acks_to_send();
  hfault_t *fault;
  control_header(flit, CT_LLCRD, 0);
  fault = fault_for(HK_LLCRD);
  if (fault && fault->action == HA_ACK) full_ack = (unsigned)fault->value & 255;
  else hl->ack_pending -= full_ack;
  flit_set_bits(flit->w, 1, 1, (full_ack >> 3) & 1);
  flit_set_bits(flit->w, 16, 8, full_ack & 0xf7);
  for (int c = 0; c < NUM_CLASSES; c++) {
    int64_t credits = hl->rx_return[c] > CREDIT_MAX ? CREDIT_MAX : hl->rx_return[c];
    flit_set_bits(flit->w, 24 + 10 * c, 10, (uint64_t)credits);
    hl->rx_return[c] -= credits;
    hl->credits_granted[c] += credits;
  }
  seal(flit, 0);
  store(flit);
  hl->flush_count = 0;
  hl->llcrds_sent++;
  ide_gap_return();
}

/* Transmit class queues */
static tx_entry_t *tx_at(int index, int position) {
  return &hl->tx_queue[index][(hl->tx_head[index] + position) % TX_QUEUE_DEPTH];
}

static void tx_pop(int index) {
  hl->tx_head[index] = (hl->tx_head[index] + 1) % TX_QUEUE_DEPTH;
  hl->tx_count[index]--;
}

/* Next owed chunk, taken from the oldest data message into a slot; returns its format */
static unsigned next_chunk(uint32_t *words) {
  tx_owed_t *owed = &hl->tx_owed[hl->tx_owed_head];
  unsigned format;
  if (owed->next < owed->data_chunks) {
    unsigned first = owed->msg.full ? 4u * (unsigned)owed->next
                                    : 8u * msg_flag(owed->msg.hdr) + 4u * (unsigned)owed->next;
    memcpy(words, &owed->msg.data.w[first], 4 * sizeof(uint32_t));
    format = SF_DATA;
  } else {
    words[0] = (uint32_t)owed->msg.be;
    words[1] = (uint32_t)(owed->msg.be >> 32);
    words[2] = 0;
    words[3] = 0;
    format = SF_BE;
  }
  owed->next++;
  hl->tx_owed_chunks--;
  if (owed->next == owed->data_chunks + owed->be_chunk) {
    hl->tx_owed_head = (hl->tx_owed_head + 1) % OWED_RING;
    hl->tx_owed_count--;
  }
  return format;
}

static void take_chunk(hflit_t *flit, unsigned slot, int all_data) {
  unsigned format;
  ide_chunk_owner(slot);
  format = next_chunk(&flit->w[4 * slot]);
  if (!all_data) flit_set_bits(flit->w, 4 + 3 * slot, 3, format);
}

static void owe(const port_msg_t *msg) {
  tx_owed_t *owed;
  if (hl->tx_owed_count == OWED_RING) {
    model_error("hlink: more than %d data messages owed on transmit", OWED_RING);
    return;
  }
  owed = &hl->tx_owed[(hl->tx_owed_head + hl->tx_owed_count) % OWED_RING];
  hl->tx_owed_count++;
  owed->msg = *msg;
  owed->next = 0;
  owed->data_chunks = msg->full ? 4 : 2;
  owed->be_chunk = msg->be_en ? 1 : 0;
  hl->tx_owed_chunks += owed->data_chunks + owed->be_chunk;
}

/* Oldest message that may join this flit, or -1 */
static int pick_class(int64_t ready_by, const int *placed, int data_set, int sz, int be, int *blocked,
                      int room_data) {
  int best = -1;
  int64_t best_taken = 0;
  for (int c = 0; c < NUM_CLASSES; c++) {
    tx_entry_t *entry;
    if (blocked[c] || placed[c] >= hl->tx_count[c] || placed[c] == 4 || hl->tx_credit[c] <= placed[c]) continue;
    entry = tx_at(c, placed[c]);
    if (entry->taken > ready_by) continue;
    if (is_data_class(c)) {
      if (!room_data) continue;
      if (data_set && (entry->msg.full != sz || entry->msg.be_en != be)) {
        blocked[c] = 1;
        continue;
      }
    }
    if (best < 0 || entry->taken < best_taken) {
      best = c;
      best_taken = entry->taken;
    }
  }
  return best;
}

/* Build a protocol or all-data flit, or return 0 with nothing to carry */
static int build_protocol(hflit_t *flit) {
  int64_t ready_by = hl->cycle + 1 - TX_TAKE_DELAY;
  int placed[NUM_CLASSES] = {0};
  int blocked[NUM_CLASSES] = {0};
  int data_set = 0, sz = 0, be = 0, messages = 0;
  unsigned free = free_entries();
  int room_messages = free >= 4 && ide_place(0);
  int room_data = free >= 7 && ide_place(1);
  int owed = hl->tx_owed_chunks;
  int chunks_at_start = hl->tx_owed_chunks;
  unsigned slot = 0;
  int half = 0;
  int adds = 0;

  memset(flit, 0, sizeof *flit);

  /* All-data flit */
  if (hl->tx_owed_chunks >= 4) {
    if (free < 2) return 0;
    for (unsigned s = 0; s < 4; s++) take_chunk(flit, s, 1);
    ide_protect528(flit, 1);
    (void)fault_for(HK_ALLDATA);
    seal(flit, 0);
    store(flit);
    ide_attack528(flit, 1);
    return 1;
  }

  /* Place the oldest messages, with owed chunks first in each generic slot */
  for (;;) {
    int c;
    tx_entry_t *entry;
    while (slot >= 1 && slot <= 3 && half == 0 && owed > 0) {
      take_chunk(flit, slot, 0);
      owed--;
      slot++;
    }
    if (slot > 3 || !room_messages) break;
    c = pick_class(ready_by, placed, data_set, sz, be, blocked, room_data);
    if (c < 0) break;
    entry = tx_at(c, placed[c]);
    placed[c]++;
    messages++;
    if (is_data_class(c) && !data_set) {
      data_set = 1;
      sz = entry->msg.full;
      be = entry->msg.be_en;
    }
    flit_set_bits64(flit->w, 128 * slot + (slot == 0 ? 64 : 64 * (unsigned)half), entry->msg.hdr);
    flit_set_bits(flit->w, 4 + 3 * slot, 3, SF_MSG);
    if (is_data_class(c)) {
      owe(&entry->msg);
      if (slot == 0) owed += message_chunks(sz, be);
      else adds += message_chunks(sz, be);
    }
    if (slot == 0) {
      slot = 1;
    } else if (half == 0) {
      half = 1;
    } else {
      half = 0;
      slot++;
      owed += adds;
      adds = 0;
    }
  }
  if (slot == 0) slot = 1;
  if (half) {
    slot++;
    owed += adds;
  }
  while (slot >= 1 && slot <= 3 && owed > 0) {
    take_chunk(flit, slot, 0);
    owed--;
    slot++;
  }
  if (messages == 0 && chunks_at_start == 0) return 0;

  /* Check the replay room against the exact rule */
  if (messages && free < 4 + (unsigned)(owed + 3) / 4) {
    model_error("hlink: protocol flit with %d chunks owed after it sent with %u replay entries free", owed, free);
  }

  /* Header fields, acknowledgment and credits */
  flit_set_bits(flit->w, 2, 1, (uint64_t)be);
  flit_set_bits(flit->w, 3, 1, (uint64_t)sz);
  if (acks_to_send() >= 8) {
    flit_set_bits(flit->w, 1, 1, 1);
    hl->ack_pending -= 8;
  }
  for (int c = 0; c < NUM_CLASSES; c++) {
    int64_t credits = hl->rx_return[c] > 15 ? 15 : hl->rx_return[c];
    flit_set_bits(flit->w, 16 + 4 * c, 4, (uint64_t)credits);
    hl->rx_return[c] -= credits;
    hl->credits_granted[c] += credits;
  }
  for (int c = 0; c < NUM_CLASSES; c++) {
    for (int i = 0; i < placed[c]; i++) tx_pop(c);
    hl->tx_credit[c] -= placed[c];
    hl->messages_sent[c] += placed[c];
  }
  ide_protect528(flit, 0);
  (void)fault_for(HK_PROTO);
  seal(flit, 0);
  store(flit);
  ide_attack528(flit, 0);
  hl->flush_count = 0;
  return 1;
}

static int credits_pending(void) {
  for (int c = 0; c < NUM_CLASSES; c++) {
    if (hl->rx_return[c]) return 1;
  }
  return 0;
}

/* Source of the next flit ahead of the packer: filler, a Retry flit, a replayed flit or INIT.Param. SRC_PACK
   leaves the flit to the packer, and SRC_REPLAY gives the replay buffer entry in replay_index. */
static int choose_source(hflit_t *flit, unsigned *replay_index) {
  /* Nothing but filler outside a session or with the PHY down */
  if (!hl->phy_up || hl->state == LL_DOWN || hl->state == LL_ERROR) {
    send_retry(flit, RT_IDLE);
    return SRC_FILLED;
  }

  /* Start a Retry sequence, the remote one first because its replay holds new flits back */
  if (hl->sequence == SEQ_NONE) {
    if (hl->ack_due) hl->sequence = SEQ_ACK;
    else if (hl->req_due) hl->sequence = SEQ_REQ;
    hl->frames_sent = 0;
  }
  if (hl->sequence != SEQ_NONE) {
    if (hl->frames_sent < RETRY_FRAMES) {
      hl->frames_sent++;
      send_retry(flit, RT_FRAME);
      return SRC_FILLED;
    }
    if (hl->sequence == SEQ_ACK) {
      send_retry(flit, RT_ACK);
      hl->ack_due = 0;
      hl->replaying = hl->ack_echo != hl->wr_seq;
      hl->replay_seq = hl->ack_echo;
      hl->replay_end = hl->wr_seq;
    } else {
      send_retry(flit, RT_REQ);
      hl->req_due = 0;
      hl->local = LR_WAIT;
      hl->timer = 0;
      hl->retries++;
    }
    hl->sequence = SEQ_NONE;
    return SRC_FILLED;
  }

  /* Replay, with the CRC each flit was stored with */
  if (hl->replaying) {
    (void)fault_for(HK_REPLAY);
    *replay_index = hl->replay_seq;
    hl->replay_seq = seq_next(hl->replay_seq, hl->wrap);
    hl->replaying = hl->replay_seq != hl->replay_end;
    hl->replayed++;
    return SRC_REPLAY;
  }

  /* No new flit while a Retry.Ack and its replay are owed */
  if (hl->ack_due) {
    send_retry(flit, RT_IDLE);
    return SRC_FILLED;
  }

  if (hl->state == LL_INIT) {
    if (hl->init_due && !hl->init_sent && free_entries() >= 4 && hl->cycle + 1 >= hl->init_hold_until) {
      send_init(flit);
      return SRC_INIT;
    }
    send_retry(flit, RT_IDLE);
    return SRC_FILLED;
  }
  return SRC_PACK;
}

void hlink_tx_flit(hflit_t *flit) {
  unsigned replay_index = 0;
  hl->flits_sent++;
  switch (choose_source(flit, &replay_index)) {
    case SRC_REPLAY: *flit = hl->replay[replay_index]; return;
    case SRC_PACK: break;
    default: return;
  }

  /* Active: the packer first, then IDE flits, then LLCRD on its two triggers */
  if (build_protocol(flit)) return;
  if (ide_control528(flit)) return;
  if (hl->tx_owed_chunks == 0 && !ide_llcrd_waits()) {
    int force = acks_to_send() >= hl->ack_threshold && acks_to_send() > 0;
    int flush = hl->flush_count >= hl->flush_time;
    unsigned need = acks_to_send() ? 2 : 4;
    if ((force || flush) && free_entries() >= need) {
      send_llcrd(flit);
      return;
    }
  }
  send_retry(flit, RT_IDLE);
}

/* A control flit of the 528-bit format moved into unit 14 of a 256-byte flit, slots 0 to 13 zero */
static void control256(flit256_t *out, const hflit_t *control, int retry) {
  memset(out, 0, sizeof *out);
  memcpy(&out->w[4 * TRAILER_UNIT], control->w, 4 * sizeof(uint32_t));
  flit256_seal(out, retry);
}

/* Unit 14 as slot 0 of a 528-bit flit, so the control slot checks of that mode apply unchanged */
static void control_view(hflit_t *view, const flit256_t *flit) {
  memset(view, 0, sizeof *view);
  memcpy(view->w, flit256_unit(flit, TRAILER_UNIT), 4 * sizeof(uint32_t));
}

static int slots256_zero(const flit256_t *flit) {
  for (unsigned k = 0; k < 4 * FLIT256_SLOTS; k++) {
    if (flit->w[k]) return 0;
  }
  return 1;
}

/* Fill the slots of one beat of the flit being built, messages only when allowed */
static void pack_beat(unsigned beat, int messages_allowed) {
  int64_t ready_by = hl->cycle + 1 - TX_TAKE_DELAY;
  int placed[NUM_CLASSES] = {0};
  int blocked[NUM_CLASSES] = {0};
  unsigned free = free_entries();
  unsigned first = 4 * beat;
  unsigned last = beat == BEATS_PER_FLIT256 - 1 ? FLIT256_SLOTS - 1 : first + 3;
  uint32_t *trailer = &hl->tx_flit.w[4 * TRAILER_UNIT];

  for (unsigned slot = first; slot <= last; slot++) {
    int in_slot = 0;

    /* A slot reached while chunks are owed carries the next one */
    if (hl->tx_owed_chunks) {
      if (free < 2) break;
      ide_chunk_owner(slot);
      flit_set_bits(trailer, HDR256_FMT + 3 * slot, 3, next_chunk(&hl->tx_flit.w[4 * slot]));
      hl->tx_content = 1;
      continue;
    }

    /* Two messages to a slot, oldest class first */
    for (unsigned half = 0; half < 2 && messages_allowed && free >= 4 && ide_place(0); half++) {
      int c = pick_class(ready_by, placed, hl->tx_data_set, hl->tx_sz, hl->tx_be, blocked, free >= 5 && ide_place(1));
      tx_entry_t *entry;
      if (c < 0) break;
      entry = tx_at(c, placed[c]);
      placed[c]++;
      if (is_data_class(c)) {
        if (!hl->tx_data_set) {
          hl->tx_data_set = 1;
          hl->tx_sz = entry->msg.full;
          hl->tx_be = entry->msg.be_en;
        }
        owe(&entry->msg);
      }
      flit_set_bits64(hl->tx_flit.w, 128 * slot + 64 * half, entry->msg.hdr);
      in_slot++;
    }
    if (!in_slot) break;
    flit_set_bits(trailer, HDR256_FMT + 3 * slot, 3, SF_MSG);
    hl->tx_content = 1;
    hl->tx_messages = 1;
  }

  /* Take the placed messages and their credits */
  for (int c = 0; c < NUM_CLASSES; c++) {
    for (int i = 0; i < placed[c]; i++) tx_pop(c);
    hl->tx_credit[c] -= placed[c];
    hl->messages_sent[c] += placed[c];
  }
  ide_encrypt_beat(first, last);
}

/* Decide the kind of a packer flit at its last beat, form the trailer, and commit a retryable flit */
static void close_flit(void) {
  uint32_t *trailer = &hl->tx_flit.w[4 * TRAILER_UNIT];
  unsigned free = free_entries();
  int due = (acks_to_send() >= hl->ack_threshold && acks_to_send() > 0) || hl->flush_count >= hl->flush_time;
  int returns = acks_to_send() > 0 || credits_pending();
  int ack_only = !hl->tx_content && due && returns && free >= (acks_to_send() ? 2u : 4u) && !ide_llcrd_waits();

  /* No message or chunk: a pending IDE.MAC first */
  if (!hl->tx_content && ide_mac256()) return;

  /* Nothing to carry: Retry.Idle, whose rows are not committed */
  if (!hl->tx_content && !ack_only) {
    flit256_retry_idle(&hl->tx_flit);
    hl->kind_sent[HK_IDLE]++;
    hl->idle_unsent++;
    return;
  }

  /* Every acknowledgment owed and every pending credit return */
  {
    unsigned ack = acks_to_send() > TRAILER_ACK_MAX ? TRAILER_ACK_MAX : acks_to_send();
    hl->ack_pending -= ack;
    flit_set_bits(trailer, HDR256_ACK, 8, ack);
  }
  for (int c = 0; c < NUM_CLASSES; c++) {
    int64_t credits = hl->rx_return[c] > CREDIT_MAX ? CREDIT_MAX : hl->rx_return[c];
    flit_set_bits(trailer, HDR256_CRD + 10 * (unsigned)c, 10, (uint64_t)credits);
    hl->rx_return[c] -= credits;
    hl->credits_granted[c] += credits;
  }
  flit_set_bits(trailer, HDR256_BE, 1, (uint64_t)hl->tx_be);
  flit_set_bits(trailer, HDR256_SZ, 1, (uint64_t)hl->tx_sz);
  if (ack_only) {
    hl->ack_only_sent++;
    ide_gap_return();
  }

  /* Check the replay room against the exact rule: the flit, the empty entry, the reserve of 2 and one more
     flit for the chunks it leaves owed */
  if (hl->tx_messages && free < 4u + (unsigned)(hl->tx_owed_chunks + FLIT256_SLOTS - 1) / FLIT256_SLOTS) {
    model_error("hlink: flit with new messages and %d chunks owed after it sent with %u flit entries free",
                hl->tx_owed_chunks, free);
  }
  if (hl->tx_content) ide_protect256();
  (void)fault_for(HK_PROTO);
  flit256_seal(&hl->tx_flit, 0);
  hl->replay256[take_seq()] = hl->tx_flit;
  hl->flush_count = 0;
}

/* Start a flit at beat 0 */
static void start_flit256(void) {
  hflit_t control;
  unsigned replay_index = 0;
  unsigned seq = hl->wr_seq;
  hl->flits_sent++;
  hl->tx256 = TX256_FIXED;
  switch (choose_source(&control, &replay_index)) {
    case SRC_REPLAY: hl->tx_flit = hl->replay256[replay_index]; return;
    case SRC_INIT:
      control256(&hl->tx_flit, &control, 0);
      hl->replay256[seq] = hl->tx_flit;
      return;
    case SRC_PACK: break;
    default: control256(&hl->tx_flit, &control, 1); return;
  }
  if (ide_fixed256()) return;
  hl->tx256 = TX256_PACK;
  memset(&hl->tx_flit, 0, sizeof hl->tx_flit);
  hl->tx_content = 0;
  hl->tx_messages = 0;
  hl->tx_data_set = 0;
  hl->tx_sz = 0;
  hl->tx_be = 0;
}

/* Finish a begun packer flit at once and commit it if it is retryable. The remaining beats are filled under the
   usual rules, so owed chunks go on in their slots. New messages join only while the session goes on, because a
   link layer going down clears them. */
static void finish_flit256(int messages_allowed) {
  if (hl->tx256 != TX256_PACK) return;
  hl->finished_early++;
  model_note("hlink: flit interrupted before beat %u at cycle %lld, finished and %s", hl->tx_beat,
             (long long)hl->cycle, hl->tx_content ? "committed" : "left uncommitted if nothing is due");
  for (unsigned beat = hl->tx_beat; beat < BEATS_PER_FLIT256; beat++) pack_beat(beat, messages_allowed);
  close_flit();
  hl->tx256 = TX256_FIXED;
}

int hlink_tx_in_flit(void) { return hl->tx256 != TX256_NONE && hl->tx_beat != 0; }

/* The lanes left data mode, so the beats of the flit in progress that were not taken never go out */
void hlink_tx_stop(void) {
  finish_flit256(1);
  if (hlink_tx_in_flit()) {
    model_note("hlink: beats %u to 3 of the flit in progress dropped as the lanes left data mode at cycle %lld",
               hl->tx_beat, (long long)hl->cycle);
  }
  hl->tx256 = TX256_NONE;
  hl->tx_beat = 0;
  hl->tx_cut = 0;
}

/* Fill the beat that the lane PHY takes in this cycle, beat index counted from the start of data */
void hlink_tx_beat(uint32_t *beat, unsigned index) {
  if (hl->tx256 == TX256_NONE || index == 0) {
    if (hl->tx256 != TX256_NONE && hl->tx_beat != 0 && hl->tx_cut) {
      model_note("hlink: beats %u to 3 of the flit cut by the PHY dropped, the lanes started again at beat 0",
                 hl->tx_beat);
    } else if (hl->tx256 != TX256_NONE && hl->tx_beat != 0) {
      model_error("hlink: beat 0 taken with beat %u of a flit still to send", hl->tx_beat);
    }
    hl->tx_cut = 0;
    hl->tx_beat = 0;
    if (index == 0) {
      start_flit256();
    } else {
      /* The PHY came up in the middle of its own filler flit */
      flit256_retry_idle(&hl->tx_flit);
      hl->tx256 = TX256_FIXED;
      hl->tx_beat = index;
    }
  }
  if (index != hl->tx_beat) model_error("hlink: beat %u taken where beat %u was due", index, hl->tx_beat);
  hl->beat_cycle = hl->cycle + 1;
  hl->beat_index = index;
  if (hl->tx256 == TX256_PACK) {
    pack_beat(index, 1);
    if (index == BEATS_PER_FLIT256 - 1) close_flit();
  }
  memcpy(beat, &hl->tx_flit.w[BEAT_WORDS * index], BEAT_WORDS * sizeof(uint32_t));
  if (hl->tx256 == TX256_PACK) ide_attack_beat(beat, index);
  hl->tx_beat = (index + 1) % BEATS_PER_FLIT256;
  if (hl->tx_beat == 0) {
    hl->tx256 = TX256_NONE;
    hl->tx_cut = 0;
  }
}

/* Receive: a data message has all its chunks */
static void rx_deliver(int index, const port_msg_t *msg) {
  rx_entry_t *entry;
  hl->messages_received[index]++;
  if (hl->messages_received[index] > hl->credits_granted[index]) {
    char rule[160];
    snprintf(rule, sizeof rule, "device sent %s message %lld with %lld credits returned to it (link layer Credits)",
             class_names[index], (long long)hl->messages_received[index], (long long)hl->credits_granted[index]);
    go_error(UE_NO_CREDIT, rule);
    hl->credits_granted[index] = hl->messages_received[index];
  }
  if (hl->rx_count[index] == RX_QUEUE_DEPTH) {
    model_error("hlink: %s receive queue overflow", class_names[index]);
    return;
  }
  entry = &hl->rx_queue[index][(hl->rx_head[index] + hl->rx_count[index]) % RX_QUEUE_DEPTH];
  hl->rx_count[index]++;
  entry->msg = *msg;
  entry->due = hl->cycle + RX_DELIVER_DELAY + hl->rx_beat_delay;
}

/* Receive: opcodes that the device may send */
static int opcode_known(int index, unsigned op) {
  static const unsigned limits[NUM_CLASSES] = {OP_DIRTY_EVICT, OP_COMP_ACK, OP_D2H_WB_DATA, OP_CMP_INV, OP_RD_DATA};
  return op <= limits[index];
}

static int rx_header(uint64_t hdr, int sz, int be, int *per_class) {
  unsigned cls = msg_cls(hdr);
  int index = (int)cls - 1;
  if (cls < 1 || cls > NUM_CLASSES) {
    go_error(UE_MALFORMED, "message with class field outside 1 to 5 (Flits and messages, Messages)");
    return -1;
  }
  if (++per_class[index] > 4) {
    go_error(UE_MALFORMED, "more than four messages of one class in a flit (Flits and messages, Protocol flits)");
    return -1;
  }
  if (!opcode_known(index, msg_op(hdr))) {
    model_error("hlink: device sent %s opcode %u, which the device-to-host messages do not define", class_names[index],
                msg_op(hdr));
  }
  if (index <= CI_CACHE_DATA && !hl->cache_en) {
    model_error("hlink: device without the cache classes sent a %s message", class_names[index]);
  }
  if (is_data_class(index)) {
    rx_owed_t *owed;
    if (hl->rx_owed_count == OWED_RING) {
      go_error(UE_MALFORMED, "too many data messages owed");
      return -1;
    }
    owed = &hl->rx_owed[(hl->rx_owed_head + hl->rx_owed_count) % OWED_RING];
    hl->rx_owed_count++;
    memset(&owed->msg, 0, sizeof owed->msg);
    owed->msg.hdr = hdr;
    owed->msg.full = sz;
    owed->msg.be_en = be;
    owed->got = 0;
    owed->data_chunks = sz ? 4 : 2;
    owed->be_chunk = be;
    return message_chunks(sz, be);
  }
  {
    port_msg_t msg;
    memset(&msg, 0, sizeof msg);
    msg.hdr = hdr;
    rx_deliver(index, &msg);
  }
  return 0;
}

static void rx_chunk(const uint32_t *words, int is_be) {
  rx_owed_t *owed = &hl->rx_owed[hl->rx_owed_head];
  int index = (int)msg_cls(owed->msg.hdr) - 1;
  if (owed->got < owed->data_chunks) {
    unsigned first = owed->msg.full ? 4u * (unsigned)owed->got
                                    : 8u * msg_flag(owed->msg.hdr) + 4u * (unsigned)owed->got;
    if (is_be) go_error(UE_MALFORMED, "byte-enable chunk where a data chunk is owed (Flits and messages, Data)");
    memcpy(&owed->msg.data.w[first], words, 4 * sizeof(uint32_t));
  } else {
    if (!is_be) go_error(UE_MALFORMED, "data chunk where the byte-enable chunk is owed (Flits and messages, Data)");
    if (words[2] || words[3]) go_error(UE_MALFORMED, "byte-enable chunk with bits 127:64 set (Slot formats)");
    owed->msg.be = (uint64_t)words[0] | ((uint64_t)words[1] << 32);
  }
  owed->got++;
  hl->rx_owed_chunks--;
  if (owed->got < owed->data_chunks + owed->be_chunk) return;

  /* Byte enables: the carried bytes, narrowed by a byte-enable chunk */
  {
    uint64_t carried = owed->msg.full ? ~0ull : (msg_flag(owed->msg.hdr) ? 0xffffffff00000000ull : 0xffffffffull);
    owed->msg.be = owed->be_chunk ? owed->msg.be & carried : carried;
  }
  rx_deliver(index, &owed->msg);
  hl->rx_owed_head = (hl->rx_owed_head + 1) % OWED_RING;
  hl->rx_owed_count--;
}

/* Apply the acknowledgments of an accepted flit, or return 0 and refuse it */
static int rx_acks(unsigned count) {
  if (count > hl->unacked) {
    char rule[128];
    snprintf(rule, sizeof rule, "device acknowledged %u flits with only %u unacknowledged (link layer Values "
             "received from the far end)", count, hl->unacked);
    go_error(UE_ACK_RANGE, rule);
    return 0;
  }
  hl->unacked -= count;
  return 1;
}

static void rx_credits(int index, unsigned credits) {
  if (!credits) return;
  if (index <= CI_CACHE_DATA && !hl->cache_en) {
    model_error("hlink: device without the cache classes returned %u %s credits (link layer Credits)", credits,
                class_names[index]);
    return;
  }
  hl->credits_received[index] += credits;
  if (hl->credits_received[index] > hl->device_advertised[index] + hl->messages_sent[index]) {
    model_error("hlink: device returned %lld %s credits for %lld messages and %lld advertised (no counter exceeds "
                "its advertised value)", (long long)hl->credits_received[index], class_names[index],
                (long long)hl->messages_sent[index], (long long)hl->device_advertised[index]);
  }
  hl->tx_credit[index] += credits;
  if (hl->tx_credit[index] > CREDIT_MAX) hl->tx_credit[index] = CREDIT_MAX;
}

/* Name the fixed field of a control slot that is wrong, or return NULL */
static const char *control_fault(const uint32_t *w, int retry) {
  unsigned type = ctl_type(w), subtype = ctl_subtype(w);
  if (flit_bits(w, 112, 16) != CTL_MARKER) return "control marker is not C35A";
  if (!slot_is_zero(w, 1) || !slot_is_zero(w, 2) || !slot_is_zero(w, 3)) return "control flit slots 1 to 3 not zero";
  if (flit_bits(w, 2, 2) || flit_bits(w, 12, 4)) return "control slot bits 3:2 or 15:12 not zero";
  if (type != CT_LLCRD && flit_bits(w, 1, 1)) return "ak set in a control flit other than LLCRD";
  if (retry != (type == CT_RETRY)) return retry ? "Retry CRC on a control type other than Retry" : "Retry slot with the plain CRC";
  switch (type) {
    case CT_RETRY:
      if (subtype == RT_REQ) return flit_bits64(w, 34) || flit_bits(w, 98, 14) ? "Retry.Req unused payload bits set" : NULL;
      if (subtype == RT_ACK) return flit_bits64(w, 45) || flit_bits(w, 109, 3) ? "Retry.Ack unused payload bits set" : NULL;
      if (subtype == RT_IDLE || subtype == RT_FRAME) {
        return flit_bits64(w, 16) || flit_bits64(w, 80) & 0xffffffffull ? "Retry.Idle or Frame payload not zero" : NULL;
      }
      return "unknown Retry subtype";
    case CT_LLCRD:
      if (subtype != 0) return "unknown LLCRD subtype";
      if (flit_bits(w, 19, 1)) return "LLCRD Acknowledge bit 3 set";
      return flit_bits64(w, 74) & ((1ull << 38) - 1) ? "LLCRD unused payload bits set" : NULL;
    case CT_INIT:
      if (subtype != 1) return "unknown INIT subtype";
      return flit_bits64(w, 28) || flit_bits64(w, 92) & 0xfffff ? "INIT.Param unused payload bits set" : NULL;
    default: return "unknown control type";
  }
}

/* Retry flit that passed the marked CRC and its checks */
static void rx_retry(const uint32_t *w) {
  unsigned subtype = ctl_subtype(w);
  int after_frame = hl->after_frame;
  hl->after_frame = subtype == RT_FRAME;
  if (!after_frame || hl->state == LL_ERROR) return;

  if (subtype == RT_REQ) {
    unsigned eseq = flit_bits(w, 16, 8);
    if (hl->state == LL_DOWN) return;
    hl->reqs_received++;
    if (seq_distance(eseq, oldest_unacked(), hl->wrap) > hl->unacked) {
      go_error(UE_REQ_RANGE, "Retry.Req Eseq outside the unacknowledged range (link layer Remote retry)");
      return;
    }
    hl->ack_due = 1;
    hl->ack_echo = eseq;
    hl->ack_num_retry = flit_bits(w, 24, 5);
    hl->replaying = 0;
    return;
  }

  if (subtype == RT_ACK) {
    unsigned wr_ptr = flit_bits(w, 16, 8);
    unsigned echo = flit_bits(w, 24, 8);
    unsigned free_buf = flit_bits(w, 32, 8);
    unsigned num_retry = flit_bits(w, 40, 5);
    unsigned discard = seq_distance(hl->eseq, echo, hl->far_wrap);
    int asked = 0;
    hl->acks_received++;

    /* Refuse values out of range, before any state changes */
    if (echo > hl->far_wrap || discard > hl->span) {
      go_error(UE_RETRY_ACK, "Retry.Ack Echo_Eseq above W or older than the last one (link layer Values received "
                             "from the far end)");
      return;
    }
    if (hl->init_received) {
      unsigned held = seq_distance(wr_ptr, hl->eseq, hl->far_wrap) + hl->ack_pending;
      if (wr_ptr > hl->far_wrap || free_buf + held > hl->far_wrap) {
        go_error(UE_RETRY_ACK, "Retry.Ack Wr_Ptr above W, or Num_Free_Buf above W less the flits still held (link "
                               "layer Values received from the far end)");
        return;
      }
    }

    /* The device echoes the Eseq and Num_Retry of a Retry.Req this end sent */
    for (unsigned i = 0; i < REQ_HISTORY && i < hl->req_count; i++) {
      unsigned slot = (hl->req_count - 1 - i) % REQ_HISTORY;
      if (hl->req_eseq[slot] == echo && hl->req_retry[slot] == num_retry) asked = 1;
    }
    if (!asked) {
      model_error("hlink: Retry.Ack with Echo_Eseq %u and Num_Retry %u answers no Retry.Req sent (link layer Retry.Ack "
                  "fields)", echo, num_retry);
    }
    hl->discard = discard;
    hl->span = discard;
    hl->local = LR_NORMAL;
    hl->req_due = 0;
    hl->num_retry = 0;
    hl->num_phy_reinit = 0;
    hl->timer = 0;
  }
}

/* Control flit that passed the plain CRC and was accepted */
static void rx_control(const uint32_t *w) {
  unsigned type = ctl_type(w);
  const char *fault = control_fault(w, 0);
  if (fault) {
    char rule[128];
    snprintf(rule, sizeof rule, "%s (Flits and messages, Control flits)", fault);
    go_error(type > CT_INIT || strstr(fault, "unknown") ? UE_UNKNOWN_CTL : UE_MALFORMED, rule);
    return;
  }
  if (hl->rx_owed_chunks) {
    go_error(UE_MALFORMED, "LLCRD or INIT.Param with data owed (Flits and messages)");
    return;
  }
  if (type == CT_INIT) {
    unsigned version = flit_bits(w, 16, 4);
    unsigned wrap = flit_bits(w, 20, 8);
    if (hl->init_received) {
      go_error(UE_SECOND_INIT, "second INIT.Param in one session (link layer Initialization)");
      return;
    }
    if (wrap < MIN_WRAP) {
      go_error(UE_WRAP_VALUE, "INIT.Param wrap value below 22 (link layer Values received from the far end)");
      return;
    }
    if (hl->flit256 && wrap > FLIT256_WRAP) {
      go_error(UE_WRAP_VALUE, "INIT.Param wrap value above 63 with 256-byte flits (256-byte flits, Replay buffer)");
      return;
    }
    if (version != LINK_VERSION) model_error("hlink: INIT.Param link version %u, expected %u", version, LINK_VERSION);
    if (hl->expect_far_wrap && !hl->flit256 && wrap != hl->expect_far_wrap) {
      model_error("hlink: INIT.Param wrap value %u, expected LLRB_DEPTH - 1 = %u", wrap, hl->expect_far_wrap);
    }
    if (hl->expect_far_wrap && hl->flit256) {
      unsigned expected = (hl->expect_far_wrap + 1) / 4 - 1;
      if (expected > FLIT256_WRAP) expected = FLIT256_WRAP;
      if (wrap != expected) {
        model_error("hlink: INIT.Param wrap value %u with 256-byte flits, expected %u", wrap, expected);
      }
    }
    hl->init_received = 1;
    hl->far_wrap = wrap;
    return;
  }
  if (!hl->init_received) {
    go_error(UE_EARLY_PROTO, "retryable flit before INIT.Param (link layer Initialization)");
    return;
  }
  if (hl->flit256) model_error("hlink: device sent an LLCRD with 256-byte flits (256-byte flits, Kinds of flit)");
  {
    unsigned full_ack = (flit_bits(w, 16, 8) & 0xf7) | (flit_bits(w, 1, 1) << 3);
    if (!rx_acks(full_ack)) return;
    for (int c = 0; c < NUM_CLASSES; c++) rx_credits(c, flit_bits(w, 24 + 10 * c, 10));
  }
}

/* Protocol flit that passed the plain CRC and was accepted */
static void rx_protocol(const uint32_t *w) {
  int ak = (int)flit_bits(w, 1, 1);
  int be = (int)flit_bits(w, 2, 1);
  int sz = (int)flit_bits(w, 3, 1);
  int per_class[NUM_CLASSES] = {0};
  int adds = 0;
  unsigned format0 = flit_bits(w, 4, 3);
  if (!hl->init_received) {
    go_error(UE_EARLY_PROTO, "protocol flit before INIT.Param (link layer Initialization)");
    return;
  }
  if (flit_bits(w, 36, 28) & ~(unsigned)ide_rx_keyed()) {
    go_error(UE_MALFORMED, "flit header reserved bits 63:36 set (Flits and messages, Protocol flits)");
    return;
  }
  if (ak && !rx_acks(8)) return;
  for (int c = 0; c < NUM_CLASSES; c++) rx_credits(c, flit_bits(w, 16 + 4 * c, 4));

  if (format0 == SF_MSG) {
    uint64_t hdr = flit_bits64(w, 64);
    int chunks = rx_header(hdr, sz, be, per_class);
    if (chunks < 0) return;
    hl->rx_owed_chunks += chunks;
  } else if (format0 != SF_EMPTY || flit_bits64(w, 64)) {
    go_error(UE_MALFORMED, "header slot neither SF_MSG nor an all-zero SF_EMPTY (Slot formats)");
    return;
  }
  for (unsigned slot = 1; slot < 4 && hl->state != LL_ERROR; slot++) {
    unsigned format = flit_bits(w, 4 + 3 * slot, 3);
    if (hl->rx_owed_chunks) {
      rx_owed_t *oldest = &hl->rx_owed[hl->rx_owed_head];
      int be_next = oldest->got >= oldest->data_chunks;
      if (format != (be_next ? SF_BE : SF_DATA)) {
        go_error(UE_MALFORMED, "generic slot with chunks owed is not the owed chunk (Data and the owed count)");
        return;
      }
      rx_chunk(&w[4 * slot], format == SF_BE);
      continue;
    }
    if (format == SF_EMPTY) {
      if (!slot_is_zero(w, slot)) go_error(UE_MALFORMED, "SF_EMPTY slot not zero (Slot formats)");
      continue;
    }
    if (format != SF_MSG) {
      go_error(UE_MALFORMED, "generic slot with nothing owed has a chunk or an unknown format (Slot formats)");
      return;
    }
    adds = 0;
    if (msg_cls(flit_bits64(w, 128 * slot)) == 0 && msg_cls(flit_bits64(w, 128 * slot + 64)) == 0) {
      go_error(UE_MALFORMED, "SF_MSG slot with no message (Slot formats)");
      return;
    }
    for (unsigned half = 0; half < 2; half++) {
      uint64_t hdr = flit_bits64(w, 128 * slot + 64 * half);
      int chunks;
      if (msg_cls(hdr) == 0) {
        if (hdr) go_error(UE_MALFORMED, "empty half of an SF_MSG slot not zero (Slot formats)");
        continue;
      }
      chunks = rx_header(hdr, sz, be, per_class);
      if (chunks < 0) return;
      adds += chunks;
    }
    hl->rx_owed_chunks += adds;
  }
}

/* One flit that arrived, after the CRC check stage */
static void rx_flit(const hflit_t *flit) {
  const uint32_t *w = flit->w;
  unsigned crc = flit_crc(w);
  unsigned received = w[16] & 0xffff;
  int retryable = received == crc;
  hl->flits_received++;
  if (w[16] >> 16) model_error("hlink: flit word 16 has bits above the CRC set");

  /* Retry flit: marked CRC and a legal Retry slot */
  if (!retryable && received == (crc ^ RETRY_CRC_MARK)) {
    const char *fault = control_fault(w, 1);
    if (fault) {
      model_error("hlink: device sent a flit with the Retry CRC and %s (Flits and messages, Control flits)", fault);
    } else {
      hl->good_flits++;
      rx_retry(w);
      return;
    }
  }

  /* CRC error */
  if (!retryable) {
    hl->crc_errors++;
    hl->after_frame = 0;
    if (hl->local == LR_NORMAL && hl->state != LL_ERROR) {
      hl->local = LR_REQ;
      hl->req_due = 1;
    }
    return;
  }

  hl->good_flits++;
  hl->after_frame = 0;
  if (hl->state == LL_ERROR) return;

  /* Before this end's session starts only INIT.Param is taken */
  if (hl->state == LL_DOWN && !(hl->rx_owed_chunks < 4 && flit_bits(w, 0, 1) && ctl_type(w) == CT_INIT)) return;

  if (hl->local != LR_NORMAL) return;

  /* Replayed flits that were already accepted must repeat the first copy */
  if (hl->discard) {
    unsigned seq = (hl->eseq + hl->far_wrap + 1 - hl->discard) % (hl->far_wrap + 1);
    if (memcmp(hl->rx_copy[seq].w, w, sizeof flit->w) != 0) {
      model_error("hlink: replayed flit %u differs from the copy accepted first (link layer Remote retry)", seq);
    }
    hl->discard--;
    hl->discarded++;
    return;
  }

  /* Accept */
  if (hl->span < 255) hl->span++;
  hl->rx_copy[hl->eseq] = *flit;
  hl->eseq = seq_next(hl->eseq, hl->far_wrap);
  hl->ack_pending++;
  if (hl->rx_owed_chunks >= 4) {
    hflit_t plain;
    int clear = 0;
    if (!hl->init_received) {
      go_error(UE_EARLY_PROTO, "all-data flit before INIT.Param (link layer Initialization)");
      return;
    }
    w = ide_receive(w, 1, plain.w, &clear);
    if (w == NULL) return;
    for (unsigned slot = 0; slot < 4; slot++) {
      rx_owed_t *oldest = &hl->rx_owed[hl->rx_owed_head];
      rx_chunk(&w[4 * slot], oldest->got >= oldest->data_chunks);
    }
    ide_receive_clear(clear);
  } else if (flit_bits(w, 0, 1)) {
    if (hide()->enabled && ctl_type(w) == IDE_CTL_TYPE) ide_receive_control(w, 1);
    else if (ide_gap_allows(w)) rx_control(w);
  } else {
    hflit_t plain;
    int clear = 0;
    w = ide_receive(w, 0, plain.w, &clear);
    if (w == NULL) return;
    rx_protocol(w);
    ide_receive_clear(clear);
  }
  if (hl->ack_pending > hl->far_wrap) {
    model_error("hlink: %u acknowledgments pending, above the device's wrap value %u", hl->ack_pending, hl->far_wrap);
  }
}

/* Protocol flit of 256 bytes that passed its CRC and was accepted */
static void rx_protocol256(const flit256_t *flit) {
  const uint32_t *trailer = flit256_unit(flit, TRAILER_UNIT);
  int be = (int)flit_bits(trailer, HDR256_BE, 1);
  int sz = (int)flit_bits(trailer, HDR256_SZ, 1);
  unsigned ack = flit_bits(trailer, HDR256_ACK, 8);
  int per_class[NUM_CLASSES] = {0};
  int returns = ack != 0;
  int carried = 0;
  if (!hl->init_received) {
    go_error(UE_EARLY_PROTO, "protocol flit before INIT.Param (link layer Initialization)");
    return;
  }
  if (flit_bits(trailer, 1, 1) || (flit_bits(trailer, 4, 4) & ~(unsigned)ide_rx_keyed()) || flit_bits(trailer, 58, 6) ||
      flit_bits(trailer, 114, 14)) {
    go_error(UE_MALFORMED, "flit header reserved bits set (256-byte flits, Layout)");
    return;
  }
  if (ack && !rx_acks(ack)) return;
  for (int c = 0; c < NUM_CLASSES; c++) {
    unsigned credits = flit_bits(trailer, HDR256_CRD + 10 * (unsigned)c, 10);
    returns |= credits != 0;
    rx_credits(c, credits);
  }

  /* Slots 0 to 13 are generic slots, and the message limits hold per beat */
  for (unsigned slot = 0; slot < FLIT256_SLOTS && hl->state != LL_ERROR; slot++) {
    unsigned format = flit_bits(trailer, HDR256_FMT + 3 * slot, 3);
    const uint32_t *words = flit256_unit(flit, slot);
    int adds = 0;
    if (slot % 4 == 0) {
      memset(per_class, 0, sizeof per_class);
      hl->rx_beat_delay = flit256_slot_beat(slot);
    }
    if (hl->rx_owed_chunks) {
      rx_owed_t *oldest = &hl->rx_owed[hl->rx_owed_head];
      int be_next = oldest->got >= oldest->data_chunks;
      if (format != (be_next ? SF_BE : SF_DATA)) {
        go_error(UE_MALFORMED, "slot with chunks owed is not the owed chunk (Data and the owed count)");
        return;
      }
      rx_chunk(words, format == SF_BE);
      carried = 1;
      continue;
    }
    if (format == SF_EMPTY) {
      if (words[0] || words[1] || words[2] || words[3]) go_error(UE_MALFORMED, "SF_EMPTY slot not zero (Slot formats)");
      continue;
    }
    if (format != SF_MSG) {
      go_error(UE_MALFORMED, "slot with nothing owed has a chunk or an unknown format (Slot formats)");
      return;
    }
    if (msg_cls(flit_bits64(words, 0)) == 0 && msg_cls(flit_bits64(words, 64)) == 0) {
      go_error(UE_MALFORMED, "SF_MSG slot with no message (Slot formats)");
      return;
    }
    for (unsigned half = 0; half < 2; half++) {
      uint64_t hdr = flit_bits64(words, 64 * half);
      int chunks;
      if (msg_cls(hdr) == 0) {
        if (hdr) go_error(UE_MALFORMED, "empty half of an SF_MSG slot not zero (Slot formats)");
        continue;
      }
      chunks = rx_header(hdr, sz, be, per_class);
      if (chunks < 0) return;
      adds += chunks;
    }
    hl->rx_owed_chunks += adds;
    carried = 1;
  }
  if (!carried && !returns) {
    model_error("hlink: device sent a retryable flit with nothing to carry (256-byte flits, Kinds of flit)");
  }
}

/* One 256-byte flit that left the receive hold */
static void rx_flit256(const flit256_t *flit, const fec_result_t *result) {
  const uint32_t *trailer = flit256_unit(flit, TRAILER_UNIT);
  int control = (int)flit_bits(trailer, 0, 1);
  int retryable = result->outcome != FEC_UNCORRECTABLE && result->crc_plain;
  hflit_t view;
  hl->flits_received++;
  hl->rx_beat_delay = 0;
  control_view(&view, flit);

  /* Retry flit: marked CRC, zero slots and a legal Retry slot */
  if (result->outcome != FEC_UNCORRECTABLE && result->crc_retry) {
    const char *fault = !control ? "a protocol flit header" : !slots256_zero(flit) ? "slots 0 to 13 not zero"
                                                                                 : control_fault(view.w, 1);
    if (fault) {
      model_error("hlink: device sent a flit with the Retry CRC and %s (Flits and messages, Control flits)", fault);
    } else {
      hl->good_flits++;
      rx_retry(view.w);
      return;
    }
  }

  /* Uncorrectable, or a CRC error */
  if (!retryable) {
    hl->crc_errors++;
    hl->after_frame = 0;
    if (hl->local == LR_NORMAL && hl->state != LL_ERROR) {
      hl->local = LR_REQ;
      hl->req_due = 1;
    }
    return;
  }

  hl->good_flits++;
  hl->after_frame = 0;
  if (hl->state == LL_ERROR) return;

  /* Before this end's session starts only INIT.Param is taken */
  if (hl->state == LL_DOWN && !(control && ctl_type(view.w) == CT_INIT)) return;

  if (hl->local != LR_NORMAL) return;

  /* Replayed flits that were already accepted must repeat the first copy */
  if (hl->discard) {
    unsigned seq = (hl->eseq + hl->far_wrap + 1 - hl->discard) % (hl->far_wrap + 1);
    if (memcmp(hl->rx_copy256[seq].w, flit->w, sizeof flit->w) != 0) {
      model_error("hlink: replayed flit %u differs from the copy accepted first (link layer Remote retry)", seq);
    }
    hl->discard--;
    hl->discarded++;
    return;
  }

  /* Accept */
  if (hl->span < 255) hl->span++;
  hl->rx_copy256[hl->eseq % FLIT256_MAX] = *flit;
  hl->eseq = seq_next(hl->eseq, hl->far_wrap);
  hl->ack_pending++;
  if (control) {
    if (!slots256_zero(flit)) go_error(UE_MALFORMED, "control flit with slots 0 to 13 not zero (256-byte flits, Layout)");
    else if (hide()->enabled && ctl_type(view.w) == IDE_CTL_TYPE) ide_receive_control(view.w, 0);
    else if (ide_gap_allows(view.w)) rx_control(view.w);
  } else {
    flit256_t plain;
    int clear = 0;
    if (ide_receive(flit->w, 0, plain.w, &clear) == NULL) return;
    rx_protocol256(&plain);
    ide_receive_clear(clear);
  }
  if (hl->ack_pending > hl->far_wrap) {
    model_error("hlink: %u acknowledgments pending, above the device's wrap value %u", hl->ack_pending, hl->far_wrap);
  }
}

/* One beat from the lane PHY, beat index counted from the start of data. A beat 0 drops a partial flit that a
   retrain cut off. */
void hlink_rx_beat(const uint32_t *beat, unsigned index, int64_t cycle) {
  rx256_pipe_t *entry;
  int64_t release;
  if (hl->rx_beats && index == 0) {
    hl->partial_dropped++;
    model_note("hlink: partial flit of %u beats dropped at cycle %lld", hl->rx_beats, (long long)cycle);
    hl->rx_beats = 0;
  }
  if (index != hl->rx_beats) {
    model_error("hlink: beat %u received where beat %u was due", index, hl->rx_beats);
    hl->rx_beats = 0;
    return;
  }
  memcpy(&hl->rx_flit.w[BEAT_WORDS * index], beat, BEAT_WORDS * sizeof(uint32_t));
  if (++hl->rx_beats < BEATS_PER_FLIT256) return;
  hl->rx_beats = 0;

  if (hl->rx256_count == RX_PIPE) {
    model_error("hlink: receive hold overflow");
    return;
  }
  entry = &hl->rx256_pipe[(hl->rx256_head + hl->rx256_count) % RX_PIPE];
  hl->rx256_count++;
  entry->flit = hl->rx_flit;
  flit256_decode(&entry->flit, &entry->result);
  if (entry->result.outcome == FEC_CORRECTED) hl->fec_corrected++;
  if (entry->result.outcome == FEC_UNCORRECTABLE) hl->fec_uncorrectable++;

  /* Flits leave the hold in order, a protocol flit taking a cycle per beat and a control flit one */
  release = cycle + RX_CHECK_DELAY + RX_FEC_DELAY + (entry->result.outcome == FEC_CORRECTED ? RX_CORRECT_DELAY : 0);
  if (release < hl->rx_hold_free) release = hl->rx_hold_free;
  entry->cycle = release;
  hl->rx_hold_free = release + (flit_bits(flit256_unit(&entry->flit, TRAILER_UNIT), 0, 1) ? 1 : BEATS_PER_FLIT256);
}

/* The mode of the next session, set by the PHY as training enters DESKEWED with a fresh link layer */
void hlink_set_flit256(int enable) {
  enable = enable && hl->flit256_capable;
  if (!hl->fresh) {
    model_error("hlink: mode set with a link layer that is not fresh");
    return;
  }
  if (enable != hl->flit256) {
    model_note("hlink: %s flits from cycle %lld", enable ? "256-byte" : "528-bit", (long long)hl->cycle);
  }
  hl->flit256 = enable;
  hl->wrap = enable ? (hl->wrap528 + 1) / 4 - 1 : hl->wrap528;
  if (hl->wrap > FLIT256_WRAP && enable) hl->wrap = FLIT256_WRAP;
  hl->tx256 = TX256_NONE;
  hl->tx_beat = 0;
  hl->tx_cut = 0;
  hl->rx_beats = 0;
}

int hlink_flit256(void) { return hl->flit256; }

int hlink_flit256_capable(void) { return hl->flit256_capable; }

void hlink_rx_flit(const hflit_t *flit, int64_t last_cycle) {
  rx_pipe_t *entry;
  (void)last_cycle;
  if (hl->rx_pipe_count == RX_PIPE) {
    model_error("hlink: receive pipe overflow");
    return;
  }
  entry = &hl->rx_pipe[(hl->rx_pipe_head + hl->rx_pipe_count) % RX_PIPE];
  hl->rx_pipe_count++;
  entry->flit = *flit;
  entry->cycle = hl->cycle + 1 + RX_CHECK_DELAY;
}

void hlink_phy_up(void) {
  hl->phy_up = 1;
  hl->await_phy = 0;
}

/* Flits in flight are lost, so the local state machine asks again once the PHY is back, also from DOWN, where the
   device may have kept its session through this end's LL_Reset. Only a device that restarted has nothing to replay.
   The remaining beats of a flit in progress still go out while the lanes stay in data mode, because the lanes must
   never carry part of a flit. */
void hlink_phy_down(void) {
  finish_flit256(1);
  hl->tx_cut = hlink_tx_in_flit();
  if (hl->rx_beats) {
    hl->partial_dropped++;
    model_note("hlink: partial flit of %u beats dropped as the PHY went down", hl->rx_beats);
  }
  hl->rx_beats = 0;
  hl->phy_up = 0;
  hl->after_frame = 0;
  hl->sequence = SEQ_NONE;
  hl->frames_sent = 0;
  hl->ack_due = 0;
  hl->replaying = 0;
  if (hl->state != LL_ERROR && !(hl->state == LL_DOWN && hl->far_restarted) && hl->local != LR_REQ) {
    hl->local = LR_REQ;
    hl->req_due = 1;
  }
}

/* The flag reads 0 until the PHY has sampled it once after INIT.Param, so a link layer reset in the same cycle
   still shows the PHY a fall */
int hlink_fresh(void) { return hl->fresh && hl->cycle > hl->fell_cycle; }

void hlink_far_fresh(void) {
  /* Drop the Retry.Req that a retrain in DOWN left due */
  if (hl->state == LL_DOWN) {
    hl->far_restarted = 1;
    hl->local = LR_NORMAL;
    hl->req_due = 0;
    return;
  }
  if (hl->state != LL_INIT && hl->state != LL_ACTIVE) return;
  hl->far_resets++;
  model_note("hlink: the device announced a fresh link layer at cycle %lld; restarting", (long long)hl->cycle);
  hl->last_cause = UE_FAR_RESET;
  if (!hl->ue_cause) hl->ue_cause = UE_FAR_RESET;
  enter_down();
  hl->far_restarted = 1;
  ide_clear(1);
}

/* Pull every message from the host agent that has a credit and room, so a flit can carry four of a class */
static void take_messages(void) {
  for (int c = 0; c < NUM_CLASSES; c++) {
    while (hl->tx_count[c] < TX_QUEUE_DEPTH && hl->tx_credit[c] > hl->tx_count[c]) {
      tx_entry_t *entry = &hl->tx_queue[c][(hl->tx_head[c] + hl->tx_count[c]) % TX_QUEUE_DEPTH];
      if (!host_next(c, &entry->msg)) break;
      entry->taken = hl->cycle;
      hl->tx_count[c]++;
      host_sent(c);
    }
  }
}

/* Hand due messages to the host agent, one per class per cycle */
static void deliver_messages(void) {
  for (int c = 0; c < NUM_CLASSES; c++) {
    rx_entry_t *entry;
    if (!hl->rx_count[c]) continue;
    entry = &hl->rx_queue[c][hl->rx_head[c]];
    if (entry->due > hl->cycle || host_rx_stall(c)) continue;
    hl->rx_head[c] = (hl->rx_head[c] + 1) % RX_QUEUE_DEPTH;
    hl->rx_count[c]--;
    hl->delivered[c]++;
    if (hl->state == LL_ACTIVE) hl->rx_return[c]++;
    host_receive(c, &entry->msg);
  }
}

/* Training state name for the notes */
static const char *train_state_name(int state) {
  if (state >= HT_HELLO && state <= HT_ACTIVE) return hkind_names[HK_HELLO + state - HT_HELLO];
  return state == HT_FAILED ? "failed" : "reset";
}

/* Take LL_Reset as planned. The link layer goes down at once and asks the PHY to retrain, and it stays down until
   the PHY has come up again. Note whether the case that the fault was planned for was reached. */
static void ll_reset(int64_t cycle) {
  hfault_t *fault = &hl->faults[hl->ll_reset_fault];
  int train = hl->train_state;
  const char *init = hl->init_sent ? "sent" : hl->init_due ? "due and not sent" : "not yet due";
  switch (fault->kind) {
    case HK_INIT: fault->reached = hl->init_sent && hl->flits_sent == hl->init_mark; break;
    case HK_DUE: fault->reached = !hl->init_sent && hl->init_received; break;
    default: fault->reached = train == HT_HELLO + fault->kind - HK_HELLO; break;
  }
  if (hl->flit256 && hl->beat_cycle == cycle) {
    model_note("hlink: LL_Reset at cycle %lld as planned, in the cycle of beat %u, training in %s, INIT.Param %s, "
               "INIT.Param %sreceived", (long long)cycle, hl->beat_index, train_state_name(train), init,
               hl->init_received ? "" : "not ");
  } else {
    model_note("hlink: LL_Reset at cycle %lld as planned, training in %s, INIT.Param %s, INIT.Param %sreceived",
               (long long)cycle, train_state_name(train), init, hl->init_received ? "" : "not ");
  }
  enter_down();
  ide_clear(1);
  hl->await_phy = 1;
  hl->retrain_due = 1;
  hl->retrain_mark = hl->flits_sent;
}

void hlink_tick(int64_t cycle) {
  hl->cycle = cycle;

  /* Count entries into the training states for the faults planned on them */
  if (phy_state_of) {
    int train = phy_state_of();
    if (train != hl->train_state && train >= HT_HELLO && train <= HT_ACTIVE) {
      plan_point(HK_HELLO + train - HT_HELLO, cycle);
    }
    hl->train_state = train;
  }

  /* CRC check and sequencing of arrived flits */
  while (hl->rx_pipe_count && hl->rx_pipe[hl->rx_pipe_head].cycle <= cycle) {
    rx_flit(&hl->rx_pipe[hl->rx_pipe_head].flit);
    hl->rx_pipe_head = (hl->rx_pipe_head + 1) % RX_PIPE;
    hl->rx_pipe_count--;
  }
  while (hl->rx256_count && hl->rx256_pipe[hl->rx256_head].cycle <= cycle) {
    rx_flit256(&hl->rx256_pipe[hl->rx256_head].flit, &hl->rx256_pipe[hl->rx256_head].result);
    hl->rx256_head = (hl->rx256_head + 1) % RX_PIPE;
    hl->rx256_count--;
  }
  hl->rx_beat_delay = 0;

  deliver_messages();

  /* Reset this link layer as planned after its INIT.Param */
  if (hl->reset_due && cycle >= hl->reset_cycle) {
    hl->reset_due = 0;
    model_note("hlink: link layer reset at cycle %lld as planned", (long long)cycle);
    enter_down();
    ide_clear(1);

    /* Stay down, as a device draining its trackers would, so that the far end's flits are dropped unseen. The
       first frame with the flag at 1 starts within four frame times, one sideband bit error can cost two more
       frames, and the far end's own rise takes about two frame times to come back here. */
    hl->down_until = cycle + RESET_HOLD_CYCLES;
  }

  /* Take LL_Reset as planned */
  if (hl->ll_reset_due && cycle >= hl->ll_reset_cycle) {
    hl->ll_reset_due = 0;
    ll_reset(cycle);
  }

  /* Retrain for LL_Reset once the flit on its way has left the lanes whole, so an INIT.Param sent in the cycle of
     LL_Reset still reaches the device */
  if (hl->retrain_due && !hlink_tx_in_flit() && (!hl->phy_up || hl->flits_sent > hl->retrain_mark)) {
    hfault_t *fault = &hl->faults[hl->ll_reset_fault];
    hl->retrain_due = 0;
    if (fault->kind == HK_INIT && !hl->phy_up) fault->reached = 0;
    model_note("hlink: lanes retrained for LL_Reset at cycle %lld", (long long)cycle);
    hphy_retrain();
  }

  /* Retrain as planned */
  if (hl->retrain_planned && cycle >= hl->retrain_cycle) {
    hl->retrain_planned = 0;
    model_note("hlink: retrain at cycle %lld as planned", (long long)cycle);
    hphy_retrain();
  }

  /* Note the end of a planned INIT.Param hold */
  if (hl->init_hold_until && cycle == hl->init_hold_until) {
    model_note("hlink: INIT.Param hold ends at cycle %lld", (long long)cycle);
  }

  switch (hl->state) {
    case LL_DOWN:
      if (hl->phy_up && cycle >= hl->down_until && !hl->await_phy) hl->state = LL_INIT;
      break;
    case LL_INIT:
      if (hl->good_flits && !hl->init_sent && !hl->init_due) {
        hl->init_due = 1;
        plan_point(HK_DUE, cycle);
      }
      if (hl->init_sent && hl->init_received) {
        hl->state = LL_ACTIVE;
        for (int c = 0; c < NUM_CLASSES; c++) hl->rx_return[c] += hl->advertised[c];
        model_note("hlink: link layer active at cycle %lld, device wrap value %u", (long long)cycle, hl->far_wrap);
      }
      break;
    case LL_ACTIVE:
      take_messages();
      if ((acks_to_send() > 1 || credits_pending()) && hl->tx_owed_chunks == 0) hl->flush_count++;
      else hl->flush_count = 0;
      break;
    default: break;
  }

  ide_tick();

  /* Retry timeout and escalation, counted only while the PHY is up */
  if (hl->local == LR_WAIT && hl->phy_up && hl->state != LL_ERROR && ++hl->timer >= RETRY_TIMEOUT) {
    hl->timeouts++;
    hl->timer = 0;
    if (hl->num_retry < RETRY_LIMIT) {
      hl->num_retry++;
      hl->local = LR_REQ;
      hl->req_due = 1;
    } else if (hl->num_phy_reinit >= REINIT_LIMIT) {
      go_error(UE_REINIT_LIMIT, "retry and reinitialization limits reached (link layer Local retry)");
    } else {
      hl->num_retry = 0;
      hl->num_phy_reinit++;
      hl->phy_reinits++;
      model_note("hlink: retry limit reached at cycle %lld, asking the PHY to retrain", (long long)cycle);
      hphy_retrain();
    }
  }
}

/* Link encryption */

static int ide_tx_keyed(void) { return hide()->enabled && hide()->tx.slot >= 0; }

/* Acknowledgments this end may return now; the hold_acks hook keeps them back so the far end runs out of room */
static unsigned acks_to_send(void) { return hide()->enabled && hide()->hold_acks ? 0 : hl->ack_pending; }

static int ide_rx_keyed(void) { return hide()->enabled && hide()->rx.slot >= 0; }

/* Every reset and link layer clear turns encryption off and clears the keys. A link layer clear also marks an
   epoch that was still unverified. */
static void ide_clear(int link_clear) {
  hide_t *h = hide();
  if (!h->enabled) return;
  ide_rx_clear(&h->rx, link_clear);
  ide_tx_clear(&h->tx);
  if (!link_clear) {
    h->cause = 0;
    h->info = 0;
    h->tx.start_refused = 0;
    h->tx.bank.write_refused = 0;
    h->rx.bank.write_refused = 0;
  }
  h->attack_now = 0;
  h->attack_bit = -1;
}

static int ide_place(int data_header) {
  hide_t *h = hide();
  if (!h->enabled) return 1;
  h->tx.flit256 = hl->flit256;
  return ide_tx_place(&h->tx, data_header);
}

/* Between IDE.Start and the last IDE.Idle an LLCRD or a flit of returns alone goes only with acknowledgments, so
   that both ends can free each other's replay entries while both gaps wait for room */
static int ide_llcrd_waits(void) {
  hide_t *h = hide();
  return h->enabled && ide_tx_in_gap(&h->tx) && acks_to_send() == 0;
}

/* Count an LLCRD or a flit of returns alone sent inside this end's own gap */
static void ide_gap_return(void) {
  hide_t *h = hide();
  if (!h->enabled || !ide_tx_in_gap(&h->tx)) return;
  h->gap_returns++;
  model_note("hlink: acknowledgments sent inside the IDE.Idle gap with %u replay entries free at cycle %lld",
             free_entries(), (long long)hl->cycle);
}

/* Note the owed message whose next chunk goes into this slot of the flit being built */
static void ide_chunk_owner(unsigned slot) {
  hide_t *h = hide();
  const tx_owed_t *owed = &hl->tx_owed[hl->tx_owed_head];
  chunk_owner_t *owner = &h->owners[slot];
  if (!h->enabled || slot >= FLIT256_SLOTS) return;
  owner->index = (int)msg_cls(owed->msg.hdr) - 1;
  owner->msg = owed->msg;
  owner->is_be = owed->next >= owed->data_chunks;
  owner->chunk = owed->msg.full ? (unsigned)owed->next : 2u * msg_flag(owed->msg.hdr) + (unsigned)owed->next;
}

static void ide_protect528(hflit_t *flit, int all_data) {
  hide_t *h = hide();
  if (!ide_tx_keyed()) return;
  h->tx.flit256 = 0;
  ide_tx_encrypt(&h->tx, flit->w, all_data, 0, IDE_POSITIONS_528 - 1);
  ide_tx_flit(&h->tx, flit->w, all_data);
}

/* First slot of a protected flit that carries a data chunk, or -1 */
static int data_slot528(const hflit_t *flit, int all_data) {
  if (all_data) {
    for (unsigned slot = 0; slot < 4; slot++) {
      if (!hide()->owners[slot].is_be) return (int)slot;
    }
    return -1;
  }
  for (unsigned slot = 1; slot < 4; slot++) {
    if (flit_bits(flit->w, 4 + 3 * slot, 3) == SF_DATA) return (int)slot;
  }
  return -1;
}

/* Report the flip, and tell the host agent which chunk of which message the wire now carries changed */
static void ide_attacked(const char *where) {
  hide_t *h = hide();
  const chunk_owner_t *owner = &h->owners[h->attack_bit / 128];
  unsigned bit = (unsigned)h->attack_bit % 128;
  h->attack_epoch = h->tx.epoch;
  h->attack_flit = h->tx.flits - 1;
  h->attack_class = owner->index;
  h->attack_tag = msg_tag(owner->msg.hdr);
  h->attack_chunk = owner->chunk;
  h->attacks++;
  h->attack = 0;
  model_note("hlink: wire attacker flipped bit %d of protected flit %llu of epoch %llu (%s), bit %u of line chunk %u "
             "of class %d tag %u, at cycle %lld", h->attack_bit, (unsigned long long)h->attack_flit,
             (unsigned long long)h->attack_epoch, where, bit, owner->chunk, owner->index, h->attack_tag,
             (long long)hl->cycle);
  if (host_attacked) host_attacked(owner->index, &owner->msg, owner->chunk, bit);
}

/* The wire attacker flips the first bit of the first data chunk of the flit it waits for and corrects the CRC, so
   only the flit on the wire changes and its replays go out as stored */
static void ide_attack528(hflit_t *flit, int all_data) {
  hide_t *h = hide();
  int slot = data_slot528(flit, all_data);
  if (!h->attack || !ide_tx_keyed() || slot < 0) return;
  if (++h->attack_seen < h->attack) return;
  h->attack_bit = 128 * slot;
  flit->w[h->attack_bit / 32] ^= 1u << (h->attack_bit % 32);
  seal(flit, 0);
  ide_attacked(all_data ? "all-data flit" : "protocol flit");
  h->attack_bit = -1;
}

static void ide_send(hflit_t *flit, int subtype) {
  static const int kinds[IDE_SUBTYPES] = {HK_IDESTART, HK_IDEIDLE, HK_IDEMAC};
  hide_t *h = hide();
  control_header(flit, IDE_CTL_TYPE, (unsigned)subtype);
  ide_tx_sent(&h->tx, subtype, flit->w);
  (void)fault_for(kinds[subtype]);
  if (subtype == IDE_START) {
    model_note("hlink: IDE.Start on transmit slot %d at cycle %lld", h->tx.slot, (long long)hl->cycle);
  }
}

/* IDE.MAC, IDE.Start or IDE.Idle in a slot that the packer left empty, with the room of an LLCRD of credits */
static int ide_control528(hflit_t *flit) {
  hide_t *h = hide();
  int subtype;
  if (!h->enabled || free_entries() < 4) return 0;
  h->tx.flit256 = 0;
  subtype = ide_tx_due(&h->tx, hl->tx_owed_chunks == 0);
  if (subtype == IDE_NO_FLIT) return 0;
  ide_send(flit, subtype);
  seal(flit, 0);
  store(flit);
  return 1;
}

/* IDE.Start and IDE.Idle take beat 0 in place of a packer flit. While one is due and has room the packer begins
   no flit. Without room the packer begins one that carries no message and ends as a flit of returns alone or a
   Retry.Idle, and in the gap only acknowledgments let it go. */
static int ide_fixed256(void) {
  hide_t *h = hide();
  hflit_t control;
  if (!h->enabled) return 0;
  h->tx.flit256 = 1;
  if (!ide_tx_fixed_due(&h->tx, hl->tx_owed_chunks == 0)) return 0;
  if (free_entries() < 4) return 0;
  ide_send(&control, ide_tx_due(&h->tx, 1));
  control256(&hl->tx_flit, &control, 0);
  hl->replay256[take_seq()] = hl->tx_flit;
  return 1;
}

/* A packer flit with nothing in it at its last beat goes as the pending IDE.MAC */
static int ide_mac256(void) {
  hide_t *h = hide();
  hflit_t control;
  if (!h->enabled || hl->state != LL_ACTIVE || free_entries() < 4) return 0;
  h->tx.flit256 = 1;
  if (ide_tx_due(&h->tx, hl->tx_owed_chunks == 0) != IDE_MAC) return 0;
  ide_send(&control, IDE_MAC);
  control256(&hl->tx_flit, &control, 0);
  hl->replay256[take_seq()] = hl->tx_flit;
  return 1;
}

static void ide_encrypt_beat(unsigned first, unsigned last) {
  hide_t *h = hide();
  if (!ide_tx_keyed()) return;
  h->tx.flit256 = 1;
  ide_tx_encrypt(&h->tx, hl->tx_flit.w, 0, first, last);
}

static int data_slot256(const flit256_t *flit, unsigned first, unsigned last) {
  const uint32_t *trailer = flit256_unit(flit, TRAILER_UNIT);
  if (flit_bits(trailer, 0, 1)) return -1;
  for (unsigned slot = first; slot <= last; slot++) {
    if (flit_bits(trailer, HDR256_FMT + 3 * slot, 3) == SF_DATA) return (int)slot;
  }
  return -1;
}

static void ide_protect256(void) {
  hide_t *h = hide();
  if (!ide_tx_keyed()) return;
  h->tx.flit256 = 1;
  ide_tx_flit(&h->tx, hl->tx_flit.w, 0);
  if (h->attack && data_slot256(&hl->tx_flit, 0, FLIT256_SLOTS - 1) >= 0) h->attack_seen++;
}

/* The beats of a flit leave before its trailer is formed, so the attacker flips a bit in the beat that carries
   the first data chunk and seals a copy of the flit with that bit for the last beat */
static void ide_attack_beat(uint32_t *beat, unsigned index) {
  hide_t *h = hide();
  unsigned first = 4 * index;
  unsigned last = index == BEATS_PER_FLIT256 - 1 ? FLIT256_SLOTS - 1 : first + 3;
  int slot;
  if (index == 0) {
    h->attack_now = h->attack && ide_tx_keyed() && h->attack_seen == h->attack - 1;
    h->attack_bit = -1;
  }
  if (!h->attack_now) return;
  slot = h->attack_bit < 0 ? data_slot256(&hl->tx_flit, first, last) : -1;
  if (slot >= 0) {
    h->attack_bit = 128 * slot;
    beat[(h->attack_bit - 512 * (int)index) / 32] ^= 1u << (h->attack_bit % 32);
  }
  if (index == BEATS_PER_FLIT256 - 1 && h->attack_bit >= 0) {
    flit256_t wire = hl->tx_flit;
    wire.w[h->attack_bit / 32] ^= 1u << (h->attack_bit % 32);
    flit256_seal(&wire, 0);
    memcpy(beat, &wire.w[BEAT_WORDS * index], BEAT_WORDS * sizeof(uint32_t));
    ide_attacked("256-byte flit");
    h->attack_now = 0;
    h->attack_bit = -1;
  }
}

/* The idle-close timer runs while the link layer is active, the PHY is up, no Retry.Ack is due or replay runs and
   no chunks are owed on transmit */
static void ide_tick(void) {
  hide_t *h = hide();
  if (!h->enabled) return;
  ide_tx_tick(&h->tx, hl->state == LL_ACTIVE && hl->phy_up && !hl->ack_due && !hl->replaying &&
                          hl->tx_owed_chunks == 0);
}

/* A rule of link encryption broken at this end's receiver */
static void ide_refuse(ide_verdict_t verdict) {
  hide_t *h = hide();
  char rule[192];
  if (verdict.cause == IDE_UE_CAUSE) {
    h->errors++;
    if (!h->cause) {
      h->cause = verdict.ide;
      h->info = verdict.info;
    }
    snprintf(rule, sizeof rule, "%s, IDE cause %d with ERR_INFO %08x (Link encryption and integrity)", verdict.rule,
             verdict.ide, (unsigned)verdict.info);
  } else {
    snprintf(rule, sizeof rule, "%s (Link encryption and integrity)", verdict.rule);
  }
  go_error(verdict.cause, rule);
}

/* Check and decrypt a protocol or all-data flit accepted in sequence, into plain. A flit in clear where encryption
   is required is refused only after the link layer checks, which come first in the order of causes. */
static const uint32_t *ide_receive(const uint32_t *words, int all_data, uint32_t *plain, int *clear) {
  hide_t *h = hide();
  ide_verdict_t verdict;
  if (!h->enabled) {
    memcpy(plain, words, (hl->flit256 ? FLIT256_WORDS : HEND_FLIT_WORDS) * sizeof(uint32_t));
    return plain;
  }
  h->rx.flit256 = hl->flit256;
  verdict = ide_rx_flit(&h->rx, words, all_data, plain);
  if (verdict.cause && verdict.ide == IDE_ERR_CLEAR) {
    h->held = verdict;
    *clear = 1;
  } else if (verdict.cause) {
    ide_refuse(verdict);
    return NULL;
  }
  return plain;
}

static void ide_receive_clear(int clear) {
  if (clear && hl->state != LL_ERROR) ide_refuse(hide()->held);
}

/* An accepted flit of control type 3 */
static void ide_receive_control(const uint32_t *words, int check_slots) {
  hide_t *h = hide();
  ide_verdict_t verdict;
  if (!hl->init_received) {
    go_error(UE_EARLY_PROTO, "IDE flit before INIT.Param (link layer Initialization)");
    return;
  }
  if (check_slots && (!slot_is_zero(words, 1) || !slot_is_zero(words, 2) || !slot_is_zero(words, 3))) {
    go_error(UE_MALFORMED, "control flit slots 1 to 3 not zero (Flits and messages, Control flits)");
    return;
  }
  h->rx.flit256 = hl->flit256;
  verdict = ide_rx_control(&h->rx, words, hl->rx_owed_chunks);
  if (verdict.cause) {
    ide_refuse(verdict);
    return;
  }
  if (ctl_subtype(words) == IDE_START) {
    model_note("hlink: IDE.Start on receive slot %d accepted at cycle %lld", h->rx.slot, (long long)hl->cycle);
  }
}

/* Control flits other than IDE flits in the IDE.Idle gap: an LLCRD is taken in the 528-bit mode and not counted,
   and a second INIT.Param keeps its own cause */
static int ide_gap_allows(const uint32_t *words) {
  ide_verdict_t verdict;
  if (!hide()->enabled || ctl_type(words) == CT_INIT) return 1;
  hide()->rx.flit256 = hl->flit256;
  verdict = ctl_type(words) == CT_LLCRD ? ide_rx_llcrd(&hide()->rx) : ide_rx_other(&hide()->rx);
  if (!verdict.cause) return 1;
  ide_refuse(verdict);
  return 0;
}

static int ide_final(void) {
  hide_t *h = hide();
  if (!h->enabled) return 0;
  model_note("hlink: encryption sent %lld protected flits in %lld epochs with %lld IDE.MAC and %lld IDE.Start, "
             "received %lld protected flits, %lld tags checked and %u matched",
             (long long)h->tx.protected_flits, (long long)h->tx.epoch, (long long)h->tx.macs, (long long)h->tx.starts,
             (long long)h->rx.protected_flits, (long long)h->rx.tags_checked, (unsigned)h->rx.tags_matched);
  if (h->attack) {
    model_error("hlink: the wire attacker waited for protected flit %lld with a data chunk and saw %lld",
                (long long)h->attack, (long long)h->attack_seen);
    return 1;
  }
  return 0;
}

int hlink_ide_enable(int device_role) {
  hide_t *h = hide();
  if (ide_tx_init == NULL) {
    model_error("hlink: link encryption asked for, but the test links neither jy_ide.c nor the crypto library");
    return 0;
  }
  if (h->enabled) {
    ide_tx_clear(&h->tx);
    ide_rx_clear(&h->rx, 0);
  }
  memset(h, 0, sizeof *h);
  ide_tx_init(&h->tx, device_role ? IDE_DEVICE_SENDS : IDE_HOST_SENDS);
  ide_rx_init(&h->rx, device_role ? IDE_HOST_SENDS : IDE_DEVICE_SENDS);
  h->attack_bit = -1;
  h->enabled = 1;
  model_note("hlink: link encryption enabled in the %s role", device_role ? "device" : "host");
  return 1;
}

static ide_bank_t *ide_bank(int bank) { return bank ? &hide()->rx.bank : &hide()->tx.bank; }

int hlink_ide_key_write(int bank, int slot, int word, uint32_t value, unsigned strobes) {
  if (!hide()->enabled) {
    model_error("hlink: key write with link encryption not enabled");
    return 0;
  }
  return ide_bank_write(ide_bank(bank), (unsigned)slot, (unsigned)word, value, strobes);
}

int hlink_ide_key_load(int bank, int slot, const uint8_t *key) {
  int taken = 1;
  for (int w = 0; w < IDE_KEY_WORDS; w++) {
    uint32_t value = (uint32_t)key[4 * w] | (uint32_t)key[4 * w + 1] << 8 | (uint32_t)key[4 * w + 2] << 16 |
                     (uint32_t)key[4 * w + 3] << 24;
    taken &= hlink_ide_key_write(bank, slot, w, value, 0xf);
  }
  return taken;
}

int hlink_ide_start(int slot) {
  hide_t *h = hide();
  if (!h->enabled) {
    model_error("hlink: start with link encryption not enabled");
    return 0;
  }
  h->tx.flit256 = hl->flit256;
  return ide_tx_request(&h->tx, (unsigned)slot, hl->state == LL_ACTIVE);
}

void hlink_ide_set(const char *name, int64_t value) {
  hide_t *h = hide();
  if (!h->enabled) {
    model_error("hlink: encryption setting %s with link encryption not enabled", name);
    return;
  }
  if (strcmp(name, "epoch_len") == 0) h->tx.epoch_len = (unsigned)value & 0xff;
  else if (strcmp(name, "idle_close") == 0) h->tx.idle_close = (unsigned)value & 0x3ff;
  else if (strcmp(name, "required") == 0) h->tx.required = h->rx.required = value != 0;
  else if (strcmp(name, "hold_mac") == 0) h->tx.hold_mac = value != 0;
  else if (strcmp(name, "mac_ahead") == 0) h->tx.mac_ahead = (unsigned)value;
  else if (strcmp(name, "bad_tag") == 0) h->tx.bad_tag = value != 0;
  else if (strcmp(name, "empty_mac") == 0) h->tx.empty_mac = value != 0;
  else if (strcmp(name, "gap") == 0) h->tx.gap_once = (unsigned)value;
  else if (strcmp(name, "stale_start") == 0) h->tx.stale_start = value != 0;
  else if (strcmp(name, "hold_acks") == 0) h->hold_acks = value != 0;
  else if (strcmp(name, "short_epochs") == 0) h->tx.short_epochs = value != 0;
  else if (strcmp(name, "attack") == 0) {
    h->attack = value;
    h->attack_seen = 0;
  } else if (strcmp(name, "clear_status") == 0) {
    if (value & 1) h->tx.bank.write_refused = h->rx.bank.write_refused = 0;
    if (value & 2) h->tx.start_refused = 0;
    if (value & 4) h->rx.unverified = 0;
  } else {
    model_error("hlink: no encryption setting named %s", name);
  }
}

int64_t hlink_ide_get(const char *name) {
  static const char *const closes[IDE_CLOSES] = {"length", "idle", "start", "mac", "flag"};
  hide_t *h = hide();
  const ide_tx_t *tx = &h->tx;
  const ide_rx_t *rx = &h->rx;
  char what[32];
  if (strcmp(name, "enabled") == 0) return h->enabled;
  if (!h->enabled) return 0;
  if (strcmp(name, "tx_active") == 0) return tx->active;
  if (strcmp(name, "tx_slot") == 0) return tx->slot;
  if (strcmp(name, "tx_starting") == 0) return tx->step != IDE_STEP_NONE;
  if (strcmp(name, "tx_in_gap") == 0) return tx->step == IDE_STEP_GAP;
  if (strcmp(name, "tx_fresh") == 0) return tx->bank.fresh[0] | tx->bank.fresh[1] << 1;
  if (strcmp(name, "rx_active") == 0) return rx->active;
  if (strcmp(name, "rx_slot") == 0) return rx->slot;
  if (strcmp(name, "rx_fresh") == 0) return rx->bank.fresh[0] | rx->bank.fresh[1] << 1;
  if (strcmp(name, "write_refused") == 0) return tx->bank.write_refused || rx->bank.write_refused;
  if (strcmp(name, "start_refused") == 0) return tx->start_refused;
  if (strcmp(name, "unverified") == 0) return rx->unverified;
  if (strcmp(name, "tags") == 0) return rx->tags_matched;
  if (strcmp(name, "tags_checked") == 0) return rx->tags_checked;
  if (strcmp(name, "mismatches") == 0) return rx->mismatches;
  if (strcmp(name, "cause") == 0) return h->cause;
  if (strcmp(name, "info") == 0) return h->info;
  if (strcmp(name, "errors") == 0) return h->errors;
  if (strcmp(name, "tx_flits") == 0) return tx->protected_flits;
  if (strcmp(name, "rx_flits") == 0) return rx->protected_flits;
  if (strcmp(name, "tx_index") == 0) return (int64_t)tx->flits;
  if (strcmp(name, "rx_index") == 0) return (int64_t)rx->flits;
  if (strcmp(name, "tx_epoch") == 0) return (int64_t)tx->epoch;
  if (strcmp(name, "rx_epoch") == 0) return (int64_t)rx->epoch;
  if (strcmp(name, "tx_pending") == 0) return tx->pending;
  if (strcmp(name, "rx_pending") == 0) return rx->pending;
  if (strcmp(name, "tx_open") == 0) return tx->open.flits;
  if (strcmp(name, "rx_open") == 0) return rx->open.flits;
  if (strcmp(name, "macs") == 0) return tx->macs;
  if (strcmp(name, "empty_macs") == 0) return tx->empty_macs;
  if (strcmp(name, "starts") == 0) return tx->starts;
  if (strcmp(name, "refused_starts") == 0) return tx->refused_starts;
  if (strcmp(name, "refused_writes") == 0) return tx->bank.refused_writes + rx->bank.refused_writes;
  if (strcmp(name, "idles") == 0) return tx->idles;
  if (strcmp(name, "rx_starts") == 0) return rx->starts;
  if (strcmp(name, "tx_longest") == 0) return tx->longest;
  if (strcmp(name, "rx_longest") == 0) return rx->longest;
  if (strcmp(name, "tx_most_ahead") == 0) return tx->most_ahead;
  if (strcmp(name, "rx_most_ahead") == 0) return rx->most_ahead;
  if (strcmp(name, "attacks") == 0) return h->attacks;
  if (strcmp(name, "attack_epoch") == 0) return (int64_t)h->attack_epoch;
  if (strcmp(name, "attack_flit") == 0) return (int64_t)h->attack_flit;
  if (strcmp(name, "attack_class") == 0) return h->attack_class;
  if (strcmp(name, "attack_tag") == 0) return h->attack_tag;
  if (strcmp(name, "attack_chunk") == 0) return h->attack_chunk;
  if (strcmp(name, "rx_returns") == 0) return rx->returns_alone;
  if (strcmp(name, "rx_gap_returns") == 0) return rx->gap_returns;
  if (strcmp(name, "tx_gap_returns") == 0) return h->gap_returns;
  for (int c = 0; c < IDE_CLOSES; c++) {
    snprintf(what, sizeof what, "tx_closes_%s", closes[c]);
    if (strcmp(name, what) == 0) return tx->closes[c];
    snprintf(what, sizeof what, "rx_closes_%s", closes[c]);
    if (strcmp(name, what) == 0) return rx->closes[c];
  }
  model_error("hlink: no encryption status named %s", name);
  return -1;
}

/* DPI entry points; a key is a 256-bit vector with key byte 0 in its top bits, as FIPS-197 writes it */
int jy_hlink_ide_enable(int device_role) { return hlink_ide_enable(device_role); }

int jy_hlink_ide_key(int bank, int slot, const svBitVecVal *key) {
  uint8_t bytes[IDE_KEY_BYTES];
  for (int i = 0; i < IDE_KEY_BYTES; i++) {
    int low = 8 * (IDE_KEY_BYTES - 1 - i);
    bytes[i] = (uint8_t)(key[low / 32] >> (low % 32));
  }
  return hlink_ide_key_load(bank, slot, bytes);
}

int jy_hlink_ide_start(int slot) { return hlink_ide_start(slot); }

void jy_hlink_ide_set(const char *name, int64_t value) { hlink_ide_set(name, value); }

int64_t jy_hlink_ide_get(const char *name) { return hlink_ide_get(name); }

int hlink_up(void) { return hl->state == LL_ACTIVE; }

static int init_state(void) {
  if (!hl->init_sent) return INIT_NOT_RDY;
  if (!hl->init_received) return INIT_PARAM_EX;
  return INIT_DONE;
}

int64_t hlink_get(const char *name) {
  static const struct {
    const char *name;
    size_t offset;
  } counters[] = {
      {"crc_errors", offsetof(hlink_t, crc_errors)},   {"retries", offsetof(hlink_t, retries)},
      {"timeouts", offsetof(hlink_t, timeouts)},       {"phy_reinits", offsetof(hlink_t, phy_reinits)},
      {"reqs_received", offsetof(hlink_t, reqs_received)}, {"acks_received", offsetof(hlink_t, acks_received)},
      {"replayed", offsetof(hlink_t, replayed)},       {"discarded", offsetof(hlink_t, discarded)},
      {"uncorrectable", offsetof(hlink_t, uncorrectable)}, {"far_resets", offsetof(hlink_t, far_resets)},
      {"flits_sent", offsetof(hlink_t, flits_sent)},   {"flits_received", offsetof(hlink_t, flits_received)},
      {"llcrds_sent", offsetof(hlink_t, llcrds_sent)}, {"session", offsetof(hlink_t, session)},
      {"fec_corrected", offsetof(hlink_t, fec_corrected)},
      {"fec_uncorrectable", offsetof(hlink_t, fec_uncorrectable)},
      {"partial_dropped", offsetof(hlink_t, partial_dropped)}, {"idle_unsent", offsetof(hlink_t, idle_unsent)},
      {"ack_only_sent", offsetof(hlink_t, ack_only_sent)}, {"finished_early", offsetof(hlink_t, finished_early)},
  };
  int index;
  if (strcmp(name, "link_up") == 0) return hlink_up();
  if (strcmp(name, "ll_state") == 0) return hl->state;
  if (strcmp(name, "init_state") == 0) return init_state();
  if (strcmp(name, "ue_cause") == 0) return hl->ue_cause;
  if (strcmp(name, "errors") == 0) return hl->uncorrectable;
  if (strcmp(name, "uncorr_events") == 0) return hl->uncorrectable + hl->far_resets;
  if (strcmp(name, "uncorr_cause") == 0) return hl->last_cause;
  if (strcmp(name, "unacked") == 0) return hl->unacked;
  if (strcmp(name, "ack_pending") == 0) return hl->ack_pending;
  if (strcmp(name, "far_wrap") == 0) return hl->far_wrap;
  if (strcmp(name, "local_state") == 0) return hl->local;
  if (strcmp(name, "fresh") == 0) return hl->fresh;
  if (strcmp(name, "flit256") == 0) return hl->flit256;
  if (strcmp(name, "wrap") == 0) return hl->wrap;
  if (sscanf(name, "tx_credit_%d", &index) == 1 && index >= 0 && index < NUM_CLASSES) return hl->tx_credit[index];
  if (sscanf(name, "rx_credit_%d", &index) == 1 && index >= 0 && index < NUM_CLASSES) return hl->rx_return[index];
  if (sscanf(name, "delivered_%d", &index) == 1 && index >= 0 && index < NUM_CLASSES) return hl->delivered[index];
  if (sscanf(name, "sent_%d", &index) == 1 && index >= 0 && index < NUM_CLASSES) return hl->messages_sent[index];
  for (size_t i = 0; i < sizeof counters / sizeof counters[0]; i++) {
    if (strcmp(name, counters[i].name) == 0) return *(const int64_t *)((const char *)hl + counters[i].offset);
  }
  if (strncmp(name, "ide.", 4) == 0) return hlink_ide_get(name + 4);
  model_error("hlink: no status named %s", name);
  return -1;
}

/* Planned faults that never fired, and a summary */
int hlink_final(void) {
  int failed = 0;
  model_note("hlink: sent %lld flits (%lld protocol, %lld all-data, %lld LLCRD, %lld replayed), received %lld; %lld "
             "CRC errors, %lld Retry.Req sent, %lld timeouts, %lld PHY reinitializations, %lld Retry.Req and %lld "
             "Retry.Ack received, %lld flits discarded", (long long)hl->flits_sent, (long long)hl->kind_sent[HK_PROTO],
             (long long)hl->kind_sent[HK_ALLDATA], (long long)hl->kind_sent[HK_LLCRD], (long long)hl->replayed,
             (long long)hl->flits_received, (long long)hl->crc_errors, (long long)hl->retries, (long long)hl->timeouts,
             (long long)hl->phy_reinits, (long long)hl->reqs_received, (long long)hl->acks_received,
             (long long)hl->discarded);
  /* Check the escalation that a test plans */
  if (hl->phy_reinits < model_setting("expect_host_reinit", 0)) {
    model_error("hlink: %lld PHY reinitializations asked by the host end's retry, expected at least %lld",
                (long long)hl->phy_reinits, (long long)model_setting("expect_host_reinit", 0));
    failed = 1;
  }
  failed |= ide_final();
  for (int i = 0; i < hl->fault_count; i++) {
    const hfault_t *fault = &hl->faults[i];
    if (fault->fired_cycle < 0) {
      model_error("hlink: planned fault %s at host %s %lld never fired (%lld seen)", haction_names[fault->action],
                  hkind_names[fault->kind], (long long)fault->occurrence, (long long)fault->seen);
      failed = 1;
    } else if (fault->action == HA_LLRESET && !fault->reached) {
      model_error("hlink: planned LL_Reset at host %s %lld missed its case (%s)", hkind_names[fault->kind],
                  (long long)fault->occurrence,
                  fault->kind == HK_INIT ? "within the flit of INIT.Param, which leaves whole before the retrain"
                  : fault->kind == HK_DUE ? "with this end's INIT.Param held and the device's received"
                                          : "in that training state");
      failed = 1;
    }
  }
  return failed;
}
