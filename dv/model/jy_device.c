/* Jerycho-C2C reference model, transaction-level model of the device end */

#pragma GCC optimize("O2")

#include <stdlib.h>
#include "jy_model.h"

#define TAG_FIELD (255ull << 7)

typedef struct {
  unsigned id;
  uint64_t addr;
  int user;
  line_t data;
  uint64_t strobe;
} axi_expect_t;

/* A message the host end must receive */
typedef struct {
  line_t data;
  uint64_t strobe;
  int last;
  int user;
} write_beat_t;

typedef struct {
  uint64_t hdr;
  uint64_t ignore;
  int check_data;
  line_t data;
  int64_t since;
} host_expect_t;

typedef struct {
  unsigned op;
  unsigned tag;
  uint64_t line;
} snoop_expect_t;

/* A transfer the cache port must show */
typedef struct {
  uint64_t line;
  int kind;
  int state;
  int poison;
  int error;
  int check_data;
  line_t data;
  unsigned id;
  unsigned device_tag;
  int reply;
} cmp_expect_t;

static struct {
  fifo_t ar;
  fifo_t aw;
  fifo_t aw_taken;
  fifo_t w_seen;
  int read_open[256];
  uint64_t read_addr[256];
  int write_open[256];
  fifo_t ordered[NUM_CLASSES];
  fifo_t unordered[NUM_CLASSES];
  fifo_t late[NUM_CLASSES];
  int64_t down_cycle;
  fifo_t snoops;
  fifo_t completions;
  fifo_t pulls;
  int64_t axi_reads;
  int64_t axi_writes;
  int down;
  fifo_t stale_ar;
  fifo_t stale_aw;
  fifo_t stale_snoops;
  fifo_t refused_snoops;
  fifo_t refused_lines;
  int pending[4096];
} dev;

/* Cache lines with a request pending, by a hash of the line address */
static int *pending_count(uint64_t line) { return &dev.pending[(line * 0x9e3779b1u) >> 20 & 4095]; }

void device_start(void) {
  fifo_init(&dev.ar, sizeof(axi_expect_t));
  fifo_init(&dev.aw, sizeof(axi_expect_t));
  fifo_init(&dev.aw_taken, sizeof(axi_expect_t));
  fifo_init(&dev.w_seen, sizeof(write_beat_t));
  for (int c = 0; c < NUM_CLASSES; c++) {
    fifo_init(&dev.ordered[c], sizeof(host_expect_t));
    fifo_init(&dev.unordered[c], sizeof(host_expect_t));
    fifo_init(&dev.late[c], sizeof(host_expect_t));
  }
  fifo_init(&dev.snoops, sizeof(snoop_expect_t));
  fifo_init(&dev.completions, sizeof(cmp_expect_t));
  fifo_init(&dev.pulls, sizeof(cmp_expect_t));
  fifo_init(&dev.stale_ar, sizeof(axi_expect_t));
  fifo_init(&dev.stale_aw, sizeof(axi_expect_t));
  fifo_init(&dev.stale_snoops, sizeof(snoop_expect_t));
  fifo_init(&dev.refused_snoops, sizeof(snoop_expect_t));
  fifo_init(&dev.refused_lines, sizeof(uint64_t));

  /* The link is down from reset until the first initialization completes */
  dev.down = 1;
}

/* Device link down: requests already taken may still reach AXI and the cache, and nothing new answers the host,
   while messages already on the link may still arrive */
void device_link_down(void) {
  while (dev.ar.count) {
    axi_expect_t expect;
    fifo_pop(&dev.ar, &expect);
    fifo_push(&dev.stale_ar, &expect);
  }
  while (dev.aw.count) {
    axi_expect_t expect;
    fifo_pop(&dev.aw, &expect);
    fifo_push(&dev.stale_aw, &expect);
  }
  while (dev.snoops.count) {
    snoop_expect_t expect;
    fifo_pop(&dev.snoops, &expect);
    fifo_push(&dev.stale_snoops, &expect);
  }
  fifo_clear(&dev.completions);
  fifo_clear(&dev.pulls);
  if (!dev.down) dev.down_cycle = model_cycle;
  dev.down = 1;
}

