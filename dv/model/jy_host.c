/* Jerycho-C2C reference model, host agent */

#pragma GCC optimize("O2")

#include <stdlib.h>
#include "jy_model.h"

#define MEM_BASE_LINE 0x1000ull
#define HOST_BASE_LINE 0x400000000ull

enum { KIND_READ, KIND_WRITE, KIND_INVALIDATE };

/* Host memory requests */
typedef struct {
  int busy;
  int known;
  line_t data;
  int slverr_next;
} mem_line_t;

typedef struct {
  int used;
  int kind;
  unsigned line;
  int64_t sent_cycle;
  line_t after;
} tag_entry_t;

/* Home agent for host lines */
enum { HOME_IDLE, HOME_WAIT_ACK, HOME_WAIT_WB, HOME_WAIT_SNOOP };

typedef struct {
  int dev_state;
  int busy;
  unsigned id;
  int bogus_expected;
  unsigned snoop_tag;
  unsigned snoop_op;
  int snoop_rsp_seen;
  int snoop_data_due;
  int deferred;
  unsigned deferred_op;
  unsigned deferred_tag;
  line_t data;
} home_line_t;

typedef struct {
  int used;
  unsigned line;
} snoop_entry_t;

/* What the device owes for each host line, kept apart from the home state to check the agent */
typedef struct {
  int go_owed;
  int snoops_open;
} duty_t;

typedef struct {
  int used;
  unsigned line;
  int for_eviction;
} id_entry_t;

typedef struct {
  int op;
  unsigned line;
  unsigned arg;
  uint64_t mask;
  int poison;
} case_step_t;

enum { STEP_RD, STEP_WR, STEP_WR32, STEP_WRP, STEP_INV, STEP_SLVERR, STEP_WAIT, STEP_SNOOP };

static struct {
  char test[64];
  int cache_en;
  unsigned mem_lines;
  unsigned host_lines;
  unsigned mem_trackers;
  int64_t requests;
  int64_t issued;
  int64_t completed;
  int64_t cache_requests;
  int64_t cache_allowed;
  int64_t snoops;
  int64_t snoops_sent;
  int snoop_held_evict;
  int quiet_at_wrap;
  int64_t quiet_lap;
  int64_t quiet_until;
  int held_phase;
  int64_t held_until;
  unsigned held_tag;
  unsigned read_percent;
  unsigned write32_percent;
  unsigned partial_percent;
  unsigned inv_percent;
  unsigned poison_percent;
  unsigned slverr_permille;
  unsigned gap_percent;
  unsigned snoop_percent;
  unsigned rx_stall_percent;
  unsigned burst;
  unsigned depth;
  int even_mix;
  unsigned outstanding;
  int single_class;
  int64_t cache_quiet_until;
  int64_t link_downs;
  mem_line_t *mem;
  tag_entry_t tags[MAX_TAGS];
  home_line_t *home;
  duty_t *duty;
  snoop_entry_t snoop_tags[256];
  id_entry_t ids[256];
  unsigned device_tag_line[256];
  fifo_t tx[NUM_CLASSES];
  int presented[NUM_CLASSES];
  fifo_t steps;
  int64_t received[NUM_CLASSES];
  int64_t sent[NUM_CLASSES];
} host;

int64_t host_get(const char *name) {
  if (strcmp(name, "host_line_base") == 0) return (int64_t)HOST_BASE_LINE;
  if (strcmp(name, "host_lines") == 0) return host.cache_en ? host.host_lines : 0;
  if (strcmp(name, "mem_line_base") == 0) return (int64_t)MEM_BASE_LINE;
  return model_setting(name, 0);
}

/* Read a directed case file */
static int load_case(const char *case_name) {
  char path[512];
  const char *root = getenv("JY_ROOT");
  FILE *file;
  char text[256];
  int number = 0;
  if (strchr(case_name, '/')) snprintf(path, sizeof path, "%s", case_name);
  else snprintf(path, sizeof path, "%s/dv/tests/cases/%s.txt", root ? root : ".", case_name);
  file = fopen(path, "r");
  if (!file) {
    model_error("cannot open case file %s", path);
    return 1;
  }
  while (fgets(text, sizeof text, file)) {
    char word[16] = "";
    unsigned line = 0;
    unsigned long long mask = 0;
    case_step_t step;
    number++;
    if (sscanf(text, "%15s", word) != 1 || word[0] == '#') continue;
    memset(&step, 0, sizeof step);
    step.poison = strstr(text, "poison") != NULL;
    if (strcmp(word, "wait") == 0) {
      step.op = STEP_WAIT;
    } else if (strcmp(word, "rd") == 0 && sscanf(text, "%*s %i", &line) == 1) {
      step.op = STEP_RD;
    } else if (strcmp(word, "wr") == 0 && sscanf(text, "%*s %i", &line) == 1) {
      step.op = STEP_WR;
    } else if (strcmp(word, "wr32") == 0 && sscanf(text, "%*s %i %u", &line, &step.arg) == 2) {
      step.op = STEP_WR32;
    } else if (strcmp(word, "wrp") == 0 && sscanf(text, "%*s %i %llx", &line, &mask) == 2) {
      step.op = STEP_WRP;
      step.mask = mask;
    } else if (strcmp(word, "inv") == 0 && sscanf(text, "%*s %i", &line) == 1) {
      step.op = STEP_INV;
    } else if (strcmp(word, "slverr") == 0 && sscanf(text, "%*s %i", &line) == 1) {
      step.op = STEP_SLVERR;
    } else {
      model_error("%s:%d: cannot read '%s'", path, number, text);
      continue;
    }
    step.line = line % host.mem_lines;
    fifo_push(&host.steps, &step);
  }
  fclose(file);
  model_note("case %s: %zu steps", path, host.steps.count);
  return 0;
}

