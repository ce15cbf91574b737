// zlib CRC-32 for the lane monitor

#include <stdint.h>
#include <zlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// Bytes are taken from a 2048-bit flit vector, byte k at bits 8k+7:8k, and the
// CRC continues from start (zero for none)
uint32_t tb_crc32(const svBitVecVal* flit, int offset, int length, uint32_t start) {
  unsigned char bytes[256];
  for (int i = 0; i < length && i < 256; i++) {
    int k = offset + i;
    bytes[i] = (unsigned char)((flit[k / 4] >> (8 * (k % 4))) & 0xffu);
  }
  return (uint32_t)crc32((uLong)start, bytes, (uInt)length);
}

#ifdef __cplusplus
}
#endif
