// Saltpan-LSU transaction-level reference model, called from the testbench over DPI-C

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sp_ref_model.h"

#define MAX_CORES 4
#define MAX_ASIDS 16
#define PT_ENTRIES 512

// Hash map keyed by a 64-bit number
typedef struct {
  uint64_t key;
  void *value;
} map_slot_t;

typedef struct {
  map_slot_t *slots;
  size_t capacity;
  size_t count;
} map_t;

static uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

static void map_free(map_t *map) {
  for (size_t i = 0; i < map->capacity; i++) free(map->slots[i].value);
  free(map->slots);
  memset(map, 0, sizeof(*map));
}

static void **map_slot(map_t *map, uint64_t key, int create);

static void map_grow(map_t *map) {
  map_t bigger = {0};
  bigger.capacity = map->capacity ? map->capacity * 2 : 1024;
  bigger.slots = calloc(bigger.capacity, sizeof(map_slot_t));
  for (size_t i = 0; i < map->capacity; i++) {
    if (map->slots[i].value) *map_slot(&bigger, map->slots[i].key, 1) = map->slots[i].value;
  }
  free(map->slots);
  *map = bigger;
}

// Slot of a key; with create set, an absent key gets an empty slot
static void **map_slot(map_t *map, uint64_t key, int create) {
  if (create && (map->count + 1) * 2 > map->capacity) map_grow(map);
  if (!map->capacity) return NULL;
  size_t mask = map->capacity - 1;
  for (size_t i = mix64(key) & mask;; i = (i + 1) & mask) {
    if (!map->slots[i].value) {
      if (!create) return NULL;
      map->slots[i].key = key;
      map->count++;
      return &map->slots[i].value;
    }
    if (map->slots[i].key == key) return &map->slots[i].value;
  }
}

static void *map_get(map_t *map, uint64_t key) {
  void **slot = map_slot(map, key, 0);
  return slot ? *slot : NULL;
}

// Memory image, one record per touched line
typedef struct {
  uint8_t data[64];
  uint64_t written;
  int64_t writer[64];  // program index of the last store, or -1
} line_t;

typedef struct {
  uint64_t seq;
  uint64_t cycle;
  int kind;
  int fault;
  int cause;
  uint64_t va;
  uint64_t pa;
  int size;
  uint64_t value;
  int ord;
  int pred;
  int succ;
  uint64_t result;  // SC result or AMO old value
  int op;           // AMO operation
} event_t;

typedef struct {
  map_t own;  // youngest retired store of this core per byte
  event_t *log;
  size_t log_count;
  size_t log_capacity;
  uint64_t loads;
  uint64_t stores;
  uint64_t fences;
  uint64_t faults;
  uint64_t atomics;
  int resv_valid;
  int resv_sure;
  uint64_t resv_line;
  int strict;
} core_t;

static struct {
  uint64_t seed;
  int cores;
  map_t memory;
  uint64_t *touched;  // line addresses in order of first write
  size_t touched_count;
  size_t touched_capacity;
  core_t core[MAX_CORES];
  map_t pt_pages;  // page-table pages by PPN, kept apart from data memory
  uint64_t pt_next_ppn;
  int asid_used[MAX_ASIDS];
  uint64_t root[MAX_ASIDS];
} model;

// Initial memory
static uint8_t init_byte(uint64_t pa) {
  uint64_t word = mix64((pa >> 3) ^ model.seed);
  return (uint8_t)(word >> (8 * (pa & 7)));
}

u64 sp_model_init_word(u64 pa) {
  uint64_t value = 0;
  for (int i = 0; i < 8; i++) value |= (uint64_t)init_byte((pa & ~7ull) + i) << (8 * i);
  return value;
}

static line_t *line_of(uint64_t pa, int create) {
  uint64_t key = pa >> 6;
  if (!create) return map_get(&model.memory, key);
  void **slot = map_slot(&model.memory, key, 1);
  if (!*slot) {
    line_t *line = calloc(1, sizeof(line_t));
    for (int i = 0; i < 64; i++) {
      line->data[i] = init_byte((key << 6) + i);
      line->writer[i] = -1;
    }
    *slot = line;
    if (model.touched_count == model.touched_capacity) {
      model.touched_capacity = model.touched_capacity ? model.touched_capacity * 2 : 1024;
      model.touched = realloc(model.touched, model.touched_capacity * sizeof(uint64_t));
    }
    model.touched[model.touched_count++] = key;
  }
  return *slot;
}

