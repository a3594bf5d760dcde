/* Jerycho-C2C reference model, CRC-64 and FEC of 256-byte flits */

#pragma GCC optimize("O2")

#include "jy_model.h"
#include "jy_fec.h"

#define GF_POLY 0x11Du

static uint8_t gf_exp[512];
static int gf_log[256];
static uint64_t crc_table[256];
static int tables_ready;

/* Reverse the bits of a byte, because the CRC takes each byte bit 0 first into a left-shifting register */
static unsigned reverse8(unsigned value) {
  unsigned result = 0;
  for (int bit = 0; bit < 8; bit++) result |= ((value >> bit) & 1u) << (7 - bit);
  return result;
}

static void build_tables(void) {
  unsigned value = 1;
  if (tables_ready) return;

  /* Powers of alpha = 0x02 */
  for (int i = 0; i < 255; i++) {
    gf_exp[i] = (uint8_t)value;
    gf_exp[i + 255] = (uint8_t)value;
    gf_log[value] = i;
    value <<= 1;
    if (value & 0x100u) value ^= GF_POLY;
  }
  gf_log[0] = -1;

  /* CRC-64, eight message bits at a time */
  for (unsigned byte = 0; byte < 256; byte++) {
    uint64_t crc = (uint64_t)byte << 56;
    for (int step = 0; step < 8; step++) crc = (crc >> 63) ? (crc << 1) ^ CRC64_POLY : crc << 1;
    crc_table[byte] = crc;
  }
  tables_ready = 1;
}

static unsigned gf_mul(unsigned a, unsigned b) {
  if (!a || !b) return 0;
  return gf_exp[gf_log[a] + gf_log[b]];
}

static unsigned gf_div(unsigned a, unsigned b) {
  if (!a) return 0;
  return gf_exp[(gf_log[a] + 255 - gf_log[b]) % 255];
}

/* CRC-64 over bytes 0 to 239, flit bit 0 first */
uint64_t flit256_crc64(const flit256_t *flit) {
  uint64_t crc = CRC64_INIT;
  build_tables();
  for (unsigned b = 0; b < CRC64_BYTES; b++) {
    crc = (crc << 8) ^ crc_table[((crc >> 56) ^ reverse8(flit256_byte(flit, b))) & 0xffu];
  }
  return crc;
}

/* The same CRC one bit at a time, as the specification words it */
static uint64_t crc64_bitwise(const flit256_t *flit) {
  uint64_t crc = CRC64_INIT;
  for (unsigned bit = 0; bit < 8 * CRC64_BYTES; bit++) {
    unsigned message = (flit->w[bit / 32] >> (bit % 32)) & 1u;
    unsigned out = (unsigned)(crc >> 63);
    crc <<= 1;
    if (out != message) crc ^= CRC64_POLY;
  }
  return crc;
}

/* Check bytes: the two symbols that zero both syndromes of each codeword. With A the sum of the data symbols
   and B their sum weighted by alpha^(63-j), the check symbols p1 (j = 62) and p0 (j = 63) must satisfy
   p1 + p0 = A and alpha p1 + p0 = B, so p1 = (A + B) / (alpha + 1). */
void flit256_check_bytes(const flit256_t *flit, uint8_t *check) {
  build_tables();
  for (unsigned c = 0; c < FEC_CODEWORDS; c++) {
    unsigned sum = 0, weighted = 0, p1;
    for (unsigned j = 0; j < FEC_SYMBOLS - 2; j++) {
      unsigned symbol = flit256_byte(flit, 4 * j + c);
      sum ^= symbol;
      weighted ^= gf_mul(symbol, gf_exp[FEC_SYMBOLS - 1 - j]);
    }
    p1 = gf_div(sum ^ weighted, 0x03u);
    check[c] = (uint8_t)p1;
    check[c + FEC_CODEWORDS] = (uint8_t)(sum ^ p1);
  }
}

/* Finish a flit whose bytes 0 to 239 are set: CRC, with the retry mark if asked, then the check bytes */
void flit256_seal(flit256_t *flit, int retry) {
  uint64_t crc = flit256_crc64(flit) ^ (retry ? RETRY_CRC64_MARK : 0);
  uint8_t check[2 * FEC_CODEWORDS];
  flit->w[CRC64_BYTES / 4] = (uint32_t)crc;
  flit->w[CRC64_BYTES / 4 + 1] = (uint32_t)(crc >> 32);
  flit256_check_bytes(flit, check);
  for (unsigned i = 0; i < 2 * FEC_CODEWORDS; i++) flit256_set_byte(flit, CHECK_FIRST_BYTE + i, check[i]);
}