/* Test defaults, then plusargs */
void host_start(const char *test, const char *case_name) {
  unsigned read = 50, write32 = 15, partial = 15, inv = 5, poison = 5, gap = 30, snoop = 0;
  int64_t requests = 2000, cache_requests = 0;
  unsigned burst = 4, depth = 256;

  snprintf(host.test, sizeof host.test, "%s", test);
  host.cache_en = (int)model_setting("cache_en", 1);
  host.single_class = -1;
  if (strcmp(test, "cache_random") == 0) {
    requests = 200;
    cache_requests = 2000;
    snoop = 4;
  } else if (strcmp(test, "mix") == 0) {
    cache_requests = host.cache_en ? 2000 : 0;
    snoop = host.cache_en ? 3 : 0;
    requests = 4000;
    gap = 20;
  } else if (strcmp(test, "pack_reads") == 0) {
    read = 100, write32 = 0, partial = 0, inv = 0, poison = 0, gap = 0, burst = 64;
  } else if (strcmp(test, "pack_write32") == 0) {
    read = 0, write32 = 100, partial = 0, inv = 0, gap = 0, burst = 64;
  } else if (strcmp(test, "alldata") == 0) {
    read = 0, write32 = 0, partial = 50, inv = 0, gap = 0, burst = 64;
  } else if (strcmp(test, "bw_read") == 0) {
    read = 100, write32 = 0, partial = 0, inv = 0, poison = 0, gap = 0, burst = 64, requests = 6000;
  } else if (strcmp(test, "latency") == 0) {
    read = 100, write32 = 0, partial = 0, inv = 0, poison = 0, gap = 97, depth = 1, requests = 40;
  } else if (strcmp(test, "mem_directed") == 0) {
    requests = 0;
  }

  host.mem_lines = (unsigned)model_setting("mem_lines", 512);
  host.host_lines = (unsigned)model_setting("host_lines", 32);
  host.mem_trackers = (unsigned)model_setting("mem_trackers", 256);
  host.requests = model_setting("requests", requests);
  host.cache_requests = host.cache_en ? model_setting("cache_requests", cache_requests) : 0;
  host.read_percent = (unsigned)model_setting("read_percent", read);
  host.write32_percent = (unsigned)model_setting("write32_percent", write32);
  host.partial_percent = (unsigned)model_setting("partial_percent", partial);
  host.inv_percent = (unsigned)model_setting("inv_percent", inv);
  host.poison_percent = (unsigned)model_setting("poison_percent", poison);
  host.slverr_permille = (unsigned)model_setting("slverr_permille", 0);
  host.gap_percent = (unsigned)model_setting("gap_percent", gap);
  host.snoop_percent = host.cache_en ? (unsigned)model_setting("snoop_percent", snoop) : 0;
  host.rx_stall_percent = (unsigned)model_setting("rx_stall_percent", 0);
  host.snoop_held_evict = host.cache_en && model_setting("snoop_held_evict", 0);
  host.quiet_at_wrap = (int)model_setting("expect_wrap_ack", 0);
  host.quiet_lap = -1;
  host.burst = (unsigned)model_setting("burst", burst);
  host.depth = (unsigned)model_setting("depth", depth);
  host.even_mix = (int)model_setting("even_mix", 0);
  if (host.mem_trackers > MAX_TAGS) host.mem_trackers = MAX_TAGS;

  host.mem = (mem_line_t *)calloc(host.mem_lines, sizeof *host.mem);
  for (unsigned i = 0; i < host.mem_lines; i++) {
    host.mem[i].known = 1;
    mem_default_line(MEM_BASE_LINE + i, &host.mem[i].data);
  }
  host.home = (home_line_t *)calloc(host.host_lines ? host.host_lines : 1, sizeof *host.home);
  for (unsigned i = 0; i < host.host_lines; i++) line_random(&host.home[i].data);
  host.duty = (duty_t *)calloc(host.host_lines ? host.host_lines : 1, sizeof *host.duty);
  for (int c = 0; c < NUM_CLASSES; c++) fifo_init(&host.tx[c], sizeof(port_msg_t));
  fifo_init(&host.steps, sizeof(case_step_t));
  if (case_name && case_name[0]) load_case(case_name);

  model_note("memory requests %lld (read %u%%, 32-byte %u%%, partial %u%%, invalidate %u%%), cache requests %lld, "
             "snoop rate %u%%",
             (long long)host.requests, host.read_percent, host.write32_percent, host.partial_percent,
             host.inv_percent, (long long)host.cache_requests, host.snoop_percent);
}

/* Tag, snoop tag and completion id pools */
static int alloc_tag(void) {
  unsigned start = model_below(host.mem_trackers);
  for (unsigned i = 0; i < host.mem_trackers; i++) {
    unsigned tag = (start + i) % host.mem_trackers;
    if (!host.tags[tag].used) return (int)tag;
  }
  return -1;
}

static int alloc_snoop_tag(void) {
  for (unsigned tag = 0; tag < 256; tag++) {
    if (!host.snoop_tags[tag].used) return (int)tag;
  }
  return -1;
}

