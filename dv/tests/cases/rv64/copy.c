// Copy and set with misaligned ends, checked byte by byte
#include "rt.h"

#define AREA 256
#define GUARD 16

static uint8_t source[AREA + 2 * GUARD] __attribute__((aligned(8)));
static uint8_t target[AREA + 2 * GUARD] __attribute__((aligned(8)));
static uint8_t shadow[AREA + 2 * GUARD] __attribute__((aligned(8)));
volatile int64_t checksum;

// Aligns the target with byte, half and word steps; the source stays as it
// falls, so the body reads misaligned doublewords
static void copy(uint8_t *dst, const uint8_t *src, size_t n) {
  if (n >= 1 && ((uintptr_t)dst & 1)) {
    *dst++ = *src++;
    n--;
  }
  if (n >= 2 && ((uintptr_t)dst & 2)) {
    *(uint16_t *)dst = *(const uint16_t *)rt_hide((void *)src);
    dst += 2;
    src += 2;
    n -= 2;
  }
  if (n >= 4 && ((uintptr_t)dst & 4)) {
    *(uint32_t *)dst = *(const uint32_t *)rt_hide((void *)src);
    dst += 4;
    src += 4;
    n -= 4;
  }
  for (; n >= 8; n -= 8) {
    *(uint64_t *)dst = *(const uint64_t *)rt_hide((void *)src);
    dst += 8;
    src += 8;
  }
  if (n >= 4) {
    *(uint32_t *)dst = *(const uint32_t *)rt_hide((void *)src);
    dst += 4;
    src += 4;
    n -= 4;
  }
  if (n >= 2) {
    *(uint16_t *)dst = *(const uint16_t *)rt_hide((void *)src);
    dst += 2;
    src += 2;
    n -= 2;
  }
  if (n) *dst = *src;
}

// Misaligned stores throughout: the target is not aligned first
static void set(uint8_t *dst, uint8_t value, size_t n) {
  uint64_t pattern = value * 0x0101010101010101ull;
  for (; n >= 8; n -= 8, dst += 8) *(uint64_t *)rt_hide(dst) = pattern;
  if (n >= 4) {
    *(uint32_t *)rt_hide(dst) = (uint32_t)pattern;
    dst += 4;
    n -= 4;
  }
  if (n >= 2) {
    *(uint16_t *)rt_hide(dst) = (uint16_t)pattern;
    dst += 2;
    n -= 2;
  }
  if (n) *dst = value;
}

// Signed sums at every size over a window, through misaligned pointers
static int64_t sums(const uint8_t *p, size_t n) {
  int64_t sum = 0;
  for (size_t i = 0; i + 8 <= n; i += 5) {
    const uint8_t *q = rt_hide((void *)(p + i));
    sum += *(const int8_t *)q;
    sum += *(const int16_t *)q;
    sum += *(const int32_t *)q;
    sum ^= *(const int64_t *)q;
    sum += *(const uint32_t *)q;
  }
  return sum;
}

int main(void) {
  int errors = 0;
  int64_t total = 0;

  for (int i = 0; i < AREA + 2 * GUARD; i++) source[i] = (uint8_t)rt_random();

  for (int round = 0; round < 24; round++) {
    size_t dst_off = GUARD + rt_below(8);
    size_t src_off = GUARD + rt_below(8);
    size_t n = 1 + rt_below(72);
    uint8_t fill = (uint8_t)rt_random();

    // Fill the target and the shadow, then copy over the middle
    set(target + GUARD - 3, fill, n + 6 + 8);
    for (size_t i = 0; i < n + 14; i++) shadow[GUARD - 3 + i] = fill;
    copy(target + dst_off, source + src_off, n);
    for (size_t i = 0; i < n; i++) shadow[dst_off + i] = source[src_off + i];

    for (size_t i = GUARD - 3; i < GUARD + n + 11; i++) errors += target[i] != shadow[i];
    total += sums(target + GUARD - 3, n + 14) - sums(shadow + GUARD - 3, n + 14);
  }

  checksum = total;
  return errors != 0 || total != 0;
}
