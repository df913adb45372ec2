/* Toeplitz reference for the RSS testbench */

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define KEY_BYTES 40
#define HASH_BITS 32

/* Byte n of a packed vector, held at bits 8n+7 to 8n */
static unsigned vector_byte(const uint32_t *vector, int n)
{
    return (vector[n / 4] >> (8 * (n % 4))) & 0xFFu;
}

/* Key bit k, counted from the most significant bit of key byte 0 */
static uint32_t key_bit(const uint32_t *key, int k)
{
    if (k >= 8 * KEY_BYTES)
        return 0;
    return (vector_byte(key, k / 8) >> (7 - k % 8)) & 1u;
}

/* Hash the first length bytes of the tuple, most significant bit first */
unsigned int rss_ref_toeplitz(const uint32_t *key, const uint32_t *tuple, int length)
{
    uint32_t window = 0;
    uint32_t hash = 0;

    for (int k = 0; k < HASH_BITS; k++)
        window = (window << 1) | key_bit(key, k);

    for (int i = 0; i < 8 * length; i++) {
        if ((vector_byte(tuple, i / 8) >> (7 - i % 8)) & 1u)
            hash ^= window;
        window = (window << 1) | key_bit(key, i + HASH_BITS);
    }
    return hash;
}

#ifdef __cplusplus
}
#endif