/* The host end's link went down too: messages still expected there are lost */
void device_host_down(void) {
  device_link_down();
  for (int c = 0; c < NUM_CLASSES; c++) {
    fifo_clear(&dev.ordered[c]);
    fifo_clear(&dev.unordered[c]);
    fifo_clear(&dev.late[c]);
  }
}

/* Link up: the device drained before it, so nothing stale may follow */
void device_link_up(void) {
  if (!dev.down) return;
  fifo_clear(&dev.stale_ar);
  fifo_clear(&dev.stale_aw);
  fifo_clear(&dev.stale_snoops);
  fifo_clear(&dev.refused_snoops);
  fifo_clear(&dev.refused_lines);
  fifo_clear(&dev.aw_taken);
  fifo_clear(&dev.w_seen);
  memset(dev.pending, 0, sizeof dev.pending);
  memset(dev.read_open, 0, sizeof dev.read_open);
  memset(dev.write_open, 0, sizeof dev.write_open);
  for (int c = 0; c < NUM_CLASSES; c++) fifo_clear(&dev.late[c]);
  dev.down = 0;
}

/* Outcome of a host message's fields at the device's receive decode: the uncorrectable cause, or 0 when the
   flit is accepted. sz and be are the flit's: sz decides whether a Mem Data flag is used, and be which write
   opcode the flit may carry. */
#define UE_MSG_FIELD 13

unsigned device_message_cause(int index, uint64_t hdr, int sz, int be) {
  static const unsigned opcodes[NUM_CLASSES] = {2, 5, 1, 16, 16};
  uint64_t id = 255ull << 15;
  uint64_t poison = 1ull << 23;
  uint64_t flag = 1ull << 24;
  uint64_t addr = ~0ull << 25;
  uint64_t zero[NUM_CLASSES] = {id | poison | flag, poison | flag | addr, id | flag | addr, id | poison | flag, id};
  if (index < 0 || index >= NUM_CLASSES) return 0;
  if (index <= CI_CACHE_DATA && !model_setting("cache_en", 1)) return 0;
  if (index == CI_MEM_DATA && sz) zero[index] |= flag;
  if (msg_op(hdr) >= opcodes[index] || (hdr & zero[index])) return UE_MSG_FIELD;
  if (index == CI_MEM_DATA && ((msg_op(hdr) == OP_MEM_WR && be) || (msg_op(hdr) == OP_MEM_WR_PTL && !be))) {
    return UE_MSG_FIELD;
  }
  return 0;
}

/* A memory message whose opcode is unassigned is dropped by the tracker, and the link stays up */
int device_drops_memory(int index, uint64_t hdr) {
  return (index == CI_MEM_REQ_RSP || index == CI_MEM_DATA) && msg_op(hdr) >= 2;
}

/* Messages in a refused flit or after it: take back what they would have caused */
static int take_by_id(fifo_t *queue, unsigned id, axi_expect_t *expect);

void device_refuse_axi(int is_write, unsigned tag) {
  axi_expect_t expect;
  fifo_t *queue = is_write ? &dev.aw : &dev.ar;
  fifo_t *stale = is_write ? &dev.stale_aw : &dev.stale_ar;
  while (take_by_id(queue, tag, &expect) || take_by_id(stale, tag, &expect)) {
    model_note("device: %s of tag %u refused with its flit", is_write ? "write" : "read", tag);
  }
}

