/* Takin-ECC model open-array imports */

#include "tkn_model.h"

int tkn_model_crc32(const svOpenArrayHandle data, int len)
{
    const unsigned char *bytes = (const unsigned char *)svGetArrayPtr(data);
    int size = svSize(data, 1);

    if (!bytes || len < 0 || len > size)
        return 0;
    return (int)tkn_model_crc32_buf(bytes, len);
}
