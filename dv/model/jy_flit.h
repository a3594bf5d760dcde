/* Jerycho-C2C reference model, flit fields and CRC */

#ifndef JY_FLIT_H
#define JY_FLIT_H

#include <stdint.h>

#define FLIT_WORDS 17
#define CRC_POLY 0x8BB7u
#define CRC_INIT 0xFFFFu
#define RETRY_CRC_MARK 0x5AC3u
#define CTL_MARKER 0xC35Au

enum { SF_EMPTY, SF_MSG, SF_DATA, SF_BE };
enum { CT_LLCRD, CT_RETRY, CT_INIT };
enum { RT_IDLE, RT_REQ, RT_ACK, RT_FRAME };

/* Bits of a flit held as 32-bit words, word k = bits 32k+31..32k */
static inline unsigned flit_bits(const uint32_t *flit, unsigned low, unsigned width) {
  uint64_t pair = (uint64_t)flit[low / 32];
  if (low / 32 + 1 < FLIT_WORDS) pair |= (uint64_t)flit[low / 32 + 1] << 32;
  pair >>= low % 32;
  return (unsigned)(width >= 32 ? pair & 0xffffffffu : pair & ((1u << width) - 1));
}

static inline uint64_t flit_bits64(const uint32_t *flit, unsigned low) {
  return (uint64_t)flit_bits(flit, low, 32) | ((uint64_t)flit_bits(flit, low + 32, 32) << 32);
}

static inline void flit_set_bits(uint32_t *flit, unsigned low, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = low + i;
    if ((value >> i) & 1) flit[bit / 32] |= 1u << (bit % 32);
    else flit[bit / 32] &= ~(1u << (bit % 32));
  }
}

static inline void flit_set_bits64(uint32_t *flit, unsigned low, uint64_t value) {
  flit_set_bits(flit, low, 32, value & 0xffffffffu);
  flit_set_bits(flit, low + 32, 32, value >> 32);
}

static inline int slot_is_zero(const uint32_t *flit, unsigned slot) {
  for (unsigned k = 4 * slot; k < 4 * slot + 4; k++) {
    if (flit[k]) return 0;
  }
  return 1;
}

/* CRC over the payload, bit 511 first, a byte at a time from byte 63 down */
static inline unsigned flit_crc(const uint32_t *flit) {
  static uint16_t table[256];
  static int ready;
  unsigned crc = CRC_INIT;
  if (!ready) {
    for (unsigned byte = 0; byte < 256; byte++) {
      unsigned value = byte << 8;
      for (int step = 0; step < 8; step++) value = (value & 0x8000) ? ((value << 1) ^ CRC_POLY) : (value << 1);
      table[byte] = (uint16_t)value;
    }
    ready = 1;
  }
  for (int byte = 63; byte >= 0; byte--) {
    unsigned data = (flit[byte / 4] >> (8 * (byte % 4))) & 0xff;
    crc = ((crc << 8) ^ table[((crc >> 8) ^ data) & 0xff]) & 0xffff;
  }
  return crc;
}

/* Control slot fields */
static inline unsigned ctl_type(const uint32_t *flit) { return flit_bits(flit, 4, 4); }
static inline unsigned ctl_subtype(const uint32_t *flit) { return flit_bits(flit, 8, 4); }

#endif
