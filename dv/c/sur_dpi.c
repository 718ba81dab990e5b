/* DPI-C helpers for the testbenches */
#include <stdio.h>
#include <zlib.h>

#include "svdpi.h"

#define SUR_DPI_MAX_BYTES 64

/* Some simulators build this file as C++. */
#ifdef __cplusplus
extern "C" {
#endif

/* Byte 0 sits in bits 7:0 of the packed vector. */
static int unpack_bytes(const svBitVecVal *data, int len, unsigned char *bytes)
{
  int i;

  if (len < 0 || len > SUR_DPI_MAX_BYTES) {
    fprintf(stderr, "sur_dpi: length %d is outside 0 to %d bytes\n", len, SUR_DPI_MAX_BYTES);
    return -1;
  }
  for (i = 0; i < len; i++)
    bytes[i] = (unsigned char)(data[i / 4] >> (8 * (i % 4)));
  return 0;
}

/* import "DPI-C" function int unsigned sur_crc32_bytes(input bit [511:0] data, input int len); */
unsigned int sur_crc32_bytes(const svBitVecVal *data, int len)
{
  unsigned char bytes[SUR_DPI_MAX_BYTES];

  if (unpack_bytes(data, len, bytes) != 0)
    return 0;
  return (unsigned int)crc32(0L, bytes, (uInt)len);
}

/*
 * Continues zlib's crc32 from an earlier result, so a buffer longer than
 * 64 bytes can be checked in pieces.
 * import "DPI-C" function int unsigned sur_crc32_update(input int unsigned crc,
 *                                                       input bit [511:0] data, input int len);
 */
unsigned int sur_crc32_update(unsigned int crc, const svBitVecVal *data, int len)
{
  unsigned char bytes[SUR_DPI_MAX_BYTES];

  if (unpack_bytes(data, len, bytes) != 0)
    return 0;
  return (unsigned int)crc32((uLong)crc, bytes, (uInt)len);
}

/* import "DPI-C" function int unsigned sur_zlib_crc32(input byte unsigned data[], input int len); */
unsigned int sur_zlib_crc32(const svOpenArrayHandle data, int len)
{
  unsigned long crc = crc32(0L, Z_NULL, 0);
  unsigned char byte;
  int i;

  if (len < 0 || len > svSize(data, 1)) {
    fprintf(stderr, "sur_dpi: length %d is outside the %d-byte array\n", len, svSize(data, 1));
    return 0;
  }
  for (i = 0; i < len; i++) {
    byte = *(const unsigned char *)svGetArrElemPtr1(data, svLeft(data, 1) + i);
    crc = crc32(crc, &byte, 1);
  }
  return (unsigned int)crc;
}

#ifdef __cplusplus
}
#endif