static int alloc_id(void) {
  unsigned start = model_below(256);
  for (unsigned i = 0; i < 256; i++) {
    unsigned id = (start + i) % 256;
    if (!host.ids[id].used) return (int)id;
  }
  return -1;
}

static port_msg_t *queue_message(int index, uint64_t hdr, int full, int be_en, uint64_t be, const line_t *data) {
  port_msg_t msg;
  memset(&msg, 0, sizeof msg);
  msg.hdr = hdr;
  msg.full = full;
  msg.be_en = be_en;
  msg.be = be;
  if (data) msg.data = *data;
  fifo_push(&host.tx[index], &msg);
  return (port_msg_t *)fifo_at(&host.tx[index], host.tx[index].count - 1);
}

/* Build one memory request */
static void issue_memory(int kind, unsigned line, int variant, unsigned half, uint64_t mask, int poison) {
  int tag = alloc_tag();
  tag_entry_t *entry = &host.tags[tag];
  uint64_t addr = MEM_BASE_LINE + line;
  line_t data;
  memset(&data, 0, sizeof data);
  entry->used = 1;
  entry->kind = kind;
  entry->line = line;
  host.mem[line].busy = 1;
  host.outstanding++;
  host.issued++;
  if (kind == KIND_READ) {
    queue_message(CI_MEM_REQ_RSP, msg_make(CI_MEM_REQ_RSP, OP_MEM_RD, (unsigned)tag, 0, 0, 0, addr), 0, 0, 0, NULL);
  } else if (kind == KIND_INVALIDATE) {
    queue_message(CI_MEM_REQ_RSP, msg_make(CI_MEM_REQ_RSP, OP_MEM_INV, (unsigned)tag, 0, 0, 0, addr), 0, 0, 0,
                  NULL);
  } else {
    line_t random;
    line_random(&random);
    entry->after = host.mem[line].data;
    for (int byte = 0; byte < 64; byte++) {
      if (!((mask >> byte) & 1)) continue;
      uint32_t byte_mask = 0xffu << (8 * (byte % 4));
      data.w[byte / 4] = (data.w[byte / 4] & ~byte_mask) | (random.w[byte / 4] & byte_mask);
      entry->after.w[byte / 4] = (entry->after.w[byte / 4] & ~byte_mask) | (random.w[byte / 4] & byte_mask);
    }
    if (variant == 1) {
      queue_message(CI_MEM_DATA, msg_make(CI_MEM_DATA, OP_MEM_WR, (unsigned)tag, 0, (unsigned)poison, half, addr), 0,
                    0, 0, &data);
    } else if (variant == 2) {
      queue_message(CI_MEM_DATA, msg_make(CI_MEM_DATA, OP_MEM_WR_PTL, (unsigned)tag, 0, (unsigned)poison, 0, addr),
                    1, 1, mask, &data);
    } else {
      queue_message(CI_MEM_DATA, msg_make(CI_MEM_DATA, OP_MEM_WR, (unsigned)tag, 0, (unsigned)poison, 0, addr), 1,
                    0, 0, &data);
    }
  }
}

static int pick_free_line(unsigned *line) {
  for (int attempt = 0; attempt < 16; attempt++) {
    unsigned candidate = model_below(host.mem_lines);
    if (!host.mem[candidate].busy) {
      *line = candidate;
      return 1;
    }
  }
  return 0;
}

static int can_issue(int index) {
  return host.outstanding < host.depth && alloc_tag() >= 0 && host.tx[index].count < host.burst;
}

/* Random memory traffic */
static void random_memory(void) {
  unsigned line;
  unsigned draw;
  uint64_t mask;
  int poison;
  for (unsigned attempt = 0; attempt < 2; attempt++) {
    if (host.issued >= host.requests) return;
    if (model_percent(host.gap_percent)) return;
    draw = model_below(100);

    /* Spread the kinds evenly over the stream instead, so that both directions stay loaded together */
    if (host.even_mix) draw = (unsigned)((host.issued * 618034 / 10000) % 100);
    poison = model_percent(host.poison_percent);
    if (draw < host.read_percent) {
      if (!can_issue(CI_MEM_REQ_RSP) || !pick_free_line(&line)) return;
      issue_memory(KIND_READ, line, 0, 0, 0, 0);
    } else if (draw < host.read_percent + host.inv_percent) {
      if (!can_issue(CI_MEM_REQ_RSP) || !pick_free_line(&line)) return;
      issue_memory(KIND_INVALIDATE, line, 0, 0, 0, 0);
    } else if (draw < host.read_percent + host.inv_percent + host.write32_percent) {
      unsigned half = model_below(2);
      if (!can_issue(CI_MEM_DATA) || !pick_free_line(&line)) return;
      issue_memory(KIND_WRITE, line, 1, half, half ? 0xffffffff00000000ull : 0x00000000ffffffffull, poison);
    } else if (draw < host.read_percent + host.inv_percent + host.write32_percent + host.partial_percent) {
      if (!can_issue(CI_MEM_DATA) || !pick_free_line(&line)) return;
      mask = model_random();
      if (mask == 0) mask = 1;
      issue_memory(KIND_WRITE, line, 2, 0, mask, poison);
    } else {
      if (!can_issue(CI_MEM_DATA) || !pick_free_line(&line)) return;
      issue_memory(KIND_WRITE, line, 0, 0, ~0ull, poison);
    }
  }
}