static uint8_t memory_byte(uint64_t pa) {
  line_t *line = line_of(pa, 0);
  return line ? line->data[pa & 63] : init_byte(pa);
}

void sp_model_init(int cores, u64 seed) {
  map_free(&model.memory);
  map_free(&model.pt_pages);
  free(model.touched);
  for (int c = 0; c < MAX_CORES; c++) {
    map_free(&model.core[c].own);
    free(model.core[c].log);
  }
  memset(&model, 0, sizeof(model));
  model.seed = mix64(seed ^ 0x5a17ba11ull);
  model.cores = cores < 1 ? 1 : cores > MAX_CORES ? MAX_CORES : cores;
  model.pt_next_ppn = 0xf000000ull;
}

// Page tables (Sv39)
static uint64_t *pt_page(uint64_t ppn) { return map_get(&model.pt_pages, ppn); }

static uint64_t pt_alloc(void) {
  uint64_t ppn = model.pt_next_ppn++;
  *map_slot(&model.pt_pages, ppn, 1) = calloc(PT_ENTRIES, sizeof(uint64_t));
  return ppn;
}

static uint64_t root_of(int asid) {
  int i = asid & (MAX_ASIDS - 1);
  if (!model.asid_used[i]) {
    model.asid_used[i] = 1;
    model.root[i] = pt_alloc();
  }
  return model.root[i];
}

static int vpn_part(uint64_t vpn, int level) { return (int)((vpn >> (9 * level)) & 511); }

// PTE slot at the given level for a VA, making the pointer levels above it
static uint64_t *pt_slot(int asid, uint64_t va, int level) {
  uint64_t vpn = (va >> 12) & ((1ull << 27) - 1);
  uint64_t ppn = root_of(asid);
  for (int i = 2; i > level; i--) {
    uint64_t *page = pt_page(ppn);
    if (!page) return NULL;
    uint64_t *pte = &page[vpn_part(vpn, i)];
    int leaf_or_invalid = !(*pte & SP_PTE_V) || (*pte & (SP_PTE_R | SP_PTE_X));
    if (leaf_or_invalid) *pte = (pt_alloc() << 10) | SP_PTE_V;
    ppn = *pte >> 10;
  }
  uint64_t *page = pt_page(ppn);
  return page ? &page[vpn_part(vpn, level)] : NULL;
}

void sp_model_pt_map(int asid, u64 va, u64 pa, int size, int perm) {
  uint64_t *pte = pt_slot(asid, va, size);
  if (pte) *pte = ((pa >> 12) << 10) | (uint64_t)(perm & 0xff);
}

// Point the table pointer at this level outside page-table memory, so a walk
// through it ends in an access fault
void sp_model_pt_bad(int asid, u64 va, int level) {
  uint64_t *pte = pt_slot(asid, va, level);
  if (pte) *pte = (0xfffffffull << 10) | SP_PTE_V;
}

int sp_model_walk(int asid, u64 vpn, u64 *ppn, int *size, int *perm) {
  uint64_t table = root_of(asid);
  *ppn = 0;
  *size = SP_PAGE_4K;
  *perm = 0;
  for (int level = 2; level >= 0; level--) {
    uint64_t *page = pt_page(table);
    if (!page) return 1;
    uint64_t pte = page[vpn_part(vpn, level)];
    int v = pte & SP_PTE_V;
    int r = (pte & SP_PTE_R) != 0;
    int w = (pte & SP_PTE_W) != 0;
    int x = (pte & SP_PTE_X) != 0;
    if (!v || (w && !r)) {
      *perm = (int)(pte & 0xff);
      return 0;
    }
    if (r || x) {
      uint64_t leaf_ppn = (pte >> 10) & ((1ull << 28) - 1);
      uint64_t align = (1ull << (9 * level)) - 1;
      if (leaf_ppn & align) {
        *perm = (int)(pte & 0xfe);  // misaligned superpage: report V clear
        return 0;
      }
      *ppn = leaf_ppn;
      *size = level;
      *perm = (int)(pte & 0xff);
      return 0;
    }
    table = pte >> 10;
  }
  // A pointer at the last level is a page fault
  *perm = 0;
  return 0;
}

