// A doubly linked list of mixed-size records: sorted insert, unlink, walks
#include "rt.h"

#define NODES 96

// Nodes 1 KiB apart fall into few cache sets, so walks miss and evict dirty
// lines on every build
struct node {
  struct node *next;
  struct node *prev;
  int32_t key;
  uint16_t tag;
  int8_t weight;
  uint8_t live;
} __attribute__((aligned(1024)));

static struct node pool[NODES];
static struct node head;
volatile int64_t checksum;

static void insert(struct node *n) {
  struct node *at = head.next;
  while (at != &head && at->key < n->key) at = at->next;
  n->next = at;
  n->prev = at->prev;
  at->prev->next = n;
  at->prev = n;
  n->live = 1;
}

static void unlink_node(struct node *n) {
  n->prev->next = n->next;
  n->next->prev = n->prev;
  n->live = 0;
}

// Walks forward and back; returns the number of ordering faults
static int walk(int64_t *sum, int *count) {
  int faults = 0;
  int forward = 0, backward = 0;
  for (struct node *n = head.next; n != &head; n = n->next) {
    *sum += n->key * 3 + n->tag + n->weight;
    faults += n->next != &head && n->key > n->next->key;
    faults += n->next->prev != n || !n->live;
    forward++;
  }
  for (struct node *n = head.prev; n != &head; n = n->prev) backward++;
  *count = forward;
  return faults + (forward != backward);
}

int main(void) {
  int errors = 0;
  int live = 0;
  int64_t sum = 0;
  int count;

  head.next = head.prev = &head;
  for (int i = 0; i < NODES; i++) {
    uint64_t r = rt_random();
    pool[i].key = (int32_t)(r >> 32) >> 20;
    pool[i].tag = (uint16_t)r;
    pool[i].weight = (int8_t)(r >> 16);
    pool[i].live = 0;
  }

  // Insert most of the pool, remove a third, insert again
  for (int i = 0; i < NODES; i += 1 + (i % 5 == 4)) {
    insert(&pool[i]);
    live++;
  }
  errors += walk(&sum, &count);
  errors += count != live;

  for (int i = 0; i < NODES; i++) {
    if (pool[i].live && rt_below(3) == 0) {
      unlink_node(&pool[i]);
      live--;
    }
  }
  errors += walk(&sum, &count);
  errors += count != live;

  for (int i = 0; i < NODES; i++) {
    if (!pool[i].live) {
      pool[i].key ^= (int32_t)rt_below(1 << 12);
      insert(&pool[i]);
      live++;
    }
  }
  errors += walk(&sum, &count);
  errors += count != NODES || live != NODES;

  checksum = sum;
  return errors != 0;
}
