/* Jerycho-C2C reference model, common parts and DPI entry points */

/* Raise the optimization level, because the simulator compiles DPI sources at -O1 */
#pragma GCC optimize("O2")

#include <stdarg.h>
#include <stdlib.h>
#include "jy_hend.h"

int64_t model_cycle;
int model_link_up;

static int errors_new;
static int errors_total;

/* Random streams, each seeded from its name and the test seed, so that the order in which processes
   call the model does not move one stream against another */
static const char *const stream_names[NUM_STREAMS] = {"host", "rx_stall", "cache_allow", "mem_resp", "lanes"};
static uint64_t random_state[NUM_STREAMS];

static void seed_streams(uint64_t seed) {
  for (int stream = 0; stream < NUM_STREAMS; stream++) {
    uint64_t hash = 0xcbf29ce484222325ull;
    for (const char *c = stream_names[stream]; *c; c++) hash = (hash ^ (uint8_t)*c) * 0x100000001b3ull;
    hash ^= seed * 0x9e3779b97f4a7c15ull;
    hash = (hash ^ (hash >> 30)) * 0xbf58476d1ce4e5b9ull;
    hash = (hash ^ (hash >> 27)) * 0x94d049bb133111ebull;
    hash ^= hash >> 31;
    random_state[stream] = hash ? hash : 0x9e3779b97f4a7c15ull;
  }
}

/* Settings */
#define MAX_SETTINGS 256

static struct {
  char name[48];
  int64_t value;
} settings[MAX_SETTINGS];
static int settings_count;

void jy_model_set(const char *name, int64_t value) {
  for (int i = 0; i < settings_count; i++) {
    if (strcmp(settings[i].name, name) == 0) {
      settings[i].value = value;
      return;
    }
  }
  if (settings_count == MAX_SETTINGS) return;
  snprintf(settings[settings_count].name, sizeof settings[0].name, "%s", name);
  settings[settings_count].value = value;
  settings_count++;
  if (strcmp(name, "seed") == 0) seed_streams((uint64_t)value);
}

int64_t model_setting(const char *name, int64_t fallback) {
  for (int i = 0; i < settings_count; i++) {
    if (strcmp(settings[i].name, name) == 0) return settings[i].value;
  }
  return fallback;
}

/* Random numbers, xorshift64* */
uint64_t model_random_in(int stream) {
  uint64_t *state = &random_state[stream];
  if (*state == 0) seed_streams(0);
  *state ^= *state >> 12;
  *state ^= *state << 25;
  *state ^= *state >> 27;
  return *state * 0x2545f4914f6cdd1dull;
}

unsigned model_below_in(int stream, unsigned limit) {
  return limit == 0 ? 0 : (unsigned)((model_random_in(stream) >> 16) % limit);
}

int model_percent_in(int stream, unsigned percent) { return model_below_in(stream, 100) < percent; }

uint64_t model_random(void) { return model_random_in(RS_HOST); }

unsigned model_below(unsigned limit) { return model_below_in(RS_HOST, limit); }

int model_percent(unsigned percent) { return model_percent_in(RS_HOST, percent); }

/* Reports */
void model_error(const char *format, ...) {
  va_list args;
  printf("model: ERROR at cycle %lld: ", (long long)model_cycle);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
  errors_new++;
  errors_total++;
}