/* Directed steps, one per cycle */
static void directed_memory(void) {
  case_step_t *step;
  if (host.steps.count == 0) return;
  step = (case_step_t *)fifo_at(&host.steps, 0);
  if (step->op == STEP_WAIT) {
    if (host.outstanding == 0) fifo_pop(&host.steps, NULL);
    return;
  }
  if (step->op == STEP_SLVERR) {
    host.mem[step->line].slverr_next = 1;
    fifo_pop(&host.steps, NULL);
    return;
  }
  if (host.mem[step->line].busy || alloc_tag() < 0) return;
  switch (step->op) {
    case STEP_RD: issue_memory(KIND_READ, step->line, 0, 0, 0, 0); break;
    case STEP_INV: issue_memory(KIND_INVALIDATE, step->line, 0, 0, 0, 0); break;
    case STEP_WR: issue_memory(KIND_WRITE, step->line, 0, 0, ~0ull, step->poison); break;
    case STEP_WR32:
      issue_memory(KIND_WRITE, step->line, 1, step->arg & 1,
                   (step->arg & 1) ? 0xffffffff00000000ull : 0x00000000ffffffffull, step->poison);
      break;
    default: issue_memory(KIND_WRITE, step->line, 2, 0, step->mask, step->poison); break;
  }
  host.requests = host.issued;
  fifo_pop(&host.steps, NULL);
}

/* Check that a request is served only once every snoop of its line, sent or queued, has its response */
static void duty_serve(unsigned line, unsigned op) {
  int queued = 0;
  for (size_t i = 0; i < host.tx[CI_CACHE_REQ].count; i++) {
    port_msg_t *msg = (port_msg_t *)fifo_at(&host.tx[CI_CACHE_REQ], i);
    if (msg_addr(msg->hdr) == HOST_BASE_LINE + line) queued++;
  }
  if (host.duty[line].snoops_open || queued) {
    model_error("host: request %u for host line %llx served while %d snoop(s) of the line have no response", op,
                (unsigned long long)(HOST_BASE_LINE + line), host.duty[line].snoops_open + queued);
  }
}

/* Home agent: answer a device request */
static void home_request(unsigned line, unsigned op, unsigned device_tag) {
  home_line_t *home = &host.home[line];
  uint64_t addr = HOST_BASE_LINE + line;
  int id;
  if (home->busy != HOME_IDLE) {
    if (home->deferred) model_error("host: second request for host line %llx in flight", (unsigned long long)addr);
    home->deferred = 1;
    home->deferred_op = op;
    home->deferred_tag = device_tag;
    return;
  }
  duty_serve(line, op);
  id = alloc_id();
  if (id < 0) {
    model_error("host: out of completion ids");
    return;
  }
  host.ids[id].used = 1;
  host.ids[id].line = line;
  host.device_tag_line[device_tag & 255] = line;
  home->id = (unsigned)id;
  switch (op) {
    case OP_RD_SHARED:
    case OP_RD_OWN: {
      unsigned go = op == OP_RD_OWN ? OP_GO_E : OP_GO_S;
      queue_message(CI_CACHE_RSP, msg_make(CI_CACHE_RSP, go, device_tag, (unsigned)id, 0, 0, 0), 0, 0, 0, NULL)
          ->home_line = line;
      queue_message(CI_CACHE_DATA, msg_make(CI_CACHE_DATA, OP_H2D_DATA, device_tag, 0, 0, 0, 0), 1, 0, 0,
                    &home->data);
      device_expect_read_completion(addr, op == OP_RD_OWN ? CS_E : CS_S, 0, &home->data, (unsigned)id, 0);
      home->dev_state = op == OP_RD_OWN ? CS_E : CS_S;
      home->busy = HOME_WAIT_ACK;
      host.ids[id].for_eviction = 0;
      break;
    }
    case OP_CLEAN_EVICT:
    case OP_DIRTY_EVICT:
      if (op == OP_CLEAN_EVICT && model_below(2)) {
        queue_message(CI_CACHE_RSP, msg_make(CI_CACHE_RSP, OP_GO_I, device_tag, (unsigned)id, 0, 0, 0), 0, 0, 0,
                      NULL)
            ->home_line = line;
        device_expect_eviction(addr, device_tag, (unsigned)id, 0, 0);
        home->dev_state = CS_I;
        host.ids[id].used = 0;
        break;
      }
      queue_message(CI_CACHE_RSP, msg_make(CI_CACHE_RSP, OP_GO_WRITEPULL, device_tag, (unsigned)id, 0, 0, 0), 0, 0, 0,
                    NULL)
          ->home_line = line;

      /* A snoop that took the line after the request left makes the data bogus */
      home->bogus_expected = home->dev_state == CS_I;
      device_expect_eviction(addr, device_tag, (unsigned)id, 1, home->bogus_expected);
      home->dev_state = CS_I;
      home->busy = HOME_WAIT_WB;
      host.ids[id].for_eviction = 1;
      break;
    default:
      model_error("host: device request opcode %u for host line %llx", op, (unsigned long long)addr);
      host.ids[id].used = 0;
      break;
  }
}

static void home_release(unsigned line) {
  home_line_t *home = &host.home[line];
  home->busy = HOME_IDLE;
  if (home->deferred) {
    home->deferred = 0;
    home_request(line, home->deferred_op, home->deferred_tag);
  }
}