/* An AXI read or write of this tag is still expected, before or after a link down */
int device_axi_expected(int is_write, unsigned tag) {
  fifo_t *queues[2] = {is_write ? &dev.aw : &dev.ar, is_write ? &dev.stale_aw : &dev.stale_ar};
  for (int q = 0; q < 2; q++) {
    for (size_t i = 0; i < queues[q]->count; i++) {
      if (((axi_expect_t *)fifo_at(queues[q], i))->id == tag) return 1;
    }
  }
  return 0;
}

static int snoop_matches(const snoop_expect_t *expect, unsigned op, unsigned tag, uint64_t line) {
  return expect->op == op && expect->tag == tag && expect->line == line;
}

void device_refuse_snoop(unsigned op, unsigned tag, uint64_t line) {
  snoop_expect_t refused = {op, tag, line};
  fifo_t *queues[2] = {&dev.snoops, &dev.stale_snoops};
  for (int q = 0; q < 2; q++) {
    for (size_t i = 0; i < queues[q]->count; i++) {
      if (!snoop_matches((snoop_expect_t *)fifo_at(queues[q], i), op, tag, line)) continue;
      fifo_remove(queues[q], i);
      break;
    }
  }
  fifo_push(&dev.refused_snoops, &refused);
}

void device_refuse_line(uint64_t line) {
  for (size_t i = 0; i < dev.completions.count;) {
    if (((cmp_expect_t *)fifo_at(&dev.completions, i))->line == line) fifo_remove(&dev.completions, i);
    else i++;
  }
  fifo_push(&dev.refused_lines, &line);
}

/* A bit of a data chunk flipped on the wire: key is the tag of a memory write, or the line of a read completion */
void device_flip_expected(int index, uint64_t key, unsigned chunk, unsigned bit) {
  unsigned line_bit = 128 * chunk + bit;
  if (index == CI_MEM_DATA) {
    fifo_t *queues[3] = {&dev.aw_taken, &dev.aw, &dev.stale_aw};
    for (int q = 0; q < 3; q++) {
      for (size_t i = 0; i < queues[q]->count; i++) {
        axi_expect_t *expect = (axi_expect_t *)fifo_at(queues[q], i);
        if (expect->id != key) continue;
        expect->data.w[line_bit / 32] ^= 1u << (line_bit % 32);
        return;
      }
    }
    model_error("device: wire attack on write tag %u, which has no write expected", (unsigned)key);
    return;
  }
  for (size_t i = 0; i < dev.completions.count; i++) {
    cmp_expect_t *expect = (cmp_expect_t *)fifo_at(&dev.completions, i);
    if (expect->kind != CK_READ || expect->line != key) continue;
    expect->data.w[line_bit / 32] ^= 1u << (line_bit % 32);
    return;
  }
  if (!dev.down) {
    model_error("device: wire attack on data for line %llx, which has no read completion expected",
                (unsigned long long)key);
  }
}

/* Expectations from the host's requests */
void device_expect_ar(unsigned id, uint64_t addr) {
  axi_expect_t expect;
  memset(&expect, 0, sizeof expect);
  expect.id = id;
  expect.addr = addr;
  fifo_push(&dev.ar, &expect);
}

void device_expect_write(unsigned id, uint64_t addr, const line_t *data, uint64_t strobe, int poison) {
  axi_expect_t expect;
  memset(&expect, 0, sizeof expect);
  expect.id = id;
  expect.addr = addr;
  expect.user = poison;
  expect.data = *data;
  expect.strobe = strobe;
  fifo_push(&dev.aw, &expect);
}

static void expect_host(int index, uint64_t hdr, uint64_t ignore, const line_t *data, int ordered) {
  host_expect_t expect;
  memset(&expect, 0, sizeof expect);
  expect.hdr = hdr;
  expect.ignore = ignore;
  expect.check_data = data != NULL;
  if (data) expect.data = *data;
  expect.since = model_cycle;
  fifo_push(ordered ? &dev.ordered[index] : &dev.unordered[index], &expect);
}

/* A message the device may still send in the few cycles between the testbench's link-down event and the
   design's own link down: it may arrive at the host or be dropped, and either is right */
