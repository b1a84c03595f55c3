// =============================================================================
// tb_crc.c : zlib CRC-32 of a cell for the link testbench
// =============================================================================

#include <stdint.h>
#include <zlib.h>
#include "svdpi.h"

// Bytes are taken from bit 0 upward, byte k at bits [8k+7:8k]
#ifdef __cplusplus
extern "C"
#endif
unsigned int tb_crc32(const svBitVecVal* data, unsigned int len)
{
    unsigned char bytes[256];
    for (unsigned int k = 0; k < len && k < sizeof(bytes); k++) {
        bytes[k] = (unsigned char)(data[k / 4] >> (8 * (k % 4)));
    }
    return (unsigned int)crc32(0L, bytes, len);
}