/* Home agent: snoop a line that has no completion in flight */
static int send_snoop(unsigned line) {
  int tag;
  home_line_t *home = &host.home[line];
  if (home->busy != HOME_IDLE || host.tx[CI_CACHE_REQ].count >= 4) return 0;
  tag = alloc_snoop_tag();
  if (tag < 0) return 0;
  host.snoop_tags[tag].used = 1;
  host.snoop_tags[tag].line = line;
  home->busy = HOME_WAIT_SNOOP;
  home->snoop_tag = (unsigned)tag;
  home->snoop_op = model_below(2) ? OP_SNP_INV : OP_SNP_DATA;
  home->snoop_rsp_seen = 0;
  home->snoop_data_due = 0;
  queue_message(CI_CACHE_REQ, msg_make(CI_CACHE_REQ, home->snoop_op, (unsigned)tag, 0, 0, 0, HOST_BASE_LINE + line),
                0, 0, 0, NULL);
  host.snoops_sent++;
  return 1;
}

static void home_snoop(void) {
  if (host.host_lines == 0 || !model_percent(host.snoop_percent)) return;
  if (host.cache_allowed >= host.cache_requests) return;
  send_snoop(model_below(host.host_lines));
}

/* Once every tracker entry at the device is busy, hold back completions and Cache Req receipt until those
   already sent have landed, so that the request then held on REQ stays there. A DirtyEvict held there is
   snooped, which the snoop must find still held. */
enum { HELD_NONE, HELD_DRAIN, HELD_SNOOP };

static void snoop_held_evict(void) {
  int64_t held = model_setting("held_evict_line", -1);
  uint64_t line = (uint64_t)held - HOST_BASE_LINE;
  int64_t drain = 4 * model_setting("wire_cycles", 40) + 100;
  switch (host.held_phase) {
    case HELD_NONE:
      if (!model_setting("cache_full", 0) || model_cycle < host.held_until) return;
      host.held_until = model_cycle + drain;
      host.held_phase = HELD_DRAIN;
      return;
    case HELD_DRAIN:
      if (model_cycle < host.held_until) return;
      if (held < 0 || line >= host.host_lines || !send_snoop((unsigned)line)) {
        host.held_until = model_cycle + drain;
        host.held_phase = HELD_NONE;
        return;
      }
      host.held_tag = host.home[line].snoop_tag;
      host.held_phase = HELD_SNOOP;
      model_note("host: snoop to host line %llx, whose DirtyEvict the cache holds", (unsigned long long)held);
      return;
    default:
      if (host.snoop_tags[host.held_tag].used) return;
      host.held_until = model_cycle + drain;
      host.held_phase = HELD_NONE;
      return;
  }
}

static int held_back(int index) {
  return host.held_phase != HELD_NONE && (index == CI_CACHE_RSP || index == CI_CACHE_DATA);
}

static void snoop_finish_if_done(unsigned tag) {
  unsigned line = host.snoop_tags[tag].line;
  home_line_t *home = &host.home[line];
  if (!home->snoop_rsp_seen || home->snoop_data_due) return;
  host.snoop_tags[tag].used = 0;
  home_release(line);
}

void host_tick(void) {
  if (!model_link_up) return;
  if (host.cache_quiet_until == INT64_MAX) host.cache_quiet_until = model_cycle + 300;
  if (host.steps.count) directed_memory();
  else random_memory();
  if (host.snoop_held_evict) snoop_held_evict();
  home_snoop();
}

/* While the host receives the last 20 and the first 16 flits of a lap of the device's sequence numbers, it
   offers no message, so that the host end acknowledges the wrap by LLCRD at the Ack Force Threshold. This
   stops after two such LLCRDs, and lasts at most 600 cycles a lap, since the device may run out of flits. */
static int quiet_at_wrap(void) {
  int64_t period = (int64_t)lanes_wrap(0) + 1;
  int64_t received = lanes_delivered(0) + 20;
  int64_t lap = received / period;
  if (!host.quiet_at_wrap || lanes_wrap_llcrds(1) >= 2 || lap == 0 || received % period >= 36) return 0;
  if (lap != host.quiet_lap) {
    host.quiet_lap = lap;
    host.quiet_until = model_cycle + 600;
  }
  return model_cycle < host.quiet_until;
}

int host_next(int index, port_msg_t *msg) {
  if (host.tx[index].count == 0 || held_back(index) || quiet_at_wrap()) return 0;
  *msg = *(port_msg_t *)fifo_at(&host.tx[index], 0);
  host.presented[index] = 1;
  return 1;
}

/* Check that a snoop leaves only once the device has answered the last GO of its line */
static void duty_snoop_sent(uint64_t line) {
  if (line >= host.host_lines) {
    model_error("host: snoop of line %llx outside the host window", (unsigned long long)(HOST_BASE_LINE + line));
    return;
  }
  if (host.duty[line].go_owed) {
    model_error("host: snoop of host line %llx sent before the CompAck or write-back data of its GO",
                (unsigned long long)(HOST_BASE_LINE + line));
  }
  host.duty[line].snoops_open++;
}

/* Check that a GO leaves only once the device has answered the previous one */
static void duty_go_sent(unsigned line, unsigned op) {
  if (line >= host.host_lines) return;
  if (host.duty[line].go_owed) {
    model_error("host: GO %u for host line %llx sent before the device answered the previous one", op,
                (unsigned long long)(HOST_BASE_LINE + line));
  }
  host.duty[line].go_owed = op != OP_GO_I;
}