typedef struct {
  int en;
  int asid;
  int priv;
  int sum;
  int mxr;
} xlate_t;

// Translation control packed by the testbench: en, priv[2:1], sum, mxr, asid[23:8]
static xlate_t unpack_xlate(int packed) {
  xlate_t xl = {packed & 1, (packed >> 8) & 0xffff, (packed >> 1) & 3, (packed >> 3) & 1,
                (packed >> 4) & 1};
  return xl;
}

// Translation of one half; returns 0 or the cause
static int translate(const xlate_t *xl, uint64_t va, int is_store, uint64_t *pa) {
  int on = xl->en && xl->priv != SP_PRIV_M;
  int page_cause = is_store ? SP_CAUSE_ST_PAGE : SP_CAUSE_LD_PAGE;
  int access_cause = is_store ? SP_CAUSE_ST_ACCESS : SP_CAUSE_LD_ACCESS;
  if (!on) {
    if (va >> 40) return access_cause;
    *pa = va;
    return 0;
  }
  int64_t high = (int64_t)va >> 38;
  if (high != 0 && high != -1) return page_cause;
  u64 ppn;
  int size, perm;
  if (sp_model_walk(xl->asid, (va >> 12) & ((1ull << 27) - 1), &ppn, &size, &perm)) return access_cause;
  int v = perm & SP_PTE_V, r = perm & SP_PTE_R, w = perm & SP_PTE_W, x = perm & SP_PTE_X;
  int u = perm & SP_PTE_U, a = perm & SP_PTE_A, d = perm & SP_PTE_D;
  if (!v || (w && !r)) return page_cause;
  if (is_store ? !w : !(r || (x && xl->mxr))) return page_cause;
  if (!a || (is_store && !d)) return page_cause;
  if (u && xl->priv == SP_PRIV_S && !xl->sum) return page_cause;
  if (!u && xl->priv == SP_PRIV_U) return page_cause;
  uint64_t offset_mask = (1ull << (12 + 9 * size)) - 1;
  *pa = ((ppn << 12) & ~offset_mask) | (va & offset_mask);
  return 0;
}

// Both halves of an access: physical address of every byte, or the fault
static int access(const xlate_t *xl, uint64_t va, int size, int is_store, uint64_t pa[8],
                  int *cause, uint64_t *tval) {
  int bytes = 1 << size;
  uint64_t boundary = (va & ~7ull) + 8;
  int first = (int)(boundary - va) < bytes ? (int)(boundary - va) : bytes;
  uint64_t base;
  int c = translate(xl, va, is_store, &base);
  if (c) {
    *cause = c;
    *tval = va;
    return 1;
  }
  for (int i = 0; i < first; i++) pa[i] = base + i;
  if (first < bytes) {
    c = translate(xl, boundary, is_store, &base);
    if (c) {
      *cause = c;
      *tval = boundary;
      return 1;
    }
    for (int i = first; i < bytes; i++) pa[i] = base + (i - first);
  }
  *cause = 0;
  *tval = 0;
  return 0;
}

int sp_model_expect(int xlate, u64 va, int size, int is_store, int *cause, u64 *tval, u64 *pa) {
  uint64_t bytes_pa[8], fault_va;
  xlate_t xl = unpack_xlate(xlate);
  int fault = access(&xl, va, size, is_store, bytes_pa, cause, &fault_va);
  *tval = fault_va;
  *pa = fault ? 0 : bytes_pa[0];
  return fault;
}

static void log_event(core_t *core, const event_t *event) {
  if (core->log_count == core->log_capacity) {
    core->log_capacity = core->log_capacity ? core->log_capacity * 2 : 4096;
    core->log = realloc(core->log, core->log_capacity * sizeof(event_t));
  }
  core->log[core->log_count++] = *event;
}

static core_t *core_of(int core) { return &model.core[core < 0 || core >= MAX_CORES ? 0 : core]; }

