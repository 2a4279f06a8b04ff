// Self-test of the axiomatic checker

#include <dirent.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "sp_axiom.h"

typedef unsigned long long u64;

#define CASE_BASE 0x1000ull
#define MAX_LOCATIONS 16
#define MAX_EVENTS 64

static int failures;

static void fail(const char *format, ...) {
  va_list args;
  va_start(args, format);
  printf("FAIL ");
  vprintf(format, args);
  printf("\n");
  va_end(args);
  failures++;
}

// File lists, sorted so that the order is the same on every machine
static int compare_names(const void *a, const void *b) {
  return strcmp(*(char *const *)a, *(char *const *)b);
}

static int list_files(const char *folder, const char *suffix, char ***names) {
  DIR *dir = opendir(folder);
  int count = 0;
  *names = NULL;
  if (!dir) return -1;
  for (struct dirent *entry; (entry = readdir(dir));) {
    size_t length = strlen(entry->d_name);
    if (length <= strlen(suffix) || strcmp(entry->d_name + length - strlen(suffix), suffix)) continue;
    *names = realloc(*names, (size_t)(count + 1) * sizeof(char *));
    (*names)[count] = malloc(strlen(folder) + length + 2);
    sprintf((*names)[count++], "%s/%s", folder, entry->d_name);
  }
  closedir(dir);
  qsort(*names, (size_t)count, sizeof(char *), compare_names);
  return count;
}

// Hand-written executions
//
//   expect allowed|forbidden|undecided
//   shared LOC...            only these words are judged
//   init LOC VALUE
//   node                     starts the next node
//   ld[.ORD] LOC[+OFFSET][/SIZE] VALUE
//   st[.ORD] LOC[+OFFSET][/SIZE] VALUE
//   lr[.ORD] LOC READ
//   sc[.ORD] LOC VALUE ok|fail
//   amo[.ORD] LOC READ WRITTEN
//   op KIND LOC VALUE        any kind through sp_ax_op
//   fence PRED SUCC
//   co NODE LOC VALUE        the L2 received LOC's value from NODE
static char case_locations[MAX_LOCATIONS][32];
static int case_location_count;

static int case_location(const char *text, u64 *addr, int *size) {
  char name[32];
  unsigned offset = 0, bytes = 8;
  size_t length = strcspn(text, "+/");
  if (length == 0 || length >= sizeof(name)) return 0;
  memcpy(name, text, length);
  name[length] = 0;
  const char *rest = text + length;
  if (*rest == '+') {
    char *end;
    offset = (unsigned)strtoul(rest + 1, &end, 0);
    rest = end;
  }
  if (*rest == '/') {
    char *end;
    bytes = (unsigned)strtoul(rest + 1, &end, 0);
    rest = end;
  }
  if (*rest) return 0;
  int index = 0;
  while (index < case_location_count && strcmp(case_locations[index], name)) index++;
  if (index == case_location_count) {
    if (index == MAX_LOCATIONS) return 0;
    strcpy(case_locations[case_location_count++], name);
  }
  *addr = CASE_BASE + 64ull * (u64)index + offset;
  if (size) *size = (int)bytes;
  return 1;
}

static int ord_of(const char *suffix) {
  static const char *names[] = {"", ".acq_pc", ".acq_sc", ".rel_pc", ".rel_sc", ".acq_rel"};
  for (int i = 0; i < 6; i++) {
    if (!strcmp(suffix, names[i])) return i;
  }
  return -1;
}

static int set_of(const char *text) {
  if (!strcmp(text, "r")) return SP_AX_SET_R;
  if (!strcmp(text, "w")) return SP_AX_SET_W;
  if (!strcmp(text, "rw")) return SP_AX_SET_R | SP_AX_SET_W;
  return -1;
}

