/* Jerycho-C2C crypto reference: AES-256 and GHASH beside the system's crypto library */

#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include <openssl/evp.h>
#include "svdpi.h"

#define BLOCK_BYTES 16
#define KEY_BYTES 32
#define ROUND_KEYS 15
#define MAX_BYTES 512

#ifdef __cplusplus
extern "C" {
#endif
void jy_crypto_aes(const svBitVecVal *key, const svBitVecVal *in, svBitVecVal *out);
void jy_crypto_round_keys(const svBitVecVal *key, svBitVecVal *round_keys);
void jy_crypto_gf128_mul(const svBitVecVal *x, const svBitVecVal *y, svBitVecVal *product);
void jy_crypto_ghash_clear(void);
void jy_crypto_ghash_block(const svBitVecVal *h, const svBitVecVal *block);
void jy_crypto_ghash_value(svBitVecVal *hash);
int jy_crypto_gcm(const svBitVecVal *key, const svBitVecVal *iv, int iv_bytes, const svBitVecVal *aad,
                  int aad_bytes, const svBitVecVal *plain, int plain_bytes, svBitVecVal *cipher,
                  svBitVecVal *tag);
int jy_crypto_self_check(int seed, int cases);
#ifdef __cplusplus
}
#endif

/* Move a vector of n bytes between SystemVerilog, first byte in the top bits, and a byte string */
static void from_sv(const svBitVecVal *vector, int bytes, uint8_t *out) {
  for (int i = 0; i < bytes; i++) {
    int low = 8 * (bytes - 1 - i);
    out[i] = (uint8_t)(vector[low / 32] >> (low % 32));
  }
}

static void to_sv(const uint8_t *in, int bytes, svBitVecVal *vector) {
  for (int w = 0; w < (bytes + 3) / 4; w++) vector[w] = 0;
  for (int i = 0; i < bytes; i++) {
    int low = 8 * (bytes - 1 - i);
    vector[low / 32] |= (svBitVecVal)in[i] << (low % 32);
  }
}

/* Encrypt one block with AES-256-ECB of the library */
static int aes_block(const uint8_t *key, const uint8_t *in, uint8_t *out) {
  EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();
  int length = 0;
  int ok = context != NULL && EVP_EncryptInit_ex(context, EVP_aes_256_ecb(), NULL, key, NULL) == 1 &&
           EVP_CIPHER_CTX_set_padding(context, 0) == 1 &&
           EVP_EncryptUpdate(context, out, &length, in, BLOCK_BYTES) == 1 && length == BLOCK_BYTES;
  EVP_CIPHER_CTX_free(context);
  if (!ok) fprintf(stderr, "ERROR: jy_crypto: AES-256-ECB failed in the crypto library\n");
  return ok;
}

/* S-box from the inverse in GF(2^8) and the affine map, FIPS-197 section 5.1.1 */
static uint8_t gf8_mul(uint8_t a, uint8_t b) {
  uint8_t product = 0;
  while (b) {
    if (b & 1) product ^= a;
    a = (uint8_t)((a << 1) ^ ((a & 0x80) ? 0x1b : 0));
    b >>= 1;
  }
  return product;
}

static uint8_t sbox(uint8_t value) {
  uint8_t inverse = 0;
  for (int candidate = 1; candidate < 256 && value != 0; candidate++) {
    if (gf8_mul(value, (uint8_t)candidate) == 1) {
      inverse = (uint8_t)candidate;
      break;
    }
  }
  uint8_t result = 0x63;
  for (int shift = 0; shift < 5; shift++) {
    result ^= (uint8_t)((inverse << shift) | (inverse >> ((8 - shift) & 7)));
  }
  return result;
}

/* Key expansion of AES-256, FIPS-197 section 5.2 */
static void expand_key(const uint8_t *key, uint8_t words[4 * ROUND_KEYS][4]) {
  uint8_t rcon = 1;
  for (int i = 0; i < 8; i++) memcpy(words[i], key + 4 * i, 4);
  for (int i = 8; i < 4 * ROUND_KEYS; i++) {
    uint8_t temp[4];
    memcpy(temp, words[i - 1], 4);
    if (i % 8 == 0) {
      uint8_t first = temp[0];
      temp[0] = (uint8_t)(sbox(temp[1]) ^ rcon);
      temp[1] = sbox(temp[2]);
      temp[2] = sbox(temp[3]);
      temp[3] = sbox(first);
      rcon = gf8_mul(rcon, 2);
    } else if (i % 8 == 4) {
      for (int j = 0; j < 4; j++) temp[j] = sbox(temp[j]);
    }
    for (int j = 0; j < 4; j++) words[i][j] = words[i - 8][j] ^ temp[j];
  }
}

