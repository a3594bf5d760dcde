/* Jerycho-C2C reference model, shared definitions */

#ifndef JY_MODEL_H
#define JY_MODEL_H

#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include "svdpi.h"

/* Class indices at the class ports */
enum { CI_CACHE_REQ, CI_CACHE_RSP, CI_CACHE_DATA, CI_MEM_REQ_RSP, CI_MEM_DATA, NUM_CLASSES };

/* Host to device opcodes */
enum { OP_SNP_DATA, OP_SNP_INV };
enum { OP_GO_S, OP_GO_E, OP_GO_I, OP_GO_WRITEPULL, OP_GO_ERR };
enum { OP_H2D_DATA };
enum { OP_MEM_RD, OP_MEM_INV };
enum { OP_MEM_WR, OP_MEM_WR_PTL };

/* Device to host opcodes */
enum { OP_RD_SHARED, OP_RD_OWN, OP_CLEAN_EVICT, OP_DIRTY_EVICT };
enum { OP_RSP_I, OP_RSP_S, OP_RSP_I_FWD_M, OP_RSP_S_FWD_M, OP_COMP_ACK };
enum { OP_D2H_SNP_DATA, OP_D2H_WB_DATA };
enum { OP_CMP, OP_CMP_INV };
enum { OP_RD_DATA };

/* Cache port encodings */
enum { CS_I, CS_S, CS_E, CS_M };
enum { CK_READ, CK_EVICT, CK_PULL };
enum { DK_SNOOP, DK_WB };

#define LINE_WORDS 16
#define MAX_TAGS 256

typedef struct {
  uint32_t w[LINE_WORDS];
} line_t;

/* One message at a class port */
typedef struct {
  uint64_t hdr;
  int full;
  int be_en;
  uint64_t be;
  line_t data;
  int stale;
  unsigned home_line;
} port_msg_t;

/* Message header fields */
static inline unsigned msg_cls(uint64_t h) { return (unsigned)(h & 7); }
static inline unsigned msg_op(uint64_t h) { return (unsigned)((h >> 3) & 15); }
static inline unsigned msg_tag(uint64_t h) { return (unsigned)((h >> 7) & 255); }
static inline unsigned msg_id(uint64_t h) { return (unsigned)((h >> 15) & 255); }
static inline unsigned msg_poison(uint64_t h) { return (unsigned)((h >> 23) & 1); }
static inline unsigned msg_flag(uint64_t h) { return (unsigned)((h >> 24) & 1); }
static inline uint64_t msg_addr(uint64_t h) { return h >> 25; }

static inline uint64_t msg_make(unsigned index, unsigned op, unsigned tag, unsigned id, unsigned poison,
                                unsigned flag, uint64_t addr) {
  return (uint64_t)(index + 1) | ((uint64_t)op << 3) | ((uint64_t)tag << 7) | ((uint64_t)id << 15) |
         ((uint64_t)poison << 23) | ((uint64_t)flag << 24) | (addr << 25);
}

/* Growable first-in first-out queue of fixed-size items */
typedef struct {
  unsigned char *items;
  size_t item_size;
  size_t head;
  size_t count;
  size_t capacity;
} fifo_t;

void fifo_init(fifo_t *f, size_t item_size);
void fifo_push(fifo_t *f, const void *item);
void *fifo_at(fifo_t *f, size_t index);
void fifo_pop(fifo_t *f, void *item);
void fifo_remove(fifo_t *f, size_t index);
void fifo_clear(fifo_t *f);

/* Settings and progress */
int64_t model_setting(const char *name, int64_t fallback);
extern int64_t model_cycle;
extern int model_link_up;
/* Random streams of the processes that draw through the model; the host agent's is the default */
enum { RS_HOST, RS_RX_STALL, RS_CACHE_ALLOW, RS_MEM_RESP, RS_LANES, NUM_STREAMS };
uint64_t model_random_in(int stream);
unsigned model_below_in(int stream, unsigned limit);
int model_percent_in(int stream, unsigned percent);
uint64_t model_random(void);
unsigned model_below(unsigned limit);
int model_percent(unsigned percent);
void model_error(const char *format, ...) __attribute__((format(printf, 1, 2)));
void model_note(const char *format, ...) __attribute__((format(printf, 1, 2)));
void line_random(line_t *line);
int line_equal_masked(const line_t *a, const line_t *b, uint64_t byte_mask);
void line_print(char *text, size_t size, const line_t *line);
void line_from_sv(line_t *line, const svBitVecVal *value);
void line_to_sv(svBitVecVal *value, const line_t *line);
uint64_t bits64_from_sv(const svBitVecVal *value);
void mem_default_line(uint64_t line_addr, line_t *line);

/* Host agent */
void host_start(const char *test, const char *case_name);
void host_tick(void);
int host_done(void);
int host_final(void);
void host_receive(int index, const port_msg_t *msg);
int host_next(int index, port_msg_t *msg);
void host_sent(int index);
int host_rx_stall(int index);
void host_link_down(void);
int host_cache_allow(void);
int host_mem_resp(int is_write, unsigned id, uint64_t addr);
int64_t host_get(const char *name);
void host_refused(int index, uint64_t hdr);
void host_dropped(int index, uint64_t hdr);
void host_attacked(int index, const port_msg_t *msg, unsigned chunk, unsigned bit);