#define LATE_WINDOW 16

static int expect_late(int index, uint64_t hdr, uint64_t ignore, const line_t *data) {
  host_expect_t expect;
  if (model_cycle - dev.down_cycle > LATE_WINDOW) return 0;
  memset(&expect, 0, sizeof expect);
  expect.hdr = hdr;
  expect.ignore = ignore;
  expect.check_data = data != NULL;
  if (data) expect.data = *data;
  expect.since = model_cycle;
  fifo_push(&dev.late[index], &expect);
  return 1;
}

/* A completion that the host must no longer receive, because its request was dropped */
void device_refuse_completion(int index, unsigned tag) {
  fifo_t *queues[2] = {&dev.ordered[index], &dev.unordered[index]};
  for (int q = 0; q < 2; q++) {
    for (size_t i = 0; i < queues[q]->count; i++) {
      if (msg_tag(((host_expect_t *)fifo_at(queues[q], i))->hdr) != tag) continue;
      fifo_remove(queues[q], i);
      return;
    }
  }
}

void device_expect_host(int index, uint64_t hdr, const line_t *data, int check_data, int ordered) {
  expect_host(index, hdr, 0, check_data ? data : NULL, ordered);
}

void device_expect_snoop(unsigned op, unsigned tag, uint64_t line) {
  snoop_expect_t expect = {op, tag, line};

  /* A device that is down presents no new snoop. A snoop that the host end takes while its own link
     layer is initializing was held on its port across the link down, and goes out in the new session. */
  if (dev.down && model_link_up) return;
  fifo_push(&dev.snoops, &expect);
}

void device_expect_read_completion(uint64_t line, int state, int poison, const line_t *data, unsigned id, int error) {
  cmp_expect_t expect;

  /* A device that is down never sees this answer and completes the request with an error */
  if (dev.down) return;
  memset(&expect, 0, sizeof expect);
  expect.line = line;
  expect.kind = CK_READ;
  expect.state = state;
  expect.poison = poison;
  expect.error = error;
  expect.check_data = !poison && !error;
  expect.data = *data;
  expect.id = id;
  fifo_push(&dev.completions, &expect);
}

/* An eviction answered with GO_I, or with GO_WRITEPULL with real or bogus data */
void device_expect_eviction(uint64_t line, unsigned device_tag, unsigned id, int pull, int bogus) {
  cmp_expect_t expect;
  if (dev.down) return;
  memset(&expect, 0, sizeof expect);
  expect.line = line;
  expect.id = id;
  expect.device_tag = device_tag;
  if (pull && !bogus) {
    expect.kind = CK_PULL;
    fifo_push(&dev.completions, &expect);
  }
  if (pull && bogus) {
    expect_host(CI_CACHE_DATA, msg_make(CI_CACHE_DATA, OP_D2H_WB_DATA, device_tag, id, 0, 1, 0), 0, NULL, 0);
  }
  expect.kind = CK_EVICT;
  fifo_push(&dev.completions, &expect);
}

/* AXI transfers */
/* Take the expectation with this id; the order of different tags is free */
static int take_by_id(fifo_t *queue, unsigned id, axi_expect_t *expect) {
  for (size_t i = 0; i < queue->count; i++) {
    axi_expect_t *candidate = (axi_expect_t *)fifo_at(queue, i);
    if (candidate->id != id) continue;
    *expect = *candidate;
    fifo_remove(queue, i);
    return 1;
  }
  return 0;
}