/* Syndromes of every codeword, correction of one byte in each, then the CRC of the result */
void flit256_decode(flit256_t *flit, fec_result_t *result) {
  int correctable = 1;
  int corrections = 0;
  uint64_t crc;
  uint64_t carried;
  build_tables();
  memset(result, 0, sizeof *result);
  result->log_byte = -1;

  for (unsigned c = 0; c < FEC_CODEWORDS; c++) {
    unsigned s0 = 0, s1 = 0;
    result->corrected_byte[c] = -1;
    for (unsigned j = 0; j < FEC_SYMBOLS; j++) {
      unsigned symbol = flit256_byte(flit, 4 * j + c);
      s0 ^= symbol;
      s1 = gf_mul(s1, 0x02u) ^ symbol;
    }
    if (!s0 && !s1) continue;
    result->codeword_errors |= 1u << c;
    if (!s0 || !s1) {
      correctable = 0;
      continue;
    }
    {
      unsigned k = (unsigned)((gf_log[s1] - gf_log[s0] + 255) % 255);
      unsigned index;
      if (k >= FEC_SYMBOLS) {
        correctable = 0;
        continue;
      }
      index = 4 * (FEC_SYMBOLS - 1 - k) + c;
      result->corrected_byte[c] = (int)index;
      if (result->log_byte < 0) result->log_byte = (int)index;
    }
  }

  /* Correct only when every codeword can be corrected */
  if (correctable) {
    for (unsigned c = 0; c < FEC_CODEWORDS; c++) {
      if (result->corrected_byte[c] < 0) continue;
      {
        unsigned index = (unsigned)result->corrected_byte[c];
        unsigned s0 = 0;
        for (unsigned j = 0; j < FEC_SYMBOLS; j++) s0 ^= flit256_byte(flit, 4 * j + c);
        flit256_set_byte(flit, index, flit256_byte(flit, index) ^ s0);
        corrections++;
      }
    }
  }

  crc = flit256_crc64(flit);
  carried = (uint64_t)flit->w[CRC64_BYTES / 4] | ((uint64_t)flit->w[CRC64_BYTES / 4 + 1] << 32);
  result->crc_plain = carried == crc;
  result->crc_retry = carried == (crc ^ RETRY_CRC64_MARK);
  if (!correctable || !(result->crc_plain || result->crc_retry)) {
    result->outcome = FEC_UNCORRECTABLE;
    result->log_byte = -1;
  } else {
    result->outcome = corrections ? FEC_CORRECTED : FEC_CLEAN;
  }
}

/* Retry.Idle, the filler of the lane transmitter */
void flit256_retry_idle(flit256_t *flit) {
  memset(flit, 0, sizeof *flit);
  flit->w[4 * TRAILER_UNIT] = 1u | (1u << 4);
  flit->w[4 * TRAILER_UNIT + 3] = 0xC35Au << 16;
  flit256_seal(flit, 1);
}

/* Self-check, with a generator of its own so that the test's random streams do not move */
static uint64_t check_state;

static uint64_t check_random(void) {
  check_state ^= check_state >> 12;
  check_state ^= check_state << 25;
  check_state ^= check_state >> 27;
  return check_state * 0x2545f4914f6cdd1dull;
}

static void random_flit(flit256_t *flit, int retry) {
  for (unsigned k = 0; k < FLIT256_WORDS; k++) flit->w[k] = (uint32_t)(check_random() >> 32);
  flit256_seal(flit, retry);
}

/* Flip flit bit i */
static void flip_bit(flit256_t *flit, unsigned bit) { flit->w[bit / 32] ^= 1u << (bit % 32); }

/* Flit bit carried by bit i of the t-th lane word of logical lane l within one flit */
static unsigned lane_bit(int x8, unsigned lane, unsigned word, unsigned bit) {
  if (!x8) return 512 * word + 32 * lane + bit;
  return 512 * (word / 2) + 256 * (word % 2) + 32 * lane + bit;
}

