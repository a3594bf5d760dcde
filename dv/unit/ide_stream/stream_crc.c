/* Flit CRC of the reference model for the keystream unit testbench */

#include "svdpi.h"
#include "../../model/jy_flit.h"

#ifdef __cplusplus
extern "C" {
#endif
int tb_flit_crc(const svBitVecVal *payload);
#ifdef __cplusplus
}
#endif

/* CRC of a 512-bit payload, word k holding bits 32k+31:32k */
int tb_flit_crc(const svBitVecVal *payload) {
  uint32_t flit[FLIT_WORDS] = {0};
  for (int word = 0; word < 16; word++) flit[word] = payload[word];
  return (int)flit_crc(flit);
}