void jy_dev_ar(int64_t cycle, int id, int64_t addr, int len, int size, int burst) {
  axi_expect_t expect;
  model_cycle = cycle;
  (void)len, (void)size, (void)burst;
  dev.axi_reads++;
  measure_axi_ar((unsigned)id, cycle);
  if (!take_by_id(&dev.ar, (unsigned)id, &expect) && !take_by_id(&dev.stale_ar, (unsigned)id, &expect)) {
    model_error("device: AR id %02x addr %llx with no memory read of that tag outstanding", id,
                (unsigned long long)addr);
    return;
  }
  if (expect.addr != (uint64_t)addr) {
    model_error("device: AR id %02x addr %llx, expected addr %llx", id, (unsigned long long)addr,
                (unsigned long long)expect.addr);
  }
  dev.read_open[id & 255] = 1;
  dev.read_addr[id & 255] = (uint64_t)addr;
}

/* AW and W of one write are paired by handshake order */
static void pair_writes(void) {
  while (dev.w_seen.count && dev.aw_taken.count) {
    axi_expect_t expect;
    write_beat_t beat;
    fifo_pop(&dev.aw_taken, &expect);
    fifo_pop(&dev.w_seen, &beat);
    if (beat.strobe != expect.strobe) {
      model_error("device: W for id %02x has WSTRB %016llx, expected %016llx", expect.id,
                  (unsigned long long)beat.strobe, (unsigned long long)expect.strobe);
    }
    if (!line_equal_masked(&beat.data, &expect.data, expect.strobe)) {
      char seen_text[160], expected_text[160];
      line_print(seen_text, sizeof seen_text, &beat.data);
      line_print(expected_text, sizeof expected_text, &expect.data);
      model_error("device: W for id %02x has data %s, expected %s under WSTRB %016llx", expect.id, seen_text,
                  expected_text, (unsigned long long)expect.strobe);
    }
    if (beat.user != expect.user) {
      model_error("device: W for id %02x has WUSER %d, expected %d", expect.id, beat.user, expect.user);
    }
    if (!beat.last) model_error("device: W for id %02x without WLAST", expect.id);
  }
}

void jy_dev_aw(int64_t cycle, int id, int64_t addr, int len, int size, int burst, int user) {
  axi_expect_t expect;
  model_cycle = cycle;
  (void)len, (void)size, (void)burst;
  dev.axi_writes++;
  if (!take_by_id(&dev.aw, (unsigned)id, &expect) && !take_by_id(&dev.stale_aw, (unsigned)id, &expect)) {
    model_error("device: AW id %02x addr %llx with no memory write of that tag outstanding", id,
                (unsigned long long)addr);
    return;
  }
  if (expect.addr != (uint64_t)addr || expect.user != user) {
    model_error("device: AW id %02x addr %llx user %d, expected addr %llx user %d", id, (unsigned long long)addr,
                user, (unsigned long long)expect.addr, expect.user);
  }
  fifo_push(&dev.aw_taken, &expect);
  dev.write_open[id & 255] = 1;
  pair_writes();
}

void jy_dev_w(int64_t cycle, const svBitVecVal *data, const svBitVecVal *strobe, int last, int user) {
  write_beat_t beat;
  model_cycle = cycle;
  line_from_sv(&beat.data, data);
  beat.strobe = bits64_from_sv(strobe);
  beat.last = last;
  beat.user = user;
  fifo_push(&dev.w_seen, &beat);
  pair_writes();
}

void jy_dev_r(int64_t cycle, int id, const svBitVecVal *data, int resp) {
  line_t line;
  model_cycle = cycle;
  measure_axi_r((unsigned)id, cycle);
  if (!dev.read_open[id & 255]) {
    model_error("device: R id %02x with no AR outstanding", id);
    return;
  }
  dev.read_open[id & 255] = 0;
  line_from_sv(&line, data);
  if (dev.down) {
    expect_late(CI_MEM_DATA, msg_make(CI_MEM_DATA, OP_RD_DATA, (unsigned)id, 0, resp != 0, 0, 0), 0,
                resp != 0 ? NULL : &line);
    return;
  }
  expect_host(CI_MEM_DATA, msg_make(CI_MEM_DATA, OP_RD_DATA, (unsigned)id, 0, resp != 0, 0, 0), 0,
              resp != 0 ? NULL : &line, 0);
}