// Feeds one case to the checker and returns its expected answer, or -1
static int run_case_file(const char *path) {
  FILE *file = fopen(path, "r");
  if (!file) return -1;
  char text[256];
  int expect = -1, nodes = 0, line = 0, bad = 0;
  case_location_count = 0;

  // Node count first, because sp_ax_init needs it
  while (fgets(text, sizeof(text), file)) {
    if (!strncmp(text, "node", 4)) nodes++;
  }
  rewind(file);
  sp_ax_init(nodes);
  int node = -1;

  while (!bad && fgets(text, sizeof(text), file)) {
    line++;
    char *hash = strchr(text, '#');
    if (hash) *hash = 0;
    char *word[8];
    int words = 0;
    for (char *token = strtok(text, " \t\r\n"); token && words < 8; token = strtok(NULL, " \t\r\n")) {
      word[words++] = token;
    }
    if (!words) continue;
    u64 addr = 0, value = 0;
    int size = 8;
    char *end = NULL;

    if (!strcmp(word[0], "expect") && words == 2) {
      expect = !strcmp(word[1], "allowed")     ? SP_AX_ALLOWED
               : !strcmp(word[1], "forbidden") ? SP_AX_FORBIDDEN
               : !strcmp(word[1], "undecided") ? SP_AX_UNDECIDED
                                               : -1;
      bad = expect < 0;
    } else if (!strcmp(word[0], "shared") && words >= 2) {
      for (int i = 1; i < words && !bad; i++) {
        bad = !case_location(word[i], &addr, NULL);
        sp_ax_shared(addr, addr + 8);
      }
    } else if (!strcmp(word[0], "init") && words == 3) {
      bad = !case_location(word[1], &addr, NULL);
      value = strtoull(word[2], &end, 0);
      bad |= *end != 0;
      sp_ax_init_word(addr, value);
    } else if (!strcmp(word[0], "node") && words == 1) {
      node++;
    } else if (!strcmp(word[0], "co") && words == 4) {
      int from = (int)strtol(word[1], &end, 0);
      bad = *end != 0 || !case_location(word[2], &addr, NULL);
      value = strtoull(word[3], &end, 0);
      bad |= *end != 0;
      sp_ax_coherence(from, addr, value);
    } else if (!strcmp(word[0], "fence") && words == 3 && node >= 0) {
      int pred = set_of(word[1]), succ = set_of(word[2]);
      bad = pred < 0 || succ < 0;
      sp_ax_op(node, SP_AX_FENCE, SP_AX_ORD_NONE, pred, succ, 0, 0, 0);
    } else if ((!strncmp(word[0], "ld", 2) || !strncmp(word[0], "st", 2)) && words == 3 &&
               node >= 0) {
      int kind = word[0][0] == 'l' ? SP_AX_LOAD : SP_AX_STORE;
      int ord = ord_of(word[0] + 2);
      bad = ord < 0 || !case_location(word[1], &addr, &size);
      value = strtoull(word[2], &end, 0);
      bad |= *end != 0;
      sp_ax_op(node, kind, ord, 0, 0, addr, size, value);
    } else if (!strcmp(word[0], "op") && words == 4 && node >= 0) {
      int kind = (int)strtol(word[1], &end, 0);
      bad = *end != 0 || !case_location(word[2], &addr, &size);
      value = strtoull(word[3], &end, 0);
      bad |= *end != 0;
      sp_ax_op(node, kind, 0, 0, 0, addr, size, value);
    } else if ((!strncmp(word[0], "lr", 2) || !strncmp(word[0], "sc", 2) ||
                !strncmp(word[0], "amo", 3)) && node >= 0) {
      int kind = word[0][0] == 'l' ? SP_AX_LR : word[0][0] == 's' ? SP_AX_SC : SP_AX_AMO;
      int ord = ord_of(word[0] + (kind == SP_AX_AMO ? 3 : 2));
      u64 second = 0;
      int success = 1;
      bad = ord < 0 || words != (kind == SP_AX_LR ? 3 : 4) || !case_location(word[1], &addr, &size);
      if (!bad) {
        value = strtoull(word[2], &end, 0);
        bad = *end != 0;
      }
      if (!bad && kind == SP_AX_SC) {
        success = !strcmp(word[3], "ok");
        bad = !success && strcmp(word[3], "fail");
      } else if (!bad && kind == SP_AX_AMO) {
        second = strtoull(word[3], &end, 0);
        bad = *end != 0;
      }
      if (kind == SP_AX_SC) sp_ax_atomic(node, kind, ord, addr, size, 0, value, success);
      else sp_ax_atomic(node, kind, ord, addr, size, value, second, 1);
    } else {
      bad = 1;
    }
  }
  fclose(file);
  if (bad) {
    printf("FAIL %s:%d: cannot parse\n", path, line);
    return -1;
  }
  return expect;
}

static void run_cases(const char *folder, int *cases, int *counts) {
  char **names;
  int count = list_files(folder, ".ax", &names);
  if (count <= 0) {
    fail("no execution cases in %s", folder);
    return;
  }
  for (int i = 0; i < count; i++) {
    char report[] = "build/axiom/case.report";
    int expect = run_case_file(names[i]);
    if (expect < 0) {
      fail("%s: no valid expect line", names[i]);
      continue;
    }
    int answer = sp_ax_check(report);
    static const char *answers[] = {"allowed", "forbidden", "undecided"};
    const char *got = answer >= 0 && answer <= 2 ? answers[answer] : "bad answer";
    if (answer != expect) {
      fail("%s: answered %s", names[i], got);
      FILE *in = fopen(report, "r");
      for (int c; in && (c = fgetc(in)) != EOF;) putchar(c);
      if (in) fclose(in);
    } else {
      counts[expect]++;
    }
    (*cases)++;
    free(names[i]);
  }
  free(names);
}

// Litmus outcomes
//
// For every choice of load values and every coherence order, the checker's
// answer is compared with a second, plain implementation of the model. It
// searches for a global memory order that keeps every pairwise ppo rule and in
// which each load returns the value that the load value axiom gives.
typedef struct {
  int node;
  int kind;
  int ord;
  int pred;
  int succ;
  int location;
  int amo_op;
  u64 operand;   // the file's value: written by a store, SC or AMO swap, added by an AMO add
  u64 value;     // written in the execution under check
  int success;   // of an SC
} lit_event_t;

