#include <stdint.h>
#include <string.h>
#include <lz4.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define GRANULE_BYTES 1024
#define BLOCK_CAP 1100

static void unpack_bytes(const svBitVecVal *vec, uint8_t *dst, int count)
{
    for (int i = 0; i < count; i++) {
        dst[i] = (uint8_t)(vec[i / 4] >> (8 * (i % 4)));
    }
}

static void pack_bytes(const uint8_t *src, svBitVecVal *vec, int count)
{
    memset(vec, 0, (size_t)((count + 3) / 4) * sizeof(svBitVecVal));
    for (int i = 0; i < count; i++) {
        vec[i / 4] |= (svBitVecVal)src[i] << (8 * (i % 4));
    }
}

/* compresses one granule with the library's default block compression; returns the block length */
int jg_lz4_compress(const svBitVecVal *src, svBitVecVal *dst)
{
    uint8_t in[GRANULE_BYTES];
    uint8_t out[BLOCK_CAP];
    unpack_bytes(src, in, GRANULE_BYTES);
    memset(out, 0, sizeof(out));
    int len = LZ4_compress_default((const char *)in, (char *)out, GRANULE_BYTES, BLOCK_CAP);
    pack_bytes(out, dst, GRANULE_BYTES);
    return len;
}

/* decodes a block of src_len bytes; returns the decoded length, or a negative value for a malformed block */
int jg_lz4_decompress(const svBitVecVal *src, int src_len, svBitVecVal *dst)
{
    uint8_t in[GRANULE_BYTES];
    uint8_t out[GRANULE_BYTES];
    if (src_len < 0 || src_len > GRANULE_BYTES) {
        return -1;
    }
    unpack_bytes(src, in, GRANULE_BYTES);
    memset(out, 0, sizeof(out));
    int len = LZ4_decompress_safe((const char *)in, (char *)out, src_len, GRANULE_BYTES);
    pack_bytes(out, dst, GRANULE_BYTES);
    return len;
}

#ifdef __cplusplus
}
#endif