/* Multiply in GF(2^128), SP 800-38D section 6.3, Algorithm 1 */
static void gf128_mul(const uint8_t *x, const uint8_t *y, uint8_t *product) {
  uint8_t z[BLOCK_BYTES] = {0};
  uint8_t v[BLOCK_BYTES];
  memcpy(v, y, BLOCK_BYTES);
  for (int i = 0; i < 128; i++) {
    if ((x[i / 8] >> (7 - i % 8)) & 1) {
      for (int j = 0; j < BLOCK_BYTES; j++) z[j] ^= v[j];
    }
    int lsb = v[BLOCK_BYTES - 1] & 1;
    for (int j = BLOCK_BYTES - 1; j > 0; j--) v[j] = (uint8_t)((v[j] >> 1) | (v[j - 1] << 7));
    v[0] >>= 1;
    if (lsb) v[0] ^= 0xe1;
  }
  memcpy(product, z, BLOCK_BYTES);
}

/* GHASH of whole blocks, SP 800-38D section 6.4 */
static void ghash_step(uint8_t *hash, const uint8_t *h, const uint8_t *block) {
  uint8_t sum[BLOCK_BYTES];
  for (int j = 0; j < BLOCK_BYTES; j++) sum[j] = hash[j] ^ block[j];
  gf128_mul(sum, h, hash);
}

/* GHASH over A and C, each padded to whole blocks, and their length block */
static void ghash_gcm(const uint8_t *h, const uint8_t *aad, int aad_bytes, const uint8_t *text, int text_bytes,
                      uint8_t *hash) {
  uint8_t block[BLOCK_BYTES];
  memset(hash, 0, BLOCK_BYTES);
  for (int part = 0; part < 2; part++) {
    const uint8_t *data = part ? text : aad;
    int bytes = part ? text_bytes : aad_bytes;
    for (int offset = 0; offset < bytes; offset += BLOCK_BYTES) {
      int take = bytes - offset < BLOCK_BYTES ? bytes - offset : BLOCK_BYTES;
      memset(block, 0, BLOCK_BYTES);
      memcpy(block, data + offset, (size_t)take);
      ghash_step(hash, h, block);
    }
  }
  uint64_t bits[2] = {(uint64_t)aad_bytes * 8, (uint64_t)text_bytes * 8};
  for (int j = 0; j < BLOCK_BYTES; j++) block[j] = (uint8_t)(bits[j / 8] >> (56 - 8 * (j % 8)));
  ghash_step(hash, h, block);
}

/* AES-256-GCM of the library */
static int gcm_library(const uint8_t *key, const uint8_t *iv, int iv_bytes, const uint8_t *aad, int aad_bytes,
                       const uint8_t *plain, int plain_bytes, uint8_t *cipher, uint8_t *tag) {
  EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();
  int length = 0;
  int ok = context != NULL && EVP_EncryptInit_ex(context, EVP_aes_256_gcm(), NULL, NULL, NULL) == 1 &&
           EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_SET_IVLEN, iv_bytes, NULL) == 1 &&
           EVP_EncryptInit_ex(context, NULL, NULL, key, iv) == 1;
  if (ok && aad_bytes > 0) ok = EVP_EncryptUpdate(context, NULL, &length, aad, aad_bytes) == 1;
  if (ok && plain_bytes > 0) ok = EVP_EncryptUpdate(context, cipher, &length, plain, plain_bytes) == 1;
  if (ok) ok = EVP_EncryptFinal_ex(context, cipher + plain_bytes, &length) == 1;
  if (ok) ok = EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_GET_TAG, BLOCK_BYTES, tag) == 1;
  EVP_CIPHER_CTX_free(context);
  if (!ok) fprintf(stderr, "ERROR: jy_crypto: AES-256-GCM failed in the crypto library\n");
  return ok;
}

/* DPI entry points */

void jy_crypto_aes(const svBitVecVal *key, const svBitVecVal *in, svBitVecVal *out) {
  uint8_t key_bytes[KEY_BYTES];
  uint8_t in_bytes[BLOCK_BYTES];
  uint8_t out_bytes[BLOCK_BYTES] = {0};
  from_sv(key, KEY_BYTES, key_bytes);
  from_sv(in, BLOCK_BYTES, in_bytes);
  aes_block(key_bytes, in_bytes, out_bytes);
  to_sv(out_bytes, BLOCK_BYTES, out);
}

/* Round key i in bits 128i+127:128i */
void jy_crypto_round_keys(const svBitVecVal *key, svBitVecVal *round_keys) {
  uint8_t key_bytes[KEY_BYTES];
  uint8_t words[4 * ROUND_KEYS][4];
  from_sv(key, KEY_BYTES, key_bytes);
  expand_key(key_bytes, words);
  for (int round = 0; round < ROUND_KEYS; round++) {
    to_sv(words[4 * round], BLOCK_BYTES, round_keys + 4 * round);
  }
}

