#include <stdint.h>
#include <zlib.h>

#include "svdpi.h"

#define TAG_BYTES 8
#define CELL_BYTES 128

/* Verilator builds this file with the C++ compiler, so keep the DPI symbol unmangled. */
#ifdef __cplusplus
extern "C" {
#endif

/* zlib crc32 over the tag bytes and then the cell bytes, each low byte first. */
unsigned int tb_cell_crc(const svBitVecVal *tag, const svBitVecVal *cell) {
  unsigned char bytes[TAG_BYTES + CELL_BYTES];
  int index;

  for (index = 0; index < TAG_BYTES; index++) {
    bytes[index] = (unsigned char)(tag[index / 4] >> (8 * (index % 4)));
  }
  for (index = 0; index < CELL_BYTES; index++) {
    bytes[TAG_BYTES + index] = (unsigned char)(cell[index / 4] >> (8 * (index % 4)));
  }
  return (unsigned int)crc32(0L, bytes, TAG_BYTES + CELL_BYTES);
}

#ifdef __cplusplus
}
#endif
