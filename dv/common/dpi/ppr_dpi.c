/* ============================================================================
 * ppr_dpi.c : zlib CRC32 for the testbench
 * ========================================================================== */
#include <stdint.h>
#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

/* running CRC over bytes; start with crc = 0 */
unsigned int ppr_crc32_byte(unsigned int crc, unsigned char byte)
{
    return (unsigned int)crc32((uLong)crc, &byte, 1);
}

/* CRC of the low n bytes of a 32-bit column, byte 0 first */
unsigned int ppr_crc32_col(unsigned int crc, unsigned int col, int n)
{
    unsigned char bytes[4];
    int i;
    for (i = 0; i < 4; i++)
        bytes[i] = (unsigned char)(col >> (8 * i));
    return (unsigned int)crc32((uLong)crc, bytes, (uInt)n);
}

#ifdef __cplusplus
}
#endif