void jy_crypto_gf128_mul(const svBitVecVal *x, const svBitVecVal *y, svBitVecVal *product) {
  uint8_t a[BLOCK_BYTES];
  uint8_t b[BLOCK_BYTES];
  uint8_t c[BLOCK_BYTES];
  from_sv(x, BLOCK_BYTES, a);
  from_sv(y, BLOCK_BYTES, b);
  gf128_mul(a, b, c);
  to_sv(c, BLOCK_BYTES, product);
}

/* Running hash of a block stream */
static uint8_t stream_hash[BLOCK_BYTES];

void jy_crypto_ghash_clear(void) { memset(stream_hash, 0, BLOCK_BYTES); }

void jy_crypto_ghash_block(const svBitVecVal *h, const svBitVecVal *block) {
  uint8_t h_bytes[BLOCK_BYTES];
  uint8_t block_bytes[BLOCK_BYTES];
  from_sv(h, BLOCK_BYTES, h_bytes);
  from_sv(block, BLOCK_BYTES, block_bytes);
  ghash_step(stream_hash, h_bytes, block_bytes);
}

void jy_crypto_ghash_value(svBitVecVal *hash) { to_sv(stream_hash, BLOCK_BYTES, hash); }

/* Vectors of up to MAX_BYTES bytes, left-aligned in the SystemVerilog argument */
int jy_crypto_gcm(const svBitVecVal *key, const svBitVecVal *iv, int iv_bytes, const svBitVecVal *aad,
                  int aad_bytes, const svBitVecVal *plain, int plain_bytes, svBitVecVal *cipher,
                  svBitVecVal *tag) {
  static uint8_t buffers[4][MAX_BYTES];
  uint8_t key_bytes[KEY_BYTES];
  uint8_t tag_bytes[BLOCK_BYTES];
  if (iv_bytes < 1 || iv_bytes > MAX_BYTES || aad_bytes < 0 || aad_bytes > MAX_BYTES || plain_bytes < 0 ||
      plain_bytes > MAX_BYTES - BLOCK_BYTES) {
    fprintf(stderr, "ERROR: jy_crypto: GCM lengths out of range\n");
    return 0;
  }
  from_sv(key, KEY_BYTES, key_bytes);
  from_sv(iv, MAX_BYTES, buffers[0]);
  from_sv(aad, MAX_BYTES, buffers[1]);
  from_sv(plain, MAX_BYTES, buffers[2]);
  memset(buffers[3], 0, MAX_BYTES);
  int ok = gcm_library(key_bytes, buffers[0], iv_bytes, buffers[1], aad_bytes, buffers[2], plain_bytes, buffers[3],
                       tag_bytes);
  to_sv(buffers[3], MAX_BYTES, cipher);
  to_sv(tag_bytes, BLOCK_BYTES, tag);
  return ok;
}

/* Check the plain GHASH against the library's GCM tag on random inputs */
int jy_crypto_self_check(int seed, int cases) {
  uint32_t state = (uint32_t)seed * 2654435761u + 1u;
  int errors = 0;
  for (int index = 0; index < cases; index++) {
    uint8_t key[KEY_BYTES];
    uint8_t iv[BLOCK_BYTES] = {0};
    static uint8_t aad[MAX_BYTES];
    static uint8_t plain[MAX_BYTES];
    static uint8_t cipher[MAX_BYTES];
    uint8_t tag[BLOCK_BYTES];
    uint8_t h[BLOCK_BYTES];
    uint8_t zero[BLOCK_BYTES] = {0};
    uint8_t counter[BLOCK_BYTES] = {0};
    uint8_t mask[BLOCK_BYTES];
    uint8_t hash[BLOCK_BYTES];

    /* Draw the inputs */
#define NEXT() (state = state * 1664525u + 1013904223u, (uint8_t)(state >> 24))
    for (int j = 0; j < KEY_BYTES; j++) key[j] = NEXT();
    for (int j = 0; j < 12; j++) iv[j] = NEXT();
    int aad_bytes = NEXT() % 80;
    int plain_bytes = NEXT() % 200;
    for (int j = 0; j < aad_bytes; j++) aad[j] = NEXT();
    for (int j = 0; j < plain_bytes; j++) plain[j] = NEXT();
#undef NEXT

    /* Tag from the plain GHASH and the block function */
    if (!gcm_library(key, iv, 12, aad, aad_bytes, plain, plain_bytes, cipher, tag)) return -1;
    aes_block(key, zero, h);
    memcpy(counter, iv, 12);
    counter[15] = 1;
    aes_block(key, counter, mask);
    ghash_gcm(h, aad, aad_bytes, cipher, plain_bytes, hash);
    for (int j = 0; j < BLOCK_BYTES; j++) hash[j] ^= mask[j];
    if (memcmp(hash, tag, BLOCK_BYTES) != 0) {
      fprintf(stderr, "ERROR: jy_crypto: case %d, plain GHASH tag differs from the library's\n", index);
      errors++;
    }
  }
  return errors;
}