void jy_dev_b(int64_t cycle, int id, int resp) {
  model_cycle = cycle;
  if (!dev.write_open[id & 255]) {
    model_error("device: B id %02x with no AW outstanding", id);
    return;
  }
  dev.write_open[id & 255] = 0;
  if (dev.down) {
    expect_late(CI_MEM_REQ_RSP, msg_make(CI_MEM_REQ_RSP, OP_CMP, (unsigned)id, 0, 0, resp != 0, 0), 0, NULL);
    return;
  }
  expect_host(CI_MEM_REQ_RSP, msg_make(CI_MEM_REQ_RSP, OP_CMP, (unsigned)id, 0, 0, resp != 0, 0), 0, NULL, 0);
}

/* Cache port transfers */
void jy_dev_cache_req(int64_t cycle, int op, int64_t line) {
  model_cycle = cycle;
  (*pending_count((uint64_t)line))++;
  if (dev.down) {
    expect_late(CI_CACHE_REQ, msg_make(CI_CACHE_REQ, (unsigned)op, 0, 0, 0, 0, (uint64_t)line), TAG_FIELD, NULL);
    return;
  }
  expect_host(CI_CACHE_REQ, msg_make(CI_CACHE_REQ, (unsigned)op, 0, 0, 0, 0, (uint64_t)line), TAG_FIELD, NULL, 1);
}

void jy_dev_cache_snp(int64_t cycle, int op, int tag, int64_t line) {
  snoop_expect_t expect;
  model_cycle = cycle;
  for (size_t i = 0; i < dev.refused_snoops.count; i++) {
    if (snoop_matches((snoop_expect_t *)fifo_at(&dev.refused_snoops, i), (unsigned)op, (unsigned)tag, (uint64_t)line)) {
      model_error("device: snoop op %d tag %02x line %llx at the cache port, sent in or after a refused flit", op, tag,
                  (unsigned long long)line);
      return;
    }
  }
  if (dev.snoops.count == 0 && dev.stale_snoops.count) {
    fifo_pop(&dev.stale_snoops, NULL);
    return;
  }
  if (dev.snoops.count == 0) {
    model_error("device: snoop op %d tag %02x line %llx at the cache port, none sent", op, tag,
                (unsigned long long)line);
    return;
  }
  fifo_pop(&dev.snoops, &expect);
  if (expect.op != (unsigned)op || expect.tag != (unsigned)tag || expect.line != (uint64_t)line) {
    model_error("device: snoop op %d tag %02x line %llx at the cache port, expected op %u tag %02x line %llx", op,
                tag, (unsigned long long)line, expect.op, expect.tag, (unsigned long long)expect.line);
  }
}

