#include <stdint.h>
#include <zlib.h>

#include "svdpi.h"

#define MAX_BYTES 256

/* Verilator builds this file with the C++ compiler, so keep the DPI symbol unmangled. */
#ifdef __cplusplus
extern "C" {
#endif

unsigned int zlib_crc32(unsigned int crc, const svBitVecVal *data, int length) {
  unsigned char bytes[MAX_BYTES];
  int index;

  if (length < 0 || length > MAX_BYTES) {
    return 0;
  }
  for (index = 0; index < length; index++) {
    bytes[index] = (unsigned char)(data[index / 4] >> (8 * (index % 4)));
  }
  return (unsigned int)crc32((uLong)crc, bytes, (uInt)length);
}

#ifdef __cplusplus
}
#endif
