/* zlib CRC-32 for the output unit test */

#include <stdint.h>
#include <zlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Continue zlib's crc32() over the first nbytes bytes of a 128-bit column, byte 0 in bits 7:0 */
uint32_t tb_out_crc32(uint32_t crc, const svBitVecVal *data, int nbytes)
{
    unsigned char buffer[16];
    int index;

    if (nbytes < 0 || nbytes > 16)
        return 0;
    for (index = 0; index < nbytes; index++)
        buffer[index] = (unsigned char)(data[index / 4] >> (8 * (index % 4)));
    return (uint32_t)crc32((uLong)crc, buffer, (uInt)nbytes);
}

#ifdef __cplusplus
}
#endif
