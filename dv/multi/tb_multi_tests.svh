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

task automatic test_random(int ops, int shared_percent);
  if (shared_percent != 0) begin
    setup_shared(SHARED_BASE, SHARED_BASE + 64'h1000 + SET_STRIDE * 8, 1);
    init_shared_words(SHARED_BASE, 8);
    for (int k = 0; k < 8; k++) init_shared_words(SHARED_BASE + 64'h1000 + SET_STRIDE * longint'(k), 1);
  end
  for (int n = 0; n < NODES; n++) begin
    busy_node(n);
    for (int i = 0; i < ops; i++) begin
      if (chance(shared_percent)) begin
        longint unsigned pa = shared_word();
        if (chance(40)) void'(push_store(n, SIZE_D, pa, unique_value(n)));
        else void'(push_load(n, SIZE_D, pa));
      end else begin
        mem_size_e size = random_size();
        longint unsigned va = private_address(n, size);
        if (chance(40)) void'(push_store(n, size, va, random_data()));
        else void'(node_push(n, 0, size, chance(50), va, 0));
      end
    end
  end
  run_all();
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

// Bound on the cycles between two performed ops of one node that contends
// for one line with every other node. The L2 serves requests in arrival
// order, so a request waits for at most the other nodes' transactions and
// then its own. Each takes the snoop's latency, a hold of at most
// HOLD_CYCLES, the response's latency, and 40 cycles of beats, answers,
// installs and CompAck. 100 cycles cover the core between two ops.
function automatic longint unsigned progress_bound();
  return longint'(NODES) * longint'(HOLD_CYCLES + u_l2.snoop_latency_max + u_l2.latency_max + 40) + 100;
endfunction

function automatic void check_progress(int n, longint unsigned start, longint unsigned done[$]);
  longint unsigned last = start;
  longint unsigned widest = 0;
  foreach (done[i]) begin
    if (done[i] - last > widest) widest = done[i] - last;
    last = done[i];
  end
  $display("progress: node %0d performed %0d ops, longest wait %0d cycles (bound %0d)", n,
           done.size(), widest, progress_bound());
  if (widest > progress_bound())
    tb_error($sformatf("node %0d waited %0d cycles between two ops, over the bound of %0d", n,
                       widest, progress_bound()));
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
    check_progress(n, start, done);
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
    check_progress(n, start, done);
  end
  $display("contention: %0d increments, %0d pairs run again after a failed SC", NODES * per_node,
           retries);
  check_sequence(read_values, NODES * per_node, "values the successful LR/SC pairs read");
  check_count(x, NODES * per_node);
endtask

//--------------------------------------------------------------------

task automatic run_test(string name);
  case (name)
    "random": test_random(3000, 35);
    "random_private": test_random(3000, 0);
    "hot_word": test_hot_word(1500);
    "snoop_before_compack": test_snoop_before_compack();
    "snoop_hits_writeback": test_snoop_hits_writeback();
    "stale_putm": test_stale_putm();
    "upgrade_after_losing_copy": test_upgrade_after_losing_copy();
    "evict_during_upgrade": test_evict_during_upgrade();
    "reset_requester_during_snoop": test_reset_requester_during_snoop();
    "reset_mid": test_reset_mid();
    "litmus": test_litmus(litmus_runs);
    "acquire_snoop": test_acquire_snoop(40);
    "release_drain": test_release_drain(12);
    "sc_after_snoop": test_sc_after_snoop();
    "sc_after_evict": test_sc_after_evict();
    "hold_expiry": test_hold_expiry();
    "sc_in_window": test_sc_in_window();
    "amo_contend": test_amo_contend(40);
    "lr_sc_contend": test_lr_sc_contend(25);
    default: begin
      tb_error({"unknown test ", name});
      finish(0);
    end
  endcase
endtask