static lit_event_t events[MAX_EVENTS];
static int event_count;
static int node_count;
static int collect_outcomes;
static int load_event[SP_LIT_MAX_OUTCOME];  // loads, LRs and AMOs
static int load_source[SP_LIT_MAX_OUTCOME];
static int loads;
static int outcome_event[SP_LIT_MAX_OUTCOME];
static int outcome_events;
static int sc_event[SP_LIT_MAX_OUTCOME];
static int sc_count;
static int repeated_values;
static int location_count;
static int stores_of[MAX_LOCATIONS][MAX_EVENTS];
static int store_count[MAX_LOCATIONS];
static int co[MAX_LOCATIONS][MAX_EVENTS];
static int co_rank[MAX_EVENTS];
static u64 load_value[SP_LIT_MAX_OUTCOME];
static int ppo[MAX_EVENTS][MAX_EVENTS];

static int acquire(int ord) { return ord == SP_AX_ORD_ACQ_PC || ord == SP_AX_ORD_ACQ_SC || ord == SP_AX_ORD_ACQ_REL; }
static int release(int ord) { return ord == SP_AX_ORD_REL_PC || ord == SP_AX_ORD_REL_SC || ord == SP_AX_ORD_ACQ_REL; }
static int acquire_sc(int ord) { return ord == SP_AX_ORD_ACQ_SC || ord == SP_AX_ORD_ACQ_REL; }
static int release_sc(int ord) { return ord == SP_AX_ORD_REL_SC || ord == SP_AX_ORD_ACQ_REL; }

static u64 value_read(int e) {
  for (int i = 0; i < loads; i++) {
    if (load_event[i] == e) return load_value[i];
  }
  return 0;
}

static int reads(const lit_event_t *x) {
  return x->kind == SP_AX_LOAD || x->kind == SP_AX_LR || x->kind == SP_AX_AMO;
}

static int writes(const lit_event_t *x) {
  return x->kind == SP_AX_STORE || x->kind == SP_AX_AMO || (x->kind == SP_AX_SC && x->success);
}

static int in_set(const lit_event_t *x, int set) {
  return (reads(x) && (set & SP_AX_SET_R)) || (writes(x) && (set & SP_AX_SET_W));
}

// LR paired with a successful SC, or -1
static int paired_lr(int sc) {
  if (events[sc].kind != SP_AX_SC || !events[sc].success) return -1;
  for (int k = sc - 1; k >= 0 && events[k].node == events[sc].node; k--) {
    if (events[k].kind == SP_AX_SC) return -1;
    if (events[k].kind == SP_AX_LR) return k;
  }
  return -1;
}

// Pairwise ppo, one rule at a time
static void build_dense_ppo(void) {
  memset(ppo, 0, sizeof(ppo));
  for (int a = 0; a < event_count; a++) {
    for (int b = a + 1; b < event_count; b++) {
      const lit_event_t *x = &events[a], *y = &events[b];
      if (x->node != y->node || !(reads(x) || writes(x)) || !(reads(y) || writes(y))) continue;
      int same = x->location == y->location;
      int ordered = same && writes(y);
      if (same && reads(x) && !writes(x) && reads(y) && !writes(y) && value_read(a) != value_read(b)) {
        int store_between = 0;
        for (int k = a + 1; k < b; k++) {
          if (writes(&events[k]) && events[k].location == x->location) store_between = 1;
        }
        ordered |= !store_between;
      }
      if (same && (x->kind == SP_AX_SC || x->kind == SP_AX_AMO) && writes(x) && reads(y) &&
          value_read(b) == x->value) {
        ordered = 1;
      }
      ordered |= paired_lr(b) == a;
      for (int f = a + 1; f < b; f++) {
        if (events[f].kind == SP_AX_FENCE && in_set(x, events[f].pred) &&
            in_set(y, events[f].succ)) {
          ordered = 1;
        }
      }
      ordered |= acquire(x->ord) || release(y->ord) || (release_sc(x->ord) && acquire_sc(y->ord));
      ppo[a][b] = ordered;
    }
  }
}

// Search for a global memory order, with the set of placed events as state
#define SEEN_SLOTS (1 << 16)
static u64 seen[SEEN_SLOTS];
static int seen_used[SEEN_SLOTS];

static int seen_before(u64 placed) {
  unsigned slot = (unsigned)((placed * 0x9e3779b97f4a7c15ull) >> 48);
  while (seen_used[slot]) {
    if (seen[slot] == placed) return 1;
    slot = (slot + 1) & (SEEN_SLOTS - 1);
  }
  seen_used[slot] = 1;
  seen[slot] = placed;
  return 0;
}

