#include <stdint.h>

#include "pls_model.h"
#include "svdpi.h"

/* The core takes packed vectors as arrays of 32-bit words. */
typedef char pls_bitvec_is_32_bits[sizeof(svBitVecVal) == sizeof(uint32_t) ? 1 : -1];

int pls_dpi_crc32c(const svOpenArrayHandle data, int length)
{
    uint8_t buffer[4096];
    uint32_t crc = 0xFFFFFFFFu;
    int done = 0;
    int low = svLow(data, 1);
    while (done < length) {
        int chunk = length - done < (int)sizeof buffer ? length - done : (int)sizeof buffer;
        int i;
        for (i = 0; i < chunk; i++)
            buffer[i] = *(const uint8_t *)svGetArrElemPtr1(data, low + done + i);
        crc = pls_crc32c_update(crc, buffer, chunk);
        done += chunk;
    }
    return (int)(crc ^ 0xFFFFFFFFu);
}
