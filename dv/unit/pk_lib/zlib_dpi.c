/* =============================================================================
 * zlib_dpi.c : zlib crc32 for the testbenches
 * ========================================================================== */

#include <stdint.h>
#include <zlib.h>

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Extends a finished zlib CRC-32 (0 for a new message) by one byte */
uint32_t zlib_crc32_byte(uint32_t previous, uint8_t value) {
  const unsigned char data = value;
  return (uint32_t)crc32((uLong)previous, &data, 1);
}

#ifdef __cplusplus
}
#endif