static int search_order(u64 placed, int *memory_rank) {
  if (placed == ((event_count == 64) ? ~0ull : (1ull << event_count) - 1)) return 1;
  if (seen_before(placed)) return 0;
  for (int e = 0; e < event_count; e++) {
    if (placed >> e & 1) continue;
    const lit_event_t *x = &events[e];
    int ready = 1;
    for (int p = 0; p < e && ready; p++) ready = !ppo[p][e] || (placed >> p & 1);
    if (!ready) continue;

    // Load value axiom, where a program-order-earlier store not yet placed wins
    if (reads(x)) {
      u64 value = memory_rank[x->location] < 0 ? 0 : events[co[x->location][memory_rank[x->location]]].value;
      for (int p = 0; p < e; p++) {
        if (events[p].node == x->node && writes(&events[p]) && events[p].location == x->location &&
            !(placed >> p & 1)) {
          value = events[p].value;
        }
      }
      if (value != value_read(e)) continue;
    }
    if (writes(x)) {
      if (co_rank[e] != memory_rank[x->location] + 1) continue;
      memory_rank[x->location]++;
    }
    int found = search_order(placed | 1ull << e, memory_rank);
    if (writes(x)) memory_rank[x->location]--;
    if (found) return 1;
  }
  return 0;
}

// LR and SC atomicity on coherence order
static int reservations_hold(void) {
  for (int sc = 0; sc < event_count; sc++) {
    if (events[sc].kind != SP_AX_SC || !events[sc].success) continue;
    int lr = paired_lr(sc);
    if (lr < 0 || events[lr].location != events[sc].location) return 0;
    int l = events[sc].location, source_rank = -1;
    for (int i = 0; i < store_count[l]; i++) {
      if (events[co[l][i]].value == value_read(lr)) source_rank = i;
    }
    if (source_rank >= co_rank[sc]) return 0;
    for (int i = source_rank + 1; i < co_rank[sc]; i++) {
      if (events[co[l][i]].node != events[sc].node) return 0;
    }
  }
  return 1;
}

static int plain_model_allows(void) {
  int memory_rank[MAX_LOCATIONS];
  for (int l = 0; l < location_count; l++) memory_rank[l] = -1;
  memset(seen_used, 0, sizeof(seen_used));
  if (!reservations_hold()) return 0;
  build_dense_ppo();

  // Fences and failed SCs are not events of the global order
  u64 placed = 0;
  for (int e = 0; e < event_count; e++) {
    if (!reads(&events[e]) && !writes(&events[e])) placed |= 1ull << e;
  }
  return search_order(placed, memory_rank);
}

static int checker_answer(void) {
  sp_ax_init(node_count);
  for (int e = 0; e < event_count; e++) {
    const lit_event_t *x = &events[e];
    u64 addr = CASE_BASE + 64ull * (u64)x->location;
    if (x->kind == SP_AX_LR || x->kind == SP_AX_SC || x->kind == SP_AX_AMO) {
      sp_ax_atomic(x->node, x->kind, x->ord, addr, 8, value_read(e), x->value, x->success);
      continue;
    }
    u64 value = x->kind == SP_AX_LOAD ? value_read(e) : x->value;
    sp_ax_op(x->node, x->kind, x->ord, x->pred, x->succ, addr, x->kind == SP_AX_FENCE ? 0 : 8, value);
  }
  for (int l = 0; l < location_count; l++) {
    for (int i = 0; i < store_count[l]; i++) {
      const lit_event_t *x = &events[co[l][i]];
      sp_ax_coherence(x->node, CASE_BASE + 64ull * (u64)l, x->value);
    }
  }
  return sp_ax_check("/dev/null");
}

// Outcomes seen, with whether some execution allows each
#define MAX_SEEN_OUTCOMES 4096
static u64 outcome_values[MAX_SEEN_OUTCOMES][SP_LIT_MAX_OUTCOME];
static int outcome_allowed[MAX_SEEN_OUTCOMES];
static int outcome_count;
static int executions, disagreements, undecided;
static int total_executions;
static const char *litmus_path;

static void record_execution(void) {
  int answer = checker_answer();
  int plain = plain_model_allows();
  executions++;
  if (answer == SP_AX_UNDECIDED || answer < 0 || answer > 2) {
    undecided++;
    return;
  }
  if ((answer == SP_AX_ALLOWED) != plain) {
    static int printed;
    disagreements++;
    if (printed++ < 20) {
      printf("FAIL %s: the checker says %s and the plain model %s for loads", litmus_path,
             answer ? "forbidden" : "allowed", plain ? "allowed" : "forbidden");
      for (int i = 0; i < loads; i++) printf(" %llu", load_value[i]);
      printf("\n");
    }
  }

  if (!collect_outcomes) return;
  u64 outcome[SP_LIT_MAX_OUTCOME];
  int length = 0;
  for (int i = 0; i < outcome_events; i++) {
    const lit_event_t *x = &events[outcome_event[i]];
    outcome[length++] = x->kind == SP_AX_SC ? !x->success : value_read(outcome_event[i]);
  }
  for (int f = 0; f < sp_lit_finals(); f++) {
    int l = (int)(sp_lit_final_addr(f) / 64);
    outcome[length++] = store_count[l] ? events[co[l][store_count[l] - 1]].value : 0;
  }
  int k = 0;
  while (k < outcome_count && memcmp(outcome_values[k], outcome, (size_t)length * sizeof(u64))) k++;
  if (k == outcome_count) {
    if (k == MAX_SEEN_OUTCOMES) abort();
    memcpy(outcome_values[k], outcome, (size_t)length * sizeof(u64));
    outcome_allowed[k] = 0;
    outcome_count++;
  }
  outcome_allowed[k] |= answer == SP_AX_ALLOWED;
}