// Legal value of a load in program order: per byte, the youngest older store
// of this core, else memory
u64 sp_model_load(int core_id, u64 seq, u64 cycle, int xlate, u64 va, int size, int sign, u64 seen,
                  int ord) {
  core_t *core = core_of(core_id);
  uint64_t pa[8], tval;
  int cause;
  uint64_t value = 0;
  xlate_t xl = unpack_xlate(xlate);
  if (access(&xl, va, size, 0, pa, &cause, &tval)) return 0;
  int bytes = 1 << size;
  for (int i = 0; i < bytes; i++) {
    line_t *own = map_get(&core->own, pa[i] >> 6);
    uint8_t byte = (own && ((own->written >> (pa[i] & 63)) & 1)) ? own->data[pa[i] & 63]
                                                                 : memory_byte(pa[i]);
    value |= (uint64_t)byte << (8 * i);
  }
  if (sign && bytes < 8 && ((value >> (8 * bytes - 1)) & 1)) value |= ~0ull << (8 * bytes);
  event_t event = {seq, cycle, SP_KIND_LOAD, 0, 0, va, pa[0], size, seen, ord, 0, 0, 0, 0};
  log_event(core, &event);
  core->loads++;
  return value;
}

static void write_byte(map_t *map, uint64_t pa, uint8_t byte, int own, int64_t seq) {
  line_t *line;
  if (own) {
    void **slot = map_slot(map, pa >> 6, 1);
    if (!*slot) *slot = calloc(1, sizeof(line_t));
    line = *slot;
  } else {
    line = line_of(pa, 1);
  }
  line->data[pa & 63] = byte;
  line->written |= 1ull << (pa & 63);
  line->writer[pa & 63] = seq;
}

void sp_model_store(int core_id, u64 seq, u64 cycle, int xlate, u64 va, int size, u64 data, int ord) {
  core_t *core = core_of(core_id);
  uint64_t pa[8], tval;
  int cause;
  xlate_t xl = unpack_xlate(xlate);
  if (access(&xl, va, size, 1, pa, &cause, &tval)) return;
  int bytes = 1 << size;
  for (int i = 0; i < bytes; i++) {
    uint8_t byte = (uint8_t)(data >> (8 * i));
    write_byte(&core->own, pa[i], byte, 1, (int64_t)seq);
    write_byte(&model.memory, pa[i], byte, 0, (int64_t)seq);
  }
  event_t event = {seq, cycle, SP_KIND_STORE, 0, 0, va, pa[0], size, data, ord, 0, 0, 0, 0};
  log_event(core, &event);
  core->stores++;
}

// Fences change no value a single core sees, so they are only logged
void sp_model_fence(int core_id, u64 seq, u64 cycle, int pred, int succ) {
  core_t *core = core_of(core_id);
  event_t event = {seq, cycle, SP_KIND_FENCE, 0, 0, 0, 0, 0, 0, 0, pred & 3, succ & 3, 0, 0};
  log_event(core, &event);
  core->fences++;
}

void sp_model_fault(int core_id, u64 seq, u64 cycle, int is_store, u64 va, int size, int cause) {
  core_t *core = core_of(core_id);
  int kind = is_store ? SP_KIND_STORE : SP_KIND_LOAD;
  event_t event = {seq, cycle, kind, 1, cause, va, 0, size, 0, 0, 0, 0, 0, 0};
  log_event(core, &event);
  core->faults++;
}

// Exclusives and atomics
int sp_model_expect_atomic(int xlate, u64 va, int size, int kind, int *cause, u64 *tval, u64 *pa) {
  if (va & ((1ull << size) - 1)) {
    *cause = kind == SP_KIND_LR ? SP_CAUSE_LD_MISALIGNED : SP_CAUSE_ST_MISALIGNED;
    *tval = va;
    *pa = 0;
    return 1;
  }
  return sp_model_expect(xlate, va, size, kind != SP_KIND_LR, cause, tval, pa);
}

static uint64_t size_mask(int size) { return size >= 3 ? ~0ull : (1ull << (8 << size)) - 1; }

static uint64_t sign_extend(uint64_t value, int size) {
  int bits = 8 << size;
  value &= size_mask(size);
  if (bits < 64 && ((value >> (bits - 1)) & 1)) value |= ~0ull << bits;
  return value;
}

