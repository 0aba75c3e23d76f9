#include <stdint.h>
#include <zlib.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* zlib crc32 over the first 252 bytes of a flit; byte i is bits [8i+7:8i] */
uint32_t acg_zlib_crc32(const svBitVecVal *data)
{
    unsigned char bytes[252];
    for (int i = 0; i < 252; i++)
        bytes[i] = (unsigned char)(data[i / 4] >> (8 * (i % 4)));
    return (uint32_t)crc32(0L, bytes, 252);
}

#ifdef __cplusplus
}
#endif