// Coherence orders: interleavings of each node's stores to a location
static void each_coherence(int location, int *taken);

static void each_interleaving(int location, int length, int *taken) {
  if (length == store_count[location]) {
    for (int i = 0; i < length; i++) co_rank[co[location][i]] = i;
    each_coherence(location + 1, taken);
    return;
  }
  for (int n = 0; n < node_count; n++) {
    // Node's next store to the location
    int next = -1;
    int skipped = 0;
    for (int i = 0; i < store_count[location] && next < 0; i++) {
      int e = stores_of[location][i];
      if (events[e].node != n) continue;
      if (skipped++ >= taken[location * SP_LIT_MAX_NODES + n]) next = e;
    }
    if (next < 0) continue;
    co[location][length] = next;
    taken[location * SP_LIT_MAX_NODES + n]++;
    each_interleaving(location, length + 1, taken);
    taken[location * SP_LIT_MAX_NODES + n]--;
  }
}

static void each_coherence(int location, int *taken) {
  if (location == location_count) {
    record_execution();
    return;
  }
  each_interleaving(location, 0, taken);
}

// Stores, successful SCs and AMOs of each location, in event order
static void collect_writers(void) {
  memset(store_count, 0, sizeof(store_count));
  for (int e = 0; e < event_count; e++) {
    if (writes(&events[e])) stores_of[events[e].location][store_count[events[e].location]++] = e;
  }
}

// Value an event writes once every load has a source. An AMO add that reads,
// through other adds, from itself has no value, and 0 is returned.
static int resolve_write(int e, int depth) {
  lit_event_t *x = &events[e];
  if (x->kind != SP_AX_AMO || x->amo_op != SP_LIT_AMO_ADD) {
    x->value = x->operand;
    return 1;
  }
  if (depth > event_count) return 0;
  int position = 0;
  while (load_event[position] != e) position++;
  int source = load_source[position];
  if (source >= 0 && !resolve_write(source, depth + 1)) return 0;
  x->value = (source >= 0 ? events[source].value : 0) + x->operand;
  return 1;
}

static void each_load_value(int position) {
  if (position == loads) {
    for (int e = 0; e < event_count; e++) {
      if (writes(&events[e]) && !resolve_write(e, 0)) return;
    }
    for (int i = 0; i < loads; i++) {
      load_value[i] = load_source[i] < 0 ? 0 : events[load_source[i]].value;
    }
    // The checker judges a word only while its written values are unique and non-zero
    for (int l = 0; l < location_count; l++) {
      for (int i = 0; i < store_count[l]; i++) {
        u64 value = events[stores_of[l][i]].value;
        int repeated = value == 0;
        for (int j = 0; j < i; j++) repeated |= events[stores_of[l][j]].value == value;
        if (repeated) {
          repeated_values++;
          return;
        }
      }
    }
    int taken[MAX_LOCATIONS * SP_LIT_MAX_NODES] = {0};
    each_coherence(0, taken);
    return;
  }
  int l = events[load_event[position]].location;
  load_source[position] = -1;
  each_load_value(position + 1);
  for (int i = 0; i < store_count[l]; i++) {
    load_source[position] = stores_of[l][i];
    each_load_value(position + 1);
  }
}

// Every SC of a litmus file either succeeds or fails
static void each_sc_result(int k) {
  if (k == sc_count) {
    collect_writers();
    each_load_value(0);
    return;
  }
  events[sc_event[k]].success = 0;
  each_sc_result(k + 1);
  events[sc_event[k]].success = 1;
  each_sc_result(k + 1);
}

