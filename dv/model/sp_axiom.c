// Saltpan-LSU axiomatic checker of multi-node executions, and the litmus file reader

#include <ctype.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sp_axiom.h"

typedef unsigned long long u64;

#define MAX_NODES 64
#define NO_EVENT (-1)
#define INIT_STORE (-2)

// Growable arrays
#define VEC(type) struct { type *data; int count, capacity; }
#define VEC_PUSH(vec, item)                                                     \
  do {                                                                          \
    if ((vec).count == (vec).capacity) {                                        \
      (vec).capacity = (vec).capacity ? (vec).capacity * 2 : 16;                \
      (vec).data = realloc((vec).data, (size_t)(vec).capacity * sizeof(*(vec).data)); \
      if (!(vec).data) abort();                                                 \
    }                                                                           \
    (vec).data[(vec).count++] = (item);                                         \
  } while (0)
#define VEC_FREE(vec) do { free((vec).data); (vec).data = NULL; (vec).count = (vec).capacity = 0; } while (0)

typedef VEC(int) int_vec_t;

// Events
typedef struct {
  int node;
  int index;
  int kind;
  int ord;
  int pred;
  int succ;
  u64 pa;
  int size;
  int reads;
  int writes;
  u64 read;      // value returned
  u64 write;     // value written
  int word;      // judged word, or -1
  int source;    // store read from, INIT_STORE, or NO_EVENT
  int co_next;   // next store of the word in coherence order
  int pair;      // LR of a successful SC
} event_t;

typedef struct {
  int node;
  u64 word;
  u64 value;
} coherence_msg_t;

typedef struct {
  u64 addr;
  u64 init;
  int broken;           // sub-word or unaligned access seen
  int judged;
  int_vec_t accesses;   // every judged access, in call order
  int_vec_t stores;
  int_vec_t by_value;   // stores sorted by value
  int co_first;
  int co_last;
} word_t;

// Address-keyed map
typedef struct {
  u64 *keys;
  int *values;
  size_t capacity;
  size_t count;
} map_t;

