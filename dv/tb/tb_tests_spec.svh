// Credits, tails, readies and payloads at the ports around dispatch, flush and reset

// Queue entries of the ops that the port monitor has seen dispatched
localparam int SPEC_LQ = 0;
localparam int SPEC_SQ = 1;
localparam int SPEC_BAR = 2;

typedef struct {
  age_t age;
  int queue;
  int pos;
  bit done;
} spec_entry_t;

spec_entry_t spec_live[$];
bit spec_armed = 0;
bit spec_frozen = 0;
bit spec_tail_due = 0;
lq_pos_t spec_lq_expect;
sq_pos_t spec_sq_expect;
string spec_tail_cause;
int spec_flush_ago = 99;

int spec_dispatch_checks = 0;
int spec_flush_checks = 0;
int spec_flush_lq_kept = 0;
int spec_flush_sq_kept = 0;
int spec_level_checks = 0;
int spec_fence_frees = 0;
int spec_lq_wraps = 0;
int spec_sq_wraps = 0;
int spec_full_seen = 0;

function automatic lq_pos_t spec_lq_step(lq_pos_t pos, int count);
  lq_pos_t next = pos;
  int idx = int'(pos.idx) + count;
  if (idx >= LQ_ENTRIES) begin
    idx -= LQ_ENTRIES;
    next.wrap = !pos.wrap;
  end
  next.idx = LQ_IDX_W'(idx);
  return next;
endfunction

function automatic sq_pos_t spec_sq_step(sq_pos_t pos, int count);
  sq_pos_t next = pos;
  int idx = int'(pos.idx) + count;
  if (idx >= SQ_ENTRIES) begin
    idx -= SQ_ENTRIES;
    next.wrap = !pos.wrap;
  end
  next.idx = SQ_IDX_W'(idx);
  return next;
endfunction

function automatic int spec_count(int queue, bit open_only);
  int count = 0;
  foreach (spec_live[i])
    if (spec_live[i].queue == queue && !(open_only && spec_live[i].done)) count++;
  return count;
endfunction

