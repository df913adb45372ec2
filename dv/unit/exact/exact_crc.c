/* Reference bucket hashes for the exact table testbench */

#include <dlfcn.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

#define KEY_BYTES 40
#define KEY_WORDS (KEY_BYTES / 4)
#define CRC32C_POLY 0x82F63B78u

typedef uLong (*zlib_crc32_fn)(uLong, const Bytef *, uInt);

/* Resolve crc32() from the shared zlib at run time, because the simulator
   links DPI code against no library of its own choosing. */
static zlib_crc32_fn zlib_crc32(void)
{
    static zlib_crc32_fn fn;
    if (!fn) {
        void *lib = dlopen("libz.so.1", RTLD_NOW);
        if (lib)
            fn = (zlib_crc32_fn)dlsym(lib, "crc32");
        if (!fn) {
            fprintf(stderr, "exact_crc: zlib crc32 not found\n");
            exit(1);
        }
    }
    return fn;
}

/* Lay the key out as hashed, key byte 39 first */
static void key_bytes(const uint32_t *key, unsigned char *bytes)
{
    for (int i = 0; i < KEY_BYTES; i++) {
        int byte = KEY_BYTES - 1 - i;
        bytes[i] = (unsigned char)(key[byte / 4] >> (8 * (byte % 4)));
    }
}

static uint32_t crc32c_bitwise(const unsigned char *bytes, int count)
{
    uint32_t crc = 0xFFFFFFFFu;
    for (int i = 0; i < count; i++) {
        crc ^= bytes[i];
        for (int bit = 0; bit < 8; bit++)
            crc = (crc >> 1) ^ ((crc & 1u) ? CRC32C_POLY : 0u);
    }
    return crc ^ 0xFFFFFFFFu;
}

unsigned int exact_ref_crc32(const uint32_t *key)
{
    unsigned char bytes[KEY_BYTES];
    key_bytes(key, bytes);
    return (unsigned int)zlib_crc32()(0L, bytes, KEY_BYTES);
}

unsigned int exact_ref_crc32c(const uint32_t *key)
{
    unsigned char bytes[KEY_BYTES];
    key_bytes(key, bytes);
    return crc32c_bitwise(bytes, KEY_BYTES);
}

static uint64_t mix64(uint64_t x)
{
    x += 0x9E3779B97F4A7C15ull;
    x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
    x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
    return x ^ (x >> 31);
}

/* Draw keys until one lands in the two buckets asked for. Each candidate is
   a hash of the seed and a counter, so that two seeds never walk the same
   sequence. The upper words are kept from the caller. */
int exact_find_key(uint32_t *key, unsigned int seed, int bucket0, int bucket1, int buckets,
                   int free_words)
{
    unsigned char bytes[KEY_BYTES];
    uint32_t mask = (uint32_t)buckets - 1u;
    zlib_crc32_fn crc32_fn = zlib_crc32();

    for (uint64_t tries = 0; tries < 200000000ull; tries++) {
        uint64_t base = mix64(((uint64_t)seed << 32) ^ tries);
        for (int w = 0; w < free_words; w++)
            key[w] = (uint32_t)mix64(base + (uint64_t)w);
        key_bytes(key, bytes);
        if ((crc32_fn(0L, bytes, KEY_BYTES) & mask) != (uint32_t)bucket0)
            continue;
        if ((crc32c_bitwise(bytes, KEY_BYTES) & mask) == (uint32_t)bucket1)
            return 1;
    }
    return 0;
}

#ifdef __cplusplus
}
#endif
