#include <stdint.h>
#include <zlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// zlib crc32 over the 8 tag bytes and the 128 cell bytes, each vector low byte first.
int pkt_crc32(const svBitVecVal *tag, const svBitVecVal *cell) {
  unsigned char bytes[136];
  for (int i = 0; i < 8; i++) {
    bytes[i] = (unsigned char)(tag[i / 4] >> (8 * (i % 4)));
  }
  for (int i = 0; i < 128; i++) {
    bytes[8 + i] = (unsigned char)(cell[i / 4] >> (8 * (i % 4)));
  }
  return (int)crc32(crc32(0L, Z_NULL, 0), bytes, sizeof bytes);
}

#ifdef __cplusplus
}
#endif
