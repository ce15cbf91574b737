// zlib reference CRC for the cd_rtx testbenches

#include <stdint.h>
#include <zlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// Byte i of the message is bits 8i+7:8i of data. start is the CRC of the
// bytes before the message, zero for none.
unsigned int cd_zlib_crc32(const svBitVecVal *data, unsigned int len, unsigned int start) {
  unsigned char bytes[256];
  unsigned int i;

  if (len > sizeof(bytes)) {
    len = sizeof(bytes);
  }
  for (i = 0; i < len; i++) {
    bytes[i] = (unsigned char)(data[i / 4] >> (8 * (i % 4)));
  }
  return (unsigned int)crc32((uLong)start, bytes, len);
}

#ifdef __cplusplus
}
#endif