static void run_litmus_file(const char *path, int *files, int *outcomes_checked) {
  litmus_path = path;
  if (sp_lit_load(path)) {
    fail("%s: cannot read", path);
    return;
  }

  // Events in node order, with each node's program order
  event_count = 0;
  loads = 0;
  sc_count = 0;
  location_count = 0;
  node_count = sp_lit_nodes();
  collect_outcomes = 1;
  for (int n = 0; n < node_count; n++) {
    for (int i = 0; i < sp_lit_ops(n); i++) {
      lit_event_t *x = &events[event_count];
      u64 addr;
      x->node = n;
      sp_lit_op(n, i, &x->kind, &x->ord, &x->pred, &x->succ, &addr, &x->operand);
      x->amo_op = x->kind == SP_AX_AMO ? sp_lit_amo_op(n, i) : 0;
      x->value = x->operand;
      x->location = (int)(addr / 64);
      if (x->location + 1 > location_count) location_count = x->location + 1;
      x->success = 0;
      if (reads(x)) load_event[loads++] = event_count;
      if (x->kind == SP_AX_SC) sc_event[sc_count++] = event_count;
      event_count++;
    }
  }
  outcome_events = 0;
  for (int i = 0; i < sp_lit_loads(); i++) {
    int node, index, e = 0;
    sp_lit_load_at(i, &node, &index);
    while (events[e].node != node) e++;
    outcome_event[outcome_events++] = e + index;
  }

  outcome_count = executions = disagreements = undecided = repeated_values = 0;
  each_sc_result(0);
  if (undecided) fail("%s: the checker could not decide %d executions", path, undecided);
  if (repeated_values) {
    fail("%s: %d choices of load values write one value twice to a location", path, repeated_values);
  }

  // Every outcome produced must be listed with the right label, and every listed one produced
  int length = loads + sp_lit_finals();
  for (int k = 0; k < outcome_count; k++) {
    int label = sp_lit_is_forbidden(outcome_values[k]);
    int wanted = outcome_allowed[k] ? 0 : 1;
    if (label != wanted) {
      printf("FAIL %s: outcome", path);
      for (int i = 0; i < length; i++) printf(" %llu", outcome_values[k][i]);
      printf(" is %s by the checker but %s in the file\n", wanted ? "forbidden" : "allowed",
             label == 2 ? "not listed" : label ? "forbidden" : "allowed");
      failures++;
    }
  }
  if (disagreements) failures++;
  total_executions += executions;
  *outcomes_checked += outcome_count;
  (*files)++;
  printf("%-28s %3d outcomes, %5d executions\n", sp_lit_name(), outcome_count, executions);
}

static int count_listed_outcomes_unseen(const char *path) {
  // An outcome listed in the file but never produced by the enumeration is an error in the file
  FILE *file = fopen(path, "r");
  char text[512];
  int unseen = 0;
  int length = sp_lit_loads() + sp_lit_finals();
  while (file && fgets(text, sizeof(text), file)) {
    char *hash = strchr(text, '#');
    if (hash) *hash = 0;
    char *token = strtok(text, " \t\r\n");
    if (!token || (strcmp(token, "allowed") && strcmp(token, "forbidden"))) continue;
    u64 outcome[SP_LIT_MAX_OUTCOME];
    for (int i = 0; i < length; i++) outcome[i] = strtoull(strtok(NULL, " \t\r\n"), NULL, 0);
    int k = 0;
    while (k < outcome_count && memcmp(outcome_values[k], outcome, (size_t)length * sizeof(u64))) k++;
    if (k == outcome_count) unseen++;
  }
  if (file) fclose(file);
  return unseen;
}

static void run_litmus(const char *folder, int *files, int *outcomes_checked) {
  char **names;
  int count = list_files(folder, ".lit", &names);
  if (count <= 0) {
    fail("no litmus files in %s", folder);
    return;
  }
  for (int i = 0; i < count; i++) {
    run_litmus_file(names[i], files, outcomes_checked);
    if (count_listed_outcomes_unseen(names[i])) {
      fail("%s: lists an outcome that no execution gives", names[i]);
    }
    free(names[i]);
  }
  free(names);
}

// Random small programs, every execution of each compared with the plain model
static u64 random_state = 88172645463325252ull;
static u64 next_random(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return random_state;
}

