// Test programs of tb_multi, selected with +test=NAME

localparam longint unsigned SET_STRIDE = 64'h4000;  // same L1 set in every build
localparam longint unsigned PRIVATE_BASE = 64'h1_0000_0000;
localparam longint unsigned PRIVATE_SPAN = 64'h1000_0000;
localparam longint unsigned SHARED_BASE = 64'h2_0000_0000;
localparam longint unsigned DIRECTED_BASE = 64'h3_0000_0000;
localparam int NODE_A = 0;
localparam int NODE_B = 1;

// What was pushed to each node, by program index
mem_kind_e op_kind[NODES][$];
bit op_store[NODES][$];
longint unsigned op_va[NODES][$];
longint unsigned op_data[NODES][$];

bit collect_at_end = 0;
bit axiom_judged = 0;
longint unsigned store_serial = 0;

// Values stored to each shared word, for tests that check against that set
bit stored_value[longint unsigned][longint unsigned];
function automatic int node_push(int n, bit store, mem_size_e size, bit sign, longint unsigned va,
                                 longint unsigned data);
  node_op_t op;
  op.kind = store ? KIND_STORE : KIND_LOAD;
  op.ord = ORD_NONE;
  op.pred = '0;
  op.succ = '0;
  op.store = store;
  op.size = size;
  op.sign = sign;
  op.va = va;
  op.data = data;
  op.amo_op = AMO_SWAP;
  op.loop = 0;
  op.loop_sc_ord = ORD_NONE;
  feed[n].push_back(op);
  op_kind[n].push_back(op.kind);
  op_store[n].push_back(store);
  op_va[n].push_back(va);
  op_data[n].push_back(data);
  if (store && va >= shared_lo && va < shared_hi) stored_value[va][data] = 1;
  pushed[n]++;
  return pushed[n] - 1;
endfunction

// A litmus op: load, store or fence with its ordering class and fence sets
function automatic int node_push_ord(int n, int kind, int ord, int pred, int succ,
                                     longint unsigned va, longint unsigned data);
  node_op_t op;
  op.kind = mem_kind_e'(kind);
  op.ord = ord_class_e'(ord);
  op.pred = rw_set_t'(pred);
  op.succ = rw_set_t'(succ);
  op.store = kind == KIND_STORE;
  op.size = SIZE_D;
  op.sign = 0;
  op.va = kind == KIND_FENCE ? 0 : va;
  op.data = data;
  op.amo_op = AMO_SWAP;
  op.loop = 0;
  op.loop_sc_ord = ORD_NONE;
  feed[n].push_back(op);
  op_kind[n].push_back(op.kind);
  op_store[n].push_back(op.store);
  op_va[n].push_back(op.va);
  op_data[n].push_back(data);
  pushed[n]++;
  return pushed[n] - 1;
endfunction

// An LR, SC or AMO on a doubleword
function automatic int node_push_atomic(int n, mem_kind_e kind, ord_class_e ord, amo_op_e amo_op,
                                   longint unsigned va, longint unsigned data);
  node_op_t op;
  op.kind = kind;
  op.ord = ord;
  op.pred = '0;
  op.succ = '0;
  op.store = 0;
  op.size = SIZE_D;
  op.sign = 0;
  op.va = va;
  op.data = kind == KIND_LR ? 0 : data;
  op.amo_op = amo_op;
  op.loop = 0;
  op.loop_sc_ord = ORD_NONE;
  feed[n].push_back(op);
  op_kind[n].push_back(kind);
  op_store[n].push_back(0);
  op_va[n].push_back(va);
  op_data[n].push_back(op.data);
  pushed[n]++;
  return pushed[n] - 1;
endfunction

// The core model's increment loop: LR, then an SC of the value read plus
// delta, run again until the SC succeeds. The SC's index is returned, and the
// LR's is one less.
function automatic int node_push_loop(int n, longint unsigned va, longint unsigned delta,
                                      ord_class_e lr_ord, ord_class_e sc_ord);
  node_op_t op;
  op.kind = KIND_SC;
  op.ord = lr_ord;
  op.pred = '0;
  op.succ = '0;
  op.store = 0;
  op.size = SIZE_D;
  op.sign = 0;
  op.va = va;
  op.data = delta;
  op.amo_op = AMO_SWAP;
  op.loop = 1;
  op.loop_sc_ord = sc_ord;
  feed[n].push_back(op);
  op_kind[n].push_back(KIND_LR);
  op_kind[n].push_back(KIND_SC);
  op_store[n].push_back(0);
  op_store[n].push_back(0);
  op_va[n].push_back(va);
  op_va[n].push_back(va);
  op_data[n].push_back(0);
  op_data[n].push_back(delta);
  pushed[n] += 2;
  return pushed[n] - 1;
endfunction

function automatic int push_load(int n, mem_size_e size, longint unsigned va);
  return node_push(n, 0, size, 0, va, 0);
endfunction

function automatic int push_store(int n, mem_size_e size, longint unsigned va,
                                  longint unsigned data);
  return node_push(n, 1, size, 0, va, data);
endfunction

// A store value no other store writes
function automatic longint unsigned unique_value(int n);
  store_serial++;
  return (longint'(n + 1) << 56) | (longint'($urandom) << 24) | store_serial;
endfunction

function automatic longint unsigned random_data();
  return {$urandom, $urandom};
endfunction

function automatic mem_size_e random_size();
  return mem_size_e'($urandom % 4);
endfunction

// Knob sets
function automatic void busy_node(int n);
  knobs[n] = '{4, 0, 12, 80, 70, 20};
endfunction

function automatic void calm_node(int n);
  knobs[n] = '{0, 0, 0, 100, 100, 0};
endfunction

//--------------------------------------------------------------------
// Waits
//--------------------------------------------------------------------

task automatic wait_cycles_checked(int count);
  repeat (count) begin
    cycles(1);
    if (errors != 0) finish(0);
  end
endtask

// Two quiet samples in a row, because the status lags the core by a cycle
task automatic wait_idle(int n);
  int quiet = 0;
  run_node[n] = 1;
  while (quiet < 3) begin
    cycles(1);
    if (errors != 0) finish(0);
    quiet = node_idle[n] ? quiet + 1 : 0;
  end
endtask