/* Check that the lane of every flit bit maps back to the bit */
static int check_bit_lanes(void) {
  for (int x8 = 0; x8 < 2; x8++) {
    for (unsigned bit = 0; bit < 8 * FLIT256_BYTES; bit++) {
      unsigned lane, word, within;
      flit256_bit_lane(bit, x8, &lane, &word, &within);
      if (lane_bit(x8, lane, word, within) != bit) {
        model_error("fec: flit bit %u at x%d maps to lane %u word %u bit %u", bit, x8 ? 8 : 16, lane, word, within);
        return 1;
      }
    }
  }
  return 0;
}

/* Decode a damaged copy and compare it with the sent flit; return 1 on a failure */
static int expect(const flit256_t *sent, const flit256_t *damaged, int want, const char *what) {
  flit256_t copy = *damaged;
  fec_result_t result;
  int same;
  flit256_decode(&copy, &result);
  same = memcmp(copy.w, sent->w, sizeof copy.w) == 0;
  if (want == FEC_UNCORRECTABLE) {
    if (result.outcome != FEC_UNCORRECTABLE && !same) {
      model_error("fec: %s passed as %s with wrong contents", what, result.outcome ? "corrected" : "clean");
      return 1;
    }
    return 0;
  }
  if (result.outcome != want || !same) {
    model_error("fec: %s gave outcome %d (expected %d), contents %s", what, result.outcome, want,
                same ? "right" : "wrong");
    return 1;
  }
  return 0;
}