// Levels and tails of the cycle that ends at this edge
function automatic void spec_check_cycle();
  int fences_open = spec_count(SPEC_BAR, 1);

  if (spec_tail_due) begin
    spec_tail_due = 0;
    if (lq_tail != spec_lq_expect)
      tb_error($sformatf("o_lq_tail %0d:%0d after %s, expected %0d:%0d", lq_tail.wrap, lq_tail.idx,
                         spec_tail_cause, spec_lq_expect.wrap, spec_lq_expect.idx));
    if (sq_tail != spec_sq_expect)
      tb_error($sformatf("o_sq_tail %0d:%0d after %s, expected %0d:%0d", sq_tail.wrap, sq_tail.idx,
                         spec_tail_cause, spec_sq_expect.wrap, spec_sq_expect.idx));
  end

  // The cycle after a flush reads zero, which tb_core checks
  spec_flush_ago++;
  if (spec_flush_ago == 1) return;

  spec_level_checks++;
  if (int'(bar_free) != bar_size - fences_open)
    tb_error($sformatf("o_bar_free %0d with %0d of %0d barrier entries held by open fences",
                       bar_free, fences_open, bar_size));

  // No entry frees while the frozen ops are held, so both credits are exact
  if (spec_frozen) begin
    int loads = spec_count(SPEC_LQ, 0);
    int stores = spec_count(SPEC_SQ, 0);
    if (int'(lq_free) != LQ_ENTRIES - loads)
      tb_error($sformatf("o_lq_free %0d with %0d of %0d entries taken and none freeing", lq_free,
                         loads, LQ_ENTRIES));
    if (int'(sq_free) != SQ_ENTRIES - stores)
      tb_error($sformatf("o_sq_free %0d with %0d of %0d entries taken and none freeing", sq_free,
                         stores, SQ_ENTRIES));
    if (lq_free == 0 || sq_free == 0) spec_full_seen++;
  end
endfunction

function automatic void spec_take_completions();
  for (int j = 0; j < 2; j++) begin
    if (!cmpl[j].valid) continue;
    foreach (spec_live[i]) begin
      if (spec_live[i].queue == SPEC_BAR && spec_live[i].age == cmpl[j].age && !spec_live[i].done) begin
        spec_live[i].done = 1;
        spec_fence_frees++;
      end
    end
  end
endfunction

function automatic void spec_take_flush();
  int oldest_lq = -1;
  int oldest_sq = -1;
  spec_lq_expect = lq_tail;
  spec_sq_expect = sq_tail;
  foreach (spec_live[i]) begin
    if (age_older(spec_live[i].age, flush_age)) continue;
    if (spec_live[i].queue == SPEC_LQ &&
        (oldest_lq < 0 || age_older(spec_live[i].age, spec_live[oldest_lq].age)))
      oldest_lq = i;
    if (spec_live[i].queue == SPEC_SQ &&
        (oldest_sq < 0 || age_older(spec_live[i].age, spec_live[oldest_sq].age)))
      oldest_sq = i;
  end
  if (oldest_lq >= 0) spec_lq_expect = lq_pos_t'(spec_live[oldest_lq].pos);
  else spec_flush_lq_kept++;
  if (oldest_sq >= 0) spec_sq_expect = sq_pos_t'(spec_live[oldest_sq].pos);
  else spec_flush_sq_kept++;
  for (int i = spec_live.size() - 1; i >= 0; i--)
    if (!age_older(spec_live[i].age, flush_age)) spec_live.delete(i);
  spec_tail_cause = $sformatf("a flush at age %0d", flush_age);
  spec_tail_due = 1;
  spec_flush_ago = 0;
  spec_flush_checks++;
endfunction

function automatic void spec_take_dispatch();
  int loads = 0;
  int stores = 0;
  int fences = 0;
  for (int s = 0; s < DISP_SLOTS; s++) begin
    spec_entry_t entry;
    if (!disp_valid[s]) continue;
    entry.age  = disp_op[s].age;
    entry.done = 0;
    case (disp_op[s].kind)
      KIND_LOAD: begin
        entry.queue = SPEC_LQ;
        entry.pos = int'(spec_lq_step(lq_tail, loads));
        loads++;
      end
      KIND_FENCE: begin
        entry.queue = SPEC_BAR;
        entry.pos = 0;
        fences++;
      end
      default: begin
        entry.queue = SPEC_SQ;
        entry.pos = int'(spec_sq_step(sq_tail, stores));
        stores++;
      end
    endcase
    spec_live.push_back(entry);
  end
  spec_lq_expect = spec_lq_step(lq_tail, loads);
  spec_sq_expect = spec_sq_step(sq_tail, stores);
  if (spec_lq_expect.wrap != lq_tail.wrap) spec_lq_wraps++;
  if (spec_sq_expect.wrap != sq_tail.wrap) spec_sq_wraps++;
  spec_tail_cause = $sformatf("dispatch of %0d loads, %0d stores and %0d fences", loads, stores,
                              fences);
  spec_tail_due = 1;
  spec_dispatch_checks++;
endfunction

always @(posedge clk) begin
  if (spec_armed) begin
    if (!rst_n || rst_status) begin
      spec_live.delete();
      spec_tail_due  = 0;
      spec_flush_ago = 99;
    end else begin
      spec_check_cycle();
      spec_take_completions();
      if (flush_valid) spec_take_flush();
      else if (disp_valid != '0) spec_take_dispatch();
      for (int i = spec_live.size() - 1; i >= 0; i--)
        if (age_older(spec_live[i].age, retire_age)) spec_live.delete(i);
    end
  end
end

// Cycle limit of the whole test, on top of the retirement watchdog
task automatic spec_limit(int limit);
  fork
    begin
      cycles(limit);
      tb_error($sformatf("%s still running after %0d cycles", test_name, limit));
      finish(0);
    end
  join_none
endtask

task automatic spec_hold(int first, bit hold);
  for (int p = first; p < u_core.prog.size(); p++) begin
    u_core.prog[p].hold_ld  = hold;
    u_core.prog[p].hold_sta = hold;
    u_core.prog[p].hold_std = hold;
  end
endtask

// Wait until the core has dispatched all it can
task automatic spec_settle();
  int last = -1;
  int still = 0;
  int waited = 0;
  while (still < 12) begin
    cycles(1);
    still = u_core.disp_idx == last ? still + 1 : 0;
    last = u_core.disp_idx;
    waited++;
    if (waited > 2000) begin
      tb_error("dispatch never settled while the ops were held");
      finish(0);
    end
  end
endtask

task automatic spec_flush_at(int p);
  u_core.force_flush_prog = p;
  while (u_core.force_flush_prog != NO_OP) begin
    cycles(1);
    if (errors != 0) finish(0);
  end
endtask

task automatic spec_release(int first);
  spec_frozen = 0;
  spec_hold(first, 0);
  run_program();
  drain();
endtask

//--------------------------------------------------------------------
// Credits and tails
//--------------------------------------------------------------------

// Both queues fill behind a held load, with fences, LR and AMO in the mix,
// and a flush halfway back removes entries across the end of the index range
task automatic spec_fill_and_flush(longint unsigned base);
  int first, cut = NO_OP;
  int loads = 0, stores = 0;
  drain();
  first = u_core.prog.size();
  spec_frozen = 1;
  void'(u_core.push_load(SIZE_D, 0, base));
  loads++;
  while (loads < LQ_ENTRIES + 2 || stores < SQ_ENTRIES + 2) begin
    int p;
    longint unsigned x = base + 8 * longint'((loads + stores) % 32);
    if (loads + stores == LQ_ENTRIES / 3) void'(u_core.push_fence(SET_R, SET_RW));
    if (loads + stores == LQ_ENTRIES / 2) void'(u_core.push_lr(SIZE_D, base + 512));
    if (loads + stores == LQ_ENTRIES / 2 + 3) void'(u_core.push_amo(AMO_ADD, SIZE_D, base + 576, 64'h1));
    if (loads + stores == LQ_ENTRIES) void'(u_core.push_fence(SET_RW, SET_R));
    if (stores * LQ_ENTRIES < loads * SQ_ENTRIES) begin
      p = u_core.push_store(SIZE_D, x, random_data());
      stores++;
    end else begin
      p = u_core.push_load(SIZE_D, 0, x);
      loads++;
      if (cut == NO_OP && loads == LQ_ENTRIES / 2) cut = p;
    end
  end
  spec_hold(first, 1);
  u_core.run = 1;
  spec_settle();
  if (lq_free != 0 && sq_free != 0)
    tb_error($sformatf("neither queue filled: o_lq_free %0d o_sq_free %0d", lq_free, sq_free));
  spec_flush_at(cut);
  spec_settle();
  spec_flush_at(first + 1);
  spec_settle();
  spec_release(first);
endtask

// Flushes that leave the load queue alone, then both queues
task automatic spec_store_flushes(longint unsigned base);
  int first, cut, last;
  drain();
  first = u_core.prog.size();
  spec_frozen = 1;
  void'(u_core.push_load(SIZE_D, 0, base));
  for (int i = 0; i < 3; i++) void'(u_core.push_store(SIZE_D, base + 8 * longint'(i), random_data()));
  for (int i = 0; i < 2; i++) void'(u_core.push_load(SIZE_W, 1, base + 64 + 8 * longint'(i)));
  void'(u_core.push_fence(SET_R, SET_RW));
  cut = u_core.push_store(SIZE_D, base + 128, random_data());
  for (int i = 1; i < 4; i++) void'(u_core.push_store(SIZE_H, base + 128 + 8 * longint'(i), random_data()));
  last = u_core.push_fence(SET_R, SET_W);
  spec_hold(first, 1);
  u_core.run = 1;
  spec_settle();
  spec_flush_at(cut);
  spec_settle();
  spec_flush_at(last);
  spec_settle();
  spec_release(first);
