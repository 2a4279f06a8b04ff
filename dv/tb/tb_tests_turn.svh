// Single-node tests of a drain and an atomic behind installs of their own set

localparam longint unsigned TURN_BASE = 64'h9_8000_0000;
localparam int TURN_ROUNDS = 24;
localparam int TURN_STORES = 3;

// Line X, and what the L2 saw of it: ownership requests taken, the last PutM
bit turn_watch = 0;
longint unsigned turn_x = 0;
longint unsigned turn_request[$];
longint unsigned turn_last_putm = 0;

always @(negedge clk) begin
  if (turn_watch && own_req_fire && longint'(own_req_line) == turn_x >> 6) begin
    if (own_req_op inside {L2_GETM, L2_UPGRADE}) turn_request.push_back(now - 1);
    if (own_req_op == L2_PUTM) turn_last_putm = now - 1;
  end
end

// The LSU's cycles from an atomic at the retire pointer with its operands
// known to the L2 taking its ownership request, 12 + 5 * (F + Q) + 3 * L_Q,
// with L_Q zero because the L2 model holds its request ready high
function automatic longint unsigned turn_request_bound();
  return 12 + 5 * longint'(FILL_BUFFERS + SNOOP_ENTRIES);
endfunction

// The specification gives a drain no time of its own. From a store's
// retirement to its request we allow one line fetch, the LSU's path of an
// atomic to its request (12 + 5 * (F + Q)) plus the L2's latency and D_fill.
function automatic longint unsigned turn_drain_request_limit();
  return thrash_fetch_cycles();
endfunction

// Each committed store of a round may need a fetch of X of its own, and we
// allow one fetch more for the last write and the fence's completion
function automatic longint unsigned turn_drain_limit();
  return longint'(TURN_STORES + 1) * thrash_fetch_cycles();
endfunction

// X is known to be missing from the L1 when its last PutM came after its
// last ownership answer, or when it was never owned
function automatic bit turn_x_missing();
  return owned_at(turn_x) == 0 || turn_last_putm > owned_at(turn_x);
endfunction

// First ownership request for X taken at or after the given cycle, or zero
function automatic longint unsigned turn_request_after(longint unsigned cycle);
  foreach (turn_request[i]) if (turn_request[i] >= cycle) return turn_request[i];
  return 0;
endfunction

function automatic int turn_requests_since(longint unsigned cycle);
  int count = 0;
  foreach (turn_request[i]) count += int'(turn_request[i] >= cycle);
  return count;
endfunction

// Fill buffers of the node as far as the L2 sees them: requests taken and
// not answered, and answers whose CompAck has not been taken
function automatic int turn_buffers_busy();
  int busy = u_l2.fills_in_flight(0);
  foreach (u_l2.ack_wait[i]) busy += int'(u_l2.ack_wait[i].node == 0);
  return busy;
endfunction

// Loads as fast as the credits allow, oldest first, on lines of one set, with
// the L2 answering after 2 to 14 cycles and its readies high
task automatic turn_setup(output longint unsigned lines[$]);
  longint unsigned first = TURN_BASE + 64'h40 * longint'(rand_below(int'(thrash_way_bytes() / 64) - 1));
  calm_core();
  u_core.dispatch_full = 1;
  u_core.issue_oldest_percent = 100;
  u_l2.req_ready_percent = 100;
  u_l2.ack_ready_percent = 100;
  u_l2.beat_gap_percent = 0;
  u_l2.latency_min = THRASH_LATENCY_MIN;
  u_l2.latency_max = THRASH_LATENCY_MAX;
  lines.delete();
  for (int k = 0; k < 8 * int'(L1_WAYS); k++) lines.push_back(first + thrash_way_bytes() * longint'(k));
  turn_x = first + thrash_way_bytes() * longint'(8 * L1_WAYS);
  turn_request.delete();
  turn_last_putm = 0;
  turn_watch = 1;
endtask

task automatic turn_loads(longint unsigned lines[$], int count, ref int loaded);
  for (int i = 0; i < count; i++) begin
    void'(u_core.push_load(SIZE_D, chance(50), lines[loaded%lines.size()] +
                           8 * longint'((loaded / lines.size()) % 8)));
    loaded++;
  end
endtask

function automatic void turn_check_retired(string name);
  int missing = 0;
  foreach (u_core.prog[p]) if (!u_core.prog[p].retired || u_core.prog[p].faulted) missing++;
  if (missing != 0) tb_error($sformatf("%s: %0d of %0d ops did not retire or faulted", name, missing,
                                       u_core.prog.size()));
endfunction

// Loads of further lines of the set until X has left the L1 by PutM, then
// X's words at the L2 must be the model's
task automatic turn_check_x_at_l2(string name, longint unsigned lines[$], ref int loaded);
  int bad = 0;
  for (int tries = 0; tries < 4 && u_l2.owner(u_l2.dir_of(turn_x >> 6, 0)); tries++) begin
    turn_loads(lines, 4 * int'(L1_WAYS), loaded);
    run_program();
    drain();
  end
  if (u_l2.owner(u_l2.dir_of(turn_x >> 6, 0))) begin
    tb_error($sformatf("%s: line X 0x%0h still owned by the node, so its L2 copy cannot be checked", name,
                       turn_x >> 6));
    return;
  end
  for (int w = 0; w < 8; w++) begin
    longint unsigned pa = turn_x + 8 * longint'(w);
    if (u_l2.read_word(pa) != sp_model_mem_word(pa)) begin
      tb_error($sformatf("%s: L2 copy of pa 0x%0h holds 0x%016h, model 0x%016h", name, pa, u_l2.read_word(pa),
                         sp_model_mem_word(pa)));
      bad++;
    end
  end
  $display("%s: line X 0x%0h written back, %0d of 8 words differ at the L2", name, turn_x >> 6, bad);
endtask

// An AMO on line X reaches the retire pointer after LQ_ENTRIES + 8 loads of
// other lines of X's set, with as many loads behind it, for TURN_ROUNDS rounds.
// The loads behind each AMO keep installing lines of the set while it waits.
// Every AMO that finds X missing must have its ownership request taken
// within turn_request_bound of the cycle it is at the retire pointer with its
// address and data issued. The core model checks every load and every AMO's
// old value against the reference model.
task automatic test_turn_atomic();
  longint unsigned lines[$];
  int loaded = 0;
  int amo[$];
  int loads_per_op = int'(LQ_ENTRIES) + 8;
  longint unsigned bound = turn_request_bound();
  longint unsigned longest = 0;
  int checked = 0;
  int next = 0;
  bit known = 0;
  bit missing = 0;
  bit noted = 0;
  int over = 0;
  longint unsigned ready = 0;
  int gets_at_ready = 0;
  int gets_waited = 0;
  int fewest_busy = 0;

  turn_setup(lines);
  for (int k = 0; k < TURN_ROUNDS; k++) begin
    mem_size_e size = chance(50) ? SIZE_W : SIZE_D;
    longint unsigned va = turn_x + 8 * longint'(k % 8) + (size == SIZE_W ? 4 * longint'(rand_below(2)) : 0);
    turn_loads(lines, loads_per_op, loaded);
    amo.push_back(u_core.push_amo(amo_op_e'(rand_below(9)), size, va, random_data()));
  end
  turn_loads(lines, loads_per_op, loaded);
  $display("turn_atomic: %0d AMOs on line X 0x%0h behind %0d loads each over %0d lines of its set, request bound %0d cycles",
           amo.size(), turn_x >> 6, loads_per_op, lines.size(), bound);

  // Run, following the AMO that is next to reach the retire pointer
  thrash_phases_on = 1;
  fork
    thrash_latency_phases();
  join_none
  u_core.run = 1;
  while (!u_core.idle()) begin
    cycles(1);
    if (errors != 0) finish(0);
    if (next >= amo.size()) continue;
    if (!known) begin
      int a = u_core.find_live(amo[next]);
      if (a >= 0 && u_core.inst[a].ready_cycle != 0) begin
        known = 1;
        ready = u_core.inst[a].ready_cycle;
        missing = turn_x_missing();
        gets_at_ready = u_l2.count_gets;
        fewest_busy = FILL_BUFFERS;
      end
    end
    if (known && turn_request_after(ready) == 0) begin
      fewest_busy = min(fewest_busy, turn_buffers_busy());
      gets_waited = u_l2.count_gets - gets_at_ready;
    end
    if (known && missing && !noted && turn_request_after(ready) == 0 && now > ready + bound + 1) begin
      $display("turn_atomic: cycle %0d: %s, ready at the retire pointer since cycle %0d with X missing, has no ownership request taken within %0d cycles (L2 latency %0d to %0d)",
               now, u_core.op_text(amo[next]), ready, bound, u_l2.latency_min, u_l2.latency_max);
      noted = 1;
    end
    if (u_core.prog[amo[next]].retired) begin
      if (!known) begin
        ready = u_core.prog[amo[next]].ready_cycle;
        missing = 0;
      end
      if (missing) begin
        longint unsigned request = turn_request_after(ready);
        longint unsigned wait_cycles = request > ready ? request - ready : 0;
        checked++;
        if (request == 0 || request > u_core.prog[amo[next]].done_cycle)
          tb_error($sformatf("turn_atomic: %s found X missing but wrote back in cycle %0d without an ownership request",
                             u_core.op_text(amo[next]), u_core.prog[amo[next]].done_cycle));
        else if (wait_cycles > bound && over++ < 12)
          $display("turn_atomic: %s: ownership request taken in cycle %0d, %0d cycles after the op was ready at the retire pointer in cycle %0d, over the bound of %0d, while the L2 took %0d GetS and the node had at least %0d of %0d fill buffers busy",
                   u_core.op_text(amo[next]), request, wait_cycles, ready, bound, gets_waited, fewest_busy,
                   FILL_BUFFERS);
        if (wait_cycles > longest) longest = wait_cycles;
      end
      next++;
      known = 0;
      noted = 0;
    end
  end
  thrash_phases_on = 0;

  $display("turn_atomic: %0d of %0d AMOs found X missing, longest from ready to the request taken %0d cycles (bound %0d), %0d GetS, %0d latency windows",
           checked, amo.size(), longest, bound, u_l2.count_gets, thrash_phases + 1);
  if (over != 0)
    tb_error($sformatf("turn_atomic: %0d of %0d AMOs that found X missing had their request taken later than %0d cycles after they were ready",
                       over, checked, bound));
  turn_check_retired("turn_atomic");
  if (checked < amo.size() / 2)
    tb_error($sformatf("turn_atomic: only %0d of %0d AMOs found X missing, so the case was not reached", checked,
                       amo.size()));
  turn_check_x_at_l2("turn_atomic", lines, loaded);
  turn_watch = 0;
endtask

// Each round has LQ_ENTRIES + 8 loads of other lines of X's set, then
// TURN_STORES stores to X, one of them a release store, then 3 * LQ_ENTRIES
// more loads and a fence (w,rw). The loads after the stores keep retiring
// and installing lines of the set while the stores wait to drain. When X is
// missing at the retirement of a round's first store, the L2 must take an
// ownership request for X within turn_drain_request_limit of it, and each
// fence must complete within turn_drain_limit of its dispatch or of the
// retirement of its round's last store, whichever is later. At the end X is
// evicted and every store must be in the L2's copy.
task automatic test_turn_drain();
  longint unsigned lines[$];
  int loaded = 0;
  int stores[TURN_ROUNDS][TURN_STORES];
  int fence[$];
  int loads_before = int'(LQ_ENTRIES) + 8;
  int loads_after = 3 * int'(LQ_ENTRIES);
  longint unsigned request_limit = turn_drain_request_limit();
  longint unsigned limit = turn_drain_limit();
  longint unsigned longest_request = 0;
  longint unsigned longest = 0;
  longint unsigned first_commit = 0;
  longint unsigned start = 0;
  bit missing = 0;
  int checked = 0;
  int next = 0;
  int over_request = 0;
  int over = 0;
  bit noted_request = 0;
  bit noted = 0;

  turn_setup(lines);
  if (!u_core.fences) begin
    tb_error("turn_drain: the test needs fences, which are dropped in this run");
    finish(0);
  end
  for (int k = 0; k < TURN_ROUNDS; k++) begin
    int release_at = rand_below(TURN_STORES);
    turn_loads(lines, loads_before, loaded);
    for (int s = 0; s < TURN_STORES; s++) begin
      longint unsigned va = turn_x + 8 * longint'((TURN_STORES * k + s) % 8);
      stores[k][s] = u_core.push_store_ord(SIZE_D, va, random_data(), s == release_at ? ORD_REL_PC : ORD_NONE);
    end
    turn_loads(lines, loads_after, loaded);
    fence.push_back(u_core.push_fence(SET_W, SET_RW));
  end
  turn_loads(lines, loads_before, loaded);
  $display("turn_drain: %0d rounds of %0d stores to line X 0x%0h, %0d loads before them and %0d after them over %0d lines of its set, then a fence, request limit %0d cycles, fence limit %0d cycles",
           TURN_ROUNDS, TURN_STORES, turn_x >> 6, loads_before, loads_after, lines.size(), request_limit, limit);

  thrash_phases_on = 1;
  fork
    thrash_latency_phases();
  join_none
  u_core.run = 1;
  while (!u_core.idle()) begin
    cycles(1);
    if (errors != 0) finish(0);
    if (next >= fence.size()) continue;

    // First commit of the round
    if (first_commit == 0) begin
      for (int s = 0; s < TURN_STORES; s++)
        if (u_core.prog[stores[next][s]].retired &&
            (first_commit == 0 || u_core.prog[stores[next][s]].retire_cycle < first_commit))
          first_commit = u_core.prog[stores[next][s]].retire_cycle;
      if (first_commit != 0) missing = turn_x_missing();
    end
    if (first_commit != 0 && missing && !noted_request && turn_request_after(first_commit) == 0 &&
        now > first_commit + request_limit + 1) begin
      $display("turn_drain: cycle %0d: round %0d: no ownership request for X taken since the first store retired in cycle %0d with X missing (L2 latency %0d to %0d)",
               now, next, first_commit, u_l2.latency_min, u_l2.latency_max);
      noted_request = 1;
    end

    // Fence, from its dispatch or the last commit
    if (start == 0) begin
      bit all = 1;
      int a = u_core.find_live(fence[next]);
      for (int s = 0; s < TURN_STORES; s++) all &= u_core.prog[stores[next][s]].retired;
      if (all && (a >= 0 || u_core.prog[fence[next]].retired)) begin
        start = a >= 0 ? u_core.inst[a].disp_cycle : u_core.prog[fence[next]].disp_cycle;
        for (int s = 0; s < TURN_STORES; s++)
          if (u_core.prog[stores[next][s]].retire_cycle > start) start = u_core.prog[stores[next][s]].retire_cycle;
      end
    end
    if (start != 0 && !noted && !u_core.op_done(fence[next]) && now > start + limit) begin
      $display("turn_drain: cycle %0d: round %0d: %s not complete %0d cycles after cycle %0d, %0d ownership requests for X since the first store retired (L2 latency %0d to %0d)",
               now, next, u_core.op_text(fence[next]), limit, start, turn_requests_since(first_commit),
               u_l2.latency_min, u_l2.latency_max);
      noted = 1;
    end

    // Verdict of the round once its fence has retired
    if (u_core.prog[fence[next]].retired) begin
      longint unsigned done = u_core.prog[fence[next]].done_cycle;
      if (missing) begin
        longint unsigned request = turn_request_after(first_commit);
        longint unsigned wait_cycles = request - first_commit;
        checked++;
        if (request == 0 || request > done)
          tb_error($sformatf("turn_drain: round %0d found X missing, but its fence completed in cycle %0d without an ownership request for X",
                             next, done));
        else if (wait_cycles > request_limit && over_request++ < 12)
          $display("turn_drain: round %0d: ownership request for X taken in cycle %0d, %0d cycles after the first store retired, over the limit of %0d",
                   next, request, wait_cycles, request_limit);
        if (request != 0 && wait_cycles > longest_request) longest_request = wait_cycles;
      end
      if (done - start > longest) longest = done - start;
      if (done > start + limit && over++ < 12)
        $display("turn_drain: round %0d: fence completed in cycle %0d, %0d cycles after cycle %0d, over the limit of %0d",
                 next, done, done - start, start, limit);
      next++;
      first_commit = 0;
      start = 0;
      missing = 0;
      noted_request = 0;
      noted = 0;
    end
  end
  thrash_phases_on = 0;

  $display("turn_drain: %0d of %0d rounds found X missing, longest from the first store's retirement to the request %0d cycles (limit %0d), longest wait of a fence %0d cycles (limit %0d), %0d GetS, %0d latency windows",
           checked, TURN_ROUNDS, longest_request, request_limit, longest, limit, u_l2.count_gets, thrash_phases + 1);
  if (over_request != 0)
    tb_error($sformatf("turn_drain: in %0d of %0d rounds the request for X came later than %0d cycles after the first store retired",
                       over_request, checked, request_limit));
  if (over != 0)
    tb_error($sformatf("turn_drain: in %0d of %0d rounds the fence completed later than %0d cycles after its dispatch and the last store's retirement",
                       over, TURN_ROUNDS, limit));
  turn_check_retired("turn_drain");
  if (checked < TURN_ROUNDS / 2)
    tb_error($sformatf("turn_drain: only %0d of %0d rounds found X missing, so the case was not reached", checked,
                       TURN_ROUNDS));
  turn_check_x_at_l2("turn_drain", lines, loaded);
  turn_watch = 0;
endtask
