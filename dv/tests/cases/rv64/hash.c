// An open-addressing hash table with byte-string keys
#include "rt.h"

#define SLOTS 128
#define KEYS 80
#define KEY_BYTES 12

struct slot {
  uint64_t hash;
  uint32_t value;
  uint16_t length;
  uint8_t state;  // 0 empty, 1 used, 2 deleted
  uint8_t key[KEY_BYTES + 1];
};

static struct slot table[SLOTS];
static uint8_t keys[KEYS][KEY_BYTES + 1];
static uint16_t lengths[KEYS];
volatile int64_t checksum;

static uint64_t hash_bytes(const uint8_t *p, int n) {
  uint64_t h = 0xcbf29ce484222325ull;
  for (int i = 0; i < n; i++) h = (h ^ p[i]) * 0x100000001b3ull;
  return h;
}

static int same(const uint8_t *a, const uint8_t *b, int n) {
  for (int i = 0; i < n; i++)
    if (a[i] != b[i]) return 0;
  return 1;
}

static struct slot *find(const uint8_t *key, int n, uint64_t h, int for_insert) {
  struct slot *free_slot = 0;
  for (uint32_t probe = 0; probe < SLOTS; probe++) {
    struct slot *s = &table[(h + probe) & (SLOTS - 1)];
    if (s->state == 0) return for_insert ? (free_slot ? free_slot : s) : 0;
    if (s->state == 2) {
      if (!free_slot) free_slot = s;
      continue;
    }
    if (s->hash == h && s->length == n && same(s->key, key, n)) return s;
  }
  return for_insert ? free_slot : 0;
}

static void put(const uint8_t *key, int n, uint32_t value) {
  uint64_t h = hash_bytes(key, n);
  struct slot *s = find(key, n, h, 1);
  if (s->state != 1) {
    s->hash = h;
    s->length = (uint16_t)n;
    for (int i = 0; i < n; i++) s->key[i] = key[i];
    s->state = 1;
    s->value = 0;
  }
  s->value += value;
}

static int64_t get(const uint8_t *key, int n) {
  struct slot *s = find(key, n, hash_bytes(key, n), 0);
  return s ? (int64_t)s->value : -1;
}

static int erase(const uint8_t *key, int n) {
  struct slot *s = find(key, n, hash_bytes(key, n), 0);
  if (!s) return 0;
  s->state = 2;
  return 1;
}

int main(void) {
  int errors = 0;
  int64_t sum = 0;

  for (int k = 0; k < KEYS; k++) {
    lengths[k] = (uint16_t)(1 + rt_below(KEY_BYTES));
    for (int i = 0; i < lengths[k]; i++) keys[k][i] = (uint8_t)('a' + rt_below(4));
  }

  // Keys may repeat, so values add up per distinct key
  for (int k = 0; k < KEYS; k++) put(keys[k], lengths[k], (uint32_t)k + 1);
  for (int k = 0; k < KEYS; k++) {
    int64_t v = get(keys[k], lengths[k]);
    errors += v < k + 1;
    sum += v;
  }

  for (int k = 0; k < KEYS; k += 3) erase(keys[k], lengths[k]);
  for (int k = 0; k < KEYS; k += 3) errors += get(keys[k], lengths[k]) != -1;
  for (int k = 0; k < KEYS; k += 3) put(keys[k], lengths[k], 7);
  for (int k = 0; k < KEYS; k += 3) errors += get(keys[k], lengths[k]) < 7;

  checksum = sum;
  return errors != 0;
}