void jy_dev_cache_cmp(int64_t cycle, int kind, int state, int err, int poison, int64_t line,
                      const svBitVecVal *data) {
  line_t seen;
  cmp_expect_t expect;
  size_t index;
  model_cycle = cycle;
  line_from_sv(&seen, data);
  if (kind != CK_PULL && *pending_count((uint64_t)line) > 0) (*pending_count((uint64_t)line))--;
  for (size_t i = 0; i < dev.refused_lines.count && !err; i++) {
    if (*(uint64_t *)fifo_at(&dev.refused_lines, i) != (uint64_t)line) continue;
    model_error("device: cache completion kind %d for line %llx without an error, though its GO or data was refused",
                kind, (unsigned long long)line);
    return;
  }
  for (index = 0; index < dev.completions.count; index++) {
    cmp_expect_t *candidate = (cmp_expect_t *)fifo_at(&dev.completions, index);
    if (candidate->line == (uint64_t)line) break;
  }
  if (index == dev.completions.count) {
    if (dev.down || (err && model_setting("link_events", 0))) return;
    model_error("device: cache completion kind %d state %d err %d poison %d for line %llx, none expected", kind, state,
                err, poison, (unsigned long long)line);
    return;
  }
  expect = *(cmp_expect_t *)fifo_at(&dev.completions, index);
  fifo_remove(&dev.completions, index);
  if (expect.kind != kind) {
    model_error("device: cache completion for line %llx has kind %d, expected %d", (unsigned long long)line, kind,
                expect.kind);
    return;
  }
  if (kind == CK_READ) {
    if (state != expect.state || err != expect.error || poison != expect.poison) {
      model_error("device: read completion for line %llx has state %d err %d poison %d, expected %d %d %d",
                  (unsigned long long)line, state, err, poison, expect.state, expect.error, expect.poison);
    }
    if (expect.check_data && !line_equal_masked(&seen, &expect.data, ~0ull)) {
      model_error("device: read completion for line %llx carries the wrong data", (unsigned long long)line);
    }
    expect_host(CI_CACHE_RSP, msg_make(CI_CACHE_RSP, OP_COMP_ACK, 0, expect.id, 0, 0, 0), TAG_FIELD, NULL, 0);
  } else if (err) {
    model_error("device: completion kind %d for line %llx has the error bit set", kind, (unsigned long long)line);
  }
  if (kind == CK_PULL) fifo_push(&dev.pulls, &expect);
}

void jy_dev_cache_srsp(int64_t cycle, int op, int tag) {
  model_cycle = cycle;
  if (dev.down) {
    expect_late(CI_CACHE_RSP, msg_make(CI_CACHE_RSP, (unsigned)op, (unsigned)tag, 0, 0, 0, 0), 0, NULL);
    return;
  }
  expect_host(CI_CACHE_RSP, msg_make(CI_CACHE_RSP, (unsigned)op, (unsigned)tag, 0, 0, 0, 0), 0, NULL, 1);
}

void jy_dev_cache_dat(int64_t cycle, int kind, int tag, int64_t line, int poison, const svBitVecVal *data) {
  line_t seen;
  model_cycle = cycle;
  line_from_sv(&seen, data);
  if (dev.down) {
    if (kind == DK_SNOOP) {
      expect_late(CI_CACHE_DATA, msg_make(CI_CACHE_DATA, OP_D2H_SNP_DATA, (unsigned)tag, 0, (unsigned)poison, 0, 0),
                  0, &seen);
    }
    return;
  }
  if (kind == DK_SNOOP) {
    expect_host(CI_CACHE_DATA, msg_make(CI_CACHE_DATA, OP_D2H_SNP_DATA, (unsigned)tag, 0, (unsigned)poison, 0, 0), 0,
                &seen, 1);
    return;
  }
  for (size_t index = 0; index < dev.pulls.count; index++) {
    cmp_expect_t *pull = (cmp_expect_t *)fifo_at(&dev.pulls, index);
    if (pull->line != (uint64_t)line) continue;
    expect_host(CI_CACHE_DATA,
                msg_make(CI_CACHE_DATA, OP_D2H_WB_DATA, pull->device_tag, pull->id, (unsigned)poison, 0, 0), 0,
                &seen, 0);
    fifo_remove(&dev.pulls, index);
    return;
  }
  model_error("device: write-back data for line %llx at the cache port without a pull", (unsigned long long)line);
}

/* Match a message at the host end */
static int host_matches(const host_expect_t *expect, const port_msg_t *msg) {
  if ((expect->hdr & ~expect->ignore) != (msg->hdr & ~expect->ignore)) return 0;
  return !expect->check_data || line_equal_masked(&expect->data, &msg->data, ~0ull);
}