static void random_programs(int programs, int with_atomics) {
  static const int ords[] = {SP_AX_ORD_NONE, SP_AX_ORD_NONE, SP_AX_ORD_NONE, SP_AX_ORD_ACQ_PC,
                             SP_AX_ORD_ACQ_SC, SP_AX_ORD_REL_PC, SP_AX_ORD_REL_SC, SP_AX_ORD_ACQ_REL};
  int before = failures, compared = 0, disagreeing = 0;
  collect_outcomes = 0;
  litmus_path = "random program";
  for (int program = 0; program < programs; program++) {
    node_count = 2 + (int)(next_random() % 2);
    location_count = 2;
    event_count = loads = 0;
    memset(store_count, 0, sizeof(store_count));
    u64 next_value = 1;
    for (int n = 0; n < node_count; n++) {
      int ops = 1 + (int)(next_random() % 4);
      int open_lr = -1;
      for (int i = 0; i < ops && event_count < 9; i++) {
        lit_event_t *x = &events[event_count];
        u64 choice = next_random();
        memset(x, 0, sizeof(*x));
        x->node = n;
        x->location = (int)(choice % 2);
        x->ord = ords[(choice >> 4) % 8];
        int pick = (int)((choice >> 8) % (with_atomics ? 12 : 8));

        // An SC mostly follows an LR to its word, and now and then succeeds without one
        if (pick == 9) {
          x->kind = SP_AX_SC;
          if (open_lr >= 0) x->location = events[open_lr].location;
          x->success = open_lr >= 0 ? (int)((choice >> 16) % 2) : (choice >> 16) % 8 == 0;
          open_lr = -1;
          if (x->success && store_count[x->location] == 3) x->success = 0;
          if (x->success) {
            x->operand = next_value++;
            store_count[x->location]++;
          }
        } else if ((pick < 3 || pick == 8) && loads < 5) {
          x->kind = pick == 8 ? SP_AX_LR : SP_AX_LOAD;
          if (pick == 8) open_lr = event_count;
          load_event[loads++] = event_count;
        } else if ((pick < 6 || pick == 10) && store_count[x->location] < 3 &&
                   (pick != 10 || loads < 5)) {
          x->kind = pick == 10 ? SP_AX_AMO : SP_AX_STORE;
          if (pick == 10) load_event[loads++] = event_count;
          x->operand = next_value++;
          store_count[x->location]++;
        } else {
          x->kind = SP_AX_FENCE;
          x->ord = SP_AX_ORD_NONE;
          x->location = 0;
          x->pred = 1 + (int)((choice >> 12) % 3);
          x->succ = 1 + (int)((choice >> 14) % 3);
        }
        event_count++;
      }
    }
    int accesses = loads;
    for (int l = 0; l < location_count; l++) accesses += store_count[l];
    if (!accesses) continue;
    collect_writers();
    executions = disagreements = undecided = repeated_values = 0;
    each_load_value(0);
    if (repeated_values) fail("random program %d: a value written twice", program);
    compared += executions;
    disagreeing += disagreements;
    if (undecided) fail("random program %d: %d executions undecided", program, undecided);
  }
  printf("random programs%s: %d programs, %d executions against the plain model, %d disagree\n",
         with_atomics ? " with LR, SC and AMO" : "", programs, compared, disagreeing);
  if (disagreeing && failures == before) failures++;
}

// Long random run, executed in one interleaving, so that every weaker model allows it

// The L2 takes a word's data from its owner whenever ownership moves, and at random write-backs
static u64 run_memory[64];
static int run_owner[64];
static int run_dirty[64];

static void write_back(int w) {
  if (!run_dirty[w]) return;
  sp_ax_coherence(run_owner[w], CASE_BASE + 64ull * (u64)w, run_memory[w]);
  run_dirty[w] = 0;
}

static void long_run(int nodes, int ops_per_node, int words, int break_it) {
  u64 next_value = 1;
  int done[4] = {0};
  memset(run_memory, 0, sizeof(run_memory));
  memset(run_owner, 0, sizeof(run_owner));
  memset(run_dirty, 0, sizeof(run_dirty));
  sp_ax_init(nodes);
  sp_ax_shared(CASE_BASE, CASE_BASE + 64ull * (u64)words);

  for (int left = nodes * ops_per_node; left > 0;) {
    int n = (int)(next_random() % (u64)nodes);
    if (done[n] == ops_per_node) continue;
    done[n]++;
    left--;
    u64 choice = next_random();
    int w = (int)(choice % (u64)words);
    u64 addr = CASE_BASE + 64ull * (u64)w;
    int ord = (int)((choice >> 8) % 16);
    int kind = (choice >> 16) % 10 == 0 ? SP_AX_FENCE : (int)((choice >> 20) % 2);
    if (kind == SP_AX_FENCE) {
      sp_ax_op(n, kind, 0, (int)(choice >> 24) & 3, (int)(choice >> 26) & 3, 0, 0, 0);
    } else if (kind == SP_AX_LOAD) {
      sp_ax_op(n, kind, ord == 1 ? SP_AX_ORD_ACQ_PC : ord == 2 ? SP_AX_ORD_ACQ_SC : 0, 0, 0, addr, 8,
               run_memory[w]);
    } else {
      if (run_owner[w] != n) write_back(w);
      run_memory[w] = next_value++;
      run_owner[w] = n;
      run_dirty[w] = 1;
      sp_ax_op(n, kind, ord == 3 ? SP_AX_ORD_REL_PC : ord == 4 ? SP_AX_ORD_REL_SC : 0, 0, 0, addr, 8,
               run_memory[w]);
    }
    if ((choice >> 32) % 8 == 0) write_back(w);
  }

  // Message passing with fences on two fresh words, with the forbidden outcome
  if (break_it) {
    u64 data = CASE_BASE + 64ull * (u64)words, flag = data + 64;
    sp_ax_shared(data, flag + 8);
    sp_ax_op(0, SP_AX_STORE, 0, 0, 0, data, 8, 1);
    sp_ax_op(0, SP_AX_FENCE, 0, SP_AX_SET_W, SP_AX_SET_W, 0, 0, 0);
    sp_ax_op(0, SP_AX_STORE, 0, 0, 0, flag, 8, 1);
    sp_ax_op(1, SP_AX_LOAD, 0, 0, 0, flag, 8, 1);
    sp_ax_op(1, SP_AX_FENCE, 0, SP_AX_SET_R, SP_AX_SET_R, 0, 0, 0);
    sp_ax_op(1, SP_AX_LOAD, 0, 0, 0, data, 8, 0);
    sp_ax_coherence(0, data, 1);
    sp_ax_coherence(0, flag, 1);
  }

  for (int w = 0; w < words; w++) write_back(w);
}