/* Device transaction-level model */
void device_start(void);
void device_expect_ar(unsigned id, uint64_t addr);
void device_expect_write(unsigned id, uint64_t addr, const line_t *data, uint64_t strobe, int poison);
void device_expect_host(int index, uint64_t hdr, const line_t *data, int check_data, int ordered);
void device_expect_snoop(unsigned op, unsigned tag, uint64_t line);
void device_expect_read_completion(uint64_t line, int state, int poison, const line_t *data, unsigned id,
                                   int error);
void device_expect_eviction(uint64_t line, unsigned device_tag, unsigned id, int pull, int bogus);
int device_check_host(int index, const port_msg_t *msg);
int device_idle(void);
void device_link_down(void);
void device_host_down(void);
void device_link_up(void);
int device_final(void);
unsigned device_message_cause(int index, uint64_t hdr, int sz, int be);
int device_drops_memory(int index, uint64_t hdr);
void device_refuse_completion(int index, unsigned tag);
void device_refuse_axi(int is_write, unsigned tag);
int device_axi_expected(int is_write, unsigned tag);
void device_refuse_snoop(unsigned op, unsigned tag, uint64_t line);
void device_refuse_line(uint64_t line);
void device_flip_expected(int index, uint64_t key, unsigned chunk, unsigned bit);

/* Host end: 256-byte flits in use */
int hend_flit256(void);

/* Flit monitors on the lanes */
void lanes_start(void);
void lanes_final(void);
void lanes_flit(int side, const uint32_t *flit, int64_t first_cycle, int64_t last_cycle, int last_lane, int corrupt);
int lanes_check_plan(void);
int64_t lanes_delivered(int side);
unsigned lanes_wrap(int side);
int64_t lanes_wrap_llcrds(int side);

/* Measurements */
void measure_read_sent(unsigned tag, int64_t cycle);
void measure_read_data(unsigned tag, int64_t cycle);
void measure_axi_ar(unsigned id, int64_t cycle);
void measure_axi_r(unsigned id, int64_t cycle);
void measure_flit_message(int side, uint64_t hdr, int64_t first_cycle, int64_t last_cycle, int last_lane);
void measure_replay(int side, int64_t first_last, int first_lane, int64_t replay_last, int replay_lane);
int measure_final(void);

/* DPI entry points, with C linkage for C++ builds */
#ifdef __cplusplus
extern "C" {
#endif
void jy_model_set(const char *name, int64_t value);
int64_t jy_model_get(const char *name);
int jy_model_start(const char *test, const char *case_name);
void jy_model_tick(int64_t cycle, int link_up);
void jy_model_event(const char *name);
int jy_model_errors(void);
int jy_model_done(void);
int jy_model_final(void);
int jy_host_pull(int index, svBitVecVal *hdr, svBit *full, svBit *be_en, svBitVecVal *be, svBitVecVal *data);
void jy_host_sent(int index, int64_t cycle);
void jy_host_recv(int index, int64_t cycle, const svBitVecVal *hdr, svBit full, svBit be_en, const svBitVecVal *be,
                  const svBitVecVal *data);
int jy_host_rx_stall(int index);
void jy_dev_ar(int64_t cycle, int id, int64_t addr, int len, int size, int burst);
void jy_dev_aw(int64_t cycle, int id, int64_t addr, int len, int size, int burst, int user);
void jy_dev_w(int64_t cycle, const svBitVecVal *data, const svBitVecVal *strobe, int last, int user);
void jy_dev_r(int64_t cycle, int id, const svBitVecVal *data, int resp);
void jy_dev_b(int64_t cycle, int id, int resp);
int jy_mem_resp(int is_write, int id, int64_t addr);
void jy_mem_default(int64_t line_addr, svBitVecVal *data);
void jy_dev_cache_req(int64_t cycle, int op, int64_t line);
void jy_dev_cache_snp(int64_t cycle, int op, int tag, int64_t line);
void jy_dev_cache_cmp(int64_t cycle, int kind, int state, int err, int poison, int64_t line, const svBitVecVal *data);
void jy_dev_cache_srsp(int64_t cycle, int op, int tag);
void jy_dev_cache_dat(int64_t cycle, int kind, int tag, int64_t line, int poison, const svBitVecVal *data);
int jy_cache_allow(int64_t cycle);
void jy_lane_tap(int side, int64_t cycle, const svBitVecVal *words, int lanes);
void jy_lane_error(int side, int64_t cycle, int lane, int bit);
int jy_lane_phase_open(int side, int64_t cycle);
void jy_lane_plan(const char *text);
void jy_lane_bursts(const char *text);
void jy_lane_sweeps(const char *text);
int jy_lane_beat(int side);
int jy_lane_flit_state(int side);
int jy_lane_action(int side, int *lane, int *age, int *bit);
int jy_lane_select(int side, int lane);
#ifdef __cplusplus
}
#endif

#endif
