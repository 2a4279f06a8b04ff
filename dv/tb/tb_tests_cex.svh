// Single-node tests of the protocol model's counterexamples on held victims

localparam longint unsigned CEX_BASE = 64'h4_d000_0000;

// D_fill of the progress bound, with one snoop at a time and the acknowledge
// channel always ready: the cycles from a fill's last Data beat, or from the
// end of the hold it waited for, to its CompAck. The snoop group is that one
// snoop (Q taken as 1), five cycles. With a single snoop answer to take turns with, the 3F
// acknowledge beats shrink to the F CompAcks and that answer's two beats.
function automatic longint unsigned cex_fill_cycles();
  longint f = longint'(FILL_BUFFERS);
  return 5 * (f + 1) + 9 + (f + 2);
endfunction

// A netlist has its parameters built in, so netlist builds take the hold
// window that the interface gives for every build
function automatic longint unsigned cex_hold();
`ifdef TB_NETLIST
  return 64;
`else
  return longint'(u_lsu.HOLD_CYCLES);
`endif
endfunction

// T of the progress bound for this node alone on a line (N = 1), with the L2
// model of cex_setup: T = L_S + W + D_snoop + L_R + D_fill. As in the
// multi-node tests, L_S is the snoop latency plus two cycles and L_R the
// response latency plus four, and L_A and L_Q are zero.
function automatic longint unsigned cex_transaction_cycles();
  longint f = longint'(FILL_BUFFERS);
  longint q = longint'(SNOOP_ENTRIES);
  longint snoop = 5 * (f + 2) + 2 * (f + q - 1) + 15 + 3 * (q + 4);
  longint fill = 5 * (f + q + 2) + 5 * (f + q - 1) + 9 + 3 * f;
  return longint'(u_l2.snoop_latency_max) + 2 + cex_hold() + snoop + longint'(u_l2.latency_max) + 4 +
         fill;
endfunction

// The LSU's 12 + 5 * (F + Q) cycles from an atomic at the retire pointer to its
// request, taken as the most an SC needs from the cycle its older stores have
// drained to its writeback
function automatic longint unsigned cex_atomic_cycles();
  return 12 + 5 * longint'(FILL_BUFFERS + SNOOP_ENTRIES);
endfunction

// Whether a hold was free when a drain's fill installed between its Data
// (data) and its CompAck (ack), while an LR whose line's Data came at
// lr_fill and whose writeback came at lr_done may keep its window open. The
// window opens when the LR performs, between those two cycles, and takes
// one of the SNOOP_ENTRIES - 1 holds. A younger store drains only after the
// LR has performed, and the SC that would end the window early performs only
// after the store. Returns 1 or 0, or -1 when the install may have come on
// either side of the window's end.
function automatic int cex_hold_free(longint unsigned data, longint unsigned ack, bit lr,
                                     longint unsigned lr_fill, longint unsigned lr_done);
  int holds = int'(SNOOP_ENTRIES) - 1;
  if (!lr || data >= lr_done + cex_hold()) return holds > 0;
  if (ack < lr_fill + cex_hold()) return holds > 1;
  return holds > 1 ? 1 : holds == 1 ? -1 : 0;
endfunction

// Cycle of the first L2 event at or after from, or zero
function automatic longint unsigned cex_event(string what, longint unsigned pa, int from);
  int index = u_l2.find_event(0, what, pa >> 6, from);
  return index < 0 ? 0 : u_l2.events[index].cycle;
endfunction

function automatic int cex_count(string what, longint unsigned pa, int from);
  int count = 0;
  for (int i = from; i < u_l2.events.size(); i++) begin
    if (u_l2.events[i].what == what && u_l2.events[i].line == pa >> 6) count++;
  end
  return count;
endfunction

task automatic cex_setup();
  calm_core();
  sp_model_resv_strict(0, 0);
  coh_steady_l2();
  u_l2.share_percent = 0;
  u_l2.keep_events = 1;
  if (L1_WAYS != 2)
    tb_error($sformatf("these tests need a set of two ways, so that one held line is half of it (L1_WAYS %0d)",
                       L1_WAYS));
  if (errors != 0) finish(0);
endtask

// Line w of the set in S, so that a store to it sends Upgrade and pins its way
task automatic cex_shared_line(longint unsigned w);
  int mark = u_l2.events.size();
  int shared = u_l2.count_share;
  u_l2.share_percent = 100;
  void'(u_core.push_load(SIZE_D, 0, w));
  run_program();
  drain();
  u_l2.share_percent = 0;
  if (u_l2.find_event(0, "Data", w >> 6, mark) < 0 || u_l2.count_share != shared + 1)
    tb_error($sformatf("line 0x%0h was not granted in S", w >> 6));
endtask

task automatic cex_wait(string what, longint unsigned start, longint unsigned limit);
  cycles(1);
  if (errors != 0) finish(0);
  if (now > start + limit) begin
    tb_error($sformatf("%s: not done within %0d cycles", what, limit));
    finish(0);
  end
endtask

// One run of the own-install case. The held write is an LR/SC pair on X,
// because a drain follows its install at once while an SC waits for every
// older op: here a load of Y in the same set. A store to W between them
// sends Upgrade, whose answer the L2 keeps back until Y is installed, so W's
// way stays pinned and X is the only victim Y's install can have. The load
// is issued the given number of cycles after the Upgrade arrives.
task automatic cex_own_install_trial(int trial, int offset, output longint unsigned wait_cycles);
  longint unsigned x = CEX_BASE + 64'h40 * longint'(trial);
  longint unsigned w = x + SET_STRIDE;
  longint unsigned y = x + 2 * SET_STRIDE;
  longint unsigned x_old = sp_model_mem_word(x);
  longint unsigned y_old = sp_model_mem_word(y);
  longint unsigned start, released, fill_x, data_y, ack_y, putm_x, lr_done, hold_end;
  int lr, st, ld, sc, retry, check, mark, mark_retry;
  string name = $sformatf("own install at offset %0d", offset);

  cex_shared_line(w);
  mark = u_l2.events.size();
  u_l2.hold_line[w>>6] = 1;
  lr = u_core.push_lr(SIZE_D, x);
  st = u_core.push_store(SIZE_D, w, random_data());
  ld = u_core.push_load(SIZE_D, 0, y);
  sc = u_core.push_sc_after(lr, SIZE_D, x, 64'h1);
  u_core.prog[ld].hold_ld = 1;
  start = now;
  released = 0;
  u_core.run = 1;
  while (!u_core.prog[sc].retired) begin
    longint unsigned upgrade = cex_event("Upgrade", w, mark);
    if (u_core.prog[ld].hold_ld && upgrade != 0 && now >= upgrade + longint'(offset)) begin
      u_core.prog[ld].hold_ld = 0;
      released = now;
    end
    if (u_l2.hold_line.exists(w >> 6) && cex_event("CompAck", y, mark) != 0)
      u_l2.hold_line.delete(w >> 6);
    cex_wait(name, start, 8 * cex_hold() + longint'(drain_limit));
  end
  run_program();

  fill_x = cex_event("Data", x, mark);
  data_y = cex_event("Data", y, mark);
  ack_y = cex_event("CompAck", y, mark);
  putm_x = cex_event("PutM received", x, mark);
  lr_done = u_core.prog[lr].done_cycle;
  hold_end = lr_done + cex_hold();
  wait_cycles = ack_y - data_y;
  $display("%s: Data X %0d, LR writeback %0d, load issued from %0d, Data Y %0d, PutM X %0d, CompAck Y %0d",
           name, fill_x, lr_done, released, data_y, putm_x, ack_y);

  // The case: Y arrives while X is held and W pinned
  if (fill_x == 0 || data_y == 0 || ack_y == 0)
    tb_error($sformatf("%s: X or Y was not fetched and installed", name));
  if (cex_event("Upgrade", w, mark) == 0) tb_error($sformatf("%s: the store to W sent no Upgrade", name));
  if (data_y >= fill_x + cex_hold())
    tb_error($sformatf("%s: Y's Data came after X's hold could have ended, so the case was not reached",
                       name));

  // X stays until its hold ends, then leaves, and Y's install follows
  // within D_fill of the hold's latest end
  if (ack_y < fill_x + cex_hold())
    tb_error($sformatf("%s: Y was installed in cycle %0d, inside X's hold, which lasts until at least cycle %0d",
                       name, ack_y, fill_x + cex_hold()));
  if (ack_y > hold_end + cex_fill_cycles())
    tb_error($sformatf("%s: Y's CompAck in cycle %0d, past the hold's latest end %0d plus D_fill %0d",
                       name, ack_y, hold_end, cex_fill_cycles()));
  if (putm_x == 0) tb_error($sformatf("%s: X did not leave through the write-back buffer", name));
  else if (putm_x < fill_x + cex_hold())
    tb_error($sformatf("%s: PutM X in cycle %0d, inside X's hold", name, putm_x));
  expect_value($sformatf("%s: load of Y", name), u_core.prog[ld].value, y_old);
  expect_value($sformatf("%s: SC after X was evicted", name), u_core.prog[sc].value, 1);
  if (cex_count("GetM", x, mark) != 1)
    tb_error($sformatf("%s: %0d GetM for X before the SC, expected 1", name, cex_count("GetM", x, mark)));

  // The write asks for X again and performs under its next hold
  mark_retry = u_l2.events.size();
  retry = u_core.push_inc_loop(SIZE_D, x, 64'h1, ORD_NONE, ORD_NONE);
  run_program();
  if (cex_count("GetM", x, mark_retry) != 1)
    tb_error($sformatf("%s: %0d GetM for X by the second LR, expected 1", name,
                       cex_count("GetM", x, mark_retry)));
  expect_value($sformatf("%s: SC after the second LR", name), u_core.prog[retry].value, 0);
  if (u_core.prog[retry].attempts != 1)
    tb_error($sformatf("%s: the second LR/SC pair took %0d attempts", name,
                       u_core.prog[retry].attempts));
  check = u_core.push_load(SIZE_D, 0, x);
  run_program();
  expect_value($sformatf("%s: X after the pair", name), u_core.prog[check].value, x_old + 64'h1);
  coh_collect();
  drain();
endtask

task automatic test_hold_counter_own_install();
  longint unsigned wait_cycles;
  int trial = 0;
  cex_setup();
  for (int offset = 0; offset <= 20; offset += 4) begin
    cex_own_install_trial(trial, offset, wait_cycles);
    $display("own install: offset %0d, Y's install waited %0d cycles from its Data", offset,
             wait_cycles);
    trial++;
  end
endtask

// One run of the held-victim case. A store to X fetches it under a drain's
// hold, while an LR keeps W, the other way of the set, reserved. Y's Data
// is kept back by the L2 until the given number of cycles after X's, so Y's
// install finds W reserved at all of the offsets and X not yet written at
// some. X may leave before the store has written it only when no hold was
// free at its install, and then the store fetches it once more. W may not
// leave while its window is open.
task automatic cex_victim_trial(int trial, int offset, output bit judged, output int hold_free,
                                output int getms);
  longint unsigned x = CEX_BASE + 64'h1_0000 + 64'h40 * longint'(trial);
  longint unsigned w = x + SET_STRIDE;
  longint unsigned y = x + 2 * SET_STRIDE;
  longint unsigned x_value = random_data();
  longint unsigned y_old = sp_model_mem_word(y);
  longint unsigned w_old = sp_model_mem_word(w);
  longint unsigned start, fill_w, fill_x, ack_x, data_y, ack_y, putm_x, putm_w, getm_x, refill_x;
  longint unsigned last_install, limit, store_limit;
  bit released = 0;
  int lr, st, ld, sc, check, mark, refetch;
  string name = $sformatf("held victim at offset %0d", offset);

  mark = u_l2.events.size();
  u_l2.hold_line[y>>6] = 1;
  lr = u_core.push_lr(SIZE_D, w);
  st = u_core.push_store(SIZE_D, x, x_value);
  ld = u_core.push_load(SIZE_D, 0, y);
  sc = u_core.push_sc_after(lr, SIZE_D, w, 64'h1);
  start = now;
  u_core.run = 1;
  while (!u_core.prog[sc].retired) begin
    longint unsigned data_x = cex_event("Data", x, mark);
    if (!released && data_x != 0 && now >= data_x + longint'(offset)) begin
      u_l2.hold_line.delete(y >> 6);
      released = 1;
    end
    cex_wait(name, start, 8 * cex_hold() + longint'(drain_limit));
  end
  run_program();

  fill_w = cex_event("Data", w, mark);
  fill_x = cex_event("Data", x, mark);
  ack_x = cex_event("CompAck", x, mark);
  data_y = cex_event("Data", y, mark);
  ack_y = cex_event("CompAck", y, mark);
  putm_x = cex_event("PutM received", x, mark);
  putm_w = cex_event("PutM received", w, mark);
  getm_x = cex_event("GetM", x, mark);
  getms = cex_count("GetM", x, mark);
  $display("%s: Data W %0d, LR writeback %0d, Data X %0d, CompAck X %0d, Data Y %0d, CompAck Y %0d, PutM X %0d, GetM X %0d",
           name, fill_w, u_core.prog[lr].done_cycle, fill_x, ack_x, data_y, ack_y, putm_x, getms);
  if (fill_w == 0 || fill_x == 0 || ack_x == 0 || data_y == 0 || ack_y == 0) begin
    tb_error($sformatf("%s: W, X or Y was not fetched and installed", name));
    finish(0);
  end

  // With a hold free at X's install the store writes under its one GetM, so
  // X is not a victim before the write. Without one, Y's install may take X
  // first, and the store then fetches X once more. The LR window on W takes
  // the min build's only hold.
  hold_free = cex_hold_free(fill_x, ack_x, 1, fill_w, u_core.prog[lr].done_cycle);
  if (hold_free == 1 && getms != 1)
    tb_error($sformatf("%s: %0d GetM for X, so X was taken from its held drain before the write",
                       name, getms));
  if (hold_free != 1 && (getms < 1 || getms > 2))
    tb_error($sformatf("%s: %0d GetM for X with no hold free at its install, expected one or two",
                       name, getms));
  refetch = -1;
  if (getms > 1) refetch = u_l2.find_event(0, "GetM", x >> 6, u_l2.find_event(0, "GetM", x >> 6, mark) + 1);
  refill_x = refetch < 0 ? 0 : cex_event("CompAck", x, refetch);
  if (refetch >= 0 && refill_x == 0) tb_error($sformatf("%s: X's second fetch was not installed", name));

  // Every install into the set came while W's window was open, so W stayed
  // and the SC succeeds
  last_install = refill_x > ack_y ? refill_x : ack_y;
  judged = last_install < fill_w + cex_hold();
  if (putm_w != 0 && putm_w < fill_w + cex_hold())
    tb_error($sformatf("%s: the reserved line W was written back in cycle %0d, inside its window", name,
                       putm_w));
  if (judged && cex_count("PutM received", w, mark) != 0)
    tb_error($sformatf("%s: the reserved line W was evicted", name));
  if (judged && getms == 1 && putm_x == 0)
    tb_error($sformatf("%s: X did not leave through the write-back buffer", name));

  // Y waits at most for X's hold, which ends within HOLD_CYCLES of X's
  // install, and then for its own D_fill
  limit = ack_x + cex_hold() + cex_fill_cycles();
  if (data_y > ack_x) limit = data_y + cex_hold() + cex_fill_cycles();
  if (ack_y > limit)
    tb_error($sformatf("%s: Y's CompAck in cycle %0d, past X's latest hold end plus D_fill (%0d)",
                       name, ack_y, limit));
  expect_value($sformatf("%s: load of Y", name), u_core.prog[ld].value, y_old);

  // The store performs within one transaction T of the L2 taking its GetM,
  // or two when X had to be fetched again. The SC performs only after the
  // store and Y's load, so its writeback bounds the store's write.
  store_limit = getm_x + longint'(getms) * cex_transaction_cycles();
  if (u_core.prog[ld].done_cycle + 2 > store_limit) store_limit = u_core.prog[ld].done_cycle + 2;
  store_limit += cex_atomic_cycles();
  $display("%s: SC written back in cycle %0d, bound %0d", name, u_core.prog[sc].done_cycle, store_limit);
  if (u_core.prog[sc].done_cycle > store_limit)
    tb_error($sformatf("%s: SC written back in cycle %0d, so the store wrote X after cycle %0d (GetM in %0d, %0d fetches)",
                       name, u_core.prog[sc].done_cycle, store_limit, getm_x, getms));

  if (judged)
    expect_value($sformatf("%s: SC on the reserved line", name), u_core.prog[sc].value, 0);
  else
    $display("%s: an install came after W's window could have ended, SC result %0d not judged", name,
             u_core.prog[sc].value);

  // The store is never lost
  check = u_core.push_load(SIZE_D, 0, x);
  run_program();
  expect_value($sformatf("%s: load of X after the store", name), u_core.prog[check].value, x_value);
  coh_collect();
  drain();
  expect_value($sformatf("%s: X at the L2", name), u_l2.read_word(x), x_value);
  expect_value($sformatf("%s: W at the L2", name), u_l2.read_word(w),
               u_core.prog[sc].value == 0 ? w_old + 64'h1 : w_old);
endtask

task automatic test_held_line_victim();
  bit judged;
  int hold_free, getms;
  int reached = 0;
  int counts[3] = '{0, 0, 0};
  cex_setup();
  for (int offset = 0; offset <= 16; offset++) begin
    cex_victim_trial(offset, offset, judged, hold_free, getms);
    reached += int'(judged);
    counts[hold_free+1]++;
    $display("held victim: offset %0d, hold free at X's install %0d, %0d GetM for X", offset, hold_free,
             getms);
  end
  $display("held victim: %0d of 17 trials installed Y while W was reserved", reached);
  $display("held victim: a hold was free at X's install in %0d trials, none in %0d, undecided in %0d",
           counts[2], counts[1], counts[0]);
  if (reached == 0) tb_error("no trial installed Y while W was reserved, so the case was not reached");
endtask

// What one run of the held-LRU case saw, with cycles counted from X's Data
typedef struct {
  int hold_free;
  int getms;
  longint unsigned touch;
  longint unsigned ack_x;
  longint unsigned data_y;
  bit evicted_w;
  bit evicted_x;
} cex_lru_t;

// One run of the held-LRU case. W is dirty in one way of the set, a store
// fetches X into the other, and a load of W, released the given number of
// cycles after X's Data, makes X the line that the pseudo-LRU would evict.
// Y's Data comes offset cycles after X's. With blocked set, an LR window on
// V, a line of another set, takes the min build's only hold, so X's fill
// opens none, and the run shows whether Y's install takes X before the store
// has written it. Without the LR X is held, and the store must write under
// its one GetM.
task automatic cex_lru_trial(int trial, int touch, int offset, bit blocked, output cex_lru_t seen);
  longint unsigned x = CEX_BASE + 64'h2_0000 + 64'h40 * longint'(trial);
  longint unsigned w = x + SET_STRIDE;
  longint unsigned y = x + 2 * SET_STRIDE;
  longint unsigned v = CEX_BASE + 64'h3_1000 + 64'h40 * longint'(trial);
  longint unsigned w_value = random_data();
  longint unsigned x_value = random_data();
  longint unsigned y_old = sp_model_mem_word(y);
  longint unsigned v_old = sp_model_mem_word(v);
  longint unsigned start, fill_v, data_x, ack_x, data_y, ack_y;
  bit released = 0;
  int lr, st, reader, ld, sc, check, mark;
  string name = $sformatf("%s LRU victim, touch %0d, offset %0d", blocked ? "unheld" : "held", touch,
                          offset);

  // W dirty and alone in the set
  void'(u_core.push_store(SIZE_D, w, w_value));
  run_program();
  drain();

  mark = u_l2.events.size();
  u_l2.hold_line[y>>6] = 1;
  if (blocked) lr = u_core.push_lr(SIZE_D, v);
  st = u_core.push_store(SIZE_D, x, x_value);
  reader = u_core.push_load(SIZE_D, 0, w);
  ld = u_core.push_load(SIZE_D, 0, y);
  if (blocked) sc = u_core.push_sc_after(lr, SIZE_D, v, 64'h1);
  u_core.prog[reader].hold_ld = 1;
  start = now;
  u_core.run = 1;
  while (!u_core.idle()) begin
    data_x = cex_event("Data", x, mark);
    if (data_x != 0 && u_core.prog[reader].hold_ld && now >= data_x + longint'(touch))
      u_core.prog[reader].hold_ld = 0;
    if (!released && data_x != 0 && now >= data_x + longint'(offset)) begin
      u_l2.hold_line.delete(y >> 6);
      released = 1;
    end
    cex_wait(name, start, 8 * cex_hold() + longint'(drain_limit));
  end
  drain();

  fill_v = blocked ? cex_event("Data", v, mark) : 0;
  data_x = cex_event("Data", x, mark);
  ack_x = cex_event("CompAck", x, mark);
  data_y = cex_event("Data", y, mark);
  ack_y = cex_event("CompAck", y, mark);
  if (data_x == 0 || ack_x == 0 || data_y == 0 || ack_y == 0 || (blocked && fill_v == 0)) begin
    tb_error($sformatf("%s: V, X or Y was not fetched and installed", name));
    finish(0);
  end
  seen.hold_free = cex_hold_free(data_x, ack_x, blocked, fill_v,
                                 blocked ? u_core.prog[lr].done_cycle : 0);
  seen.getms = cex_count("GetM", x, mark);
  seen.touch = u_core.prog[reader].issue_cycle - data_x;
  seen.ack_x = ack_x - data_x;
  seen.data_y = data_y - data_x;
  seen.evicted_w = cex_count("PutM received", w, mark) != 0;
  seen.evicted_x = cex_count("PutM received", x, mark) != 0;
  $display("%s: Data X %0d, CompAck X %0d, load of W issued %0d, Data Y %0d, CompAck Y %0d, GetM X %0d, PutM W %0d, PutM X %0d, hold free %0d",
           name, data_x, ack_x, u_core.prog[reader].issue_cycle, data_y, ack_y, seen.getms,
           seen.evicted_w, seen.evicted_x, seen.hold_free);

  // A held X is no victim before the store has written it
  if (seen.hold_free == 1 && seen.getms != 1)
    tb_error($sformatf("%s: %0d GetM for X, so X was taken from its held drain before the write",
                       name, seen.getms));
  if (seen.hold_free != 1 && (seen.getms < 1 || seen.getms > 2))
    tb_error($sformatf("%s: %0d GetM for X with no hold free at its install, expected one or two",
                       name, seen.getms));
  expect_value($sformatf("%s: load of W", name), u_core.prog[reader].value, w_value);
  expect_value($sformatf("%s: load of Y", name), u_core.prog[ld].value, y_old);

  check = u_core.push_load(SIZE_D, 0, x);
  run_program();
  expect_value($sformatf("%s: load of X after the store", name), u_core.prog[check].value, x_value);
  coh_collect();
  drain();
  expect_value($sformatf("%s: X at the L2", name), u_l2.read_word(x), x_value);
  expect_value($sformatf("%s: W at the L2", name), u_l2.read_word(w), w_value);
  if (blocked)
    expect_value($sformatf("%s: V at the L2", name), u_l2.read_word(v),
                 u_core.prog[sc].value == 0 ? v_old + 64'h1 : v_old);
endtask

// Each stimulus runs twice. The run without a free hold shows whether Y's
// install would take X, the least recently used line, before the store's
// write. Where it does, the case is reached, and the run with X held must
// write under one GetM. Both runs must see the same cycles from X's Data.
task automatic test_held_line_lru_victim();
  cex_lru_t unheld, held;
  int trial = 0;
  int reached = 0;
  int reached_w = 0;
  cex_setup();
  for (int touch = 0; touch <= 7; touch++) begin
    for (int offset = 0; offset <= 16; offset++) begin
      bit same;
      cex_lru_trial(trial, touch, offset, 1, unheld);
      cex_lru_trial(trial + 1, touch, offset, 0, held);
      trial += 2;
      same = unheld.touch == held.touch && unheld.ack_x == held.ack_x && unheld.data_y == held.data_y;
      if (unheld.hold_free == 0 && unheld.getms == 2 && same) begin
        string victim = "nothing";
        if (held.evicted_x) victim = "X after the write";
        else if (held.evicted_w) victim = "W";
        reached++;
        reached_w += int'(held.evicted_w && !held.evicted_x);
        $display("held LRU victim: touch %0d, offset %0d reached, X held: %0d GetM, Y evicted %s", touch,
                 offset, held.getms, victim);
      end else if (unheld.getms == 2) begin
        $display("held LRU victim: touch %0d, offset %0d not counted (hold free %0d, same cycles %0d)", touch,
                 offset, unheld.hold_free, same);
      end
    end
  end
  $display("held LRU victim: %0d of %0d stimuli reached the case, Y evicted W in %0d of them", reached,
           trial / 2, reached_w);
  if (reached == 0)
    tb_error("no stimulus made Y's install take X before the store's write without a hold, so the case was not reached");
endtask