/* Clear the GO of a line once the device answers it */
static void duty_answered(unsigned line, const char *what) {
  if (line >= host.host_lines) return;
  if (!host.duty[line].go_owed) {
    model_error("host: %s for host line %llx with no GO outstanding", what,
                (unsigned long long)(HOST_BASE_LINE + line));
  }
  host.duty[line].go_owed = 0;
}

/* A message left the host: register what the device must do with it */
void host_sent(int index) {
  port_msg_t msg;
  unsigned tag;
  if (host.tx[index].count == 0 || !host.presented[index]) {
    model_error("host: class %d handshake with no message presented", index);
    return;
  }
  fifo_pop(&host.tx[index], &msg);
  host.presented[index] = 0;
  host.sent[index]++;
  if (msg.stale) return;
  tag = msg_tag(msg.hdr);
  if (index == CI_MEM_REQ_RSP || index == CI_MEM_DATA) host.tags[tag].sent_cycle = model_cycle;
  if (index == CI_MEM_REQ_RSP) {
    if (msg_op(msg.hdr) == OP_MEM_RD) {
      device_expect_ar(tag, msg_addr(msg.hdr) << 6);
      measure_read_sent(tag, model_cycle);
    } else {
      device_expect_host(CI_MEM_REQ_RSP, msg_make(CI_MEM_REQ_RSP, OP_CMP_INV, tag, 0, 0, 0, 0), NULL, 0, 0);
    }
  } else if (index == CI_MEM_DATA) {
    uint64_t strobe;
    if (msg_op(msg.hdr) == OP_MEM_WR_PTL) strobe = msg.be;
    else if (!msg.full) strobe = msg_flag(msg.hdr) ? 0xffffffff00000000ull : 0x00000000ffffffffull;
    else strobe = ~0ull;
    device_expect_write(tag, msg_addr(msg.hdr) << 6, &msg.data, strobe, (int)msg_poison(msg.hdr));
  } else if (index == CI_CACHE_REQ) {
    duty_snoop_sent(msg_addr(msg.hdr) - HOST_BASE_LINE);
    device_expect_snoop(msg_op(msg.hdr), tag, msg_addr(msg.hdr));
  } else if (index == CI_CACHE_RSP) {
    duty_go_sent(msg.home_line, msg_op(msg.hdr));
  }
}

/* A wire attacker flipped a bit of a data chunk of this message on its way to the device, so the device must now
   see the flipped bit, and a later read of accelerator memory returns it where the write takes that byte */
void host_attacked(int index, const port_msg_t *msg, unsigned chunk, unsigned bit) {
  unsigned tag = msg_tag(msg->hdr);
  unsigned line_bit = 128 * chunk + bit;
  if (msg->stale) return;
  if (index == CI_MEM_DATA) {
    tag_entry_t *entry = &host.tags[tag];
    uint64_t strobe;
    if (msg_op(msg->hdr) == OP_MEM_WR_PTL) strobe = msg->be;
    else if (!msg->full) strobe = msg_flag(msg->hdr) ? 0xffffffff00000000ull : 0x00000000ffffffffull;
    else strobe = ~0ull;
    if (entry->used && entry->kind == KIND_WRITE && ((strobe >> (line_bit / 8)) & 1)) {
      entry->after.w[line_bit / 32] ^= 1u << (line_bit % 32);
    }
    device_flip_expected(CI_MEM_DATA, tag, chunk, bit);
  } else if (index == CI_CACHE_DATA && host.host_lines) {
    device_flip_expected(CI_CACHE_DATA, HOST_BASE_LINE + host.device_tag_line[tag], chunk, bit);
  } else {
    model_error("host: wire attack on a chunk of class %d, which the host does not send data in", index);
  }
  model_note("host: class %d message %016llx carries bit %u of line chunk %u flipped on the wire", index,
             (unsigned long long)msg->hdr, bit, chunk);
}

/* A message went out in a flit that the device refuses, or after it: none of it may reach AXI or the cache */
void host_refused(int index, uint64_t hdr) {
  unsigned tag = msg_tag(hdr);
  if (index == CI_MEM_REQ_RSP && msg_op(hdr) == OP_MEM_RD) device_refuse_axi(0, tag);
  else if (index == CI_MEM_DATA) device_refuse_axi(1, tag);
  else if (index == CI_CACHE_REQ) device_refuse_snoop(msg_op(hdr), tag, msg_addr(hdr));
  else if ((index == CI_CACHE_RSP || index == CI_CACHE_DATA) && host.host_lines) {
    device_refuse_line(HOST_BASE_LINE + host.device_tag_line[tag]);
  }
}

/* A memory request or write that the device's tracker drops for its opcode ends with no completion and no
   effect on memory */
void host_dropped(int index, uint64_t hdr) {
  unsigned tag = msg_tag(hdr);
  tag_entry_t *entry = &host.tags[tag];
  host_refused(index, hdr);
  if (index == CI_MEM_REQ_RSP && msg_op(hdr) == OP_MEM_INV) device_refuse_completion(CI_MEM_REQ_RSP, tag);
  if (!entry->used) return;
  model_note("host: memory request of tag %u dropped at the device", tag);
  entry->used = 0;
  host.mem[entry->line].busy = 0;
  host.outstanding--;
  host.completed++;
}

