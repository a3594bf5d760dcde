/* Jerycho-C2C reference model, 256-byte flits */

#ifndef JY_FEC_H
#define JY_FEC_H

#include <stdint.h>
#include "svdpi.h"

/* Layout */
#define FLIT256_WORDS 64
#define FLIT256_BYTES 256
#define FLIT256_SLOTS 14
#define BEAT_WORDS 16
#define BEATS_PER_FLIT256 4
#define TRAILER_UNIT 14
#define CRC64_BYTES 240
#define CRC64_FIRST_BIT 1920
#define CHECK_FIRST_BYTE 248
#define FEC_CODEWORDS 4
#define FEC_SYMBOLS 64

#define CRC64_POLY 0x42F0E1EBA9EA3693ull
#define CRC64_INIT 0xFFFFFFFFFFFFFFFFull
#define RETRY_CRC64_MARK 0x5AC396E10F87C3A5ull

/* Flit header fields in unit 14 */
#define HDR256_BE 2
#define HDR256_SZ 3
#define HDR256_ACK 8
#define HDR256_FMT 16
#define HDR256_CRD 64

/* One flit, bit i in w[i / 32] bit i % 32, so beat m is w[16m] to w[16m+15] */
typedef struct {
  uint32_t w[FLIT256_WORDS];
} flit256_t;

enum { FEC_CLEAN, FEC_CORRECTED, FEC_UNCORRECTABLE };

/* Outcome of the receive check of one flit */
typedef struct {
  int outcome;
  int crc_plain;
  int crc_retry;
  unsigned codeword_errors;
  int corrected_byte[FEC_CODEWORDS];
  int log_byte;
} fec_result_t;

static inline unsigned flit256_byte(const flit256_t *flit, unsigned index) {
  return (flit->w[index / 4] >> (8 * (index % 4))) & 0xffu;
}

static inline void flit256_set_byte(flit256_t *flit, unsigned index, unsigned value) {
  unsigned shift = 8 * (index % 4);
  flit->w[index / 4] = (flit->w[index / 4] & ~(0xffu << shift)) | ((value & 0xffu) << shift);
}

static inline const uint32_t *flit256_unit(const flit256_t *flit, unsigned unit) { return &flit->w[4 * unit]; }

/* Beat of a slot: four slots to a beat, slots 12 and 13 in beat 3 */
static inline unsigned flit256_slot_beat(unsigned slot) { return slot / 4; }

/* Lane word that carries a flit bit: the logical lane, the word's place among the flit's lane words counted
   from its first beat, and the bit within the word. A beat takes one word per lane at x16 and two at x8. */
static inline void flit256_bit_lane(unsigned bit, int x8, unsigned *lane, unsigned *word, unsigned *lane_bit) {
  unsigned beat = bit / 512, within = bit % 512;
  *lane_bit = within % 32;
  *lane = x8 ? (within % 256) / 32 : within / 32;
  *word = x8 ? 2 * beat + within / 256 : beat;
}

uint64_t flit256_crc64(const flit256_t *flit);
void flit256_check_bytes(const flit256_t *flit, uint8_t *check);
void flit256_seal(flit256_t *flit, int retry);
void flit256_decode(flit256_t *flit, fec_result_t *result);
void flit256_retry_idle(flit256_t *flit);

#ifdef __cplusplus
extern "C" {
#endif
int jy_fec_selftest(void);
void jy_fec_seal(const svBitVecVal *flit, int retry, svBitVecVal *sealed);
int jy_fec_decode(const svBitVecVal *flit, svBitVecVal *corrected, int *codeword_errors, int *log_byte);
#ifdef __cplusplus
}
#endif

#endif