task automatic wait_empty(int n);
  int quiet = 0;
  longint unsigned start = now;
  run_node[n] = 1;
  while (quiet < 16) begin
    cycles(1);
    if (errors != 0) finish(0);
    quiet = node_empty[n] ? quiet + 1 : 0;
    if (now > start + longint'(drain_limit)) begin
      tb_error($sformatf("node %0d not drained after %0d cycles", n, drain_limit));
      finish(0);
    end
  end
endtask

task automatic run_all();
  for (int n = 0; n < NODES; n++) run_node[n] = 1;
  for (int n = 0; n < NODES; n++) wait_idle(n);
endtask

task automatic drain_all();
  int quiet = 0;
  longint unsigned start = now;
  for (int n = 0; n < NODES; n++) run_node[n] = 1;
  while (quiet < 16) begin
    bit empty = u_l2.idle();
    cycles(1);
    if (errors != 0) finish(0);
    for (int n = 0; n < NODES; n++) empty &= node_empty[n];
    quiet = empty ? quiet + 1 : 0;
    if (now > start + longint'(drain_limit)) begin
      tb_error($sformatf("nodes and L2 not drained after %0d cycles", drain_limit));
      finish(0);
    end
  end
endtask

task automatic wait_event(int n, string what, longint unsigned line, int limit = 5000);
  longint unsigned start = now;
  while (u_l2.find_event(n, what, line) < 0) begin
    cycles(1);
    if (errors != 0) finish(0);
    if (now > start + longint'(limit)) begin
      tb_error($sformatf("node %0d: no '%s' for line 0x%0h within %0d cycles", n, what, line, limit));
      finish(0);
    end
  end
endtask

function automatic int expect_event(int n, string what, longint unsigned line, int from = 0);
  int index = u_l2.find_event(n, what, line, from);
  if (index < 0) tb_error($sformatf("node %0d: expected '%s' for line 0x%0h", n, what, line));
  return index;
endfunction

function automatic void expect_no_event(int n, string what, longint unsigned line, int from = 0);
  int index = u_l2.find_event(n, what, line, from);
  if (index >= 0)
    tb_error($sformatf(
             "node %0d: unexpected '%s' for line 0x%0h in cycle %0d",
             n,
             what,
             line,
             u_l2.events[index].cycle
             ));
endfunction

function automatic void expect_before(int first, int second, string text);
  if (first < 0 || second < 0) return;
  if (first >= second) tb_error({"out of order: ", text});
endfunction

// Loads of enough other lines of the set to push a line out of a node's L1
function automatic void evict_line(int n, longint unsigned pa);
  for (int k = 1; k <= 2 * int'(L1_WAYS); k++) begin
    void'(push_load(n, SIZE_D, (pa & ~64'h3f) + SET_STRIDE * longint'(k)));
  end
endfunction

//--------------------------------------------------------------------
// End of run
//--------------------------------------------------------------------

// Every node reads back the words it stored in its private pool
task automatic read_back_private();
  int lines = sp_model_touched_count();
  int loads = 0;
  for (int n = 0; n < NODES; n++) calm_node(n);
  for (int i = 0; i < lines; i++) begin
    longint unsigned line = sp_model_touched_line(i);
    longint unsigned mask = sp_model_touched_mask(i);
    longint unsigned pa = line << 6;
    int n;
    if (pa < PRIVATE_BASE || pa >= PRIVATE_BASE + PRIVATE_SPAN * longint'(NODES)) continue;
    n = int'((pa - PRIVATE_BASE) / PRIVATE_SPAN);
    for (int w = 0; w < 8; w++) begin
      if (mask[8*w+:8] != 0) begin
        void'(push_load(n, SIZE_D, pa + longint'(8 * w)));
        loads++;
      end
    end
  end
  run_all();
  $display("read-back: %0d private words", loads);
endtask

// The L2 takes every owned line back with a snoop
task automatic collect();
  longint unsigned start = now;
  u_l2.collecting = 1;
  cycles(2);
  while (u_l2.owned_anywhere() || !u_l2.idle()) begin
    cycles(1);
    if (errors != 0) return;
    if (now > start + longint'(drain_limit)) begin
      tb_error($sformatf("owned lines not collected after %0d cycles", drain_limit));
      return;
    end
  end
  u_l2.collecting = 0;
  $display("collection: done in %0d cycles", now - start);
endtask

// Per node, same-word loads in program order never read a value older in
// the L2's order than one an earlier load read
function automatic void check_read_order();
  int checked = 0;
  for (int n = 0; n < NODES; n++) begin
    int last_rank[longint unsigned];
    for (int p = 0; p < result_value[n].size() && p < op_va[n].size(); p++) begin
      longint unsigned pa = op_va[n][p];
      int rank = -2;
      if (!(op_kind[n][p] inside {KIND_LOAD, KIND_LR}) || pa < shared_lo || pa >= shared_hi ||
          pa[2:0] != 0)
        continue;
      if (result_value[n][p] == sp_model_init_word(pa)) rank = -1;
      else if (word_history.exists(pa)) begin
        foreach (word_history[pa][i]) if (word_history[pa][i] == result_value[n][p]) rank = i;
      end
      if (rank == -2) continue;
      checked++;
      if (last_rank.exists(pa) && rank < last_rank[pa]) begin
        tb_error($sformatf(
                 "node %0d op %0d: load of pa 0x%0h read 0x%016h, older in the L2's order than what an earlier load read",
                 n,
                 p,
                 pa,
                 result_value[n][p]
                 ));
      end
      if (!last_rank.exists(pa) || rank > last_rank[pa]) last_rank[pa] = rank;
    end
  end
  $display("read order: %0d shared loads placed in the L2's order", checked);
endfunction

task automatic final_checks(output int verdict);
  verdict = 0;
  read_back_private();
  drain_all();
  if (collect_at_end) collect();
  if (errors != 0) begin
    verdict = -1;
    return;
  end
  void'(u_l2.check_memory(shared_lo, shared_hi));
  if (axiom_judged) begin
    check_read_order();
    verdict = sp_ax_check({test_name, ".axiom"});
    $display("axiomatic checker: verdict %0d (0 allowed, 1 forbidden, other undecided), report in %s.axiom",
             verdict, test_name);
  end
endtask

//--------------------------------------------------------------------
// Random runs
//--------------------------------------------------------------------

function automatic void setup_shared(longint unsigned lo, longint unsigned hi, bit judged);
  shared_lo = lo;
  shared_hi = hi;
  axiom_judged = judged;
  ax_log = judged;
  if (judged) sp_ax_shared(lo, hi);
  collect_at_end = 1;
endfunction

function automatic void init_shared_words(longint unsigned pa, int lines);
  for (int w = 0; w < 8 * lines; w++) begin
    longint unsigned word = pa + 8 * longint'(w);
    sp_ax_init_word(word, sp_model_init_word(word));
  end
endfunction

// Shared pool: eight lines side by side and eight in one L1 set
function automatic longint unsigned shared_word();
  if (chance(60)) return SHARED_BASE + 8 * longint'($urandom % 64);
  return SHARED_BASE + 64'h1000 + SET_STRIDE * longint'($urandom % 8) + 8 * longint'($urandom % 8);
endfunction

function automatic longint unsigned private_address(int n, mem_size_e size);
  longint unsigned base = PRIVATE_BASE + PRIVATE_SPAN * longint'(n);
  int bytes = 1 << size;
  longint unsigned offset;
  int pick = $urandom % 100;
  if (pick < 50) begin
    offset = longint'($urandom % (256 - bytes + 1));
  end else if (pick < 75) begin
    offset = 64'h40 + SET_STRIDE * longint'($urandom % 12) + longint'($urandom % (64 - bytes + 1));
  end else begin
    offset = 64'h80_0000 + longint'($urandom % ((1 << 20) - bytes + 1));
  end
  if (!chance(20)) offset &= ~longint'(bytes - 1);
  return base + offset;
endfunction

// Counters that only AMO adds of one write, so that every value they take is
// unique and the checker can judge them
localparam longint unsigned COUNTER_BASE = SHARED_BASE + 64'h3000;
localparam int COUNTERS = 4;

function automatic ord_class_e load_class();
  int pick = $urandom % 100;
  return pick < 80 ? ORD_NONE : pick < 90 ? ORD_ACQ_PC : ORD_ACQ_SC;
endfunction

function automatic ord_class_e store_class();
  int pick = $urandom % 100;
  return pick < 80 ? ORD_NONE : pick < 90 ? ORD_REL_PC : ORD_REL_SC;
endfunction

function automatic ord_class_e atomic_class();
  return ord_class_e'(chance(60) ? 0 : $urandom % 6);
endfunction

// A fence with non-empty predecessor and successor sets. +fence_pred_w keeps
// W in every predecessor set, to run a program past fences that wait for
// older atomics as loads only.
function automatic void push_random_fence(int n);
  int pred = 1 + $urandom % 3;
  if ($test$plusargs("fence_pred_w")) pred |= 1;
  void'(node_push_ord(n, KIND_FENCE, ORD_NONE, pred, 1 + $urandom % 3, 0, 0));
endfunction

// One shared access of a random run: a load or store with its class, a
// fence, an LR and SC pair on one word, an AMO swap, or an AMO add of a counter
function automatic void push_shared_op(int n);
  longint unsigned pa = shared_word();
  int pick = $urandom % 100;
  if (pick < 30) begin
    void'(node_push_ord(n, KIND_LOAD, load_class(), 0, 0, pa, 0));
  end else if (pick < 60) begin
    longint unsigned value = unique_value(n);
    void'(node_push_ord(n, KIND_STORE, store_class(), 0, 0, pa, value));
    stored_value[pa][value] = 1;
  end else if (pick < 72) begin
    push_random_fence(n);
  end else if (pick < 82) begin
    void'(node_push_atomic(n, KIND_LR, atomic_class(), AMO_SWAP, pa, 0));
    if (chance(30)) void'(node_push_ord(n, KIND_LOAD, ORD_NONE, 0, 0, shared_word(), 0));
    void'(node_push_atomic(n, KIND_SC, atomic_class(), AMO_SWAP, pa, unique_value(n)));
  end else if (pick < 92) begin
    void'(node_push_atomic(n, KIND_AMO, atomic_class(), AMO_SWAP, pa, unique_value(n)));
  end else if (pick < 96) begin
    void'(node_push_atomic(n, KIND_AMO, atomic_class(), AMO_ADD,
                           COUNTER_BASE + 8 * longint'($urandom % COUNTERS), 1));
  end else begin
    void'(node_push_ord(n, KIND_LOAD, load_class(), 0, 0,
                        COUNTER_BASE + 8 * longint'($urandom % COUNTERS), 0));
  end
endfunction

// One private access: any size and alignment, a fence now and then, and
// aligned doubleword atomics that the reference model checks
function automatic void push_private_op(int n);
  mem_size_e size = random_size();
  longint unsigned va = private_address(n, size);
  int pick = $urandom % 100;
  if (pick < 4) begin
    push_random_fence(n);
  end else if (pick < 8) begin
    longint unsigned word = private_address(n, SIZE_D) & ~64'h7;
    void'(node_push_atomic(n, KIND_AMO, atomic_class(), amo_op_e'($urandom % 9), word, random_data()));
  end else if (pick < 10) begin
    longint unsigned word = private_address(n, SIZE_D) & ~64'h7;
    void'(node_push_atomic(n, KIND_LR, atomic_class(), AMO_SWAP, word, 0));
    void'(node_push_atomic(n, KIND_SC, atomic_class(), AMO_SWAP, word, random_data()));
  end else if (pick < 45) begin
    void'(push_store(n, size, va, random_data()));
  end else begin
    void'(node_push(n, 0, size, chance(50), va, 0));
  end
endfunction

// Random runs send fences, ordering classes and atomics unless +plain is given
task automatic test_random(int ops, int shared_percent);
  bit plain = $test$plusargs("plain");
  if (!plain) fences = 1;
  if (shared_percent != 0) begin
    setup_shared(SHARED_BASE, SHARED_BASE + 64'h1000 + SET_STRIDE * 8, 1);
    init_shared_words(SHARED_BASE, 8);
    init_shared_words(COUNTER_BASE, 1);
    for (int k = 0; k < 8; k++) init_shared_words(SHARED_BASE + 64'h1000 + SET_STRIDE * longint'(k), 1);
  end
  for (int n = 0; n < NODES; n++) begin
    busy_node(n);
    for (int i = 0; i < ops; i++) begin
      if (chance(shared_percent)) begin
        if (plain) begin
          longint unsigned pa = shared_word();
          if (chance(40)) void'(push_store(n, SIZE_D, pa, unique_value(n)));
          else void'(push_load(n, SIZE_D, pa));
        end else begin
          push_shared_op(n);
        end
      end else begin
        if (plain) begin
          mem_size_e size = random_size();
          longint unsigned va = private_address(n, size);
          if (chance(40)) void'(push_store(n, size, va, random_data()));
          else void'(node_push(n, 0, size, chance(50), va, 0));
        end else begin
          push_private_op(n);
        end
      end
    end
  end

  // Ordering classes in each node's program
  for (int n = 0; n < NODES; n++) begin
    int acquires = 0;
    int releases = 0;
    foreach (feed[n][i]) begin
      acquires += int'(feed[n][i].ord inside {ORD_ACQ_PC, ORD_ACQ_SC, ORD_ACQ_REL});
      releases += int'(feed[n][i].ord inside {ORD_REL_PC, ORD_REL_SC, ORD_ACQ_REL});
    end
    $display("random: node %0d program has %0d ops with an acquire class and %0d with a release class",
             n, acquires, releases);
    if (!plain && (acquires == 0 || releases == 0))
      tb_error($sformatf("node %0d's program has no acquire or no release op", n));
  end

  run_all();
  for (int n = 0; n < NODES; n++) begin
    $display("random: node %0d retired %0d LR, SC and AMO ops (%0d SCs succeeded) and %0d fences, %0d fences dropped",
             n, node_atomics[n], node_sc_successes[n], node_fences[n], node_fences_skipped[n]);
    if (!plain && (node_atomics[n] == 0 || node_fences[n] == 0 || node_fences_skipped[n] != 0))
      tb_error($sformatf("node %0d did not run the atomics and fences of its program", n));
  end
endtask

// One hot word that every node loads and stores, with random operand delays
// so that same-address loads issue out of order
task automatic test_hot_word(int ops);
  longint unsigned hot = SHARED_BASE + 64'h2000 + 8 * 3;
  setup_shared(SHARED_BASE, SHARED_BASE + 64'h10_0000, 1);
  init_shared_words(hot & ~64'h3f, 1);
  for (int k = 1; k <= 2 * int'(L1_WAYS); k++) init_shared_words((hot & ~64'h3f) + SET_STRIDE * longint'(k), 1);
  for (int n = 0; n < NODES; n++) begin
    busy_node(n);
    knobs[n].delay_max = 20;
    knobs[n].flush_per_mille = 2;
    for (int i = 0; i < ops; i++) begin
      int pick = $urandom % 100;
      if (pick < 25) void'(push_store(n, SIZE_D, hot, unique_value(n)));
      else if (pick < 90) void'(push_load(n, SIZE_D, hot));
      else if (pick < 95) void'(push_load(n, SIZE_D, (hot & ~64'h3f) + SET_STRIDE * longint'(1 + $urandom % (2 * L1_WAYS))));
      else void'(push_store(n, random_size(), private_address(n, SIZE_D), random_data()));
    end
  end
  run_all();
endtask

//--------------------------------------------------------------------
// Protocol counterexamples, two nodes
//--------------------------------------------------------------------

// Lines of the directed tests sit outside both pools; their values are
// checked by the reference model, so each node writes its own bytes
function automatic longint unsigned directed_line(int k);
  return DIRECTED_BASE + 64'h1000 * longint'(k) + 64'h40;
endfunction

task automatic directed_setup();
  u_l2.keep_events = 1;
  collect_at_end = 1;
  for (int n = 0; n < NODES; n++) calm_node(n);
endtask

task automatic test_snoop_before_compack();
  longint unsigned x = directed_line(0);
  int ack, snoop, answer, data_b;
  directed_setup();
  u_l2.share_percent = 0;
  u_l2.hold_ack[NODE_A] = 1;
  void'(push_load(NODE_A, SIZE_D, x));
  run_node[NODE_A] = 1;
  wait_event(NODE_A, "Data", x >> 6);
  void'(push_load(NODE_B, SIZE_D, x));
  run_node[NODE_B] = 1;
  wait_cycles_checked(300);
  expect_no_event(NODE_B, "GetS", x >> 6);
  expect_no_event(NODE_A, "SnpShared", x >> 6);
  u_l2.hold_ack[NODE_A] = 0;
  drain_all();
  ack = expect_event(NODE_A, "CompAck", x >> 6);
  snoop = expect_event(NODE_A, "SnpShared", x >> 6);
  answer = expect_event(NODE_A, "SnoopAck", x >> 6);
  data_b = expect_event(NODE_B, "Data", x >> 6);
  expect_before(ack, snoop, "A's CompAck before the snoop to A");
  expect_before(answer, data_b, "A's snoop answer before B's data");
  // A keeps its copy in S, so a second load of X sends nothing
  void'(push_load(NODE_A, SIZE_D, x));
  run_all();
  if (u_l2.find_event(NODE_A, "GetS", x >> 6, ack) >= 0) tb_error("A lost X to a SnpShared");
endtask

task automatic test_snoop_hits_writeback();
  longint unsigned x = directed_line(1);
  int answer;
  directed_setup();
  u_l2.share_percent = 0;
  void'(push_load(NODE_A, SIZE_D, x));
  void'(push_store(NODE_A, SIZE_D, x, random_data()));
  wait_empty(NODE_A);
  u_l2.hold_putm[NODE_A] = 1;
  evict_line(NODE_A, x);
  run_node[NODE_A] = 1;
  wait_event(NODE_A, "PutM received", x >> 6);
  void'(push_load(NODE_B, SIZE_D, x));
  wait_idle(NODE_B);
  answer = expect_event(NODE_A, "SnoopAckData", x >> 6);
  expect_no_event(NODE_A, "PutM", x >> 6);
  u_l2.hold_putm[NODE_A] = 0;
  drain_all();
  expect_before(answer, expect_event(NODE_A, "PutM stale", x >> 6), "snoop answer before the stale PutM");
  expect_no_event(NODE_A, "PutM", x >> 6);
endtask

task automatic test_stale_putm();
  longint unsigned x = directed_line(2);
  directed_setup();
  void'(push_store(NODE_A, SIZE_D, x, random_data()));
  wait_empty(NODE_A);
  u_l2.hold_putm[NODE_A] = 1;
  evict_line(NODE_A, x);
  run_node[NODE_A] = 1;
  wait_event(NODE_A, "PutM received", x >> 6);
  void'(push_store(NODE_B, SIZE_D, x + 8, random_data()));
  wait_empty(NODE_B);
  void'(expect_event(NODE_A, "SnoopAckData", x >> 6));
  evict_line(NODE_B, x);
  wait_idle(NODE_B);
  wait_event(NODE_B, "PutM", x >> 6);
  u_l2.hold_putm[NODE_A] = 0;
  drain_all();
  void'(expect_event(NODE_A, "PutM stale", x >> 6));
  expect_no_event(NODE_A, "PutM", x >> 6);
  // Both nodes read A's and B's bytes back
  void'(push_load(NODE_A, SIZE_D, x + 8));
  void'(push_load(NODE_B, SIZE_D, x));
  run_all();
endtask

// A's write-back entries fill with PutMs while its oldest request, a GetS
// for Y, waits for B's open transaction on Y. The L2 must serve the requests
// behind that GetS, or A's installs wait for ever on a PutAck. Then a PutM
// of A meets a transaction on its line that has snooped A.
task automatic test_writeback_passes();
  longint unsigned base = DIRECTED_BASE + 64'h2_0000;
  longint unsigned y = base + 64'h1000;
  longint unsigned w = base + 64'h1080;
  int sets = (int'(WB_ENTRIES) + int'(L1_WAYS)) / int'(L1_WAYS);
  longint unsigned fresh[$];
  int y_load, b_load, putms, passed, mark, waited;
  directed_setup();
  u_l2.share_percent = 0;

  // More dirty lines in A than it has write-back entries
  for (int s = 0; s < sets; s++) begin
    for (int k = 0; k < int'(L1_WAYS); k++) begin
      void'(push_store(NODE_A, SIZE_D, base + 64'h40 * longint'(s) + SET_STRIDE * longint'(k),
                       random_data()));
      fresh.push_back(base + 64'h40 * longint'(s) + SET_STRIDE * longint'(L1_WAYS + k));
    end
  end
  wait_empty(NODE_A);

  // B's transaction on Y stays open while its CompAck is held
  u_l2.hold_ack[NODE_B] = 1;
  void'(push_load(NODE_B, SIZE_D, y));
  run_node[NODE_B] = 1;
  wait_event(NODE_B, "Data", y >> 6);

  // A's GetS for Y, then loads whose installs evict every dirty line
  mark = u_l2.events.size();
  passed = u_l2.count_passed;
  // The fresh loads go out only once the GetS for Y waits at the L2, because
  // they would otherwise take every fill buffer first in the min build
  y_load = push_load(NODE_A, SIZE_D, y);
  run_node[NODE_A] = 1;
  wait_request(NODE_A, L2_GETS, y >> 6, 3000);
  foreach (fresh[i]) void'(push_load(NODE_A, SIZE_D, fresh[i]));
  wait_event(NODE_A, "CompAck", fresh[0] >> 6, 3000);
  if (u_l2.requests[NODE_A].size() == 0 || u_l2.requests[NODE_A][0].line != y >> 6 ||
      u_l2.count_passed == passed)
    tb_error("A's GetS for Y was not at the head of its requests while later ones were served");
  foreach (fresh[i]) wait_event(NODE_A, "CompAck", fresh[i] >> 6, 3000);
  putms = 0;
  for (int i = mark; i < u_l2.events.size(); i++) begin
    if (u_l2.events[i].node == NODE_A && u_l2.events[i].what == "PutM") putms++;
  end
  $display("writeback_passes: %0d PutMs and %0d fills of A done behind its waiting GetS, %0d write-back entries",
           putms, fresh.size(), WB_ENTRIES);
  if (putms <= int'(WB_ENTRIES))
    tb_error($sformatf("only %0d PutMs of A were taken behind its waiting GetS", putms));
  expect_no_event(NODE_A, "GetS", y >> 6, mark);
  expect_no_event(NODE_B, "CompAck", y >> 6, mark);
  u_l2.hold_ack[NODE_B] = 0;
  wait_result(NODE_A, y_load);
  expect_before(expect_event(NODE_B, "CompAck", y >> 6, mark),
                expect_event(NODE_A, "GetS", y >> 6, mark), "B's CompAck before A's GetS for Y");
  wait_idle(NODE_A);

  // A evicts W while B's GetS for W has a snoop out to A. The PutM waits
  // for A's answer, which comes from the write-back entry, and is then
  // stale. It does not wait for B's CompAck.
  void'(push_store(NODE_A, SIZE_D, w, random_data()));
  wait_empty(NODE_A);
  mark = u_l2.events.size();
  waited = u_l2.count_putm_waited;
  u_l2.hold_snoops[NODE_A] = 1;
  u_l2.hold_ack[NODE_B] = 1;
  b_load = push_load(NODE_B, SIZE_D, w);
  run_node[NODE_B] = 1;
  wait_event(NODE_A, "queue SnpShared", w >> 6);
  evict_line(NODE_A, w);
  run_node[NODE_A] = 1;
  wait_event(NODE_A, "PutM received", w >> 6, 3000);
  repeat (100) @(negedge clk);
  expect_no_event(NODE_A, "PutM", w >> 6, mark);
  expect_no_event(NODE_A, "PutM stale", w >> 6, mark);
  if (u_l2.count_putm_waited == waited) tb_error("A's PutM for W was not held for its snoop");
  u_l2.hold_snoops[NODE_A] = 0;
  wait_event(NODE_A, "PutM stale", w >> 6, 3000);
  expect_before(expect_event(NODE_A, "SnoopAckData", w >> 6, mark),
                expect_event(NODE_A, "PutM stale", w >> 6, mark),
                "A's snoop answer before its PutM for W");
  expect_no_event(NODE_B, "CompAck", w >> 6, mark);
  u_l2.hold_ack[NODE_B] = 0;
  wait_result(NODE_B, b_load);
  drain_all();
  void'(push_load(NODE_A, SIZE_D, w));
  run_all();
endtask

task automatic test_upgrade_after_losing_copy();
  longint unsigned x = directed_line(3);
  directed_setup();
  void'(push_load(NODE_A, SIZE_D, x));
  wait_idle(NODE_A);
  void'(push_load(NODE_B, SIZE_D, x));
  wait_idle(NODE_B);
  u_l2.hold_req[NODE_A] = 1;
  void'(push_store(NODE_A, SIZE_D, x, random_data()));
  run_node[NODE_A] = 1;
  for (int t = 0; !(l2_req_valid[NODE_A] && l2_req_op[NODE_A] == L2_UPGRADE &&
                    longint'(l2_req_line[NODE_A]) == x >> 6); t++) begin
    if (t > 5000) begin
      tb_error("A presented no Upgrade for X");
      finish(0);
    end
    wait_cycles_checked(1);
  end
  void'(push_store(NODE_B, SIZE_D, x + 8, random_data()));
  wait_empty(NODE_B);
  void'(expect_event(NODE_B, "UpgradeAck", x >> 6));
  u_l2.hold_req[NODE_A] = 0;
  drain_all();
  void'(expect_event(NODE_A, "Upgrade answered with Data", x >> 6));
  void'(push_load(NODE_A, SIZE_D, x + 8));
  void'(push_load(NODE_B, SIZE_D, x));
  run_all();
endtask

task automatic test_evict_during_upgrade();
  longint unsigned x = directed_line(4);
  int upgrade;
  directed_setup();
  void'(push_load(NODE_A, SIZE_D, x));
  wait_idle(NODE_A);
  void'(push_load(NODE_B, SIZE_D, x));
  wait_idle(NODE_B);
  u_l2.hold_line[x>>6] = 1;
  void'(push_store(NODE_A, SIZE_D, x, random_data()));
  run_node[NODE_A] = 1;
  wait_event(NODE_B, "SnoopAck", x >> 6);
  upgrade = expect_event(NODE_A, "Upgrade", x >> 6);
  evict_line(NODE_A, x);
  wait_cycles_checked(400);
  u_l2.hold_line.delete(x >> 6);
  drain_all();
  void'(expect_event(NODE_A, "UpgradeAck", x >> 6, upgrade));
  expect_no_event(NODE_A, "Upgrade answered with Data", x >> 6);
  void'(push_load(NODE_A, SIZE_D, x));
  void'(push_load(NODE_B, SIZE_D, x));
  run_all();
endtask

task automatic test_reset_requester_during_snoop();
  longint unsigned x = directed_line(5);
  int dropped;
  directed_setup();
  void'(push_store(NODE_A, SIZE_D, x, random_data()));
  wait_empty(NODE_A);
  u_l2.hold_snoops[NODE_A] = 1;
  void'(push_load(NODE_B, SIZE_D, x));
  run_node[NODE_B] = 1;
  wait_event(NODE_B, "GetS", x >> 6);
  reset_node(NODE_B, 3);
  dropped = expect_event(NODE_B, "transaction dropped while snooping", x >> 6);
  if (!u_l2.txn.exists(x >> 6)) tb_error("the L2 closed X before A's snoop answer");
  u_l2.hold_snoops[NODE_A] = 0;
  drain_all();
  expect_before(dropped, expect_event(NODE_A, "SnoopAckData", x >> 6),
                "B's reset before A's snoop answer");
  // B's load is replayed after its reset and must see A's store
  void'(expect_event(NODE_B, "Data", x >> 6, dropped));
  if (u_l2.find_event(NODE_B, "GetS", x >> 6, dropped) < 0) tb_error("B sent no GetS after its reset");
endtask

//--------------------------------------------------------------------
// Reset of one node in mid-traffic
//--------------------------------------------------------------------

task automatic reset_node(int n, int length);
  @(negedge clk);
  rst_n[n] = 0;
  repeat (length) @(negedge clk);
  rst_n[n] = 1;
endtask

// The reset node's dirty private lines are lost: the model takes the L2's bytes
function automatic void resync_node(int n);
  int lines = sp_model_touched_count();
  longint unsigned lo = PRIVATE_BASE + PRIVATE_SPAN * longint'(n);
  for (int i = 0; i < lines; i++) begin
    longint unsigned pa = sp_model_touched_line(i) << 6;
    if (pa < lo || pa >= lo + PRIVATE_SPAN) continue;
    for (int w = 0; w < 8; w++) sp_model_set_word(pa + longint'(8 * w), u_l2.read_word(pa + longint'(8 * w)));
  end
  sp_model_forget_core(n);
endfunction

// Node A stores to a few lines that the other nodes only load, and is reset
// three times. A store A loses never reaches the L2, so the checker does not
// judge these words; every load of them must return the initial value or a
// value A stored there.
task automatic test_reset_mid();
  longint unsigned region = SHARED_BASE + 64'h8000;
  setup_shared(region, region + 64'h100, 0);
  for (int n = 0; n < NODES; n++) begin
    busy_node(n);
    for (int i = 0; i < 2500; i++) begin
      if (chance(30)) begin
        longint unsigned pa = region + 8 * longint'($urandom % 32);
        if (n == NODE_A && chance(50)) void'(push_store(n, SIZE_D, pa, unique_value(n)));
        else void'(push_load(n, SIZE_D, pa));
      end else begin
        mem_size_e size = random_size();
        longint unsigned va = private_address(n, size);
        if (chance(40)) void'(push_store(n, size, va, random_data()));
        else void'(node_push(n, 0, size, chance(50), va, 0));
      end
    end
  end
  for (int n = 0; n < NODES; n++) run_node[n] = 1;
  for (int r = 0; r < 3; r++) begin
    int length = rand_range(1, 6);
    longint unsigned released;
    wait_cycles_checked(rand_range(800, 1600));
    reset_node(NODE_A, length);
    resync_node(NODE_A);
    knobs[NODE_A] = '{0, 0, 0, 100, 100, 20};
    clear_first_dispatch[NODE_A] = 1;
    wait (!rst_status[NODE_A]);
    released = now;
    wait_cycles_checked(20);
    $display("reset %0d of node %0d: %0d cycles long, o_rst_status fell in cycle %0d, first dispatch in cycle %0d",
             r, NODE_A, length, released, node_first_dispatch[NODE_A]);
    if (!node_idle[NODE_A] && node_first_dispatch[NODE_A] != released)
      tb_error("no dispatch in the first cycle after reset although the program had work");
    busy_node(NODE_A);
  end
  run_all();
  for (int n = 0; n < NODES; n++) begin
    for (int p = 0; p < result_value[n].size(); p++) begin
      longint unsigned pa = op_va[n][p];
      if (op_store[n][p] || pa < region || pa >= region + 64'h100) continue;
      if (result_value[n][p] != sp_model_init_word(pa) &&
          !(stored_value.exists(pa) && stored_value[pa].exists(result_value[n][p])))
        tb_error($sformatf("node %0d op %0d: load of pa 0x%0h read 0x%016h, which nobody stored there",
                           n, p, pa, result_value[n][p]));
    end
  end
endtask

//--------------------------------------------------------------------
// Litmus cases
//--------------------------------------------------------------------

import "DPI-C" function int sp_lit_load(input string path);
import "DPI-C" function string sp_lit_name();
import "DPI-C" function int sp_lit_nodes();
import "DPI-C" function int sp_lit_ops(input int node);
import "DPI-C" function void sp_lit_op(
  input int node,
  input int index,
  output int kind,
  output int ord,
  output int pred,
  output int succ,
  output longint unsigned addr,
  output longint unsigned value
);
import "DPI-C" function int sp_lit_amo_op(
  input int node,
  input int index
);
import "DPI-C" function int sp_lit_loads();
import "DPI-C" function void sp_lit_load_at(
  input int position,
  output int node,
  output int index
);
import "DPI-C" function int sp_lit_finals();
import "DPI-C" function longint unsigned sp_lit_final_addr(input int position);
import "DPI-C" function void sp_lit_outcome_set(
  input int position,
  input longint unsigned value
);
import "DPI-C" function int sp_lit_outcome_forbidden();

localparam longint unsigned LITMUS_BASE = 64'h4_0000_0000;
localparam longint unsigned LITMUS_CASE_SPAN = 64'h10_0000;
localparam longint unsigned LITMUS_RUN_SPAN = 64'h1000;

int litmus_runs = 100;

function automatic bit in_list(longint unsigned items[$], longint unsigned value);
  foreach (items[i]) if (items[i] == value) return 1;
  return 0;
endfunction

function automatic void split_list(string text, ref string items[$]);
  int start = 0;
  for (int i = 0; i <= text.len(); i++) begin
    if (i == text.len() || text[i] == ",") begin
      if (i > start) items.push_back(text.substr(start, i - 1));
      start = i + 1;
    end
  end
endfunction

// Every line the case touches starts at zero in the L2, in a random state in
// each node: absent, shared after a load, or owned after a store to another
// word of the line
task automatic litmus_warm(longint unsigned base, longint unsigned lines[$]);
  foreach (lines[i]) u_l2.mem[(base + lines[i]) >> 6] = '0;
  foreach (lines[i]) begin
    for (int n = 0; n < NODES; n++) begin
      int pick = $urandom % 4;
      if (pick == 1) void'(push_load(n, SIZE_D, base + lines[i]));
      if (pick == 2) void'(push_store(n, SIZE_D, base + lines[i] + 8, unique_value(n)));
    end
  end
  drain_all();
endtask

task automatic litmus_case(string path, int index, int iterations, ref int skipped);
  int histogram[string];
  int nodes, loads, finals;
  bit atomic = 0;
  bit fenced = 0;
  longint unsigned lines[$];
  string name;
  if (sp_lit_load(path) != 0) begin
    tb_error({"litmus file not read: ", path});
    return;
  end
  name = sp_lit_name();
  nodes = sp_lit_nodes();
  loads = sp_lit_loads();
  finals = sp_lit_finals();
  if (nodes > NODES) begin
    $display("litmus %s: skipped, it needs %0d nodes and this build has %0d", name, nodes, NODES);
    skipped++;
    return;
  end
  for (int n = 0; n < nodes; n++) begin
    for (int k = 0; k < sp_lit_ops(n); k++) begin
      int kind, ord, pred, succ;
      longint unsigned addr, value;
      sp_lit_op(n, k, kind, ord, pred, succ, addr, value);
      if (kind inside {KIND_LR, KIND_SC, KIND_AMO}) atomic = 1;
      if (kind == KIND_FENCE) fenced = 1;
      if (kind != KIND_FENCE && !in_list(lines, addr)) lines.push_back(addr);
    end
  end
  if (atomic && !atomics) begin
    $display("litmus %s: skipped, it has an LR, SC or AMO and this run does not send them", name);
    skipped++;
    return;
  end
  // Without +fences the core model drops every fence at dispatch
  if (fenced && !fences) begin
    $display("litmus %s: skipped, it has a fence and this run does not send fences", name);
    skipped++;
    return;
  end
  for (int i = 0; i < finals; i++) begin
    if (!in_list(lines, sp_lit_final_addr(i))) lines.push_back(sp_lit_final_addr(i));
  end

  for (int run = 0; run < iterations; run++) begin
    longint unsigned base = LITMUS_BASE + LITMUS_CASE_SPAN * longint'(index) +
        LITMUS_RUN_SPAN * longint'(run);
    int first[NODES];
    int start[NODES];
    int final_first;
    string outcome = "";
    int verdict;

    litmus_warm(base, lines);

    // The case's ops, with random operand delays and start times
    for (int n = 0; n < nodes; n++) begin
      run_node[n] = 0;
      knobs[n] = '{0, 0, rand_range(0, 12), rand_range(40, 100), rand_range(40, 100), rand_range(0, 30)};
      first[n] = pushed[n];
      for (int k = 0; k < sp_lit_ops(n); k++) begin
        int kind, ord, pred, succ;
        longint unsigned addr, value;
        sp_lit_op(n, k, kind, ord, pred, succ, addr, value);
        if (kind inside {KIND_LR, KIND_SC, KIND_AMO})
          void'(node_push_atomic(n, mem_kind_e'(kind), ord_class_e'(ord), amo_op_e'(sp_lit_amo_op(n, k)),
                                 base + addr, value));
        else void'(node_push_ord(n, kind, ord, pred, succ, base + addr, value));
      end
    end
    for (int n = 0; n < nodes; n++) start[n] = rand_range(0, 24);
    for (int t = 0; t <= 24; t++) begin
      for (int n = 0; n < nodes; n++) if (start[n] == t) run_node[n] = 1;
      cycles(1);
    end
    run_all();

    // Final values, read once every store has drained
    drain_all();
    final_first = pushed[NODE_A];
    for (int i = 0; i < finals; i++) void'(push_load(NODE_A, SIZE_D, base + sp_lit_final_addr(i)));
    run_all();

    for (int p = 0; p < loads; p++) begin
      int n, k;
      longint unsigned value;
      sp_lit_load_at(p, n, k);
      value = result_value[n][first[n]+k];
      sp_lit_outcome_set(p, value);
      outcome = {outcome, $sformatf("%0d:%0d=%0d ", n, k, value)};
    end
    for (int i = 0; i < finals; i++) begin
      longint unsigned value = result_value[NODE_A][final_first+i];
      sp_lit_outcome_set(loads + i, value);
      outcome = {outcome, $sformatf("[0x%0h]=%0d ", sp_lit_final_addr(i), value)};
    end
    verdict = sp_lit_outcome_forbidden();
    if (verdict == 1) tb_error($sformatf("litmus %s run %0d: forbidden outcome %s", name, run, outcome));
    else if (verdict != 0)
      tb_error($sformatf("litmus %s run %0d: outcome %s is not listed in the case", name, run, outcome));
    if (histogram.exists(outcome)) histogram[outcome]++;
    else histogram[outcome] = 1;
    if (errors != 0) break;
  end
  $display("litmus %s: %0d runs", name, iterations);
  foreach (histogram[o]) $display("  %6d  %s", histogram[o], o);
endtask

task automatic test_litmus(int iterations);
  string list;
  string files[$];
  int skipped = 0;
  if (!$value$plusargs("litmus=%s", list)) begin
    tb_error("no litmus files given (+litmus=FILE,FILE,...)");
    finish(0);
  end
  void'($value$plusargs("litmus_runs=%d", iterations));
  split_list(list, files);
  setup_shared(LITMUS_BASE, LITMUS_BASE + LITMUS_CASE_SPAN * longint'(files.size()), 1);
  foreach (files[i]) begin
    litmus_case(files[i], i, iterations, skipped);
    if (errors != 0) finish(0);
  end
  $display("litmus: %0d cases, %0d skipped (see the lines above for each reason)", files.size(), skipped);
endtask

//--------------------------------------------------------------------
// Ordering corners
//--------------------------------------------------------------------

localparam longint unsigned CORNER_BASE = 64'h5_0000_0000;

// Node A's acquire load of the flag misses and its request is held at the
// L2, while its younger load of X may hit a shared copy early. Node B stores
// X, which invalidates A's copy, and then the flag with a release. A starts
// at a swept delay, so that B's SnpUnique for X reaches A before, during and
// after A's load of X. A's requests are let go once B has drained, so the
// acquire reads the new flag, and A's load of X must then read B's X.
task automatic test_acquire_snoop(int points);
  int early = 0;
  int redone = 0;
  setup_shared(CORNER_BASE, CORNER_BASE + 64'h10_0000, 1);
  for (int k = 0; k < points; k++) begin
    longint unsigned base = CORNER_BASE + 64'h1000 * longint'(k);
    longint unsigned x = base;
    longint unsigned flag = base + 64'h40;
    int flag_load, x_load;
    longint unsigned x_value = unique_value(NODE_B);
    longint unsigned flag_value = unique_value(NODE_B);
    longint unsigned snooped, x_done;
    int violations;
    u_l2.mem[x>>6] = '0;
    u_l2.mem[flag>>6] = '0;
    for (int n = 0; n < 2; n++) calm_node(n);

    // A and B hold X shared, B holds the flag in M
    void'(push_load(NODE_A, SIZE_D, x));
    void'(push_load(NODE_B, SIZE_D, x));
    void'(push_store(NODE_B, SIZE_D, flag + 8, unique_value(NODE_B)));
    drain_all();

    u_l2.keep_events = 1;
    u_l2.events.delete();
    u_l2.hold_req[NODE_A] = 1;
    run_node[NODE_A] = 0;
    violations = node_violations[NODE_A];
    flag_load = node_push_ord(NODE_A, KIND_LOAD, ORD_ACQ_PC + k % 2, 0, 0, flag, 0);
    x_load = node_push_ord(NODE_A, KIND_LOAD, ORD_NONE, 0, 0, x, 0);
    void'(node_push_ord(NODE_B, KIND_STORE, ORD_NONE, 0, 0, x, x_value));
    void'(node_push_ord(NODE_B, KIND_STORE, ORD_REL_PC + k % 2, 0, 0, flag, flag_value));
    run_node[NODE_B] = 1;
    wait_cycles_checked(3 * k);
    run_node[NODE_A] = 1;
    wait_empty(NODE_B);
    wait_cycles_checked(10);
    u_l2.hold_req[NODE_A] = 0;
    drain_all();
    u_l2.keep_events = 0;

    snooped = u_l2.events[expect_event(NODE_A, "SnpUnique", x >> 6)].cycle;
    x_done = result_cycle[NODE_A][x_load];
    if (x_done < snooped) early++;
    if (node_violations[NODE_A] != violations) redone++;
    if (result_value[NODE_A][flag_load] != flag_value)
      tb_error($sformatf("point %0d: the acquire read 0x%0h, not the flag B stored", k,
                         result_value[NODE_A][flag_load]));
    else if (result_value[NODE_A][x_load] != x_value)
      tb_error($sformatf("point %0d: the acquire read the new flag but the younger load read X 0x%0h",
                         k, result_value[NODE_A][x_load]));
  end
  $display("acquire against snoop: %0d points; A's load of X re-executed after a violation in %0d, and its last writeback came before the SnpUnique in %0d",
           points, redone, early);
  if (redone == 0) tb_error("A's load of X was never re-executed, so the corner was not reached");
endtask

// Node A stores Y (a miss held at the L2), then the flag with a release,
// then Z to a line it holds in M. Node B watches in a loop. Once B sees the
// new flag it must see A's Y.
task automatic test_release_drain(int rounds);
  setup_shared(CORNER_BASE + 64'h20_0000, CORNER_BASE + 64'h30_0000, 1);
  for (int r = 0; r < rounds; r++) begin
    longint unsigned base = CORNER_BASE + 64'h20_0000 + 64'h1000 * longint'(r);
    longint unsigned y = base;
    longint unsigned flag = base + 64'h40;
    longint unsigned z = base + 64'h80;
    longint unsigned y_value = unique_value(NODE_A);
    longint unsigned flag_value = unique_value(NODE_A);
    int watch_flag[$];
    int watch_y[$];
    u_l2.mem[y>>6] = '0;
    u_l2.mem[flag>>6] = '0;
    u_l2.mem[z>>6] = '0;
    for (int n = 0; n < 2; n++) busy_node(n);
    void'(push_store(NODE_A, SIZE_D, z + 8, unique_value(NODE_A)));
    drain_all();

    u_l2.line_delay[y>>6] = 60 + r * 7;
    void'(node_push_ord(NODE_A, KIND_STORE, ORD_NONE, 0, 0, y, y_value));
    void'(node_push_ord(NODE_A, KIND_STORE, ORD_REL_PC + r % 2, 0, 0, flag, flag_value));
    void'(node_push_ord(NODE_A, KIND_STORE, ORD_NONE, 0, 0, z, unique_value(NODE_A)));
    for (int i = 0; i < 30; i++) begin
      watch_flag.push_back(node_push_ord(NODE_B, KIND_LOAD, ORD_ACQ_PC, 0, 0, flag, 0));
      watch_y.push_back(node_push_ord(NODE_B, KIND_LOAD, ORD_NONE, 0, 0, y, 0));
      void'(push_load(NODE_B, SIZE_D, z));
    end
    run_all();
    drain_all();
    u_l2.line_delay.delete();
    foreach (watch_flag[i]) begin
      if (result_value[NODE_B][watch_flag[i]] == flag_value &&
          result_value[NODE_B][watch_y[i]] != y_value)
        tb_error($sformatf("round %0d: B saw the release's flag before A's older store to Y", r));
    end
  end
endtask


//--------------------------------------------------------------------
// Exclusives and atomics
//--------------------------------------------------------------------

localparam longint unsigned ATOMIC_BASE = 64'h6_0000_0000;
// Allowance for a snoop once nothing holds it: its pass through the line pipe
// and its answer of up to two beats, with the acknowledge channel always ready
localparam int HOLD_MARGIN = 32;

// The test's words are judged by the checker, and every line of the range
// that a test touches starts at zero
function automatic longint unsigned atomic_line(int k);
  return ATOMIC_BASE + 64'h1000 * longint'(k);
endfunction

task automatic atomic_setup();
  setup_shared(ATOMIC_BASE, ATOMIC_BASE + 64'h100_0000, 1);
  u_l2.keep_events = 1;
  for (int n = 0; n < NODES; n++) calm_node(n);
endtask

function automatic void clear_line(longint unsigned pa);
  u_l2.mem[pa >> 6] = '0;
endfunction

task automatic wait_result(int n, int p, int limit = 5000);
  longint unsigned start = now;
  run_node[n] = 1;
  while (result_value[n].size() <= p) begin
    cycles(1);
    if (errors != 0) finish(0);
    if (now > start + longint'(limit)) begin
      tb_error($sformatf("node %0d: op %0d not retired within %0d cycles", n, p, limit));
      finish(0);
    end
  end
endtask

function automatic void expect_sc(int n, int p, longint unsigned result, string what);
  if (result_value[n][p] != result)
    tb_error($sformatf("node %0d: %s returned %0d, expected %0d (0 is success)", n, what,
                       result_value[n][p], result));
endfunction

// Index of node n's first snoop answer for the line at or after from, or -1
function automatic int snoop_answer(int n, longint unsigned line, int from = 0);
  int plain = u_l2.find_event(n, "SnoopAck", line, from);
  int data = u_l2.find_event(n, "SnoopAckData", line, from);
  if (plain < 0) return data;
  if (data < 0) return plain;
  return plain < data ? plain : data;
endfunction

task automatic wait_snoop_answer(int n, longint unsigned line, int from, output int index);
  longint unsigned start = now;
  index = snoop_answer(n, line, from);
  while (index < 0) begin
    cycles(1);
    if (errors != 0) finish(0);
    if (now > start + 5000) begin
      tb_error($sformatf("node %0d: no snoop answer for line 0x%0h within 5000 cycles", n, line));
      finish(0);
    end
    index = snoop_answer(n, line, from);
  end
endtask

// A sees its SC fail after B's store took the line once the hold window of
// A's LR had closed. The snoop is then answered without a hold.
task automatic test_sc_after_snoop();
  longint unsigned x = atomic_line(0);
  longint unsigned a_value = unique_value(NODE_A);
  longint unsigned b_value = unique_value(NODE_B);
  int lr, sc, check, present, answer, mark;
  atomic_setup();
  clear_line(x);
  u_l2.ack_ready_percent = 100;

  // Nothing in between, so the SC succeeds
  void'(node_push_atomic(NODE_A, KIND_LR, ORD_NONE, AMO_SWAP, x, 0));
  sc = node_push_atomic(NODE_A, KIND_SC, ORD_NONE, AMO_SWAP, x, a_value);
  wait_result(NODE_A, sc);
  expect_sc(NODE_A, sc, 0, "an SC right after its LR");

  lr = node_push_atomic(NODE_A, KIND_LR, ORD_NONE, AMO_SWAP, x, 0);
  wait_result(NODE_A, lr);
  if (result_value[NODE_A][lr] != a_value)
    tb_error($sformatf("A's LR read 0x%0h, not its own SC's value", result_value[NODE_A][lr]));
  wait_cycles_checked(HOLD_CYCLES + HOLD_MARGIN);
  mark = u_l2.events.size();
  void'(push_store(NODE_B, SIZE_D, x, b_value));
  wait_empty(NODE_B);
  wait_snoop_answer(NODE_A, x >> 6, mark, answer);
  present = u_l2.find_event(NODE_A, "present SnpUnique", x >> 6, mark);
  if (present >= 0 && u_l2.events[answer].cycle > u_l2.events[present].cycle + HOLD_MARGIN)
    tb_error($sformatf("A answered a snoop after its window had closed %0d cycles after it came",
                       u_l2.events[answer].cycle - u_l2.events[present].cycle));

  sc = node_push_atomic(NODE_A, KIND_SC, ORD_NONE, AMO_SWAP, x, unique_value(NODE_A));
  wait_result(NODE_A, sc);
  expect_sc(NODE_A, sc, 1, "the SC after B's store took the line");
  check = push_load(NODE_A, SIZE_D, x);
  wait_result(NODE_A, check);
  if (result_value[NODE_A][check] != b_value)
    tb_error($sformatf("A read 0x%0h after its failed SC, not B's 0x%0h",
                       result_value[NODE_A][check], b_value));
endtask

// A's reserved line is pushed out by A's own loads to its set once the hold
// window has closed, so the SC fails. With two ways on the min build the
// loads leave no room for the line.
task automatic test_sc_after_evict();
  longint unsigned x = atomic_line(1);
  longint unsigned a_value = unique_value(NODE_A);
  int lr, sc, check, mark;
  atomic_setup();
  clear_line(x);
  for (int k = 1; k <= 2 * int'(L1_WAYS); k++) clear_line(x + SET_STRIDE * longint'(k));

  void'(node_push_atomic(NODE_A, KIND_LR, ORD_NONE, AMO_SWAP, x, 0));
  sc = node_push_atomic(NODE_A, KIND_SC, ORD_NONE, AMO_SWAP, x, a_value);
  wait_result(NODE_A, sc);
  expect_sc(NODE_A, sc, 0, "an SC right after its LR");

  lr = node_push_atomic(NODE_A, KIND_LR, ORD_NONE, AMO_SWAP, x, 0);
  wait_result(NODE_A, lr);
  wait_cycles_checked(HOLD_CYCLES + HOLD_MARGIN);
  mark = u_l2.events.size();
  evict_line(NODE_A, x);
  wait_idle(NODE_A);
  wait_event(NODE_A, "PutM", x >> 6);
  if (u_l2.find_event(NODE_A, "PutM", x >> 6, mark) < 0)
    tb_error("A's loads to the set did not evict the reserved line");

  sc = node_push_atomic(NODE_A, KIND_SC, ORD_NONE, AMO_SWAP, x, unique_value(NODE_A));
  wait_result(NODE_A, sc);
  expect_sc(NODE_A, sc, 1, "the SC after its line was evicted");
  check = push_load(NODE_A, SIZE_D, x);
  wait_result(NODE_A, check);
  if (result_value[NODE_A][check] != a_value)
    tb_error($sformatf("A read 0x%0h after its failed SC, not its earlier 0x%0h",
                       result_value[NODE_A][check], a_value));
endtask

// A's LR opens the hold window, and no SC follows. B's store to the line
// sends A a snoop inside the window, which A answers only once the window
// has ended: no earlier than HOLD_CYCLES after the fill that the LR waited
// for, and no later than HOLD_CYCLES plus HOLD_MARGIN after the LR's
// writeback. The SC that A sends afterwards fails.
task automatic test_hold_expiry();
  longint unsigned x = atomic_line(2);
  longint unsigned b_value = unique_value(NODE_B);
  longint unsigned fill, lr_done, presented, answered;
  int lr, sc, check, present, answer, mark;
  atomic_setup();
  clear_line(x);
  u_l2.share_percent = 0;
  u_l2.ack_ready_percent = 100;

  mark = u_l2.events.size();
  lr = node_push_atomic(NODE_A, KIND_LR, ORD_NONE, AMO_SWAP, x, 0);
  wait_result(NODE_A, lr);
  lr_done = result_cycle[NODE_A][lr];
  if (u_l2.find_event(NODE_A, "Data", x >> 6, mark) < 0) tb_error("A's LR did not fetch its line");
  fill = u_l2.fill_cycle(x >> 6);

  mark = u_l2.events.size();
  void'(push_store(NODE_B, SIZE_D, x, b_value));
  run_node[NODE_B] = 1;
  wait_snoop_answer(NODE_A, x >> 6, mark, answer);
  present = expect_event(NODE_A, "present SnpUnique", x >> 6, mark);
  presented = u_l2.events[present].cycle;
  answered = u_l2.events[answer].cycle;
  $display("hold window: fill in cycle %0d, LR writeback %0d, snoop presented %0d, answered %0d",
           fill, lr_done, presented, answered);
  if (presented >= fill + HOLD_CYCLES)
    tb_error("the snoop reached A after the window had closed, so the hold was not exercised");
  if (answered < fill + HOLD_CYCLES)
    tb_error($sformatf("A answered the snoop in cycle %0d, inside the window that opened no earlier than cycle %0d",
                       answered, fill));
  if (answered > lr_done + HOLD_CYCLES + HOLD_MARGIN)
    tb_error($sformatf("A answered the snoop in cycle %0d, more than %0d cycles after its LR's writeback",
                       answered, HOLD_CYCLES + HOLD_MARGIN));
  wait_empty(NODE_B);

  sc = node_push_atomic(NODE_A, KIND_SC, ORD_NONE, AMO_SWAP, x, unique_value(NODE_A));
  wait_result(NODE_A, sc);
  expect_sc(NODE_A, sc, 1, "the SC after the window ended and the snoop took the line");
  check = push_load(NODE_A, SIZE_D, x);
  wait_result(NODE_A, check);
  if (result_value[NODE_A][check] != b_value)
    tb_error($sformatf("A read 0x%0h after its failed SC, not B's 0x%0h",
                       result_value[NODE_A][check], b_value));
endtask

// A's SC comes while B's snoop waits on A's reservation inside the window.
// The SC succeeds, the snoop is then answered with A's value, and B's store
// follows A's SC.
task automatic test_sc_in_window();
  longint unsigned x = atomic_line(3);
  longint unsigned a_value = unique_value(NODE_A);
  longint unsigned b_value = unique_value(NODE_B);
  longint unsigned fill, lr_done, sc_done, answered;
  int lr, sc, check, answer, mark;
  atomic_setup();
  clear_line(x);
  u_l2.share_percent = 0;
  u_l2.ack_ready_percent = 100;
  u_l2.latency_min = 2;
  u_l2.latency_max = 6;
  u_l2.snoop_latency_min = 1;
  u_l2.snoop_latency_max = 3;

  mark = u_l2.events.size();
  lr = node_push_atomic(NODE_A, KIND_LR, ORD_NONE, AMO_SWAP, x, 0);
  wait_result(NODE_A, lr);
  lr_done = result_cycle[NODE_A][lr];
  if (u_l2.find_event(NODE_A, "Data", x >> 6, mark) < 0) tb_error("A's LR did not fetch its line");
  fill = u_l2.fill_cycle(x >> 6);

  mark = u_l2.events.size();
  void'(push_store(NODE_B, SIZE_D, x, b_value));
  run_node[NODE_B] = 1;
  wait_event(NODE_A, "present SnpUnique", x >> 6, HOLD_CYCLES);
  sc = node_push_atomic(NODE_A, KIND_SC, ORD_NONE, AMO_SWAP, x, a_value);
  wait_result(NODE_A, sc);
  sc_done = result_cycle[NODE_A][sc];
  expect_sc(NODE_A, sc, 0, "the SC inside the window with a snoop waiting");
  if (sc_done >= fill + HOLD_CYCLES)
    tb_error("the SC wrote back after the window could have closed, so the case was not reached");
  wait_snoop_answer(NODE_A, x >> 6, mark, answer);
  answered = u_l2.events[answer].cycle;
  $display("SC in window: fill in cycle %0d, LR writeback %0d, SC writeback %0d, snoop answered %0d",
           fill, lr_done, sc_done, answered);
  if (answered > lr_done + HOLD_CYCLES + HOLD_MARGIN)
    tb_error($sformatf("A answered the snoop in cycle %0d, after the window's latest end", answered));
  if (u_l2.events[answer].what != "SnoopAckData" || !word_history.exists(x) ||
      !in_list(word_history[x], a_value))
    tb_error("A's snoop answer did not carry its SC's value");
  wait_empty(NODE_B);
  check = push_load(NODE_A, SIZE_D, x);
  wait_result(NODE_A, check);
  if (result_value[NODE_A][check] != b_value)
    tb_error($sformatf("A read 0x%0h, not B's 0x%0h, which follows A's SC",
                       result_value[NODE_A][check], b_value));
endtask

// Bounds of the interface specification, section "Forward progress". The
// L2 model's terms: a snoop is queued in the cycle after the CompAck is taken
// and presented once its latency has passed (L_S), and a response's last beat
// is taken at most four cycles after its latency (L_R). Tests that use these
// bounds keep the L2 model's acknowledge and request readies high and leave
// no gap between response beats, so L_A and L_Q are zero.
localparam longint CORE_ALLOWANCE = 40;

function automatic longint unsigned l2_snoop_latency();
  return longint'(u_l2.snoop_latency_max) + 2;
endfunction

function automatic longint unsigned l2_response_latency();
  return longint'(u_l2.latency_max) + 4;
endfunction

// D_snoop: the owner's cycles for a snoop, from its acceptance or the end of
// a hold to the acceptance of its answer
function automatic longint unsigned snoop_cycles();
  longint f = longint'(FILL_BUFFERS);
  longint q = longint'(SNOOP_QUEUE);
  longint a = 4;
  return 5 * (f + 2) + 2 * (f + q - 1) + 15 + 3 * (q + a);
endfunction

// D_fill: the requester's cycles from the response's last beat to its CompAck.
// Besides F installs, an install waits for one group of up to Q snoops, a
// drain and an atomic, and for up to F + Q - 1 held ops, each of which can
// keep its set busy for five cycles.
function automatic longint unsigned fill_cycles();
  longint f = longint'(FILL_BUFFERS);
  longint q = longint'(SNOOP_QUEUE);
  return 5 * (f + q + 2) + 5 * (f + q - 1) + 9 + 3 * f;
endfunction

// B_own for N nodes with an ownership request for the line, from the L2
// accepting the request until the op performs
function automatic longint unsigned ownership_bound(int nodes, bit lr);
  longint unsigned hold = lr ? 2 * HOLD_CYCLES : HOLD_CYCLES;
  return longint'(nodes) * (l2_snoop_latency() + hold + snoop_cycles() + l2_response_latency() +
                            fill_cycles());
endfunction

// E + B_own between two ops of one node. E is the LSU's 12 + 5 * (F + Q) cycles
// from an op at the retire pointer to its request, plus CORE_ALLOWANCE, the
// testbench's figure for the core model to bring the next op there. Stores
// are given the same LSU term for the path from commit to the request.
function automatic longint unsigned progress_bound(int nodes = NODES, bit lr = 0);
  return 12 + 5 * longint'(FILL_BUFFERS + SNOOP_QUEUE) + CORE_ALLOWANCE + ownership_bound(nodes, lr);
endfunction

// The L2 model's readies high and response beats back to back, as the bounds assume
task automatic bounded_l2();
  u_l2.ack_ready_percent = 100;
  u_l2.req_ready_percent = 100;
  u_l2.beat_gap_percent = 0;
endtask

function automatic void check_progress(int n, longint unsigned start, longint unsigned done[$],
                                       longint unsigned bound);
  longint unsigned last = start;
  longint unsigned widest = 0;
  foreach (done[i]) begin
    if (done[i] - last > widest) widest = done[i] - last;
    last = done[i];
  end
  $display("progress: node %0d performed %0d ops, longest wait %0d cycles (bound %0d)", n,
           done.size(), widest, bound);
  if (widest > bound)
    tb_error($sformatf("node %0d waited %0d cycles between two ops, over the bound of %0d", n,
                       widest, bound));
endfunction

// Every value from 0 to count - 1 is read exactly once
function automatic void check_sequence(longint unsigned values[$], int count, string what);
  bit seen[longint unsigned];
  if (values.size() != count)
    tb_error($sformatf("%s: %0d values, expected %0d", what, values.size(), count));
  foreach (values[i]) begin
    if (values[i] >= longint'(count) || seen.exists(values[i]))
      tb_error($sformatf("%s: value %0d repeated or out of range", what, values[i]));
    seen[values[i]] = 1;
  end
endfunction

task automatic contend_setup(longint unsigned x);
  atomic_setup();
  clear_line(x);
  bounded_l2();
  u_l2.fair = 1;
  for (int n = 0; n < NODES; n++) knobs[n] = '{0, 0, 4, 90, 90, 5};
endtask

task automatic check_count(longint unsigned x, int count);
  int check;
  drain_all();
  check = push_load(NODE_A, SIZE_D, x);
  wait_result(NODE_A, check);
  $display("contention: final count %0d, expected %0d", result_value[NODE_A][check], count);
  if (result_value[NODE_A][check] != longint'(count))
    tb_error($sformatf("final count %0d, expected %0d", result_value[NODE_A][check], count));
endtask

// Every node adds 1 to one word with AMO adds
task automatic test_amo_contend(int per_node);
  longint unsigned x = atomic_line(4);
  longint unsigned start;
  longint unsigned old_values[$];
  int first[NODES];
  contend_setup(x);
  for (int n = 0; n < NODES; n++) begin
    first[n] = pushed[n];
    for (int i = 0; i < per_node; i++) void'(node_push_atomic(n, KIND_AMO, ORD_NONE, AMO_ADD, x, 1));
  end
  start = now;
  run_all();
  for (int n = 0; n < NODES; n++) begin
    longint unsigned done[$];
    for (int i = 0; i < per_node; i++) begin
      old_values.push_back(result_value[n][first[n]+i]);
      done.push_back(result_cycle[n][first[n]+i]);
    end
    check_progress(n, start, done, progress_bound());
  end
  check_sequence(old_values, NODES * per_node, "values the AMO adds read");
  check_count(x, NODES * per_node);
endtask

// Every node increments one word with the core model's LR/SC loops, which
// run a pair again after its SC fails
task automatic test_lr_sc_contend(int per_node);
  longint unsigned x = atomic_line(5);
  longint unsigned start;
  longint unsigned read_values[$];
  int sc[NODES][$];
  int retries = 0;
  contend_setup(x);
  for (int n = 0; n < NODES; n++) begin
    for (int i = 0; i < per_node; i++) sc[n].push_back(node_push_loop(n, x, 1, ORD_NONE, ORD_NONE));
  end
  start = now;
  run_all();
  for (int n = 0; n < NODES; n++) begin
    longint unsigned done[$];
    retries += node_loop_retries[n];
    foreach (sc[n][i]) begin
      expect_sc(n, sc[n][i], 0, "a loop's last SC");
      read_values.push_back(result_value[n][sc[n][i]-1]);
      done.push_back(result_cycle[n][sc[n][i]]);
    end
    check_progress(n, start, done, progress_bound(NODES, 1));
  end
  $display("contention: %0d increments, %0d pairs run again after a failed SC", NODES * per_node,
           retries);
  check_sequence(read_values, NODES * per_node, "values the successful LR/SC pairs read");
  check_count(x, NODES * per_node);
endtask

//--------------------------------------------------------------------
// Snoop queue, forward progress and resets beside parked snoops
//--------------------------------------------------------------------

localparam rw_set_t SET_W = 2'b01;
localparam rw_set_t SET_RW = 2'b11;

function automatic int push_fence(int n, rw_set_t pred, rw_set_t succ);
  return node_push_ord(n, KIND_FENCE, ORD_NONE, int'(pred), int'(succ), 0, 0);
endfunction

// Cycle of the first event at or after from, or zero
function automatic longint unsigned event_cycle(int n, string what, longint unsigned line, int from = 0);
  int index = u_l2.find_event(n, what, line, from);
  return index < 0 ? 0 : u_l2.events[index].cycle;
endfunction

// Index in node n's snoop log of the first snoop for the line at or after from, or -1
function automatic int snoop_record(int n, longint unsigned line, int from = 0);
  for (int i = from; i < snoop_log[n].size(); i++) if (snoop_log[n][i].line == line) return i;
  return -1;
endfunction

task automatic wait_snoops_answered(int n, int from, int count, int limit);
  longint unsigned start = now;
  forever begin
    int answered = 0;
    for (int i = from; i < snoop_log[n].size(); i++) answered += int'(snoop_log[n][i].answered != 0);
    if (answered >= count) break;
    cycles(1);
    if (errors != 0) finish(0);
    if (now > start + longint'(limit)) begin
      tb_error($sformatf("node %0d: %0d of %0d snoops answered within %0d cycles", n, answered, count, limit));
      finish(0);
    end
  end
endtask

// The L2 takes back every line that some node owns, with one SnpUnique per
// line, all due in the same cycle
task automatic collect_once();
  u_l2.snoop_latency_min = 1;
  u_l2.snoop_latency_max = 1;
  u_l2.collecting = 1;
  cycles(1);
  u_l2.collecting = 0;
endtask

// Every node stores every word of one line in a random order, with random
// operand delays and random private loads in between, and puts a fence (pred
// W, succ RW) behind every store. The store has drained by the time that
// fence completes, so the fence's completion, counted from the store's
// retirement, bounds the drain. The bound is the progress bound plus the 6
// cycles in which a fence completes once its predecessor set is met.
task automatic test_store_line(int rounds);
  longint unsigned x = atomic_line(6);
  longint unsigned bound;
  int stores[NODES][$];
  int fence_of[NODES][$];
  atomic_setup();
  bounded_l2();
  u_l2.fair = 1;
  clear_line(x);
  fences = 1;
  bound = progress_bound() + 6;
  for (int n = 0; n < NODES; n++) begin
    knobs[n] = '{0, 0, 20, 70, 60, 10};
    for (int r = 0; r < rounds; r++) begin
      int order[8];
      for (int w = 0; w < 8; w++) order[w] = w;
      order.shuffle();
      for (int w = 0; w < 8; w++) begin
        repeat ($urandom % 3) void'(push_load(n, SIZE_D, private_address(n, SIZE_D) & ~64'h7));
        stores[n].push_back(push_store(n, SIZE_D, x + 8 * longint'(order[w]), unique_value(n)));
        fence_of[n].push_back(push_fence(n, SET_W, SET_RW));
      end
    end
  end
  for (int n = 0; n < NODES; n++) begin
    run_node[n] = 1;
    cycles(rand_range(0, 16));
  end
  run_all();
  for (int n = 0; n < NODES; n++) begin
    longint unsigned widest = 0;
    foreach (stores[n][i]) begin
      longint unsigned wait_cycles = result_cycle[n][fence_of[n][i]] - result_retired[n][stores[n][i]];
      if (wait_cycles > widest) widest = wait_cycles;
      if (wait_cycles > bound)
        tb_error($sformatf("node %0d: store %0d drained %0d cycles after it retired, over the bound of %0d",
                           n, stores[n][i], wait_cycles, bound));
    end
    $display("store line: node %0d drained %0d stores, longest from retirement to the fence behind it %0d cycles (bound %0d)",
             n, stores[n].size(), widest, bound);
  end
endtask

// Node A holds eight lines of different sets, every other one dirty, and the
// L2 takes them all back at once. The snoops reach A back to back, and the
// answers must leave at one per line-pipe slot: the first within D_snoop of
// the interface's progress bound, and each later one no more than its own
// beats plus one cycle after the answer before. A dirty line is answered
// with SnoopAckData and a clean one with SnoopAck.
task automatic test_snoop_burst(int rounds);
  localparam int LINES = 8;
  int slow = 0;
  atomic_setup();
  bounded_l2();
  u_l2.share_percent = 0;
  for (int r = 0; r < rounds; r++) begin
    longint unsigned base = atomic_line(16 + r);
    longint unsigned answered[$];
    longint unsigned beats[$];
    longint unsigned first_taken;
    int from;
    for (int k = 0; k < LINES; k++) begin
      clear_line(base + 64'h40 * longint'(k));
      if (k % 2 == 0) void'(push_store(NODE_A, SIZE_D, base + 64'h40 * longint'(k), unique_value(NODE_A)));
      else void'(push_load(NODE_A, SIZE_D, base + 64'h40 * longint'(k)));
    end
    drain_all();
    from = snoop_log[NODE_A].size();
    collect_once();
    wait_snoops_answered(NODE_A, from, LINES, 2000);
    first_taken = snoop_log[NODE_A][from].taken;
    for (int i = from; i < snoop_log[NODE_A].size(); i++) begin
      bit dirty = ((snoop_log[NODE_A][i].line << 6) - base) / 64'h40 % 2 == 0;
      answered.push_back(snoop_log[NODE_A][i].answered);
      beats.push_back(snoop_log[NODE_A][i].with_data ? 2 : 1);
      if (snoop_log[NODE_A][i].with_data != dirty)
        tb_error($sformatf("round %0d: the snoop of %s line 0x%0h was answered %s data", r,
                           dirty ? "dirty" : "clean", snoop_log[NODE_A][i].line,
                           dirty ? "without" : "with"));
    end
    // Answers in the order they left
    for (int i = 1; i < answered.size(); i++) begin
      for (int j = i; j > 0 && answered[j] < answered[j-1]; j--) begin
        longint unsigned swap = answered[j];
        answered[j] = answered[j-1];
        answered[j-1] = swap;
        swap = beats[j];
        beats[j] = beats[j-1];
        beats[j-1] = swap;
      end
    end
    $display("snoop burst %0d: %0d snoops, first taken in cycle %0d, answers end in cycles %p",
             r, answered.size(), first_taken, answered);
    if (answered[0] > first_taken + snoop_cycles())
      tb_error($sformatf("round %0d: first answer %0d cycles after its snoop was taken", r,
                         answered[0] - first_taken));
    for (int i = 1; i < answered.size(); i++) begin
      if (answered[i] - answered[i-1] > beats[i] + 1) slow++;
    end
  end
  if (slow != 0)
    tb_error($sformatf("%0d snoop answers left later than one per line-pipe slot after the answer before", slow));
endtask

// Node A's LR opens its hold window on X, and B's store to X sends A a snoop
// that waits for the window. The L2 then takes back two other lines that A
// holds dirty. Their snoops pass the held one and are answered within the
// normal latency of a snoop (D_snoop of the progress bound, counted from when
// the L2 presents them), while the snoop of X is still waiting. The held
// snoop is answered only after the window, which opened no earlier than the
// LR's fill.
task automatic test_held_snoop_pass();
  longint unsigned x = atomic_line(7);
  longint unsigned y[2];
  longint unsigned lr_done, x_answered, fill;
  int lr, mark, from, x_record;
  atomic_setup();
  bounded_l2();
  u_l2.share_percent = 0;
  u_l2.snoop_latency_min = 1;
  u_l2.snoop_latency_max = 3;
  clear_line(x);
  for (int k = 0; k < 2; k++) begin
    y[k] = x + 64'h40 * longint'(k + 1);
    clear_line(y[k]);
    void'(push_store(NODE_A, SIZE_D, y[k], unique_value(NODE_A)));
  end
  wait_empty(NODE_A);

  lr = node_push_atomic(NODE_A, KIND_LR, ORD_NONE, AMO_SWAP, x, 0);
  wait_result(NODE_A, lr);
  lr_done = result_cycle[NODE_A][lr];
  fill = u_l2.fill_cycle(x >> 6);
  mark = u_l2.events.size();
  from = snoop_log[NODE_A].size();
  void'(push_store(NODE_B, SIZE_D, x, unique_value(NODE_B)));
  run_node[NODE_B] = 1;
  wait_event(NODE_A, "SnpUnique", x >> 6, HOLD_CYCLES);
  collect_once();
  for (int k = 0; k < 2; k++) wait_event(NODE_A, "SnoopAckData", y[k] >> 6, 3 * HOLD_CYCLES);
  x_record = snoop_record(NODE_A, x >> 6, from);
  for (int k = 0; k < 2; k++) begin
    longint unsigned presented = event_cycle(NODE_A, "present SnpUnique", y[k] >> 6, mark);
    longint unsigned answered = event_cycle(NODE_A, "SnoopAckData", y[k] >> 6, mark);
    $display("held snoop: line 0x%0h presented in cycle %0d, answered %0d", y[k] >> 6, presented, answered);
    if (answered > presented + snoop_cycles())
      tb_error($sformatf("the snoop of line 0x%0h was answered %0d cycles after the L2 presented it, behind the held snoop",
                         y[k] >> 6, answered - presented));
  end
  wait_empty(NODE_B);
  x_answered = snoop_log[NODE_A][x_record].answered;
  $display("held snoop: LR writeback in cycle %0d, held snoop taken %0d, answered %0d", lr_done,
           snoop_log[NODE_A][x_record].taken, x_answered);
  if (x_answered < event_cycle(NODE_A, "present SnpUnique", y[0] >> 6, mark))
    tb_error("the held snoop was answered before the other snoops came, so the case was not reached");
  for (int k = 0; k < 2; k++) begin
    if (event_cycle(NODE_A, "SnoopAckData", y[k] >> 6, mark) > x_answered)
      tb_error($sformatf("the snoop of line 0x%0h did not pass the held snoop", y[k] >> 6));
  end
  if (x_answered > lr_done + HOLD_CYCLES + snoop_cycles())
    tb_error($sformatf("the held snoop was answered %0d cycles after the LR's writeback", x_answered - lr_done));
  if (fill == 0 || x_answered < fill + HOLD_CYCLES)
    tb_error($sformatf("the held snoop was answered in cycle %0d, inside the window that opened no earlier than cycle %0d",
                       x_answered, fill));
endtask

// While node A has an install (a load miss), a drain (a store to a line it
// holds) and an AMO (which fetches its line) in flight, all to one set, the
// L2 takes back twice as many other dirty lines as A has snoop-queue entries,
// and two more, which fills A's snoop queue, because the snoops come one a
// cycle and each answer takes two beats. The L2 has 16 snoop ids a node, so
// the lines stop three short of that, leaving ids for the three lines of the
// ops. The point at which the snoops come is swept. Every op must finish
// within the progress bound, and every snoop within a hold and D_snoop for
// itself and for each snoop ahead of it in the queue. The queue counts as
// full when a snoop waits at the port while at least SNOOP_QUEUE snoops are
// open. The values are judged by the checker.
task automatic test_snoop_queue_full(int points);
  int lines = 2 * int'(SNOOP_QUEUE) + 2 > (1 << SNP_ID_W) - 3 ? (1 << SNP_ID_W) - 3 :
      2 * int'(SNOOP_QUEUE) + 2 < 5 ? 5 : 2 * int'(SNOOP_QUEUE) + 2;
  int queue_waits = 0;
  int most_open = 0;
  longint unsigned snoop_bound = longint'(SNOOP_QUEUE + 1) * (HOLD_CYCLES + snoop_cycles());
  atomic_setup();
  bounded_l2();
  u_l2.share_percent = 0;
  for (int k = 0; k < points; k++) begin
    longint unsigned base = ATOMIC_BASE + 64'h10_0000 * longint'(k + 1);
    longint unsigned load_line = base + SET_STRIDE;
    longint unsigned store_line = base;
    longint unsigned amo_line = base + 2 * SET_STRIDE;
    longint unsigned start;
    int ops[$];
    int from;
    int mark;
    clear_line(load_line);
    clear_line(store_line);
    clear_line(amo_line);
    for (int j = 1; j <= lines; j++) begin
      clear_line(base + 64'h40 * longint'(j));
      void'(push_store(NODE_A, SIZE_D, base + 64'h40 * longint'(j), unique_value(NODE_A)));
    end
    void'(push_load(NODE_A, SIZE_D, store_line));
    drain_all();

    mark = u_l2.events.size();
    from = snoop_log[NODE_A].size();
    run_node[NODE_A] = 0;
    ops.push_back(push_load(NODE_A, SIZE_D, load_line + 8));
    ops.push_back(push_store(NODE_A, SIZE_D, store_line + 8, unique_value(NODE_A)));
    ops.push_back(node_push_atomic(NODE_A, KIND_AMO, ORD_NONE, AMO_SWAP, amo_line, unique_value(NODE_A)));
    ops.push_back(push_fence(NODE_A, SET_W, SET_RW));
    cycles(1);
    start = now;
    run_node[NODE_A] = 1;
    cycles(k);
    collect_once();
    for (int t = 0; t < 400; t++) begin
      int open = 0;
      for (int i = from; i < snoop_log[NODE_A].size(); i++) open += int'(snoop_log[NODE_A][i].answered == 0);
      if (open > most_open) most_open = open;
      if (l2_snp_valid[NODE_A] && !l2_snp_ready[NODE_A] && open >= int'(SNOOP_QUEUE)) queue_waits++;
      cycles(1);
    end
    wait_idle(NODE_A);
    drain_all();
    foreach (ops[i]) begin
      if (result_cycle[NODE_A][ops[i]] > start + progress_bound())
        tb_error($sformatf("point %0d: op %0d finished %0d cycles after it started, over the bound of %0d",
                           k, ops[i], result_cycle[NODE_A][ops[i]] - start, progress_bound()));
    end
    for (int i = from; i < snoop_log[NODE_A].size(); i++) begin
      longint unsigned presented = event_cycle(NODE_A, snoop_log[NODE_A][i].unique_snoop ?
                                               "present SnpUnique" : "present SnpShared",
                                               snoop_log[NODE_A][i].line, mark);
      if (snoop_log[NODE_A][i].answered > presented + snoop_bound)
        tb_error($sformatf("point %0d: snoop of line 0x%0h answered %0d cycles after it was presented",
                           k, snoop_log[NODE_A][i].line, snoop_log[NODE_A][i].answered - presented));
    end
  end
  $display("snoop queue full: %0d points, %0d snoops each, at most %0d snoops open at once, %0d cycles with a snoop waiting at a full queue",
           points, lines, most_open, queue_waits);
  if (queue_waits == 0) tb_error("no snoop ever waited at a full queue, so the case was not reached");
endtask

// Node A adds to X with AMOs and loads eight other lines in between, while
// nodes B and C stream stores and loads to those lines, so that A's AMOs,
// each held from its install until it performs, meet a storm of snoops to
// other lines. With four nodes the fourth also adds to X. Every AMO node must
// perform each AMO within the progress bound. A holds none of the other
// lines, so each snoop to them is answered within D_snoop of its acceptance.
task automatic test_amo_storm(int amos);
  longint unsigned x = atomic_line(9);
  longint unsigned y = atomic_line(10);
  longint unsigned start;
  longint unsigned old_values[$];
  int amo_nodes[$];
  int amo_index[NODES][$];
  int total = 0;
  if (NODES < 3) begin
    tb_error("amo_storm needs three nodes or more");
    finish(0);
  end
  contend_setup(x);
  for (int k = 0; k < 8; k++) clear_line(y + 64'h40 * longint'(k));
  amo_nodes.push_back(NODE_A);
  if (NODES > 3) amo_nodes.push_back(3);
  foreach (amo_nodes[j]) begin
    int n = amo_nodes[j];
    for (int i = 0; i < amos; i++) begin
      amo_index[n].push_back(node_push_atomic(n, KIND_AMO, ORD_NONE, AMO_ADD, x, 1));
      if (n == NODE_A) begin
        void'(push_load(n, SIZE_D, y + 64'h40 * longint'($urandom % 8) + 8 * longint'($urandom % 8)));
        void'(push_load(n, SIZE_D, y + 64'h40 * longint'($urandom % 8) + 8 * longint'($urandom % 8)));
      end
    end
    total += amos;
  end
  for (int n = 1; n <= 2; n++) begin
    knobs[n] = '{0, 0, 2, 100, 100, 0};
    for (int i = 0; i < 12 * amos; i++) begin
      longint unsigned pa = y + 64'h40 * longint'($urandom % 8) + 8 * longint'($urandom % 8);
      if (chance(70)) void'(push_store(n, SIZE_D, pa, unique_value(n)));
      else void'(push_load(n, SIZE_D, pa));
    end
  end
  start = now;
  run_all();
  foreach (amo_nodes[j]) begin
    int n = amo_nodes[j];
    longint unsigned done[$];
    foreach (amo_index[n][i]) begin
      old_values.push_back(result_value[n][amo_index[n][i]]);
      done.push_back(result_cycle[n][amo_index[n][i]]);
    end
    check_progress(n, start, done, progress_bound(amo_nodes.size()));
  end
  begin
    int storm = 0;
    longint unsigned slowest = 0;
    foreach (snoop_log[NODE_A][i]) begin
      longint unsigned line = snoop_log[NODE_A][i].line;
      longint unsigned wait_cycles;
      if (line < y >> 6 || line >= (y >> 6) + 8 || snoop_log[NODE_A][i].answered == 0) continue;
      storm++;
      wait_cycles = snoop_log[NODE_A][i].answered - snoop_log[NODE_A][i].taken;
      if (wait_cycles > slowest) slowest = wait_cycles;
      if (wait_cycles > snoop_cycles())
        tb_error($sformatf("A answered a snoop of line 0x%0h %0d cycles after taking it, over D_snoop of %0d",
                           line, wait_cycles, snoop_cycles()));
    end
    $display("amo storm: A took %0d snoops, %0d of them to the streamed lines, slowest answer %0d cycles (D_snoop %0d)",
             snoop_log[NODE_A].size(), storm, slowest, snoop_cycles());
    if (storm < amos) tb_error("A took fewer snoops to the streamed lines than it ran AMOs, so there was no storm");
  end
  check_sequence(old_values, total, "values the AMO adds read");
  check_count(x, total);
endtask

// Node A holds X dirty (an AMO swap) and opens its hold window with an LR.
// B's load of X sends A a SnpShared, which waits in A for the window, and B
// is reset meanwhile. B's transaction must stay open at the L2 until A
// answers, and A's data must reach the L2, so that C's load of X afterwards
// reads A's value.
task automatic test_reset_requester_parked();
  localparam int NODE_C = 2;
  longint unsigned x = atomic_line(11);
  longint unsigned value = unique_value(NODE_A);
  longint unsigned dropped_cycle, answered_cycle, request_cycle;
  int lr, load, mark, answer;
  if (NODES < 3) begin
    tb_error("reset_requester_parked needs three nodes or more");
    finish(0);
  end
  atomic_setup();
  clear_line(x);
  u_l2.share_percent = 0;
  u_l2.ack_ready_percent = 100;
  u_l2.snoop_latency_max = 4;
  void'(node_push_atomic(NODE_A, KIND_AMO, ORD_NONE, AMO_SWAP, x, value));
  lr = node_push_atomic(NODE_A, KIND_LR, ORD_NONE, AMO_SWAP, x, 0);
  wait_result(NODE_A, lr);
  if (result_value[NODE_A][lr] != value) tb_error("A's LR did not read its own AMO's value");

  mark = u_l2.events.size();
  void'(push_load(NODE_B, SIZE_D, x));
  run_node[NODE_B] = 1;
  wait_event(NODE_A, "SnpShared", x >> 6, HOLD_CYCLES);
  if (snoop_answer(NODE_A, x >> 6, mark) >= 0) tb_error("A answered B's snoop at once, so nothing was parked");
  reset_node(NODE_B, 3);
  dropped_cycle = event_cycle(NODE_B, "transaction dropped while snooping", x >> 6, mark);
  if (dropped_cycle == 0) tb_error("B's reset did not leave its transaction open for A's answer");
  if (!u_l2.txn.exists(x >> 6)) tb_error("the L2 closed X before A's snoop answer");

  load = push_load(NODE_C, SIZE_D, x);
  wait_result(NODE_C, load);
  answer = expect_event(NODE_A, "SnoopAckData", x >> 6, mark);
  answered_cycle = u_l2.events[answer].cycle;
  request_cycle = event_cycle(NODE_C, "GetS", x >> 6, mark);
  $display("reset requester: B's transaction dropped in cycle %0d, A answered %0d, C's GetS taken %0d",
           dropped_cycle, answered_cycle, request_cycle);
  if (request_cycle != 0 && request_cycle < answered_cycle)
    tb_error("the L2 took C's GetS for X before A answered the snoop of B's dropped transaction");
  if (result_value[NODE_C][load] != value)
    tb_error($sformatf("C read 0x%0h, not A's 0x%0h that A's snoop answer carried",
                       result_value[NODE_C][load], value));
  drain_all();
endtask

// Node A's LR opens its hold window on X, B's store to X sends A a snoop that
// waits for the window, and A is reset meanwhile. The L2 counts the snoop as
// answered without data, and B's store must then drain within the progress
// bound of the end of A's reset.
task automatic test_reset_holder_parked();
  longint unsigned x = atomic_line(12);
  longint unsigned value = unique_value(NODE_B);
  longint unsigned released;
  int lr, fence, mark, check;
  atomic_setup();
  bounded_l2();
  clear_line(x);
  u_l2.share_percent = 0;
  u_l2.snoop_latency_max = 4;
  fences = 1;
  lr = node_push_atomic(NODE_A, KIND_LR, ORD_NONE, AMO_SWAP, x, 0);
  wait_result(NODE_A, lr);

  mark = u_l2.events.size();
  void'(push_store(NODE_B, SIZE_D, x, value));
  fence = push_fence(NODE_B, SET_W, SET_RW);
  run_node[NODE_B] = 1;
  wait_event(NODE_A, "SnpUnique", x >> 6, HOLD_CYCLES);
  if (snoop_answer(NODE_A, x >> 6, mark) >= 0) tb_error("A answered B's snoop at once, so nothing was parked");
  reset_node(NODE_A, 3);
  wait (!rst_status[NODE_A]);
  released = now;
  void'(expect_event(NODE_A, "snoop dropped", x >> 6, mark));
  wait_result(NODE_B, fence, int'(progress_bound()) + 100);
  $display("reset holder: A left reset in cycle %0d, B's fence behind its store completed %0d",
           released, result_cycle[NODE_B][fence]);
  if (result_cycle[NODE_B][fence] > released + progress_bound())
    tb_error($sformatf("B's store drained %0d cycles after A's reset, over the bound of %0d",
                       result_cycle[NODE_B][fence] - released, progress_bound()));
  check = push_load(NODE_A, SIZE_D, x);
  wait_result(NODE_A, check);
  if (result_value[NODE_A][check] != value)
    tb_error($sformatf("A read 0x%0h after its reset, not B's 0x%0h", result_value[NODE_A][check], value));
endtask

// Writebacks of node A, for the test below
bit watch_writebacks = 0;
typedef struct {
  longint unsigned cycle;
  int              pipe;
  longint unsigned data;
} writeback_t;
writeback_t writebacks[$];
always @(posedge clk) begin
  if (watch_writebacks) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      if (g_node[NODE_A].wb_valid[p]) begin
        automatic writeback_t w;
        w.cycle = now;
        w.pipe = p;
        w.data = g_node[NODE_A].wb_data[p];
        writebacks.push_back(w);
      end
    end
  end
end

// Node A has an uncommitted store S to the low half of X, then an acquire
// load F of a flag line and a younger load Y of all of X. Y merges S's bytes
// with the cache's, which takes one cycle more than a plain hit, so Y issued
// on pipe 1 one cycle before F on pipe 0 writes back in F's cycle. B's store
// to X sends A a SnpUnique that takes X around them, at an offset that is
// swept. The line pipe writes a snoop's state in P4, two cycles before its
// answer can start. So where Y read X's old bytes and A's answer started at
// least one cycle before the shared writeback, the snoop took X after Y read
// it and before F read its flag, and the interface asks that Y re-executes
// and is reported on the violation port. That is the check here: the values
// cannot show the fault, because no store made after the snoop can reach A
// within those cycles. X is outside the checker's words, because S writes
// half of it.
task automatic test_mark_same_cycle(int from_offset, int to_offset);
  longint unsigned region = CORNER_BASE + 64'h40_0000;
  int reached = 0;
  int judged = 0;
  if (LD_PIPES < 2) begin
    tb_error("mark_same_cycle needs two load pipes");
    finish(0);
  end
  setup_shared(region, region + 64'h10_0000, 0);
  u_l2.keep_events = 1;
  u_l2.ack_ready_percent = 100;
  for (int n = 0; n < NODES; n++) calm_node(n);
  for (int d = from_offset; d <= to_offset; d++) begin
    longint unsigned x = region + 64'h1000 * longint'(d - from_offset);
    longint unsigned flag = x + 64'h40;
    longint unsigned old_x = unique_value(NODE_B);
    longint unsigned new_x = unique_value(NODE_B) ^ 64'hffff_ffff_0000_0000;
    longint unsigned low = unique_value(NODE_A) & 64'hffff_ffff;
    longint unsigned f_cycle, y_cycle, first_beat;
    int st, f, y, from, violations, record;
    bit f_seen = 0;
    bit y_seen = 0;
    longint unsigned y_data;
    u_l2.share_percent = 100;
    void'(push_store(NODE_B, SIZE_D, x, old_x));
    drain_all();
    void'(push_load(NODE_A, SIZE_D, x));
    void'(push_load(NODE_A, SIZE_D, flag));
    drain_all();

    from = snoop_log[NODE_A].size();
    u_l2.hold_snoops[NODE_A] = 1;
    u_l2.snoop_latency_min = 1;
    u_l2.snoop_latency_max = 1;
    void'(push_store(NODE_B, SIZE_D, x, new_x));
    run_node[NODE_B] = 1;
    wait_event(NODE_A, "queue SnpUnique", x >> 6, 2000);
    run_node[NODE_A] = 0;
    st = push_store(NODE_A, SIZE_W, x, low);
    f = node_push_ord(NODE_A, KIND_LOAD, ORD_ACQ_PC + (d & 1), 0, 0, flag, 0);
    y = push_load(NODE_A, SIZE_D, x);
    cycles(1);
    g_node[NODE_A].u_core.prog[st].hold_retire = 1;
    g_node[NODE_A].u_core.prog[f].hold_ld = 1;
    g_node[NODE_A].u_core.prog[f].pipe = 0;
    g_node[NODE_A].u_core.prog[y].hold_ld = 1;
    g_node[NODE_A].u_core.prog[y].pipe = 1;
    run_node[NODE_A] = 1;
    cycles(12);
    violations = node_violations[NODE_A];
    writebacks.delete();
    watch_writebacks = 1;
    // The snoop is let go d cycles before the loads, or -d cycles after them
    if (d >= 0) begin
      u_l2.hold_snoops[NODE_A] = 0;
      cycles(d);
    end
    g_node[NODE_A].u_core.prog[y].hold_ld = 0;
    cycles(1);
    g_node[NODE_A].u_core.prog[f].hold_ld = 0;
    if (d < 0) begin
      cycles(-d - 1);
      u_l2.hold_snoops[NODE_A] = 0;
    end
    cycles(60);
    watch_writebacks = 0;
    g_node[NODE_A].u_core.prog[st].hold_retire = 0;
    wait_result(NODE_A, y);
    drain_all();

    foreach (writebacks[i]) begin
      if (writebacks[i].pipe == 0 && !f_seen) begin
        f_seen = 1;
        f_cycle = writebacks[i].cycle;
      end
      if (writebacks[i].pipe == 1 && !y_seen) begin
        y_seen = 1;
        y_cycle = writebacks[i].cycle;
        y_data = writebacks[i].data;
      end
    end
    record = snoop_record(NODE_A, x >> 6, from);
    first_beat = record >= 0 ? snoop_log[NODE_A][record].first_beat : 0;
    if (f_seen && y_seen && f_cycle == y_cycle && y_data == {old_x[63:32], low[31:0]} &&
        record >= 0 && snoop_log[NODE_A][record].taken <= y_cycle) begin
      reached++;
      if (first_beat + 1 <= y_cycle) begin
        judged++;
        if (node_violations[NODE_A] == violations)
          tb_error($sformatf("offset %0d: Y read X's old bytes, was marked by the snoop answered from cycle %0d, and wrote back with F in cycle %0d, but was not re-executed",
                             d, first_beat, f_cycle));
      end
    end
    $display("mark same cycle: offset %0d, F wrote back in cycle %0d, Y in %0d with %s bytes of X, snoop taken %0d and answered from %0d, %0d violations",
             d, f_seen ? f_cycle : 0, y_seen ? y_cycle : 0,
             y_seen && y_data == {old_x[63:32], low[31:0]} ? "the old" : "other",
             record >= 0 ? snoop_log[NODE_A][record].taken : 0, first_beat,
             node_violations[NODE_A] - violations);
  end
  $display("mark same cycle: %0d offsets with both writebacks in one cycle while the snoop was in flight, %0d of them with the snoop taken before F read",
           reached, judged);
  if (reached == 0) tb_error("F and Y never wrote back in one cycle with Y holding X's old bytes and the snoop in flight");
  if (judged == 0) tb_error("the snoop never took X between Y's read and F's, so the rule was never checked");
endtask

//--------------------------------------------------------------------
// Snoops at the install-to-write hold, and snoop races of the covergroups
//--------------------------------------------------------------------

// Node A's store to X fetches ownership, with GetM from I (B then loads X or
// stores to it) or with Upgrade from S (B stores to it). B's request waits at
// the L2 behind A's transaction, and the L2 snoops A a swept number of
// cycles after A's CompAck, so that the snoop reaches A in each cycle from
// the install of A's line until after A's write. The install-to-write hold
// keeps the line until the write has performed: A asks for X only once, its
// answer is SnoopAckData, and the L2 copy holds A's value after it. The
// answer comes within HOLD_CYCLES and D_snoop of the snoop. The fence behind
// A's store shows at the ports when the write has performed.
task automatic test_install_snoop(int offsets);
  int before_write = 0;
  int short_sweeps = 0;
  atomic_setup();
  bounded_l2();
  fences = 1;
  for (int variant = 0; variant < 3; variant++) begin
    longint unsigned last_presented = 0;
    longint unsigned last_fence = 0;
    for (int d = 0; d < offsets; d++) begin
      longint unsigned x = atomic_line(64 + offsets * variant + d);
      longint unsigned a_value = unique_value(NODE_A);
      longint unsigned b_value = unique_value(NODE_B);
      string own = variant == 2 ? "Upgrade" : "GetM";
      string snoop = variant == 0 ? "present SnpShared" : "present SnpUnique";
      longint unsigned start, fill, comp_ack, presented, answered, fence_done;
      int mark, fence, b_op, first_own, answer;
      clear_line(x);
      u_l2.snoop_latency_min = 1;
      u_l2.snoop_latency_max = 1;
      u_l2.share_percent = variant == 2 ? 100 : 0;
      if (variant == 2) begin
        void'(push_load(NODE_A, SIZE_D, x));
        void'(push_load(NODE_B, SIZE_D, x));
        drain_all();
      end

      // A's request, whose response is late enough for B's to queue behind it
      mark = u_l2.events.size();
      u_l2.line_delay[x>>6] = 150;
      void'(push_store(NODE_A, SIZE_D, x, a_value));
      fence = push_fence(NODE_A, SET_W, SET_RW);
      run_node[NODE_A] = 1;
      wait_event(NODE_A, own, x >> 6, 2000);
      first_own = u_l2.find_event(NODE_A, own, x >> 6, mark);
      u_l2.snoop_latency_min = d;
      u_l2.snoop_latency_max = d;
      if (variant == 0) b_op = push_load(NODE_B, SIZE_D, x);
      else b_op = push_store(NODE_B, SIZE_D, x + 8, b_value);
      run_node[NODE_B] = 1;
      start = now;
      while (u_l2.requests[NODE_B].size() == 0) begin
        wait_cycles_checked(1);
        if (now > start + 2000) begin
          tb_error($sformatf("variant %0d offset %0d: B's request for X never reached the L2", variant, d));
          finish(0);
        end
      end
      if (u_l2.find_event(NODE_A, variant == 2 ? "UpgradeAck" : "Data", x >> 6, mark) >= 0)
        tb_error($sformatf("variant %0d offset %0d: B's request came after A's response, so the case was not set up",
                           variant, d));

      wait_snoop_answer(NODE_A, x >> 6, mark, answer);
      answered = u_l2.events[answer].cycle;
      if (u_l2.events[answer].what != "SnoopAckData")
        tb_error($sformatf("variant %0d offset %0d: A answered with %s, not SnoopAckData after its write",
                           variant, d, u_l2.events[answer].what));
      if (u_l2.read_word(x) != a_value)
        tb_error($sformatf("variant %0d offset %0d: the L2 copy of X holds 0x%0h after A's answer, not A's store 0x%0h",
                           variant, d, u_l2.read_word(x), a_value));
      wait_result(NODE_A, fence);
      wait_result(NODE_B, b_op);
      drain_all();
      u_l2.line_delay.delete(x >> 6);

      fill = event_cycle(NODE_A, variant == 2 ? "UpgradeAck" : "Data", x >> 6, mark);
      comp_ack = event_cycle(NODE_A, "CompAck", x >> 6, mark);
      presented = event_cycle(NODE_A, snoop, x >> 6, mark);
      fence_done = result_cycle[NODE_A][fence];
      $display("install snoop: variant %0d offset %2d: A's response ends in cycle %0d, CompAck %0d, snoop presented %0d, answered %0d, fence %0d",
               variant, d, fill, comp_ack, presented, answered, fence_done);
      if (u_l2.find_event(NODE_A, "GetM", x >> 6, first_own + 1) >= 0 ||
          u_l2.find_event(NODE_A, "Upgrade", x >> 6, first_own + 1) >= 0)
        tb_error($sformatf("variant %0d offset %0d: A asked for X again, so the snoop took the line before A's write",
                           variant, d));
      if (variant == 0 && result_value[NODE_B][b_op] != a_value)
        tb_error($sformatf("offset %0d: B read 0x%0h, not A's 0x%0h that A's answer carried", d,
                           result_value[NODE_B][b_op], a_value));
      if (presented == 0 || answered > presented + HOLD_CYCLES + snoop_cycles())
        tb_error($sformatf("variant %0d offset %0d: A answered %0d cycles after the snoop came, over HOLD_CYCLES and D_snoop",
                           variant, d, answered - presented));
      if (presented < fence_done) before_write++;
      last_presented = presented;
      last_fence = fence_done;
    end
    if (last_presented < last_fence) short_sweeps++;
  end
  $display("install snoop: %0d of %0d snoops came before the fence behind A's store completed", before_write,
           3 * offsets);
  if (before_write == 0) tb_error("no snoop came before A's write, so the hold was never exercised");
  if (short_sweeps != 0) tb_error("a sweep ended before A's write, so not every cycle up to it was reached");
endtask

// A GetS of B snoops A also where the directory lists A as a sharer or not
// at all, and a GetM of B snoops A where A is not listed, as an L2 with a
// coarser directory may. A answers a SnpShared for a line it holds in S, and
// a SnpShared or SnpUnique for a line it does not hold, with SnoopAck. It
// keeps its S copy, so its next load of that line sends nothing, and it
// fetches the other lines as usual.
task automatic test_snoop_shared_states();
  longint unsigned s_line = atomic_line(120);
  longint unsigned i_line = atomic_line(121);
  longint unsigned u_line = atomic_line(124);
  longint unsigned value = unique_value(NODE_A);
  longint unsigned b_value = unique_value(NODE_B);
  int mark, b_load[2], a_load[3];
  atomic_setup();
  clear_line(s_line);
  clear_line(i_line);
  clear_line(u_line);
  for (int k = 1; k <= 2 * int'(L1_WAYS); k++) clear_line(s_line + SET_STRIDE * longint'(k));
  u_l2.share_percent = 100;
  void'(push_store(NODE_B, SIZE_D, s_line + 8, value));
  wait_empty(NODE_B);
  void'(push_load(NODE_A, SIZE_D, s_line));
  wait_idle(NODE_A);
  // B drops its clean copy, so that it asks for the line again
  evict_line(NODE_B, s_line);
  wait_idle(NODE_B);
  if (int'(u_l2.dir_of(s_line >> 6, NODE_A)) != 1)
    tb_error("A does not hold the line in S, so the case was not set up");

  mark = u_l2.events.size();
  u_l2.snoop_sharers = 1;
  u_l2.snoop_unlisted = 1;
  b_load[0] = push_load(NODE_B, SIZE_D, s_line + 8);
  b_load[1] = push_load(NODE_B, SIZE_D, i_line);
  void'(push_store(NODE_B, SIZE_D, u_line, b_value));
  wait_empty(NODE_B);
  u_l2.snoop_sharers = 0;
  u_l2.snoop_unlisted = 0;
  foreach (b_load[k]) begin
    longint unsigned line = (k == 0 ? s_line : i_line) >> 6;
    void'(expect_event(NODE_A, "SnpShared", line, mark));
    void'(expect_event(NODE_A, "SnoopAck", line, mark));
    expect_no_event(NODE_A, "SnoopAckData", line, mark);
  end
  void'(expect_event(NODE_A, "SnpUnique", u_line >> 6, mark));
  void'(expect_event(NODE_A, "SnoopAck", u_line >> 6, mark));
  expect_no_event(NODE_A, "SnoopAckData", u_line >> 6, mark);
  if (result_value[NODE_B][b_load[0]] != value)
    tb_error($sformatf("B read 0x%0h, not its own 0x%0h", result_value[NODE_B][b_load[0]], value));

  mark = u_l2.events.size();
  a_load[0] = push_load(NODE_A, SIZE_D, s_line + 8);
  a_load[1] = push_load(NODE_A, SIZE_D, i_line);
  a_load[2] = push_load(NODE_A, SIZE_D, u_line);
  wait_idle(NODE_A);
  expect_no_event(NODE_A, "GetS", s_line >> 6, mark);
  void'(expect_event(NODE_A, "GetS", i_line >> 6, mark));
  void'(expect_event(NODE_A, "GetS", u_line >> 6, mark));
  if (result_value[NODE_A][a_load[2]] != b_value)
    tb_error($sformatf("A read 0x%0h, not B's 0x%0h", result_value[NODE_A][a_load[2]], b_value));
  if (result_value[NODE_A][a_load[0]] != value)
    tb_error($sformatf("A read 0x%0h from its S copy, not B's 0x%0h", result_value[NODE_A][a_load[0]], value));
endtask

// Node A holds X in E and drops it silently (loads to its set push it out
// clean), so the directory still lists A as owner. B's GetS sends A a
// SnpShared, which the L2 holds back until A's own GetS for X has arrived.
// The snoop then meets A's fill buffer, which has no data yet, and the
// protocol's answer is SnoopAck. A's request is served after B's transaction
// and gets the line from the L2.
task automatic test_snoop_shared_fill();
  longint unsigned x = atomic_line(122);
  longint unsigned value = unique_value(NODE_B);
  longint unsigned start;
  int mark, answer, b_load, a_load, a_gets;
  atomic_setup();
  clear_line(x);
  for (int k = 1; k <= 2 * int'(L1_WAYS); k++) clear_line(x + SET_STRIDE * longint'(k));
  u_l2.share_percent = 0;
  void'(push_load(NODE_A, SIZE_D, x));
  wait_idle(NODE_A);
  mark = u_l2.events.size();
  evict_line(NODE_A, x);
  wait_idle(NODE_A);
  expect_no_event(NODE_A, "PutM", x >> 6, mark);
  if (int'(u_l2.dir_of(x >> 6, NODE_A)) != 2)
    tb_error("the directory does not list A as the owner of X, so the case was not set up");

  mark = u_l2.events.size();
  u_l2.hold_snoops[NODE_A] = 1;
  b_load = push_load(NODE_B, SIZE_D, x);
  run_node[NODE_B] = 1;
  wait_event(NODE_A, "queue SnpShared", x >> 6, 2000);
  a_load = push_load(NODE_A, SIZE_D, x);
  run_node[NODE_A] = 1;
  start = now;
  while (u_l2.requests[NODE_A].size() == 0) begin
    wait_cycles_checked(1);
    if (now > start + 2000) begin
      tb_error("A sent no GetS for X, so its load found the line and the case was not reached");
      finish(0);
    end
  end
  wait_cycles_checked(10);
  u_l2.hold_snoops[NODE_A] = 0;
  wait_snoop_answer(NODE_A, x >> 6, mark, answer);
  if (u_l2.events[answer].what != "SnoopAck")
    tb_error($sformatf("A answered the SnpShared that met its fill with %s, not SnoopAck",
                       u_l2.events[answer].what));
  wait_idle(NODE_A);
  wait_idle(NODE_B);
  a_gets = expect_event(NODE_A, "GetS", x >> 6, mark);
  expect_before(expect_event(NODE_B, "CompAck", x >> 6, mark), a_gets,
                "B's transaction before A's GetS, which waited behind it");
  if (result_value[NODE_A][a_load] != 0 || result_value[NODE_B][b_load] != 0)
    tb_error("a load of X did not read the L2's zero");

  // B stores to X afterwards, and A reads the new value
  void'(push_store(NODE_B, SIZE_D, x, value));
  wait_empty(NODE_B);
  a_load = push_load(NODE_A, SIZE_D, x);
  wait_idle(NODE_A);
  if (result_value[NODE_A][a_load] != value)
    tb_error($sformatf("A read 0x%0h, not B's later 0x%0h", result_value[NODE_A][a_load], value));
endtask

// A's LR fetches X and opens its hold window, and B's load of X sends A a
// SnpShared inside the window. A answers once the window has ended, no
// earlier than HOLD_CYCLES after the fill and no later than HOLD_CYCLES and
// HOLD_MARGIN after the LR's writeback, with SnoopAckData for a line granted
// M and SnoopAck for one granted E, and the L2 copy keeps the zero because
// the LR wrote nothing. The downgrade clears the reservation, so A's SC
// afterwards fails and B's later load still reads the zero.
task automatic test_snoop_shared_hold();
  longint unsigned x = atomic_line(123);
  longint unsigned a_value = unique_value(NODE_A);
  longint unsigned fill, lr_done, presented, answered;
  int lr, sc, b_load, mark, answer, present;
  bit granted_m;
  atomic_setup();
  clear_line(x);
  u_l2.share_percent = 0;
  u_l2.ack_ready_percent = 100;

  mark = u_l2.events.size();
  lr = node_push_atomic(NODE_A, KIND_LR, ORD_NONE, AMO_SWAP, x, 0);
  wait_result(NODE_A, lr);
  lr_done = result_cycle[NODE_A][lr];
  if (u_l2.find_event(NODE_A, "Data", x >> 6, mark) < 0) tb_error("A's LR did not fetch its line");
  fill = u_l2.fill_cycle(x >> 6);
  granted_m = u_l2.find_event(NODE_A, "GetM", x >> 6, mark) >= 0;

  mark = u_l2.events.size();
  b_load = push_load(NODE_B, SIZE_D, x);
  run_node[NODE_B] = 1;
  wait_snoop_answer(NODE_A, x >> 6, mark, answer);
  present = expect_event(NODE_A, "present SnpShared", x >> 6, mark);
  presented = u_l2.events[present].cycle;
  answered = u_l2.events[answer].cycle;
  $display("shared snoop in window: fill in cycle %0d, LR writeback %0d, snoop presented %0d, answered %0d",
           fill, lr_done, presented, answered);
  if (presented >= fill + HOLD_CYCLES)
    tb_error("the snoop reached A after the window had closed, so the hold was not exercised");
  if (answered < fill + HOLD_CYCLES)
    tb_error($sformatf("A answered the SnpShared in cycle %0d, inside the window that opened no earlier than cycle %0d",
                       answered, fill));
  if (answered > lr_done + HOLD_CYCLES + HOLD_MARGIN)
    tb_error($sformatf("A answered the SnpShared in cycle %0d, more than %0d cycles after its LR's writeback",
                       answered, HOLD_CYCLES + HOLD_MARGIN));
  if (u_l2.events[answer].what != (granted_m ? "SnoopAckData" : "SnoopAck"))
    tb_error($sformatf("A answered with %s for a line it held in %s", u_l2.events[answer].what,
                       granted_m ? "M" : "E"));
  if (u_l2.read_word(x) != 0) tb_error("the L2 copy of X changed although the LR wrote nothing");
  wait_idle(NODE_B);
  if (result_value[NODE_B][b_load] != 0) tb_error("B did not read X's zero");

  sc = node_push_atomic(NODE_A, KIND_SC, ORD_NONE, AMO_SWAP, x, a_value);
  wait_result(NODE_A, sc);
  expect_sc(NODE_A, sc, 1, "the SC after the SnpShared downgraded the reserved line");
  b_load = push_load(NODE_B, SIZE_D, x);
  wait_idle(NODE_B);
  if (result_value[NODE_B][b_load] != 0)
    tb_error($sformatf("B read 0x%0h after A's failed SC, which writes nothing", result_value[NODE_B][b_load]));
endtask

//--------------------------------------------------------------------

// Each test runs in a process of its own, so that the simulator gives it a
// C++ function of its own. Called directly, every test is inlined into one
// coroutine, and the whole test program becomes a single long compile.
task automatic run_test(string name);
  case (name)
    "random": fork test_random(3000, 35); join
    "random_private": fork test_random(3000, 0); join
    "hot_word": fork test_hot_word(1500); join
    "snoop_before_compack": fork test_snoop_before_compack(); join
    "snoop_hits_writeback": fork test_snoop_hits_writeback(); join
    "stale_putm": fork test_stale_putm(); join
    "writeback_passes": fork test_writeback_passes(); join
    "upgrade_after_losing_copy": fork test_upgrade_after_losing_copy(); join
    "evict_during_upgrade": fork test_evict_during_upgrade(); join
    "upgrade_pins_cross": fork test_upgrade_pins_cross(); join
    "reset_requester_during_snoop": fork test_reset_requester_during_snoop(); join
    "reset_mid": fork test_reset_mid(); join
    "litmus": fork test_litmus(litmus_runs); join
    "acquire_snoop": fork test_acquire_snoop(40); join
    "release_drain": fork test_release_drain(12); join
    "sc_after_snoop": fork test_sc_after_snoop(); join
    "sc_after_evict": fork test_sc_after_evict(); join
    "hold_expiry": fork test_hold_expiry(); join
    "sc_in_window": fork test_sc_in_window(); join
    "amo_contend": fork test_amo_contend(40); join
    "lr_sc_contend": fork test_lr_sc_contend(25); join
    "store_line": fork test_store_line(4); join
    "snoop_burst": fork test_snoop_burst(3); join
    "held_snoop_pass": fork test_held_snoop_pass(); join
    "snoop_queue_full": fork test_snoop_queue_full(12); join
    "amo_storm": fork test_amo_storm(24); join
    "reset_requester_parked": fork test_reset_requester_parked(); join
    "reset_holder_parked": fork test_reset_holder_parked(); join
    "mark_same_cycle": fork test_mark_same_cycle(-8, 8); join
    "hold_counter_cross_nodes": fork test_hold_counter_cross_nodes(); join
    "install_snoop": fork test_install_snoop(16); join
    "snoop_shared_states": fork test_snoop_shared_states(); join
    "snoop_shared_fill": fork test_snoop_shared_fill(); join
    "snoop_shared_hold": fork test_snoop_shared_hold(); join
    "pf_snoop": fork test_pf_snoop(2); join
    "pf_snoop_meet": fork test_pf_snoop_meet(256); join
    "pf_random_mix": fork test_pf_random_mix(3000, 35); join
    "snoop_starve": fork test_snoop_starve(6000); join
    "snoop_starve_store": fork test_snoop_starve_store(2000); join
    "fill_order": fork test_fill_order(3000); join
    "snoop_stream": fork test_snoop_stream(3000, 0); join
    "snoop_stream_aim": fork test_snoop_stream(3000, 1); join
    "snoop_flood": fork test_snoop_flood(3000); join
    "snoop_set": fork test_snoop_set(3000); join
    "hold_behind_installs": fork test_hold_behind_installs(32); join
    default: begin
      tb_error({"unknown test ", name});
      finish(0);
    end
  endcase
endtask