endtask

// Fences whose predecessor sets are met complete at once and free their entries
task automatic spec_fence_rounds(longint unsigned base);
  rw_set_t preds[4] = '{SET_NONE, SET_R, SET_W, SET_RW};
  for (int round = 0; round < 6; round++) begin
    drain();
    for (int i = 0; i <= round % 3; i++) void'(u_core.push_fence(preds[(round + i) % 4], SET_RW));
    void'(u_core.push_load(SIZE_D, 0, base + 8 * longint'(round)));
    if (round % 2 == 1) void'(u_core.push_fence(SET_NONE, SET_NONE));
    run_program();
  end
  drain();
endtask

task automatic test_spec_credits();
  longint unsigned base = 64'h4_d000_0000;
  int flushes_before;
  watchdog = 3000;
  spec_limit(60000);
  calm_core();
  need_barriers();
  warm(base, 4);
  warm(base + 512, 2);
  drain();
  spec_armed = 1;

  // Tails moved off zero first, so that the held entries wrap
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < LQ_ENTRIES / 2 + 3 * round; i++) begin
      void'(u_core.push_load(SIZE_D, 0, base + 8 * longint'(i % 32)));
      if (i % 3 == 0) void'(u_core.push_store(SIZE_D, base + 8 * longint'((i + 5) % 32), random_data()));
    end
    run_program();
    spec_fill_and_flush(base);
  end
  spec_store_flushes(base);
  spec_fence_rounds(base);

  // Busy core with random and violation flushes: tails only, because
  // entries free while the credits are read
  busy_core();
  u_core.flush_per_mille = 25;
  flushes_before = spec_flush_checks;
  space_flat();
  gen_random(900, 45, 10);
  run_program();
  drain();
  calm_core();

  $display("spec_credits: %0d dispatch cycles, %0d flushes (%0d in the busy run, %0d removing no load, %0d no store), %0d level checks, %0d fence frees, %0d load and %0d store tail wraps, %0d cycles with a queue full",
           spec_dispatch_checks, spec_flush_checks, spec_flush_checks - flushes_before,
           spec_flush_lq_kept, spec_flush_sq_kept, spec_level_checks, spec_fence_frees,
           spec_lq_wraps, spec_sq_wraps, spec_full_seen);
  if (spec_flush_checks - flushes_before < 5)
    tb_error("fewer than 5 flushes in the busy run");
  if (spec_flush_lq_kept == 0 || spec_flush_sq_kept == 0)
    tb_error("no flush left one of the queues alone");
  if (spec_lq_wraps < 2 || spec_sq_wraps < 2) tb_error("a tail wrapped fewer than twice");
  if (spec_fence_frees < 12) tb_error("fewer than 12 fences completed");
  if (spec_full_seen == 0) tb_error("no queue filled while the ops were held");
  spec_armed = 0;