static u64 mix64(u64 x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

static void map_clear(map_t *map) {
  free(map->keys);
  free(map->values);
  memset(map, 0, sizeof(*map));
}

static int *map_slot(map_t *map, u64 key, int create);

static void map_grow(map_t *map) {
  map_t bigger = {0};
  bigger.capacity = map->capacity ? map->capacity * 2 : 1024;
  bigger.keys = calloc(bigger.capacity, sizeof(u64));
  bigger.values = malloc(bigger.capacity * sizeof(int));
  if (!bigger.keys || !bigger.values) abort();
  for (size_t i = 0; i < bigger.capacity; i++) bigger.values[i] = -1;
  for (size_t i = 0; i < map->capacity; i++) {
    if (map->values[i] >= 0) *map_slot(&bigger, map->keys[i], 1) = map->values[i];
  }
  map_clear(map);
  *map = bigger;
}

static int *map_slot(map_t *map, u64 key, int create) {
  if (create && (map->count + 1) * 2 > map->capacity) map_grow(map);
  if (!map->capacity) return NULL;
  size_t mask = map->capacity - 1;
  for (size_t i = mix64(key) & mask;; i = (i + 1) & mask) {
    if (map->values[i] < 0) {
      if (!create) return NULL;
      map->keys[i] = key;
      map->count++;
      return &map->values[i];
    }
    if (map->keys[i] == key) return &map->values[i];
  }
}

// Checker state
static struct {
  int nodes;
  int op_count[MAX_NODES];
  VEC(event_t) events;
  VEC(coherence_msg_t) messages;
  VEC(word_t) words;
  map_t word_index;
  VEC(u64) shared;   // pairs lo, hi
  int bad_call;
  char bad_reason[256];
} ax;

// Report
static FILE *report;

static int report_open(const char *path) {
  report = path && *path ? fopen(path, "w") : NULL;
  return report != NULL;
}

static void say(const char *format, ...) {
  va_list args;
  if (report) {
    va_start(args, format);
    vfprintf(report, format, args);
    va_end(args);
  }
}

static void note_bad_call(const char *format, ...) {
  if (ax.bad_call) return;
  ax.bad_call = 1;
  va_list args;
  va_start(args, format);
  vsnprintf(ax.bad_reason, sizeof(ax.bad_reason), format, args);
  va_end(args);
}

static int word_of(u64 addr, int create) {
  int *slot = map_slot(&ax.word_index, addr, create);
  if (!slot) return -1;
  if (*slot < 0) {
    word_t word;
    memset(&word, 0, sizeof(word));
    word.addr = addr;
    word.co_first = NO_EVENT;
    word.co_last = NO_EVENT;
    VEC_PUSH(ax.words, word);
    *slot = ax.words.count - 1;
  }
  return *slot;
}

static void free_words(void) {
  for (int i = 0; i < ax.words.count; i++) {
    VEC_FREE(ax.words.data[i].accesses);
    VEC_FREE(ax.words.data[i].stores);
    VEC_FREE(ax.words.data[i].by_value);
  }
  VEC_FREE(ax.words);
  map_clear(&ax.word_index);
}

void sp_ax_init(int nodes) {
  VEC_FREE(ax.events);
  VEC_FREE(ax.messages);
  VEC_FREE(ax.shared);
  free_words();
  memset(ax.op_count, 0, sizeof(ax.op_count));
  ax.bad_call = 0;
  ax.bad_reason[0] = 0;
  ax.nodes = nodes;
  if (nodes < 1 || nodes > MAX_NODES) note_bad_call("sp_ax_init: %d nodes", nodes);
}

static void add_event(int node, int kind, int ord, int pred, int succ, u64 pa, int size, int reads,
                      int writes, u64 read, u64 write) {
  event_t event;
  memset(&event, 0, sizeof(event));
  event.node = node;
  event.index = ax.op_count[node]++;
  event.kind = kind;
  event.ord = ord;
  event.pred = pred & 3;
  event.succ = succ & 3;
  event.pa = pa;
  event.size = size;
  event.reads = reads;
  event.writes = writes;
  event.read = reads ? read : 0;
  event.write = writes ? write : 0;
  event.word = -1;
  event.source = NO_EVENT;
  event.co_next = NO_EVENT;
  event.pair = NO_EVENT;
  if (ord < SP_AX_ORD_NONE || ord > SP_AX_ORD_ACQ_REL) {
    note_bad_call("node %d op %d: ordering class %d", node, event.index, ord);
  }
  if (kind != SP_AX_FENCE && size != 1 && size != 2 && size != 4 && size != 8) {
    note_bad_call("node %d op %d: size %d", node, event.index, size);
  }
  VEC_PUSH(ax.events, event);
}

void sp_ax_op(int node, int kind, int ord, int pred, int succ, unsigned long long pa, int size,
              unsigned long long value) {
  if (node < 0 || node >= ax.nodes) {
    note_bad_call("sp_ax_op: node %d of %d", node, ax.nodes);
    return;
  }
  if (kind != SP_AX_LOAD && kind != SP_AX_STORE && kind != SP_AX_FENCE) {
    note_bad_call("node %d op %d: kind %d must come through sp_ax_atomic", node, ax.op_count[node],
                  kind);
  }
  add_event(node, kind, ord, pred, succ, pa, size, kind == SP_AX_LOAD, kind == SP_AX_STORE, value,
            value);
}

void sp_ax_atomic(int node, int kind, int ord, unsigned long long pa, int size,
                  unsigned long long loaded, unsigned long long stored, int success) {
  if (node < 0 || node >= ax.nodes) {
    note_bad_call("sp_ax_atomic: node %d of %d", node, ax.nodes);
    return;
  }
  if (kind != SP_AX_LR && kind != SP_AX_SC && kind != SP_AX_AMO) {
    note_bad_call("node %d op %d: kind %d is not an atomic", node, ax.op_count[node], kind);
  }
  int writes = kind == SP_AX_AMO || (kind == SP_AX_SC && success);
  add_event(node, kind, ord, 0, 0, pa, size, kind != SP_AX_SC, writes, loaded, stored);
}

void sp_ax_coherence(int node, unsigned long long pa_word, unsigned long long value) {
  if (node < 0 || node >= ax.nodes) {
    note_bad_call("sp_ax_coherence: node %d of %d", node, ax.nodes);
    return;
  }
  coherence_msg_t message = {node, pa_word & ~7ull, value};
  VEC_PUSH(ax.messages, message);
}

void sp_ax_init_word(unsigned long long pa_word, unsigned long long value) {
  int index = word_of(pa_word & ~7ull, 1);
  word_t *word = &ax.words.data[index];
  word->init = value;
}

void sp_ax_shared(unsigned long long lo, unsigned long long hi) {
  VEC_PUSH(ax.shared, lo);
  VEC_PUSH(ax.shared, hi);
}

// Ordering annotations
static int is_access(const event_t *e) { return e->reads || e->writes; }
static int is_acquire(const event_t *e) {
  return e->ord == SP_AX_ORD_ACQ_PC || e->ord == SP_AX_ORD_ACQ_SC || e->ord == SP_AX_ORD_ACQ_REL;
}
static int is_release(const event_t *e) {
  return e->ord == SP_AX_ORD_REL_PC || e->ord == SP_AX_ORD_REL_SC || e->ord == SP_AX_ORD_ACQ_REL;
}
static int is_acquire_sc(const event_t *e) {
  return e->ord == SP_AX_ORD_ACQ_SC || e->ord == SP_AX_ORD_ACQ_REL;
}
static int is_release_sc(const event_t *e) {
  return e->ord == SP_AX_ORD_REL_SC || e->ord == SP_AX_ORD_ACQ_REL;
}

static const char *kind_name(int kind) {
  static const char *names[] = {"load", "store", "lr", "sc", "amo", "fence"};
  return kind >= 0 && kind <= 5 ? names[kind] : "?";
}

static const char *ord_name(int ord) {
  static const char *names[] = {"", ".acq_pc", ".acq_sc", ".rel_pc", ".rel_sc", ".acq_rel"};
  return ord >= 0 && ord <= 5 ? names[ord] : ".?";
}

static const char *set_name(int set) {
  static const char *names[] = {"none", "w", "r", "rw"};
  return names[set & 3];
}

static void describe_event(FILE *out, int id) {
  const event_t *e = &ax.events.data[id];
  if (e->kind == SP_AX_FENCE) {
    fprintf(out, "node %d op %d fence %s %s", e->node, e->index, set_name(e->pred),
            set_name(e->succ));
    return;
  }
  fprintf(out, "node %d op %d %s%s 0x%llx size %d", e->node, e->index, kind_name(e->kind),
          ord_name(e->ord), e->pa, e->size);
  if (e->reads) fprintf(out, " read 0x%llx", e->read);
  if (e->writes) fprintf(out, " wrote 0x%llx", e->write);
  if (e->kind == SP_AX_SC && !e->writes) fprintf(out, " failed");
}

// Graph with labelled edges. Extra vertices stand for a fence or a run of loads.
enum { EDGE_PO_LOC, EDGE_RF, EDGE_RFE, EDGE_CO, EDGE_FR, EDGE_PPO };
static const char *edge_names[] = {"po-loc", "rf", "rfe", "co", "fr", "ppo"};

typedef struct {
  int from;
  int to;
  int label;
  int rule;
} edge_t;

typedef struct {
  int vertices;
  VEC(edge_t) edges;
  int_vec_t stands_for;   // per extra vertex: its fence event, or -1
  int *first;
  int *order;
} graph_t;

enum {
  RULE_NONE,
  RULE_SAME_ADDR_STORE,
  RULE_SAME_ADDR_LOADS,
  RULE_FENCE,
  RULE_ACQUIRE,
  RULE_RELEASE,
  RULE_RCSC,
  RULE_ATOMIC_READ,
  RULE_PAIR
};
static const char *rule_names[] = {"",
                                   "same-address store",
                                   "same-address loads from different stores",
                                   "fence",
                                   "acquire",
                                   "release",
                                   "RCsc release before RCsc acquire",
                                   "load of its own node's SC or AMO",
                                   "LR before its paired SC"};

static void graph_init(graph_t *graph) {
  memset(graph, 0, sizeof(*graph));
  graph->vertices = ax.events.count;
}

static void graph_free(graph_t *graph) {
  VEC_FREE(graph->edges);
  VEC_FREE(graph->stands_for);
  free(graph->first);
  free(graph->order);
}

static int graph_extra(graph_t *graph, int stands_for) {
  VEC_PUSH(graph->stands_for, stands_for);
  return graph->vertices++;
}

static void graph_edge(graph_t *graph, int from, int to, int label, int rule) {
  edge_t edge = {from, to, label, rule};
  VEC_PUSH(graph->edges, edge);
}

// Adjacency by counting sort on the source vertex
static void graph_index(graph_t *graph) {
  int n = graph->vertices;
  graph->first = calloc((size_t)n + 1, sizeof(int));
  graph->order = malloc(((size_t)graph->edges.count + 1) * sizeof(int));
  if (!graph->first || !graph->order) abort();
  for (int i = 0; i < graph->edges.count; i++) graph->first[graph->edges.data[i].from + 1]++;
  for (int v = 0; v < n; v++) graph->first[v + 1] += graph->first[v];
  int *fill = malloc(((size_t)n + 1) * sizeof(int));
  if (!fill) abort();
  memcpy(fill, graph->first, ((size_t)n + 1) * sizeof(int));
  for (int i = 0; i < graph->edges.count; i++) graph->order[fill[graph->edges.data[i].from]++] = i;
  free(fill);
}

// Iterative depth-first search. A cycle found leaves its edges in path, in order.
static int graph_find_cycle(graph_t *graph, int_vec_t *path) {
  graph_index(graph);
  int n = graph->vertices;
  unsigned char *colour = calloc((size_t)n, 1);
  int *vertex_stack = malloc((size_t)n * sizeof(int));
  int *cursor = malloc((size_t)n * sizeof(int));
  int *via = malloc((size_t)n * sizeof(int));
  int *depth_of = malloc((size_t)n * sizeof(int));
  if (!colour || !vertex_stack || !cursor || !via || !depth_of) abort();
  int found = 0;

  for (int root = 0; root < n && !found; root++) {
    if (colour[root]) continue;
    int depth = 0;
    vertex_stack[0] = root;
    cursor[0] = graph->first[root];
    via[0] = -1;
    colour[root] = 1;
    depth_of[root] = 0;
    while (depth >= 0 && !found) {
      int v = vertex_stack[depth];
      if (cursor[depth] == graph->first[v + 1]) {
        colour[v] = 2;
        depth--;
        continue;
      }
      int edge_id = graph->order[cursor[depth]++];
      int w = graph->edges.data[edge_id].to;
      if (colour[w] == 0) {
        depth++;
        vertex_stack[depth] = w;
        cursor[depth] = graph->first[w];
        via[depth] = edge_id;
        colour[w] = 1;
        depth_of[w] = depth;
      } else if (colour[w] == 1) {
        for (int d = depth_of[w] + 1; d <= depth; d++) VEC_PUSH(*path, via[d]);
        VEC_PUSH(*path, edge_id);
        found = 1;
      }
    }
  }

  free(colour);
  free(vertex_stack);
  free(cursor);
  free(via);
  free(depth_of);
  return found;
}

static void describe_vertex(FILE *out, const graph_t *graph, int v) {
  if (v < ax.events.count) {
    describe_event(out, v);
    return;
  }
  int fence = graph->stands_for.data[v - ax.events.count];
  if (fence >= 0) {
    describe_event(out, fence);
  } else {
    fprintf(out, "(loads of one word that read from one store)");
  }
}

static void write_cycle(FILE *out, const graph_t *graph, const int_vec_t *path) {
  for (int i = 0; i < path->count; i++) {
    const edge_t *edge = &graph->edges.data[path->data[i]];
    fprintf(out, "  ");
    describe_vertex(out, graph, edge->from);
    fprintf(out, "\n    -> %s", edge_names[edge->label]);
    if (edge->rule != RULE_NONE) fprintf(out, " (%s)", rule_names[edge->rule]);
    fprintf(out, "\n");
  }
  fprintf(out, "  back to the first\n");
}

// rf or rfe, co and fr of the judged words
static void add_communication(graph_t *graph, int external_only) {
  for (int w = 0; w < ax.words.count; w++) {
    const word_t *word = &ax.words.data[w];
    if (!word->judged) continue;
    for (int s = word->co_first; s != NO_EVENT && ax.events.data[s].co_next != NO_EVENT;
         s = ax.events.data[s].co_next) {
      graph_edge(graph, s, ax.events.data[s].co_next, EDGE_CO, RULE_NONE);
    }
    for (int i = 0; i < word->accesses.count; i++) {
      int id = word->accesses.data[i];
      const event_t *e = &ax.events.data[id];
      if (!e->reads) continue;
      int next;
      if (e->source == INIT_STORE) {
        next = word->co_first;
      } else {
        const event_t *store = &ax.events.data[e->source];
        if (!external_only || store->node != e->node) {
          graph_edge(graph, e->source, id, external_only ? EDGE_RFE : EDGE_RF, RULE_NONE);
        }
        next = store->co_next;
      }
      // An AMO that read its own coherence predecessor needs no fr edge to itself
      if (next != NO_EVENT && next != id) graph_edge(graph, id, next, EDGE_FR, RULE_NONE);
    }
  }
}

// Per-node order of events
static int_vec_t *node_events;

static void build_node_events(void) {
  node_events = calloc((size_t)ax.nodes, sizeof(int_vec_t));
  if (!node_events) abort();
  for (int i = 0; i < ax.events.count; i++) VEC_PUSH(node_events[ax.events.data[i].node], i);
}

// A successful SC pairs with its node's latest LR, unless another SC came between
static void pair_reservations(void) {
  for (int n = 0; n < ax.nodes; n++) {
    int open_lr = NO_EVENT;
    for (int i = 0; i < node_events[n].count; i++) {
      event_t *e = &ax.events.data[node_events[n].data[i]];
      if (e->kind == SP_AX_LR) open_lr = node_events[n].data[i];
      if (e->kind != SP_AX_SC) continue;
      if (e->writes) e->pair = open_lr;
      open_lr = NO_EVENT;
    }
  }
}

// LR and SC atomicity
static int check_reservations(void) {
  for (int id = 0; id < ax.events.count; id++) {
    const event_t *sc = &ax.events.data[id];
    if (sc->kind != SP_AX_SC || !sc->writes) continue;
    if (sc->pair == NO_EVENT) {
      say("forbidden: an SC succeeded without a paired LR\n  ");
      if (report) describe_event(report, id);
      say("\n");
      return SP_AX_FORBIDDEN;
    }
    const event_t *lr = &ax.events.data[sc->pair];
    if (lr->word < 0 && sc->word < 0) continue;
    if (lr->word != sc->word) {
      say("undecided: an LR and its SC on different words are not judged\n  ");
      if (report) describe_event(report, sc->pair);
      say("\n  ");
      if (report) describe_event(report, id);
      say("\n");
      return SP_AX_UNDECIDED;
    }
    const word_t *word = &ax.words.data[sc->word];
    int x = lr->source == INIT_STORE ? word->co_first : ax.events.data[lr->source].co_next;
    while (x != id) {
      if (x == NO_EVENT || ax.events.data[x].node != sc->node) {
        say("forbidden: atomicity axiom, a store of another node comes between the store the LR "
            "read and the SC in coherence order\n  ");
        if (report) describe_event(report, sc->pair);
        say("\n  ");
        if (report) describe_event(report, id);
        if (x != NO_EVENT) {
          say("\n  ");
          if (report) describe_event(report, x);
        }
        say("\n");
        return SP_AX_FORBIDDEN;
      }
      x = ax.events.data[x].co_next;
    }
  }
  return SP_AX_ALLOWED;
}

static void free_node_events(void) {
  for (int n = 0; n < ax.nodes; n++) VEC_FREE(node_events[n]);
  free(node_events);
  node_events = NULL;
}

static void add_po_loc(graph_t *graph) {
  int *last = malloc(((size_t)ax.words.count + 1) * sizeof(int));
  if (!last) abort();
  for (int n = 0; n < ax.nodes; n++) {
    for (int w = 0; w < ax.words.count; w++) last[w] = NO_EVENT;
    for (int i = 0; i < node_events[n].count; i++) {
      int id = node_events[n].data[i];
      int w = ax.events.data[id].word;
      if (w < 0) continue;
      if (last[w] != NO_EVENT) graph_edge(graph, last[w], id, EDGE_PO_LOC, RULE_NONE);
      last[w] = id;
    }
  }
  free(last);
}

// Preserved program order. Each rule links an event only to its nearest
// partners and leaves the rest to transitivity through real events or extra
// vertices, which keeps the graph linear in the number of events.
typedef struct {
  int last_store;
  int_vec_t loads_since_store;
  int run_source;
  int_vec_t run;
  int run_entry;   // extra vertex that precedes every load of the current run
} word_order_t;

static void add_ppo(graph_t *graph) {
  word_order_t *per_word = calloc((size_t)ax.words.count + 1, sizeof(word_order_t));
  if (!per_word) abort();

  for (int n = 0; n < ax.nodes; n++) {
    int last_acquire = NO_EVENT;
    int last_release = NO_EVENT;
    int last_release_sc = NO_EVENT;
    int_vec_t since_release = {0};
    int fence_vertex[2][2];
    int_vec_t fence_pending[2][2];
    memset(fence_pending, 0, sizeof(fence_pending));
    for (int p = 0; p < 2; p++)
      for (int s = 0; s < 2; s++) fence_vertex[p][s] = -1;
    for (int w = 0; w < ax.words.count; w++) {
      per_word[w].last_store = NO_EVENT;
      per_word[w].loads_since_store.count = 0;
      per_word[w].run.count = 0;
      per_word[w].run_entry = -1;
    }

    for (int i = 0; i < node_events[n].count; i++) {
      int id = node_events[n].data[i];
      const event_t *e = &ax.events.data[id];

      // Fence: one extra vertex per (predecessor, successor) kind pair
      if (e->kind == SP_AX_FENCE) {
        for (int p = 0; p < 2; p++) {
          if (!(e->pred & (p ? SP_AX_SET_W : SP_AX_SET_R))) continue;
          for (int s = 0; s < 2; s++) {
            if (!(e->succ & (s ? SP_AX_SET_W : SP_AX_SET_R))) continue;
            int vertex = graph_extra(graph, id);
            for (int k = 0; k < fence_pending[p][s].count; k++) {
              graph_edge(graph, fence_pending[p][s].data[k], vertex, EDGE_PPO, RULE_FENCE);
            }
            fence_pending[p][s].count = 0;
            if (fence_vertex[p][s] >= 0) {
              graph_edge(graph, fence_vertex[p][s], vertex, EDGE_PPO, RULE_FENCE);
            }
            fence_vertex[p][s] = vertex;
          }
        }
        continue;
      }
      if (!is_access(e)) continue;

      // Fences before and after, where an AMO counts as R and as W
      for (int kind = 0; kind < 2; kind++) {
        if (!(kind ? e->writes : e->reads)) continue;
        for (int p = 0; p < 2; p++) {
          if (fence_vertex[p][kind] >= 0) {
            graph_edge(graph, fence_vertex[p][kind], id, EDGE_PPO, RULE_FENCE);
          }
        }
        for (int s = 0; s < 2; s++) VEC_PUSH(fence_pending[kind][s], id);
      }

      // Reservation pair, and a load of an atomic write of its own node
      if (e->pair != NO_EVENT) graph_edge(graph, e->pair, id, EDGE_PPO, RULE_PAIR);
      if (e->reads && e->source >= 0 && ax.events.data[e->source].node == n &&
          (ax.events.data[e->source].kind == SP_AX_SC || ax.events.data[e->source].kind == SP_AX_AMO)) {
        graph_edge(graph, e->source, id, EDGE_PPO, RULE_ATOMIC_READ);
      }

      // Acquire and release
      if (last_acquire != NO_EVENT) graph_edge(graph, last_acquire, id, EDGE_PPO, RULE_ACQUIRE);
      if (is_release(e)) {
        for (int k = 0; k < since_release.count; k++) {
          graph_edge(graph, since_release.data[k], id, EDGE_PPO, RULE_RELEASE);
        }
        if (last_release != NO_EVENT) graph_edge(graph, last_release, id, EDGE_PPO, RULE_RELEASE);
        since_release.count = 0;
      } else {
        VEC_PUSH(since_release, id);
      }
      if (is_acquire_sc(e) && last_release_sc != NO_EVENT) {
        graph_edge(graph, last_release_sc, id, EDGE_PPO, RULE_RCSC);
      }
      if (is_acquire(e)) last_acquire = id;
      if (is_release(e)) last_release = id;
      if (is_release_sc(e)) last_release_sc = id;

      // Same address
      if (e->word < 0) continue;
      word_order_t *order = &per_word[e->word];
      if (e->writes) {
        for (int k = 0; k < order->loads_since_store.count; k++) {
          graph_edge(graph, order->loads_since_store.data[k], id, EDGE_PPO, RULE_SAME_ADDR_STORE);
        }
        if (order->last_store != NO_EVENT) {
          graph_edge(graph, order->last_store, id, EDGE_PPO, RULE_SAME_ADDR_STORE);
        }
        order->last_store = id;
        order->loads_since_store.count = 0;
        order->run.count = 0;
        order->run_entry = -1;
        continue;
      }
      VEC_PUSH(order->loads_since_store, id);

      // Loads between two stores group into runs that read from one store,
      // and every load of a run precedes every load of the next run.
      if (order->run.count && order->run_source != e->source) {
        int vertex = graph_extra(graph, -1);
        for (int k = 0; k < order->run.count; k++) {
          graph_edge(graph, order->run.data[k], vertex, EDGE_PPO, RULE_SAME_ADDR_LOADS);
        }
        order->run.count = 0;
        order->run_entry = vertex;
      }
      if (!order->run.count) order->run_source = e->source;
      VEC_PUSH(order->run, id);
      if (order->run_entry >= 0) {
        graph_edge(graph, order->run_entry, id, EDGE_PPO, RULE_SAME_ADDR_LOADS);
      }
    }

    VEC_FREE(since_release);
    for (int p = 0; p < 2; p++)
      for (int s = 0; s < 2; s++) VEC_FREE(fence_pending[p][s]);
  }

  for (int w = 0; w < ax.words.count; w++) {
    VEC_FREE(per_word[w].loads_since_store);
    VEC_FREE(per_word[w].run);
  }
  free(per_word);
}

// Checking
static int in_shared(u64 addr) {
  for (int i = 0; i + 1 < ax.shared.count; i += 2) {
    if (addr >= ax.shared.data[i] && addr < ax.shared.data[i + 1]) return 1;
  }
  return 0;
}

static int compare_value(const void *a, const void *b) {
  u64 x = ax.events.data[*(const int *)a].write;
  u64 y = ax.events.data[*(const int *)b].write;
  return x < y ? -1 : x > y;
}

static int store_with_value(const word_t *word, u64 value) {
  int lo = 0, hi = word->by_value.count - 1;
  while (lo <= hi) {
    int mid = (lo + hi) / 2;
    u64 v = ax.events.data[word->by_value.data[mid]].write;
    if (v == value) return word->by_value.data[mid];
    if (v < value) lo = mid + 1; else hi = mid - 1;
  }
  return NO_EVENT;
}

// Judged words
static int classify_words(int *judged_count) {
  for (int i = 0; i < ax.events.count; i++) {
    event_t *e = &ax.events.data[i];
    if (!is_access(e)) continue;
    if (e->size == 8 && (e->pa & 7) == 0) {
      int index = word_of(e->pa, 1);
      VEC_PUSH(ax.words.data[index].accesses, i);
    } else {
      for (u64 a = e->pa & ~7ull; a < e->pa + (u64)e->size; a += 8) {
        int index = word_of(a, 1);
        ax.words.data[index].broken = 1;
      }
    }
  }

  int result = SP_AX_ALLOWED;
  *judged_count = 0;
  for (int w = 0; w < ax.words.count; w++) {
    word_t *word = &ax.words.data[w];
    int wanted = ax.shared.count ? in_shared(word->addr) : 1;
    if (!wanted || !word->accesses.count) continue;
    const char *reason = word->broken ? "it has a sub-word or unaligned access" : NULL;
    for (int i = 0; i < word->accesses.count; i++) {
      int id = word->accesses.data[i];
      if (ax.events.data[id].writes) {
        VEC_PUSH(word->stores, id);
        VEC_PUSH(word->by_value, id);
        if (ax.events.data[id].write == word->init) reason = "a store writes its initial value";
      }
    }
    if (word->by_value.count) {
      qsort(word->by_value.data, (size_t)word->by_value.count, sizeof(int), compare_value);
    }
    for (int i = 1; i < word->by_value.count; i++) {
      if (ax.events.data[word->by_value.data[i]].write ==
          ax.events.data[word->by_value.data[i - 1]].write) {
        reason = "two stores write the same value";
      }
    }
    if (reason) {
      if (ax.shared.count) {
        say("undecided: shared word 0x%llx cannot be judged because %s\n", word->addr, reason);
        result = SP_AX_UNDECIDED;
      }
      word->stores.count = 0;
      word->by_value.count = 0;
      continue;
    }
    word->judged = 1;
    ++*judged_count;
    for (int i = 0; i < word->accesses.count; i++) ax.events.data[word->accesses.data[i]].word = w;
  }
  return result;
}

// Reads-from by value
static int derive_reads_from(void) {
  for (int w = 0; w < ax.words.count; w++) {
    const word_t *word = &ax.words.data[w];
    if (!word->judged) continue;
    for (int i = 0; i < word->accesses.count; i++) {
      int id = word->accesses.data[i];
      event_t *e = &ax.events.data[id];
      if (!e->reads) continue;
      if (e->read == word->init) {
        e->source = INIT_STORE;
        continue;
      }
      e->source = store_with_value(word, e->read);
      if (e->source == NO_EVENT) {
        say("forbidden: load value axiom\n  ");
        if (report) describe_event(report, id);
        say("\n  read a value that no store to the word wrote and that is not its initial value "
            "0x%llx\n", word->init);
        return SP_AX_FORBIDDEN;
      }
    }
  }
  return SP_AX_ALLOWED;
}

// Coherence order from the L2's serialization
static int derive_coherence(void) {
  int *cursor = calloc((size_t)ax.words.count * (size_t)ax.nodes + 1, sizeof(int));
  int **node_stores = calloc((size_t)ax.words.count + 1, sizeof(int *));
  int *node_store_count = calloc((size_t)ax.words.count * (size_t)ax.nodes + 1, sizeof(int));
  char *placed = calloc((size_t)ax.events.count + 1, 1);
  if (!cursor || !node_stores || !node_store_count || !placed) abort();
  int result = SP_AX_ALLOWED;

  // Stores of each node to each word, in program order, node after node
  for (int w = 0; w < ax.words.count; w++) {
    const word_t *word = &ax.words.data[w];
    if (!word->judged) continue;
    node_stores[w] = malloc(((size_t)word->stores.count + 1) * sizeof(int));
    if (!node_stores[w]) abort();
    for (int i = 0; i < word->stores.count; i++) {
      node_store_count[w * ax.nodes + ax.events.data[word->stores.data[i]].node]++;
    }
    int offset = 0;
    for (int n = 0; n < ax.nodes; n++) {
      cursor[w * ax.nodes + n] = offset;
      offset += node_store_count[w * ax.nodes + n];
    }
    int *fill = malloc(((size_t)ax.nodes) * sizeof(int));
    if (!fill) abort();
    for (int n = 0; n < ax.nodes; n++) fill[n] = cursor[w * ax.nodes + n];
    for (int i = 0; i < word->stores.count; i++) {
      int id = word->stores.data[i];
      node_stores[w][fill[ax.events.data[id].node]++] = id;
    }
    free(fill);
  }

  for (int m = 0; m < ax.messages.count && result == SP_AX_ALLOWED; m++) {
    const coherence_msg_t *message = &ax.messages.data[m];
    int *slot = map_slot(&ax.word_index, message->word, 0);
    if (!slot || *slot < 0 || !ax.words.data[*slot].judged) continue;
    int w = *slot;
    word_t *word = &ax.words.data[w];
    u64 last_value = word->co_last == NO_EVENT ? word->init : ax.events.data[word->co_last].write;
    if (message->value == last_value) continue;

    int store = message->value == word->init ? INIT_STORE : store_with_value(word, message->value);
    if (store >= 0 && !placed[store] && ax.events.data[store].node == message->node) {
      int key = w * ax.nodes + message->node;
      for (;;) {
        int next = node_stores[w][cursor[key]++];
        placed[next] = 1;
        if (word->co_last == NO_EVENT) word->co_first = next;
        else ax.events.data[word->co_last].co_next = next;
        word->co_last = next;
        if (next == store) break;
      }
      continue;
    }

    say("forbidden: coherence message %d, word 0x%llx from node %d with value 0x%llx: ", m,
        message->word, message->node, message->value);
    if (store == NO_EVENT) {
      say("no store wrote this value\n");
    } else if (store == INIT_STORE || placed[store]) {
      say("an older value than the latest store ");
      if (report) describe_event(report, word->co_last);
      say(", so that store was lost\n");
    } else {
      say("this node never wrote it and its writer had not sent it yet\n  ");
      if (report) describe_event(report, store);
      say("\n");
    }
    result = SP_AX_FORBIDDEN;
  }

  for (int w = 0; w < ax.words.count && result == SP_AX_ALLOWED; w++) {
    const word_t *word = &ax.words.data[w];
    if (!word->judged) continue;
    for (int i = 0; i < word->stores.count; i++) {
      if (placed[word->stores.data[i]]) continue;
      say("undecided: the L2 never received this store, so its coherence order is unknown\n  ");
      if (report) describe_event(report, word->stores.data[i]);
      say("\n");
      result = SP_AX_UNDECIDED;
      break;
    }
  }

  for (int w = 0; w < ax.words.count; w++) free(node_stores[w]);
  free(node_stores);
  free(node_store_count);
  free(cursor);
  free(placed);
  return result;
}

static int check_axioms(int judged_words) {
  graph_t graph;
  int_vec_t path = {0};
  int result = SP_AX_ALLOWED;

  // Coherence per location: po-loc, rf, co and fr
  graph_init(&graph);
  add_po_loc(&graph);
  add_communication(&graph, 0);
  if (graph_find_cycle(&graph, &path)) {
    say("forbidden: coherence axiom, a cycle in po-loc, rf, co and fr\n");
    if (report) write_cycle(report, &graph, &path);
    result = SP_AX_FORBIDDEN;
  }
  graph_free(&graph);
  if (result == SP_AX_ALLOWED) result = check_reservations();

  // Global memory order: ppo, rfe, co and fr
  if (result == SP_AX_ALLOWED) {
    graph_init(&graph);
    add_ppo(&graph);
    add_communication(&graph, 1);
    path.count = 0;
    if (graph_find_cycle(&graph, &path)) {
      say("forbidden: global memory order axiom, a cycle in ppo, rfe, co and fr\n");
      if (report) write_cycle(report, &graph, &path);
      result = SP_AX_FORBIDDEN;
    } else {
      int accessed = 0;
      for (int w = 0; w < ax.words.count; w++) {
        accessed += ax.words.data[w].accesses.count > 0 || ax.words.data[w].broken;
      }
      say("allowed: %d events on %d nodes, %d judged words, %d words not judged, "
          "%d coherence messages, %d ordering edges\n",
          ax.events.count, ax.nodes, judged_words, accessed - judged_words, ax.messages.count,
          graph.edges.count);
    }
    graph_free(&graph);
  }
  VEC_FREE(path);
  return result;
}

int sp_ax_check(const char *path) {
  if (!report_open(path)) return SP_AX_UNDECIDED;
  int result = SP_AX_ALLOWED;
  int judged = 0;

  // The word table is rebuilt from the events, so a check can run again
  for (int w = 0; w < ax.words.count; w++) {
    word_t *word = &ax.words.data[w];
    word->accesses.count = 0;
    word->stores.count = 0;
    word->by_value.count = 0;
    word->broken = 0;
    word->judged = 0;
    word->co_first = NO_EVENT;
    word->co_last = NO_EVENT;
  }
  for (int i = 0; i < ax.events.count; i++) {
    ax.events.data[i].word = -1;
    ax.events.data[i].source = NO_EVENT;
    ax.events.data[i].co_next = NO_EVENT;
  }

  if (ax.bad_call) {
    say("undecided: %s\n", ax.bad_reason);
    result = SP_AX_UNDECIDED;
  }
  if (result == SP_AX_ALLOWED) result = classify_words(&judged);
  if (result == SP_AX_ALLOWED && !judged) {
    say("undecided: no word could be judged\n");
    result = SP_AX_UNDECIDED;
  }
  if (result == SP_AX_ALLOWED) result = derive_reads_from();
  if (result == SP_AX_ALLOWED) result = derive_coherence();
  if (result == SP_AX_ALLOWED) {
    build_node_events();
    pair_reservations();
    result = check_axioms(judged);
    free_node_events();
  }

  if (fclose(report) != 0) result = SP_AX_UNDECIDED;
  report = NULL;
  return result;
}

// Litmus files
#define LIT_MAX_LOCATIONS 8
#define LIT_MAX_RESULTS 4096

typedef struct {
  int kind;
  int ord;
  int pred;
  int succ;
  int location;
  int amo_op;
  u64 value;
} lit_op_t;

static struct {
  char name[64];
  int nodes;
  int ops[SP_LIT_MAX_NODES];
  lit_op_t op[SP_LIT_MAX_NODES][SP_LIT_MAX_OPS];
  char location_name[LIT_MAX_LOCATIONS][32];
  int locations;
  int loads;
  int load_node[SP_LIT_MAX_OUTCOME];
  int load_index[SP_LIT_MAX_OUTCOME];
  int finals;
  int final_location[LIT_MAX_LOCATIONS];
  int results;
  u64 result_values[LIT_MAX_RESULTS][SP_LIT_MAX_OUTCOME];
  int result_forbidden[LIT_MAX_RESULTS];
  u64 outcome[SP_LIT_MAX_OUTCOME];
} lit;

static int lit_location(const char *name) {
  for (int i = 0; i < lit.locations; i++) {
    if (!strcmp(lit.location_name[i], name)) return i;
  }
  if (lit.locations == LIT_MAX_LOCATIONS || strlen(name) >= sizeof(lit.location_name[0])) return -1;
  if (!isalpha((unsigned char)name[0])) return -1;
  strcpy(lit.location_name[lit.locations], name);
  return lit.locations++;
}

static int parse_set(const char *text, int *set) {
  if (!strcmp(text, "r")) *set = SP_AX_SET_R;
  else if (!strcmp(text, "w")) *set = SP_AX_SET_W;
  else if (!strcmp(text, "rw")) *set = SP_AX_SET_R | SP_AX_SET_W;
  else return 0;
  return 1;
}

static int parse_ord(const char *suffix, int *ord) {
  static const char *names[] = {"", ".acq_pc", ".acq_sc", ".rel_pc", ".rel_sc", ".acq_rel"};
  for (int i = 0; i <= SP_AX_ORD_ACQ_REL; i++) {
    if (!strcmp(suffix, names[i])) {
      *ord = i;
      return 1;
    }
  }
  return 0;
}

// AMO operation suffix, swap when there is none
static const char *parse_amo_op(const char *suffix, int *amo_op) {
  static const struct {
    const char *name;
    int op;
  } ops[] = {{".swap", SP_LIT_AMO_SWAP}, {".add", SP_LIT_AMO_ADD}};
  *amo_op = SP_LIT_AMO_SWAP;
  for (size_t i = 0; i < sizeof(ops) / sizeof(ops[0]); i++) {
    size_t length = strlen(ops[i].name);
    if (!strncmp(suffix, ops[i].name, length) && (suffix[length] == 0 || suffix[length] == '.')) {
      *amo_op = ops[i].op;
      return suffix + length;
    }
  }
  return suffix;
}

static int parse_number(const char *text, u64 *value) {
  char *end;
  if (!text || !*text) return 0;
  *value = strtoull(text, &end, 0);
  return *end == 0;
}

static int lit_error(const char *path, int line, const char *what) {
  fprintf(stderr, "%s:%d: %s\n", path, line, what);
  return 1;
}

// A store, an SC or an AMO swap writes the value on its line
static int lit_constant_writer(const lit_op_t *op) {
  return op->kind == SP_AX_STORE || op->kind == SP_AX_SC ||
         (op->kind == SP_AX_AMO && op->amo_op == SP_LIT_AMO_SWAP);
}

// Whether value is the initial zero, a constant written to the location, or
// one of them plus the operands of some of the AMO adds to it
static int lit_value_possible(int location, u64 value, int from, u64 added) {
  for (int n = from / SP_LIT_MAX_OPS; n < lit.nodes; n++) {
    for (int k = n == from / SP_LIT_MAX_OPS ? from % SP_LIT_MAX_OPS : 0; k < lit.ops[n]; k++) {
      const lit_op_t *op = &lit.op[n][k];
      if (op->kind == SP_AX_AMO && op->amo_op == SP_LIT_AMO_ADD && op->location == location &&
          lit_value_possible(location, value, n * SP_LIT_MAX_OPS + k + 1, added + op->value)) {
        return 1;
      }
    }
  }
  if (value == added) return 1;
  for (int n = 0; n < lit.nodes; n++) {
    for (int k = 0; k < lit.ops[n]; k++) {
      const lit_op_t *op = &lit.op[n][k];
      if (lit_constant_writer(op) && op->location == location && op->value + added == value) return 1;
    }
  }
  return 0;
}

int sp_lit_load(const char *path) {
  FILE *file = fopen(path, "r");
  if (!file) {
    fprintf(stderr, "%s: cannot open\n", path);
    return 1;
  }
  memset(&lit, 0, sizeof(lit));
  char text[512];
  int line = 0;
  int error = 0;
  int outcome_length = -1;

  while (!error && fgets(text, sizeof(text), file)) {
    line++;
    char *hash = strchr(text, '#');
    if (hash) *hash = 0;
    char *word[SP_LIT_MAX_OUTCOME + 2];
    int words = 0;
    for (char *token = strtok(text, " \t\r\n"); token; token = strtok(NULL, " \t\r\n")) {
      if (words == SP_LIT_MAX_OUTCOME + 2) {
        error = lit_error(path, line, "too many fields");
        break;
      }
      word[words++] = token;
    }
    if (error || !words) continue;

    if (!strcmp(word[0], "litmus")) {
      if (words != 2 || lit.name[0] || strlen(word[1]) >= sizeof(lit.name)) {
        error = lit_error(path, line, "expected one name line: litmus NAME");
      } else {
        strcpy(lit.name, word[1]);
      }
    } else if (!strcmp(word[0], "node")) {
      if (words != 1 || lit.nodes == SP_LIT_MAX_NODES || outcome_length >= 0) {
        error = lit_error(path, line, "node line misplaced or too many nodes");
      } else {
        lit.nodes++;
      }
    } else if (!strcmp(word[0], "final")) {
      if (outcome_length >= 0 || lit.finals) {
        error = lit_error(path, line, "final line must come once, before the outcomes");
      }
      for (int i = 1; i < words && !error; i++) {
        int location = lit_location(word[i]);
        if (location < 0 || lit.loads + lit.finals == SP_LIT_MAX_OUTCOME) {
          error = lit_error(path, line, "bad final location");
        } else {
          lit.final_location[lit.finals++] = location;
        }
      }
    } else if (!strcmp(word[0], "allowed") || !strcmp(word[0], "forbidden")) {
      if (outcome_length < 0) outcome_length = lit.loads + lit.finals;
      if (words - 1 != outcome_length || lit.results == LIT_MAX_RESULTS) {
        error = lit_error(path, line, "outcome has the wrong number of values");
        break;
      }
      for (int i = 0; i < outcome_length && !error; i++) {
        if (!parse_number(word[i + 1], &lit.result_values[lit.results][i])) {
          error = lit_error(path, line, "bad outcome value");
        }
      }
      lit.result_forbidden[lit.results] = word[0][0] == 'f';
      for (int r = 0; r < lit.results && !error; r++) {
        if (!memcmp(lit.result_values[r], lit.result_values[lit.results],
                    (size_t)outcome_length * sizeof(u64))) {
          error = lit_error(path, line, "outcome listed twice");
        }
      }
      lit.results++;
    } else {
      // Op of the current node
      if (!lit.nodes || outcome_length >= 0 || lit.finals) {
        error = lit_error(path, line, "op outside a node");
        break;
      }
      int node = lit.nodes - 1;
      if (lit.ops[node] == SP_LIT_MAX_OPS) {
        error = lit_error(path, line, "too many ops");
        break;
      }
      lit_op_t *op = &lit.op[node][lit.ops[node]];
      memset(op, 0, sizeof(*op));
      int ok;
      if (!strcmp(word[0], "fence")) {
        op->kind = SP_AX_FENCE;
        ok = words == 3 && parse_set(word[1], &op->pred) && parse_set(word[2], &op->succ);
      } else if (!strncmp(word[0], "ld", 2)) {
        op->kind = SP_AX_LOAD;
        ok = words == 2 && parse_ord(word[0] + 2, &op->ord) &&
             (op->location = lit_location(word[1])) >= 0 &&
             lit.loads + lit.finals < SP_LIT_MAX_OUTCOME;
        if (ok) {
          lit.load_node[lit.loads] = node;
          lit.load_index[lit.loads++] = lit.ops[node];
        }
      } else if (!strncmp(word[0], "lr", 2)) {
        op->kind = SP_AX_LR;
        ok = words == 2 && parse_ord(word[0] + 2, &op->ord) &&
             (op->location = lit_location(word[1])) >= 0 &&
             lit.loads + lit.finals < SP_LIT_MAX_OUTCOME;
        if (ok) {
          lit.load_node[lit.loads] = node;
          lit.load_index[lit.loads++] = lit.ops[node];
        }
      } else if (!strncmp(word[0], "st", 2) || !strncmp(word[0], "sc", 2) ||
                 !strncmp(word[0], "amo", 3)) {
        int amo = word[0][0] == 'a';
        int sc = word[0][1] == 'c';
        const char *suffix = amo ? parse_amo_op(word[0] + 3, &op->amo_op) : word[0] + 2;
        op->kind = amo ? SP_AX_AMO : sc ? SP_AX_SC : SP_AX_STORE;
        ok = words == 3 && parse_ord(suffix, &op->ord) &&
             (op->location = lit_location(word[1])) >= 0 && parse_number(word[2], &op->value) &&
             op->value != 0 && (!(amo || sc) || lit.loads + lit.finals < SP_LIT_MAX_OUTCOME);
        if (ok && (amo || sc)) {
          lit.load_node[lit.loads] = node;
          lit.load_index[lit.loads++] = lit.ops[node];
        }
      } else {
        ok = 0;
      }
      if (!ok) {
        error = lit_error(path, line,
                          "expected ld[.ORD] LOC, st[.ORD] LOC VALUE, lr[.ORD] LOC, sc[.ORD] LOC VALUE, "
                          "amo[.OP][.ORD] LOC VALUE or fence SET SET");
        break;
      }
      lit.ops[node]++;
    }
  }
  fclose(file);
  if (error) return 1;

  // Whole-file checks
  if (!lit.name[0] || !lit.nodes || !lit.results) {
    return lit_error(path, line, "needs a litmus line, nodes and outcomes");
  }
  for (int n = 0; n < lit.nodes; n++) {
    for (int i = 0; i < lit.ops[n]; i++) {
      const lit_op_t *a = &lit.op[n][i];
      if (!lit_constant_writer(a)) continue;
      for (int m = 0; m < lit.nodes; m++) {
        for (int j = 0; j < lit.ops[m]; j++) {
          const lit_op_t *b = &lit.op[m][j];
          if ((m != n || j != i) && lit_constant_writer(b) && b->location == a->location &&
              b->value == a->value) {
            return lit_error(path, line, "two stores to one location write the same value");
          }
        }
      }
    }
  }
  for (int r = 0; r < lit.results; r++) {
    for (int i = 0; i < lit.loads + lit.finals; i++) {
      u64 value = lit.result_values[r][i];
      if (i < lit.loads && lit.op[lit.load_node[i]][lit.load_index[i]].kind == SP_AX_SC) {
        if (value > 1) return lit_error(path, line, "an SC result must be 0 (success) or 1");
        continue;
      }
      int location = i < lit.loads ? lit.op[lit.load_node[i]][lit.load_index[i]].location
                                   : lit.final_location[i - lit.loads];
      if (!lit_value_possible(location, value, 0, 0)) {
        return lit_error(path, line, "an outcome holds a value no store writes");
      }
    }
  }
  return 0;
}

const char *sp_lit_name(void) { return lit.name; }
int sp_lit_nodes(void) { return lit.nodes; }

int sp_lit_ops(int node) { return node >= 0 && node < lit.nodes ? lit.ops[node] : 0; }

void sp_lit_op(int node, int index, int *kind, int *ord, int *pred, int *succ,
               unsigned long long *addr, unsigned long long *value) {
  lit_op_t op;
  memset(&op, 0, sizeof(op));
  op.kind = -1;
  if (node >= 0 && node < lit.nodes && index >= 0 && index < lit.ops[node]) op = lit.op[node][index];
  *kind = op.kind;
  *ord = op.ord;
  *pred = op.pred;
  *succ = op.succ;
  *addr = (u64)op.location * 64;
  *value = op.value;
}

int sp_lit_amo_op(int node, int index) {
  int valid = node >= 0 && node < lit.nodes && index >= 0 && index < lit.ops[node];
  return valid ? lit.op[node][index].amo_op : -1;
}

int sp_lit_loads(void) { return lit.loads; }

void sp_lit_load_at(int position, int *node, int *index) {
  int valid = position >= 0 && position < lit.loads;
  *node = valid ? lit.load_node[position] : -1;
  *index = valid ? lit.load_index[position] : -1;
}

int sp_lit_finals(void) { return lit.finals; }

unsigned long long sp_lit_final_addr(int position) {
  return position >= 0 && position < lit.finals ? (u64)lit.final_location[position] * 64 : ~0ull;
}

int sp_lit_is_forbidden(const unsigned long long *outcome) {
  int length = lit.loads + lit.finals;
  for (int r = 0; r < lit.results; r++) {
    if (!memcmp(lit.result_values[r], outcome, (size_t)length * sizeof(u64))) {
      return lit.result_forbidden[r];
    }
  }
  return 2;
}

void sp_lit_outcome_set(int position, unsigned long long value) {
  if (position >= 0 && position < SP_LIT_MAX_OUTCOME) lit.outcome[position] = value;
}

int sp_lit_outcome_forbidden(void) { return sp_lit_is_forbidden(lit.outcome); }
