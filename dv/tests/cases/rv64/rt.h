// Support for the replay programs, which run without a C library
#ifndef RT_H
#define RT_H

#include <stddef.h>
#include <stdint.h>

static uint64_t rt_state = 0x9e3779b97f4a7c15ull;

static inline uint64_t rt_random(void) {
  rt_state ^= rt_state << 13;
  rt_state ^= rt_state >> 7;
  rt_state ^= rt_state << 17;
  return rt_state;
}

static inline uint32_t rt_below(uint32_t n) { return (uint32_t)(rt_random() % n); }

// Hides a pointer's provenance, so the compiler keeps a cast access at its
// size even where the address is misaligned
static inline void *rt_hide(void *p) {
  __asm__("" : "+r"(p));
  return p;
}

#endif