endtask

//--------------------------------------------------------------------
// One-cycle resets
//--------------------------------------------------------------------

int spec_resets = 0;

// Called at a falling edge. Reset is low for exactly one rising edge, and an
// invalidation is offered from the first cycle after it.
task automatic spec_reset_now(string when);
  longint unsigned start = now;
  rst_n = 0;
  #1;
  if (!rst_status) tb_error($sformatf("reset with %s: o_rst_status low in the reset cycle", when));
  if (cmpl != '0) tb_error($sformatf("reset with %s: o_cmpl %h in the reset cycle", when, cmpl));
  if (ptw_req_valid || ptw_req_vpn != '0)
    tb_error($sformatf("reset with %s: walker request valid %0d vpn %h in the reset cycle", when,
                       ptw_req_valid, ptw_req_vpn));

  @(negedge clk);
  rst_n = 1;
  u_core.first_dispatch = 0;
  resync_after_reset();
  tlbi_kind = TLBI_ALL;
  tlbi_valid = 1;
  if (tlbi_ready || sta_ready)
    tb_error($sformatf("reset with %s: o_tlbi_ready %0d o_sta_ready %0d in the first cycle after reset",
                       when, tlbi_ready, sta_ready));

  @(negedge clk);
  if (rst_status || tlbi_fire)
    tb_error($sformatf("reset with %s: o_rst_status %0d, invalidation taken %0d in the first cycle after reset",
                       when, rst_status, tlbi_fire));
  if (!tlbi_ready || !sta_ready)
    tb_error($sformatf("reset with %s: o_tlbi_ready %0d o_sta_ready %0d in the second cycle after reset",
                       when, tlbi_ready, sta_ready));

  @(negedge clk);
  if (!tlbi_fire)
    tb_error($sformatf("reset with %s: invalidation not taken in the second cycle after reset", when));
  tlbi_valid = 0;
  tlbi_count++;
  cycles(4);
  if (u_core.first_dispatch != start + 2)
    tb_error($sformatf("reset with %s in cycle %0d: first dispatch in cycle %0d, not in the second cycle after reset",
                       when, start, u_core.first_dispatch));
  spec_resets++;
endtask

// Falling edge at which the named output is valid, within a limit
task automatic spec_wait_valid(bit walk, int limit);
  int waited = 0;
  do begin
    @(negedge clk);
    waited++;
    if (waited > limit) begin
      tb_error($sformatf("no %s within %0d cycles", walk ? "walker request" : "completion", limit));
      finish(0);
    end
  end while (walk ? !ptw_req_valid : !(cmpl[0].valid || cmpl[1].valid));
endtask

task automatic test_spec_reset();
  longint unsigned base = 64'h4_d100_0000;
  watchdog = 3000;
  spec_limit(60000);
  calm_core();
  need_barriers();
  warm(base, 4);
  spec_armed = 1;

  // Store completions are streaming when reset falls
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 60; i++) begin
      void'(u_core.push_store(SIZE_D, base + 8 * longint'(i % 32), random_data()));
      if (i % 4 == 0) void'(u_core.push_load(SIZE_D, 0, base + 8 * longint'((i + 3) % 32)));
    end
    u_core.run = 1;
    cycles(10 + 7 * round);
    spec_wait_valid(0, 500);
    spec_reset_now("a completion valid");
    run_program();
    drain();
  end

  // A walk request waits for the walker when reset falls
  space_paged(0);
  set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
  for (int round = 0; round < 2; round++) begin
    u_walker.ready_percent = 0;
    for (int i = 0; i < 12; i++) begin
      void'(u_core.push_load(SIZE_D, 0, page_va[(4 * round + i) % 16] + 8 * longint'(i)));
      void'(u_core.push_store(SIZE_D, page_va[(4 * round + i + 1) % 16] + 64, random_data()));
    end
    u_core.run = 1;
    spec_wait_valid(1, 500);
    cycles(3);
    spec_wait_valid(1, 500);
    spec_reset_now("a walk request valid");
    u_walker.ready_percent = 80;
    run_program();
    drain();
  end

  $display("spec_reset: %0d one-cycle resets, %0d flushes and %0d dispatch cycles checked after them",
           spec_resets, spec_flush_checks, spec_dispatch_checks);
  if (spec_resets != 5) tb_error($sformatf("%0d of 5 resets done", spec_resets));
  spec_armed = 0;
endtask

`include "tb_tests_edge.svh"