int device_check_host(int index, const port_msg_t *msg) {
  fifo_t *unordered = &dev.unordered[index];
  fifo_t *ordered = &dev.ordered[index];
  int is_data = index == CI_CACHE_DATA || index == CI_MEM_DATA;
  char seen[160];
  if (is_data && (!msg->full || msg->be_en)) {
    model_error("device: class %d data message with full %d be_en %d, expected a whole line", index, msg->full,
                msg->be_en);
  }
  for (size_t i = 0; i < unordered->count; i++) {
    if (host_matches((host_expect_t *)fifo_at(unordered, i), msg)) {
      fifo_remove(unordered, i);
      return 1;
    }
  }
  if (ordered->count && host_matches((host_expect_t *)fifo_at(ordered, 0), msg)) {
    fifo_pop(ordered, NULL);
    return 1;
  }
  for (size_t i = 0; i < dev.late[index].count; i++) {
    if (host_matches((host_expect_t *)fifo_at(&dev.late[index], i), msg)) {
      fifo_remove(&dev.late[index], i);
      return 1;
    }
  }

  /* Report an out-of-order delivery apart from a wrong message */
  for (size_t i = 1; i < ordered->count; i++) {
    if (host_matches((host_expect_t *)fifo_at(ordered, i), msg)) {
      host_expect_t *head = (host_expect_t *)fifo_at(ordered, 0);
      model_error("device: class %d message %016llx overtook %016llx (order within a class)", index,
                  (unsigned long long)msg->hdr, (unsigned long long)head->hdr);
      fifo_remove(ordered, i);
      return 1;
    }
  }
  line_print(seen, sizeof seen, &msg->data);
  if (ordered->count) {
    host_expect_t *head = (host_expect_t *)fifo_at(ordered, 0);
    model_error("device: class %d message %016llx (data %s) at the host, expected %016llx", index,
                (unsigned long long)msg->hdr, is_data ? seen : "-", (unsigned long long)head->hdr);
  } else {
    model_error("device: class %d message %016llx at the host, none expected", index, (unsigned long long)msg->hdr);
  }
  return 0;
}

int device_idle(void) {
  for (int c = 0; c < NUM_CLASSES; c++) {
    if (dev.ordered[c].count || dev.unordered[c].count) return 0;
  }
  return dev.ar.count == 0 && dev.aw.count == 0 && dev.aw_taken.count == 0 && dev.w_seen.count == 0 && dev.snoops.count == 0 &&
         dev.completions.count == 0 && dev.pulls.count == 0;
}

int device_final(void) {
  int failed = 0;
  model_note("device AXI reads %lld, writes %lld", (long long)dev.axi_reads, (long long)dev.axi_writes);
  if (dev.ar.count) model_error("device: %zu read(s) never reached AXI", dev.ar.count), failed = 1;
  if (dev.aw.count) model_error("device: %zu write(s) never reached AXI", dev.aw.count), failed = 1;
  if (dev.aw_taken.count) model_error("device: %zu write(s) without W", dev.aw_taken.count), failed = 1;
  if (dev.w_seen.count) model_error("device: %zu W beat(s) without AW", dev.w_seen.count), failed = 1;
  if (dev.snoops.count) model_error("device: %zu snoop(s) never reached the cache", dev.snoops.count), failed = 1;
  if (dev.completions.count) {
    cmp_expect_t *first = (cmp_expect_t *)fifo_at(&dev.completions, 0);
    model_error("device: %zu cache completion(s) never seen, first kind %d line %llx", dev.completions.count,
                first->kind, (unsigned long long)first->line);
    failed = 1;
  }
  for (int c = 0; c < NUM_CLASSES; c++) {
    size_t left = dev.ordered[c].count + dev.unordered[c].count;
    if (left) {
      host_expect_t *first =
          (host_expect_t *)(dev.ordered[c].count ? fifo_at(&dev.ordered[c], 0) : fifo_at(&dev.unordered[c], 0));
      model_error("device: %zu class %d message(s) never reached the host, first %016llx since cycle %lld", left, c,
                  (unsigned long long)first->hdr, (long long)first->since);
      failed = 1;
    }
  }
  return failed;
}