static void timed_run(int break_it) {
  const int nodes = 4, ops = 25000, words = 48;
  long_run(nodes, ops, words, break_it);
  struct timespec start, end;
  clock_gettime(CLOCK_MONOTONIC, &start);
  int answer = sp_ax_check("build/axiom/long.report");
  clock_gettime(CLOCK_MONOTONIC, &end);
  double seconds = (double)(end.tv_sec - start.tv_sec) + 1e-9 * (double)(end.tv_nsec - start.tv_nsec);
  int wanted = break_it ? SP_AX_FORBIDDEN : SP_AX_ALLOWED;
  printf("long run, %d events%s: answer %d in %.2f s\n", nodes * ops + (break_it ? 6 : 0),
         break_it ? " with a forbidden message pass" : "", answer, seconds);
  if (answer != wanted) fail("long run: answered %d", answer);
  if (seconds > 5.0) fail("long run: took %.2f s, more than 5 s", seconds);
}

// Litmus lines the reader must refuse, and one it must take apart correctly
static int load_text(const char *text) {
  const char *path = "build/axiom/loader.lit";
  FILE *file = fopen(path, "w");
  if (!file) return -1;
  fputs(text, file);
  fclose(file);
  return sp_lit_load(path);
}

static void loader_checks(void) {
  static const char *refused[] = {
      "litmus A\nnode\nlr x\nsc x 1\nallowed 0 2\n",
      "litmus A\nnode\nsc x\nallowed 0\n",
      "litmus A\nnode\nlr x 1\nallowed 0\n",
      "litmus A\nnode\namo.mul x 2\nallowed 0\n",
      "litmus A\nnode\namo.add x 1\nnode\namo.add x 2\nfinal x\nallowed 0 1 4\n",
      "litmus A\nnode\nsc x 1\nnode\nst x 1\nallowed 0\n",
  };
  int before = failures;
  for (size_t i = 0; i < sizeof(refused) / sizeof(refused[0]); i++) {
    if (load_text(refused[i]) == 0) fail("litmus reader took bad case %zu", i);
  }
  if (load_text("litmus A\nnode\nlr.acq_pc x\nsc.rel_sc x 5\namo.add.acq_rel y 3\namo y 4\n"
                "final y\nallowed 0 0 0 3 7\n") != 0) {
    fail("litmus reader refused a good case");
  } else {
    int kind, ord, pred, succ, node, index;
    u64 addr, value;
    sp_lit_op(0, 1, &kind, &ord, &pred, &succ, &addr, &value);
    if (kind != SP_AX_SC || ord != SP_AX_ORD_REL_SC || value != 5) fail("litmus reader: SC line");
    sp_lit_op(0, 2, &kind, &ord, &pred, &succ, &addr, &value);
    if (kind != SP_AX_AMO || ord != SP_AX_ORD_ACQ_REL || value != 3 || addr != 64 ||
        sp_lit_amo_op(0, 2) != SP_LIT_AMO_ADD || sp_lit_amo_op(0, 3) != SP_LIT_AMO_SWAP) {
      fail("litmus reader: AMO lines");
    }
    sp_lit_load_at(1, &node, &index);
    if (sp_lit_loads() != 4 || index != 1) fail("litmus reader: outcome positions");
  }
  printf("litmus reader: %zu bad cases refused and one taken apart, %s\n",
         sizeof(refused) / sizeof(refused[0]), failures == before ? "as expected" : "with failures");
}

int main(int argc, char **argv) {
  if (argc != 3) {
    fprintf(stderr, "usage: axiom_test CASE_FOLDER LITMUS_FOLDER\n");
    return 2;
  }
  int cases = 0, counts[3] = {0}, files = 0, outcomes = 0;
  run_cases(argv[1], &cases, counts);
  printf("executions: %d cases, %d allowed, %d forbidden, %d undecided as labelled\n", cases,
         counts[0], counts[1], counts[2]);
  loader_checks();
  run_litmus(argv[2], &files, &outcomes);
  printf("litmus: %d files, %d outcomes, %d executions against the plain model\n", files, outcomes,
         total_executions);
  random_programs(3000, 0);
  random_programs(3000, 1);
  timed_run(0);
  timed_run(1);

  if (failures) {
    printf("FAIL axiom_selftest: %d failures\n", failures);
    return 1;
  }
  printf("PASS axiom_selftest\n");
  return 0;
}
