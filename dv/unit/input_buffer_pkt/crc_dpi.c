#include <stdint.h>
#include <zlib.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C"
#endif
    /* zlib crc32 over the first `bytes` bytes of a packed vector, byte 0 in bits 7:0. */
    unsigned int
    tb_crc32(const svBitVecVal *data, int bytes) {
  unsigned char buffer[512];
  for (int index = 0; index < bytes && index < 512; index++) {
    buffer[index] = (unsigned char)((data[index / 4] >> (8 * (index % 4))) & 0xffu);
  }
  return (unsigned int)crc32(0UL, buffer, (uInt)bytes);
}