/* A message arrived from the device */
void host_receive(int index, const port_msg_t *msg) {
  unsigned tag = msg_tag(msg->hdr);
  host.received[index]++;
  if (msg_cls(msg->hdr) != (unsigned)index + 1) {
    model_error("host: class %d port delivered a message of class field %u", index, msg_cls(msg->hdr));
    return;
  }
  if (!device_check_host(index, msg)) return;

  if (index == CI_MEM_DATA || index == CI_MEM_REQ_RSP) {
    tag_entry_t *entry = &host.tags[tag];
    mem_line_t *line;
    if (!entry->used) {
      model_error("host: completion for tag %u, which is not in flight", tag);
      return;
    }
    line = &host.mem[entry->line];
    if (index == CI_MEM_DATA) {
      if (entry->kind != KIND_READ) model_error("host: read data for tag %u, which is not a read", tag);
      if (!msg_poison(msg->hdr) && line->known && !line_equal_masked(&msg->data, &line->data, ~0ull)) {
        char seen[160], expected[160];
        line_print(seen, sizeof seen, &msg->data);
        line_print(expected, sizeof expected, &line->data);
        model_error("host: read of line %llx, tag %u returned %s, expected %s",
                    (unsigned long long)(MEM_BASE_LINE + entry->line), tag, seen, expected);
      }
      measure_read_data(tag, model_cycle);
    } else if (msg_op(msg->hdr) == OP_CMP) {
      if (entry->kind != KIND_WRITE) model_error("host: write completion for tag %u, which is not a write", tag);
      if (msg_flag(msg->hdr)) line->known = 0;
      else if (line->known) line->data = entry->after;
    } else if (entry->kind != KIND_INVALIDATE) {
      model_error("host: invalidate completion for tag %u, which is not an invalidate", tag);
    }
    entry->used = 0;
    line->busy = 0;
    host.outstanding--;
    host.completed++;
    return;
  }

  /* Cache classes */
  if (index == CI_CACHE_REQ) {
    uint64_t addr = msg_addr(msg->hdr);
    if (addr < HOST_BASE_LINE || addr >= HOST_BASE_LINE + host.host_lines) {
      model_error("host: cache request for line %llx outside the host window", (unsigned long long)addr);
      return;
    }
    home_request((unsigned)(addr - HOST_BASE_LINE), msg_op(msg->hdr), tag);
  } else if (index == CI_CACHE_RSP) {
    unsigned op = msg_op(msg->hdr);
    if (op == OP_COMP_ACK) {
      unsigned id = msg_id(msg->hdr);
      if (!host.ids[id].used || host.ids[id].for_eviction) {
        model_error("host: CompAck with id %u, which has no read completion in flight", id);
        return;
      }
      host.ids[id].used = 0;
      duty_answered(host.ids[id].line, "CompAck");
      home_release(host.ids[id].line);
    } else {
      home_line_t *home;
      if (!host.snoop_tags[tag].used) {
        model_error("host: snoop response with tag %u, which has no snoop in flight", tag);
        return;
      }
      if (host.duty[host.snoop_tags[tag].line].snoops_open > 0) host.duty[host.snoop_tags[tag].line].snoops_open--;
      home = &host.home[host.snoop_tags[tag].line];
      if ((op == OP_RSP_I_FWD_M || op == OP_RSP_S_FWD_M) && home->dev_state != CS_E) {
        model_error("host: snoop response %u forwards dirty data for a line the device never owned", op);
      }
      if (home->snoop_op == OP_SNP_INV && (op == OP_RSP_S || op == OP_RSP_S_FWD_M)) {
        model_error("host: snoop invalidate answered with a shared response %u", op);
      }
      home->dev_state = (op == OP_RSP_S || op == OP_RSP_S_FWD_M) ? CS_S : CS_I;
      home->snoop_rsp_seen = 1;
      if (op == OP_RSP_I_FWD_M || op == OP_RSP_S_FWD_M) home->snoop_data_due++;
      snoop_finish_if_done(tag);
    }
  } else if (index == CI_CACHE_DATA) {
    unsigned op = msg_op(msg->hdr);
    if (op == OP_D2H_SNP_DATA) {
      home_line_t *home;
      if (!host.snoop_tags[tag].used) {
        model_error("host: snoop data with tag %u, which has no snoop in flight", tag);
        return;
      }
      home = &host.home[host.snoop_tags[tag].line];
      home->data = msg->data;
      home->snoop_data_due--;
      snoop_finish_if_done(tag);
    } else {
      unsigned id = msg_id(msg->hdr);
      home_line_t *home;
      if (!host.ids[id].used || !host.ids[id].for_eviction) {
        model_error("host: write-back data with id %u, which has no eviction in flight", id);
        return;
      }
      home = &host.home[host.ids[id].line];
      if (msg_flag(msg->hdr) != (unsigned)home->bogus_expected) {
        model_error("host: write-back for host line %llx has bogus %u, expected %d",
                    (unsigned long long)(HOST_BASE_LINE + host.ids[id].line), msg_flag(msg->hdr),
                    home->bogus_expected);
      }
      if (!msg_flag(msg->hdr)) home->data = msg->data;
      host.ids[id].used = 0;
      duty_answered(host.ids[id].line, "write-back data");
      home_release(host.ids[id].line);
    }
  }
}