u64 sp_model_amo_value(int op, int size, u64 old, u64 operand) {
  uint64_t mask = size_mask(size);
  uint64_t a = old & mask, b = operand & mask;
  int64_t sa = (int64_t)sign_extend(a, size), sb = (int64_t)sign_extend(b, size);
  uint64_t result;
  switch (op) {
    case SP_AMO_SWAP: result = b; break;
    case SP_AMO_ADD: result = a + b; break;
    case SP_AMO_XOR: result = a ^ b; break;
    case SP_AMO_AND: result = a & b; break;
    case SP_AMO_OR: result = a | b; break;
    case SP_AMO_MIN: result = sa < sb ? a : b; break;
    case SP_AMO_MAX: result = sa > sb ? a : b; break;
    case SP_AMO_MINU: result = a < b ? a : b; break;
    case SP_AMO_MAXU: result = a > b ? a : b; break;
    default: result = a; break;
  }
  return result & mask;
}

// Raw bytes of an aligned access as this core sees them in program order
static uint64_t read_own(core_t *core, const uint64_t pa[8], int size) {
  uint64_t value = 0;
  for (int i = 0; i < (1 << size); i++) {
    line_t *own = map_get(&core->own, pa[i] >> 6);
    uint8_t byte = (own && ((own->written >> (pa[i] & 63)) & 1)) ? own->data[pa[i] & 63]
                                                                 : memory_byte(pa[i]);
    value |= (uint64_t)byte << (8 * i);
  }
  return value;
}

static void write_own(core_t *core, const uint64_t pa[8], int size, uint64_t data, uint64_t seq) {
  for (int i = 0; i < (1 << size); i++) {
    uint8_t byte = (uint8_t)(data >> (8 * i));
    write_byte(&core->own, pa[i], byte, 1, (int64_t)seq);
    write_byte(&model.memory, pa[i], byte, 0, (int64_t)seq);
  }
}

u64 sp_model_lr(int core_id, u64 seq, u64 cycle, int xlate, u64 va, int size, u64 seen, int ord) {
  core_t *core = core_of(core_id);
  uint64_t pa[8], tval;
  int cause;
  xlate_t xl = unpack_xlate(xlate);
  if (access(&xl, va, size, 0, pa, &cause, &tval)) return 0;
  uint64_t value = sign_extend(read_own(core, pa, size), size);
  core->resv_valid = 1;
  core->resv_sure = 1;
  core->resv_line = pa[0] >> 6;
  event_t event = {seq, cycle, SP_KIND_LR, 0, 0, va, pa[0], size, seen, ord, 0, 0, 0, 0};
  log_event(core, &event);
  core->atomics++;
  return value;
}

int sp_model_sc(int core_id, u64 seq, u64 cycle, int xlate, u64 va, int size, u64 data, u64 seen,
                int ord, int shared) {
  core_t *core = core_of(core_id);
  uint64_t pa[8], tval;
  int cause;
  int allowed;
  xlate_t xl = unpack_xlate(xlate);
  if (access(&xl, va, size, 1, pa, &cause, &tval)) return 0;
  if (shared) allowed = 3;
  else if (!core->resv_valid || core->resv_line != pa[0] >> 6) allowed = 2;
  else if (core->strict && core->resv_sure) allowed = 1;
  else allowed = 3;
  if (seen == 0 && (allowed & 1)) write_own(core, pa, size, data, seq);
  core->resv_valid = 0;
  core->resv_sure = 1;
  event_t event = {seq, cycle, SP_KIND_SC, 0, 0, va, pa[0], size, data, ord, 0, 0, seen, 0};
  log_event(core, &event);
  core->atomics++;
  return allowed;
}

u64 sp_model_amo(int core_id, u64 seq, u64 cycle, int xlate, u64 va, int size, int op, u64 operand,
                 u64 seen, int ord, int shared, u64 *stored) {
  core_t *core = core_of(core_id);
  uint64_t pa[8], tval;
  int cause;
  xlate_t xl = unpack_xlate(xlate);
  *stored = 0;
  if (access(&xl, va, size, 1, pa, &cause, &tval)) return 0;
  uint64_t old = shared ? seen & size_mask(size) : read_own(core, pa, size);
  *stored = sp_model_amo_value(op, size, old, operand);
  write_own(core, pa, size, *stored, seq);
  event_t event = {seq, cycle, SP_KIND_AMO, 0, 0, va, pa[0], size, operand, ord, 0, 0, seen, op};
  log_event(core, &event);
  core->atomics++;
  return sign_extend(old, size);
}

