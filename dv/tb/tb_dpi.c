// =============================================================================
// tb_dpi.c : testbench random streams, payloads, hashes and CRC
// =============================================================================

#include <stdint.h>
#include <string.h>
#include <zlib.h>

#include "svdpi.h"

// Verilator compiles these as C++
#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Seeded random streams
// -----------------------------------------------------------------------------

#define TB_STREAMS 64

static uint64_t rng_state[TB_STREAMS][4];

static uint64_t splitmix64(uint64_t *x) {
  uint64_t z = (*x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

// Each stream is seeded from the run seed and its own number, so adding draws
// to one agent leaves the others unchanged.
void tb_rand_seed(int seed) {
  for (int s = 0; s < TB_STREAMS; s++) {
    uint64_t x = ((uint64_t)(uint32_t)seed << 20) ^ (uint64_t)s;
    for (int i = 0; i < 4; i++) rng_state[s][i] = splitmix64(&x);
  }
}

int tb_rand_u32(int stream) {
  uint64_t *st = rng_state[stream & (TB_STREAMS - 1)];
  uint64_t result = rotl(st[1] * 5, 7) * 9;
  uint64_t t = st[1] << 17;
  st[2] ^= st[0];
  st[3] ^= st[1];
  st[1] ^= st[2];
  st[0] ^= st[3];
  st[2] ^= t;
  st[3] = rotl(st[3], 45);
  return (int)(uint32_t)(result >> 32);
}

// -----------------------------------------------------------------------------
// Packet payloads
// -----------------------------------------------------------------------------

// Bytes 0 to 3 carry the packet id when the packet has room for it, so the
// scoreboard can name a misrouted packet. The rest is a function of the id.
static uint64_t payload_word(uint32_t uid, uint32_t word) {
  uint64_t x = ((uint64_t)uid << 32) ^ ((uint64_t)word * 0xD1B54A32D192ED03ull);
  return splitmix64(&x);
}

static uint8_t payload_byte(uint32_t uid, uint32_t len, uint32_t index) {
  if (len >= 4 && index < 4) return (uint8_t)(uid >> (8 * index));
  return (uint8_t)(payload_word(uid, index >> 3) >> (8 * (index & 7)));
}

static void put_byte(svBitVecVal *vec, int k, uint8_t b) {
  vec[k >> 2] &= ~(0xFFu << (8 * (k & 3)));
  vec[k >> 2] |= (uint32_t)b << (8 * (k & 3));
}

static uint8_t get_byte(const svBitVecVal *vec, int k) {
  return (uint8_t)(vec[k >> 2] >> (8 * (k & 3)));
}

// One 128-byte beat of packet uid, bytes past the end are zero
void tb_pkt_beat(int uid, int len, int beat, svBitVecVal *data) {
  for (int i = 0; i < 32; i++) data[i] = 0;
  for (int k = 0; k < 128; k++) {
    uint32_t index = (uint32_t)beat * 128u + (uint32_t)k;
    if (index >= (uint32_t)len) break;
    put_byte(data, k, payload_byte((uint32_t)uid, (uint32_t)len, index));
  }
}

// -----------------------------------------------------------------------------
// FNV-1a hashes of packet bytes
// -----------------------------------------------------------------------------

#define FNV_BASIS 0xCBF29CE484222325ull
#define FNV_PRIME 0x00000100000001B3ull
#define TB_HASH_SLOTS 64

static uint64_t hash_slot[TB_HASH_SLOTS];

long long tb_pkt_hash(int uid, int len) {
  uint64_t h = FNV_BASIS;
  for (uint32_t i = 0; i < (uint32_t)len; i++) {
    h ^= payload_byte((uint32_t)uid, (uint32_t)len, i);
    h *= FNV_PRIME;
  }
  return (long long)h;
}

void tb_hash_reset(int slot) { hash_slot[slot & (TB_HASH_SLOTS - 1)] = FNV_BASIS; }

void tb_hash_beat(int slot, const svBitVecVal *data, int nbytes) {
  uint64_t h = hash_slot[slot & (TB_HASH_SLOTS - 1)];
  for (int k = 0; k < nbytes; k++) {
    h ^= get_byte(data, k);
    h *= FNV_PRIME;
  }
  hash_slot[slot & (TB_HASH_SLOTS - 1)] = h;
}

long long tb_hash_get(int slot) { return (long long)hash_slot[slot & (TB_HASH_SLOTS - 1)]; }

// -----------------------------------------------------------------------------
// Link frame CRC (zlib crc32, IEEE 802.3 reflected)
// -----------------------------------------------------------------------------

int tb_crc32(const svBitVecVal *frame, int nbytes) {
  uint8_t bytes[256];
  if (nbytes < 0) nbytes = 0;
  if (nbytes > 256) nbytes = 256;
  for (int k = 0; k < nbytes; k++) bytes[k] = get_byte(frame, k);
  return (int)(uint32_t)crc32(0L, bytes, (uInt)nbytes);
}

#ifdef __cplusplus
}
#endif