int jy_fec_selftest(void) {
  int failures = 0;
  int64_t singles = 0, bursts = 0, doubles = 0, caught_by_fec = 0, caught_by_crc = 0;
  flit256_t sent, damaged, idle;
  fec_result_t result;
  build_tables();
  check_state = 0x9e3779b97f4a7c15ull;

  /* Check the field and the table-driven CRC */
  if (gf_mul(0x80, 0x02) != 0x1D || gf_log[1] != 0 || gf_exp[255] != 1) {
    model_error("fec: GF(2^8) tables are wrong");
    failures++;
  }
  for (int n = 0; n < 64; n++) {
    random_flit(&sent, n & 1);
    if (flit256_crc64(&sent) != crc64_bitwise(&sent)) {
      model_error("fec: table CRC-64 differs from the bitwise one");
      failures++;
      break;
    }
  }

  failures += check_bit_lanes();

  /* Clean flits, plain and marked */
  for (int n = 0; n < 64; n++) {
    int retry = n & 1;
    random_flit(&sent, retry);
    damaged = sent;
    flit256_decode(&damaged, &result);
    if (result.outcome != FEC_CLEAN || result.codeword_errors || result.crc_plain == retry
        || result.crc_retry != retry) {
      model_error("fec: clean flit %d decoded as outcome %d, codewords %x, plain %d, retry %d", n, result.outcome,
                  result.codeword_errors, result.crc_plain, result.crc_retry);
      failures++;
    }
  }
  flit256_retry_idle(&idle);
  damaged = idle;
  flit256_decode(&damaged, &result);
  if (result.outcome != FEC_CLEAN || !result.crc_retry) {
    model_error("fec: Retry.Idle does not decode as a clean Retry flit");
    failures++;
  }

  /* Every byte with every error value in one flit, and every byte with a random value in others */
  for (int n = 0; n < 9; n++) {
    random_flit(&sent, n == 3);
    for (unsigned b = 0; b < FLIT256_BYTES; b++) {
      for (unsigned e = 1; e < 256; e += n ? 255 : 1) {
        unsigned value = n ? 1 + (unsigned)(check_random() % 255) : e;
        char what[64];
        damaged = sent;
        flit256_set_byte(&damaged, b, flit256_byte(&sent, b) ^ value);
        snprintf(what, sizeof what, "byte %u error %02x", b, value);
        failures += expect(&sent, &damaged, FEC_CORRECTED, what);
        singles++;
        damaged = sent;
        flit256_set_byte(&damaged, b, flit256_byte(&sent, b) ^ value);
        flit256_decode(&damaged, &result);
        if (result.codeword_errors != 1u << (b % 4) || result.log_byte != (int)b) {
          model_error("fec: byte %u error logged as codewords %x byte %d", b, result.codeword_errors,
                      result.log_byte);
          failures++;
        }
      }
    }
  }

  /* One bad byte in each codeword at once */
  for (int n = 0; n < 2000; n++) {
    random_flit(&sent, 0);
    damaged = sent;
    for (unsigned c = 0; c < FEC_CODEWORDS; c++) {
      unsigned b = 4 * (unsigned)(check_random() % FEC_SYMBOLS) + c;
      flit256_set_byte(&damaged, b, flit256_byte(&damaged, b) ^ (1 + (unsigned)(check_random() % 255)));
    }
    failures += expect(&sent, &damaged, FEC_CORRECTED, "one byte in every codeword");
  }

  /* Bursts of 1 to 25 bits on one lane at every bit offset of the flit, at x16 and x8; bits past the flit
     belong to the next one and are left out */
  for (int x8 = 0; x8 < 2; x8++) {
    unsigned lanes = x8 ? 8 : 16;
    unsigned words = x8 ? 8 : 4;
    random_flit(&sent, 0);
    for (unsigned lane = 0; lane < lanes; lane++) {
      for (unsigned start = 0; start < 32 * words; start++) {
        for (unsigned length = 1; length <= 25; length++) {
          char what[80];
          damaged = sent;
          for (unsigned i = 0; i < length && start + i < 32 * words; i++) {
            int flip = i == 0 || i == length - 1 || (check_random() & 1);
            unsigned at = start + i;
            if (flip) flip_bit(&damaged, lane_bit(x8, lane, at / 32, at % 32));
          }
          snprintf(what, sizeof what, "x%d burst of %u bits at lane %u bit %u", x8 ? 8 : 16, length, lane, start);
          failures += expect(&sent, &damaged, FEC_CORRECTED, what);
          bursts++;
        }
      }
    }
  }

  /* Two bad bytes in one codeword, and 26-bit bursts that reach two bytes of one codeword, must never pass
     with wrong contents */
  for (int n = 0; n < 20000; n++) {
    unsigned c = (unsigned)(check_random() % FEC_CODEWORDS);
    unsigned first = (unsigned)(check_random() % FEC_SYMBOLS);
    unsigned second = (first + 1 + (unsigned)(check_random() % (FEC_SYMBOLS - 1))) % FEC_SYMBOLS;
    random_flit(&sent, 0);
    damaged = sent;
    flit256_set_byte(&damaged, 4 * first + c, flit256_byte(&damaged, 4 * first + c) ^ (1 + (unsigned)(check_random() % 255)));
    flit256_set_byte(&damaged, 4 * second + c,
                     flit256_byte(&damaged, 4 * second + c) ^ (1 + (unsigned)(check_random() % 255)));
    failures += expect(&sent, &damaged, FEC_UNCORRECTABLE, "two bad bytes in one codeword");
    {
      flit256_t copy = damaged;
      flit256_decode(&copy, &result);
      if ((result.codeword_errors & (1u << c)) && result.corrected_byte[c] < 0) caught_by_fec++;
      else caught_by_crc++;
    }
    doubles++;
  }
  for (unsigned lane = 0; lane < 16; lane++) {
    for (unsigned start = 0; start + 26 <= 128; start++) {
      if (start % 8 != 7) continue;
      random_flit(&sent, 0);
      damaged = sent;
      for (unsigned i = 0; i < 26; i++) flip_bit(&damaged, lane_bit(0, lane, (start + i) / 32, (start + i) % 32));
      failures += expect(&sent, &damaged, FEC_UNCORRECTABLE, "26-bit burst");
      doubles++;
    }
  }

  model_note("fec: self-check of %lld single-byte errors, %lld one-lane bursts and %lld patterns beyond the FEC "
             "(%lld found by the syndromes, %lld left to the CRC): %d failure(s)",
             (long long)singles, (long long)bursts, (long long)doubles, (long long)caught_by_fec,
             (long long)caught_by_crc, failures);
  return failures;
}

/* DPI access for the cross-check with the package reference: flits as 2048-bit vectors */
void jy_fec_seal(const svBitVecVal *flit, int retry, svBitVecVal *sealed) {
  flit256_t value;
  for (unsigned k = 0; k < FLIT256_WORDS; k++) value.w[k] = flit[k];
  flit256_seal(&value, retry);
  for (unsigned k = 0; k < FLIT256_WORDS; k++) sealed[k] = value.w[k];
}

int jy_fec_decode(const svBitVecVal *flit, svBitVecVal *corrected, int *codeword_errors, int *log_byte) {
  flit256_t value;
  fec_result_t result;
  for (unsigned k = 0; k < FLIT256_WORDS; k++) value.w[k] = flit[k];
  flit256_decode(&value, &result);
  for (unsigned k = 0; k < FLIT256_WORDS; k++) corrected[k] = value.w[k];
  *codeword_errors = (int)result.codeword_errors;
  *log_byte = result.log_byte;
  return result.outcome;
}