void model_note(const char *format, ...) {
  va_list args;
  printf("model: ");
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

/* Lines */
void line_random(line_t *line) {
  for (int i = 0; i < LINE_WORDS; i++) line->w[i] = (uint32_t)(model_random() >> 32);
}

int line_equal_masked(const line_t *a, const line_t *b, uint64_t byte_mask) {
  for (int byte = 0; byte < 64; byte++) {
    if (!((byte_mask >> byte) & 1)) continue;
    unsigned shift = 8 * (byte % 4);
    if (((a->w[byte / 4] >> shift) & 0xff) != ((b->w[byte / 4] >> shift) & 0xff)) return 0;
  }
  return 1;
}

void line_print(char *text, size_t size, const line_t *line) {
  size_t used = 0;
  for (int i = LINE_WORDS - 1; i >= 0 && used + 9 < size; i--) {
    used += (size_t)snprintf(text + used, size - used, "%08x", line->w[i]);
  }
}

void line_from_sv(line_t *line, const svBitVecVal *value) {
  for (int i = 0; i < LINE_WORDS; i++) line->w[i] = value[i];
}

void line_to_sv(svBitVecVal *value, const line_t *line) {
  for (int i = 0; i < LINE_WORDS; i++) value[i] = line->w[i];
}

uint64_t bits64_from_sv(const svBitVecVal *value) { return (uint64_t)value[0] | ((uint64_t)value[1] << 32); }

/* Contents of a line that was never written */
void mem_default_line(uint64_t line_addr, line_t *line) {
  uint64_t x = line_addr * 0xff51afd7ed558ccdull + 0x632be59bd9b4e5f5ull;
  for (int i = 0; i < LINE_WORDS; i++) {
    x ^= x >> 29;
    x *= 0xbf58476d1ce4e5b9ull;
    line->w[i] = (uint32_t)(x >> 32) ^ (uint32_t)i;
  }
}

/* Queues */
void fifo_init(fifo_t *f, size_t item_size) {
  memset(f, 0, sizeof *f);
  f->item_size = item_size;
}

void *fifo_at(fifo_t *f, size_t index) {
  return f->items + ((f->head + index) % f->capacity) * f->item_size;
}

void fifo_push(fifo_t *f, const void *item) {
  if (f->count == f->capacity) {
    size_t capacity = f->capacity ? 2 * f->capacity : 16;
    unsigned char *items = (unsigned char *)malloc(capacity * f->item_size);
    for (size_t i = 0; i < f->count; i++) memcpy(items + i * f->item_size, fifo_at(f, i), f->item_size);
    free(f->items);
    f->items = items;
    f->head = 0;
    f->capacity = capacity;
  }
  memcpy(f->items + ((f->head + f->count) % f->capacity) * f->item_size, item, f->item_size);
  f->count++;
}

void fifo_pop(fifo_t *f, void *item) {
  if (f->count == 0) return;
  if (item) memcpy(item, fifo_at(f, 0), f->item_size);
  f->head = (f->head + 1) % f->capacity;
  f->count--;
}

void fifo_remove(fifo_t *f, size_t index) {
  for (size_t i = index; i + 1 < f->count; i++) memcpy(fifo_at(f, i), fifo_at(f, i + 1), f->item_size);
  f->count--;
}

void fifo_clear(fifo_t *f) {
  f->head = 0;
  f->count = 0;
}

/* DPI entry points */
int64_t jy_model_get(const char *name) { return host_get(name); }

int jy_model_start(const char *test, const char *case_name) {
  model_note("test %s, seed %lld", test, (long long)model_setting("seed", 0));
  device_start();
  lanes_start();
  host_start(test, case_name);
  return 0;
}

void jy_model_tick(int64_t cycle, int link_up) {
  static int was_up;
  model_cycle = cycle;
  model_link_up = link_up;

  /* A link-layer session ended: drop what was in flight */
  if (was_up && !link_up) {
    model_note("link down at the host end at cycle %lld", (long long)cycle);
    device_host_down();
    host_link_down();
  } else if (!was_up && link_up) {
    model_note("link up at the host end at cycle %lld", (long long)cycle);
    device_link_up();
  }
  was_up = link_up;
  host_tick();
}

/* An event the testbench caused, ahead of what the host end sees */
void jy_model_event(const char *name) {
  model_note("event %s at cycle %lld", name, (long long)model_cycle);
  if (strcmp(name, "device_down") == 0) device_link_down();
}

int jy_model_errors(void) {
  int count = errors_new;
  errors_new = 0;
  return count;
}

int jy_model_done(void) { return host_done() && device_idle(); }

int jy_model_final(void) {
  int failed = 0;
  failed |= host_final();
  failed |= device_final();
  lanes_final();
  failed |= lanes_check_plan();
  failed |= measure_final();
  if (model_setting("c_host", 0)) failed |= hlink_final();
  model_note("%d error(s) in all", errors_total);
  errors_new = 0;
  return failed || errors_total != 0;
}

int jy_host_pull(int index, svBitVecVal *hdr, svBit *full, svBit *be_en, svBitVecVal *be, svBitVecVal *data) {
  port_msg_t msg;
  if (!host_next(index, &msg)) return 0;
  hdr[0] = (uint32_t)msg.hdr;
  hdr[1] = (uint32_t)(msg.hdr >> 32);
  *full = (svBit)msg.full;
  *be_en = (svBit)msg.be_en;
  be[0] = (uint32_t)msg.be;
  be[1] = (uint32_t)(msg.be >> 32);
  line_to_sv(data, &msg.data);
  return 1;
}

void jy_host_sent(int index, int64_t cycle) {
  model_cycle = cycle;
  host_sent(index);
}

void jy_host_recv(int index, int64_t cycle, const svBitVecVal *hdr, svBit full, svBit be_en, const svBitVecVal *be,
                  const svBitVecVal *data) {
  port_msg_t msg;
  model_cycle = cycle;
  msg.hdr = bits64_from_sv(hdr);
  msg.full = full;
  msg.be_en = be_en;
  msg.be = bits64_from_sv(be);
  line_from_sv(&msg.data, data);
  host_receive(index, &msg);
}

int jy_host_rx_stall(int index) { return host_rx_stall(index); }

int jy_cache_allow(int64_t cycle) {
  model_cycle = cycle;
  return host_cache_allow();
}

int jy_mem_resp(int is_write, int id, int64_t addr) { return host_mem_resp(is_write, (unsigned)id, (uint64_t)addr); }

void jy_mem_default(int64_t line_addr, svBitVecVal *data) {
  line_t line;
  mem_default_line((uint64_t)line_addr, &line);
  line_to_sv(data, &line);
}