void sp_model_resv_strict(int core_id, int strict) { core_of(core_id)->strict = strict != 0; }

void sp_model_resv_unsure(int core_id) { core_of(core_id)->resv_sure = 0; }

void sp_model_resv_cancel(int core_id) {
  core_t *core = core_of(core_id);
  core->resv_valid = 0;
  core->resv_sure = 1;
}

// 0 no reservation, 1 a certain one, 2 one that may have been cleared
int sp_model_resv_state(int core_id, u64 *line) {
  core_t *core = core_of(core_id);
  *line = core->resv_line;
  if (!core->resv_valid) return 0;
  return core->resv_sure ? 1 : 2;
}

// Touched lines, for the read-back at the end and the resync after a reset
int sp_model_touched_count(void) { return (int)model.touched_count; }

u64 sp_model_touched_line(int index) {
  return index >= 0 && (size_t)index < model.touched_count ? model.touched[index] : 0;
}

u64 sp_model_touched_mask(int index) {
  if (index < 0 || (size_t)index >= model.touched_count) return 0;
  line_t *line = map_get(&model.memory, model.touched[index]);
  return line ? line->written : 0;
}

u64 sp_model_mem_word(u64 pa) {
  uint64_t value = 0;
  for (int i = 0; i < 8; i++) value |= (uint64_t)memory_byte((pa & ~7ull) + i) << (8 * i);
  return value;
}

// A reset of one core loses its dirty data: memory takes the home's word and
// the core forgets its own stores
void sp_model_set_word(u64 pa, u64 value) {
  line_t *line = line_of(pa, 1);
  for (int i = 0; i < 8; i++) {
    line->data[(pa & 56) + i] = (uint8_t)(value >> (8 * i));
    line->writer[(pa & 56) + i] = -1;
  }
}

// Program index of the store that last wrote one byte of an access, or -1
long long sp_model_writer(int xlate, u64 va, int byte_index) {
  uint64_t pa[8], tval;
  int cause;
  xlate_t xl = unpack_xlate(xlate);
  if (byte_index < 0 || byte_index > 7 || access(&xl, va, 3, 0, pa, &cause, &tval)) return -1;
  line_t *line = line_of(pa[byte_index], 0);
  return line ? line->writer[pa[byte_index] & 63] : -1;
}

void sp_model_forget_core(int core_id) { map_free(&core_of(core_id)->own); }

void sp_model_counts(int core_id, u64 *loads, u64 *stores, u64 *faults) {
  core_t *core = core_of(core_id);
  *loads = core->loads;
  *stores = core->stores;
  *faults = core->faults;
}

int sp_model_dump_log(int core_id, const char *path) {
  core_t *core = core_of(core_id);
  FILE *file = fopen(path, "w");
  if (!file) return 1;
  static const char *const set_names[4] = {"-", "w", "r", "rw"};
  static const char *const kind_names[6] = {"ld", "st", "lr", "sc", "amo", "fence"};
  fprintf(file, "seq cycle kind va pa size value fault cause ord pred succ result op\n");
  for (size_t i = 0; i < core->log_count; i++) {
    event_t *e = &core->log[i];
    const char *kind = e->kind >= 0 && e->kind <= SP_KIND_FENCE ? kind_names[e->kind] : "?";
    fprintf(file, "%llu %llu %s 0x%llx 0x%llx %d 0x%016llx %d %d %d %s %s 0x%llx %d\n",
            (unsigned long long)e->seq, (unsigned long long)e->cycle, kind,
            (unsigned long long)e->va, (unsigned long long)e->pa,
            e->kind == SP_KIND_FENCE ? 0 : 1 << e->size, (unsigned long long)e->value, e->fault,
            e->cause, e->ord, set_names[e->pred & 3], set_names[e->succ & 3],
            (unsigned long long)e->result, e->op);
  }
  fclose(file);
  return 0;
}

// Test verdict as the process exit code
void sp_tb_exit(int code) {
  fflush(stdout);
  fflush(stderr);
  exit(code);
}