/* The link went down: everything not held on a port is lost */
void host_link_down(void) {
  int kept_tag[MAX_TAGS] = {0};
  int kept_snoop[256] = {0};
  host.link_downs++;

  /* Keep each message held on a port, since valid cannot be withdrawn */
  for (int c = 0; c < NUM_CLASSES; c++) {
    fifo_t *queue = &host.tx[c];
    size_t keep = host.presented[c] && queue->count ? 1 : 0;
    for (size_t i = keep; i < queue->count; i++) {
      port_msg_t *msg = (port_msg_t *)fifo_at(queue, i);
      if (c == CI_MEM_REQ_RSP || c == CI_MEM_DATA) {
        tag_entry_t *entry = &host.tags[msg_tag(msg->hdr)];
        entry->used = 0;
        host.mem[entry->line].busy = 0;
        host.outstanding--;
        host.completed++;
      }
    }
    if (queue->count > keep) queue->count = keep;
    if (keep) {
      port_msg_t *head = (port_msg_t *)fifo_at(queue, 0);
      if (c == CI_MEM_REQ_RSP || c == CI_MEM_DATA) kept_tag[msg_tag(head->hdr)] = 1;
      else if (c == CI_CACHE_REQ) kept_snoop[msg_tag(head->hdr)] = 1;
      else head->stale = 1;
    }
  }

  /* Requests in flight never complete, and a write may or may not have happened */
  for (unsigned tag = 0; tag < MAX_TAGS; tag++) {
    tag_entry_t *entry = &host.tags[tag];
    if (!entry->used || kept_tag[tag]) continue;
    if (entry->kind == KIND_WRITE) host.mem[entry->line].known = 0;
    host.mem[entry->line].busy = 0;
    entry->used = 0;
    host.outstanding--;
    host.completed++;
  }

  /* The cache is flushed or reset, so the device holds no host line */
  for (unsigned line = 0; line < host.host_lines; line++) {
    home_line_t *home = &host.home[line];
    host.duty[line].go_owed = 0;
    host.duty[line].snoops_open = 0;
    home->dev_state = CS_I;
    home->deferred = 0;
    home->busy = HOME_IDLE;
  }
  for (unsigned tag = 0; tag < 256; tag++) {
    host.ids[tag].used = 0;
    if (kept_snoop[tag]) {
      host.home[host.snoop_tags[tag].line].busy = HOME_WAIT_SNOOP;
      host.home[host.snoop_tags[tag].line].snoop_rsp_seen = 0;
      host.home[host.snoop_tags[tag].line].snoop_data_due = 0;
    } else {
      host.snoop_tags[tag].used = 0;
    }
  }

  /* A stale GO held on a port must reach the device before the cache asks again */
  host.cache_quiet_until = INT64_MAX;
}

int host_rx_stall(int index) {
  if (index == CI_CACHE_REQ && host.held_phase != HELD_NONE) return 1;
  return index == CI_CACHE_REQ && model_percent_in(RS_RX_STALL, host.rx_stall_percent);
}

int host_cache_allow(void) {
  if (!model_link_up || !model_setting("device_up", 0) || host.cache_allowed >= host.cache_requests
      || model_cycle < host.cache_quiet_until) {
    return 0;
  }
  if (!model_percent_in(RS_CACHE_ALLOW, 20)) return 0;
  host.cache_allowed++;
  return 1;
}

int host_mem_resp(int is_write, unsigned id, uint64_t addr) {
  uint64_t line = (addr >> 6) - MEM_BASE_LINE;
  (void)is_write;
  (void)id;
  if (line < host.mem_lines && host.mem[line].slverr_next) {
    host.mem[line].slverr_next = 0;
    return 2;
  }
  if (host.slverr_permille && model_below_in(RS_MEM_RESP, 1000) < host.slverr_permille) return 2;
  return 0;
}

int host_done(void) {
  if (host.issued < host.requests || host.steps.count || host.outstanding) return 0;
  if (host.cache_allowed < host.cache_requests) return 0;
  for (int c = 0; c < NUM_CLASSES; c++) {
    if (host.tx[c].count) return 0;
  }
  for (unsigned i = 0; i < 256; i++) {
    if (host.snoop_tags[i].used || host.ids[i].used) return 0;
  }
  for (unsigned i = 0; i < host.host_lines; i++) {
    if (host.home[i].busy != HOME_IDLE || host.home[i].deferred) return 0;
  }
  return 1;
}

int host_final(void) {
  int failed = 0;
  model_note("host sent    %lld cache req, %lld cache rsp, %lld cache data, %lld mem req, %lld mem data",
             (long long)host.sent[0], (long long)host.sent[1], (long long)host.sent[2], (long long)host.sent[3],
             (long long)host.sent[4]);
  model_note("host received %lld cache req, %lld cache rsp, %lld cache data, %lld mem rsp, %lld mem data",
             (long long)host.received[0], (long long)host.received[1], (long long)host.received[2],
             (long long)host.received[3], (long long)host.received[4]);
  model_note("memory requests issued %lld, completed %lld; snoops %lld", (long long)host.issued,
             (long long)host.completed, (long long)host.snoops_sent);
  if (host.outstanding) {
    model_error("host: %u memory request(s) never completed", host.outstanding);
    failed = 1;
  }
  for (unsigned i = 0; i < host.host_lines; i++) {
    if (host.home[i].busy != HOME_IDLE) {
      model_error("host: host line %llx still waiting (state %d)", (unsigned long long)(HOST_BASE_LINE + i),
                  host.home[i].busy);
      failed = 1;
    }
  }
  return failed;
}
