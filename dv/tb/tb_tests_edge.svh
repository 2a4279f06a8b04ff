// Port timing after reset, same-cycle meetings, forwarding deadlines and load marks

// Transfers at the ports, sampled after the models have driven their side
typedef struct {
  longint unsigned cycle;
  int id;
  age_t age;
  longint unsigned data;
} edge_event_t;

bit edge_log = 0;
edge_event_t edge_ld[$];
edge_event_t edge_sta[$];
edge_event_t edge_std[$];
edge_event_t edge_wb[$];
edge_event_t edge_cmpl[$];
edge_event_t edge_viol[$];
edge_event_t edge_flush[$];
edge_event_t edge_snp[$];
edge_event_t edge_tlbi[$];
edge_event_t edge_disp[$];
edge_event_t edge_ptw_rsp[$];
edge_event_t edge_l2_rsp[$];
longint unsigned edge_ptw_rsp_offered = 0;
longint unsigned edge_l2_rsp_offered = 0;
age_t edge_retire_before;

function automatic void edge_clear();
  edge_ld.delete();
  edge_sta.delete();
  edge_std.delete();
  edge_wb.delete();
  edge_cmpl.delete();
  edge_viol.delete();
  edge_flush.delete();
  edge_snp.delete();
  edge_tlbi.delete();
  edge_disp.delete();
  edge_ptw_rsp.delete();
  edge_l2_rsp.delete();
  edge_ptw_rsp_offered = 0;
  edge_l2_rsp_offered = 0;
endfunction

function automatic edge_event_t edge_make(int id, age_t age, longint unsigned data);
  edge_event_t e;
  e.cycle = now;
  e.id = id;
  e.age = age;
  e.data = data;
  return e;
endfunction

always @(negedge clk) begin
  #2;
  if (edge_log && rst_n && !rst_status) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_valid[p] && ld_ready[p]) edge_ld.push_back(edge_make(p, '0, longint'(ld_lq_idx[p])));
      if (wb_valid[p]) edge_wb.push_back(edge_make(p, wb_age[p], wb_data[p]));
    end
    if (sta_valid && sta_ready) edge_sta.push_back(edge_make(int'(sta_sq_idx), '0, 0));
    if (std_valid && std_ready) edge_std.push_back(edge_make(int'(std_sq_idx), '0, std_data));
    for (int k = 0; k < 2; k++)
      if (cmpl[k].valid) edge_cmpl.push_back(edge_make(k, cmpl[k].age, longint'(cmpl[k].fault)));
    if (viol_valid) edge_viol.push_back(edge_make(0, viol_age, 0));
    if (flush_valid)
      edge_flush.push_back(edge_make(int'(edge_retire_before), flush_age, longint'(retire_age)));
    if (l2_snp_valid[0] && l2_snp_ready[0])
      edge_snp.push_back(edge_make(int'(l2_snp_id[0]), '0, longint'(l2_snp_line[0])));
    if (tlbi_valid && tlbi_ready) edge_tlbi.push_back(edge_make(0, '0, 0));
    if (disp_valid != '0) edge_disp.push_back(edge_make($countones(disp_valid), disp_op[0].age, 0));
    if (ptw_rsp_valid && edge_ptw_rsp_offered == 0) edge_ptw_rsp_offered = now;
    if (ptw_rsp_valid && ptw_rsp_ready) edge_ptw_rsp.push_back(edge_make(int'(ptw_rsp_id), '0, 0));
    if (l2_rsp_valid[0] && edge_l2_rsp_offered == 0) edge_l2_rsp_offered = now;
    if (l2_rsp_valid[0] && l2_rsp_ready[0])
      edge_l2_rsp.push_back(edge_make(int'(l2_rsp_id[0]), '0, 0));
  end
  edge_retire_before = retire_age;
end

function automatic longint unsigned edge_first_cycle(edge_event_t q[$]);
  return q.size() == 0 ? 0 : q[0].cycle;
endfunction

// First writeback of an age, or zero
function automatic int edge_wb_index(age_t a);
  foreach (edge_wb[i]) if (edge_wb[i].age == a) return i;
  return -1;
endfunction

function automatic longint unsigned edge_viol_cycle(age_t a);
  foreach (edge_viol[i]) if (edge_viol[i].age == a) return edge_viol[i].cycle;
  return 0;
endfunction

// Age of a program op once it is dispatched
task automatic edge_wait_age(int p, output age_t a);
  int live = u_core.find_live(p);
  int waited = 0;
  while (live < 0) begin
    cycles(1);
    if (errors != 0) finish(0);
    live = u_core.find_live(p);
    if (++waited > 2000) begin
      tb_error($sformatf("%s never dispatched", u_core.op_text(p)));
      finish(0);
    end
  end
  a = age_t'(live);
endtask

function automatic void edge_delays(int p, int ld, int sta, int std);
  u_core.prog[p].offset = '0;
  u_core.prog[p].delay_ld = ld;
  u_core.prog[p].delay_sta = sta;
  u_core.prog[p].delay_std = std;
endfunction

//--------------------------------------------------------------------
// Transfers in the first cycle after reset
//--------------------------------------------------------------------

int edge_first_rounds = 0;

function automatic bit edge_readies(bit level);
  bit all = ld_ready == (level ? '1 : '0) && sta_ready == level && std_ready == level &&
      tlbi_ready == level && ptw_rsp_ready == level && l2_rsp_ready[0] == level &&
      l2_snp_ready[0] == level;
  if (!all)
    tb_error($sformatf("readies %s: ld %b sta %0d std %0d tlbi %0d walker response %0d L2 response %0d snoop %0d",
                       level ? "expected high" : "expected low", ld_ready, sta_ready, std_ready,
                       tlbi_ready, ptw_rsp_ready, l2_rsp_ready[0], l2_snp_ready[0]));
  return all;
endfunction

// One reset of a single cycle, idle or under traffic. The reset edge ends
// cycle X, o_rst_status is high in X+1, and every inbound channel must take
// a transfer in X+2: the snoop, the invalidation and the dispatch group. The
// ops of that group issue in X+3, the first cycle the dispatch rule allows,
// and the walker and L2 answer them at once.
task automatic edge_first_round(int round);
  int first;
  int ops[$];
  int p;
  longint unsigned x, start;
  longint unsigned line = (64'h5_8000_0000 >> 6) + longint'(round);

  if (round != 0) begin
    for (int i = 0; i < 40; i++) begin
      void'(u_core.push_store(SIZE_D, page_va[(i + round) % 8] + 64'h8 * longint'(i % 8), random_data()));
      void'(u_core.push_load(SIZE_D, 0, page_va[(i + 3) % 8] + 64'h8 * longint'(i % 8)));
    end
    u_core.delay_max = 6;
    u_core.run = 1;
    cycles(25 + 9 * round);
  end else begin
    drain();
  end

  // Reset edge at the end of cycle X
  @(negedge clk);
  x = now;
  rst_n = 0;
  @(negedge clk);
  rst_n = 1;
  resync_after_reset();
  tlbi_kind = TLBI_ALL;
  tlbi_valid = 1;
  #1;

  // The ops lost in the reset are dropped, and the group of the first cycle
  // follows: one load per pipe and one store, each on a page of its own
  first = u_core.prog.size();
  for (int k = 0; k < int'(LD_PIPES); k++) begin
    p = u_core.push_load(SIZE_D, 0, page_va[8 + 2 * k + (round % 2)] + 64'h10 * longint'(k + 1));
    u_core.prog[p].pipe = k;
    edge_delays(p, 0, 0, 0);
    ops.push_back(p);
  end
  p = u_core.push_store(SIZE_D, page_va[12 + round % 4] + 64'h28, random_data());
  edge_delays(p, 0, 0, 0);
  ops.push_back(p);
  u_core.disp_idx = first;
  u_core.first_dispatch = 0;
  u_core.delay_max = 0;
  u_core.run = 1;
  edge_clear();
  edge_log = 1;
  if (!rst_status) tb_error($sformatf("round %0d: o_rst_status low in the first cycle after reset", round));
  void'(edge_readies(0));
  if (lq_free != 0 || sq_free != 0 || bar_free != 0)
    tb_error($sformatf("round %0d: credits %0d/%0d/%0d in the first cycle after reset", round, lq_free,
                       sq_free, bar_free));

  // Cycle X+2: the snoop goes out with no delay, ahead of everything else
  cycles(1);
  if (now != x + 2) tb_error($sformatf("round %0d: cycle %0d, expected %0d", round, now, x + 2));
  u_l2.snoop_latency_min = 0;
  u_l2.snoop_latency_max = 0;
  if (!u_l2.home_snoop(0, L2_SNP_UNIQUE, line))
    tb_error($sformatf("round %0d: the L2 model could not snoop line 0x%0h", round, line));
  if (rst_status) tb_error($sformatf("round %0d: o_rst_status high in the second cycle after reset", round));
  void'(edge_readies(1));
  if (int'(lq_free) != LQ_ENTRIES || int'(sq_free) != SQ_ENTRIES || int'(bar_free) != bar_size)
    tb_error($sformatf("round %0d: credits %0d/%0d/%0d in the second cycle after reset", round,
                       lq_free, sq_free, bar_free));
  cycles(1);
  tlbi_valid = 0;
  tlbi_count++;
  u_l2.snoop_latency_min = 1;
  u_l2.snoop_latency_max = 1;

  start = now;
  while (edge_ptw_rsp.size() == 0 || edge_l2_rsp.size() == 0) begin
    cycles(1);
    if (errors != 0) finish(0);
    if (now > start + 300) begin
      tb_error($sformatf("round %0d: no walker or L2 response within 300 cycles after reset", round));
      finish(0);
    end
  end

  // Every transfer in its first legal cycle
  if (edge_first_cycle(edge_snp) != x + 2)
    tb_error($sformatf("round %0d: snoop taken in cycle %0d, expected %0d", round,
                       edge_first_cycle(edge_snp), x + 2));
  if (edge_first_cycle(edge_tlbi) != x + 2)
    tb_error($sformatf("round %0d: invalidation taken in cycle %0d, expected %0d", round,
                       edge_first_cycle(edge_tlbi), x + 2));
  if (edge_disp.size() == 0 || edge_disp[0].cycle != x + 2 || edge_disp[0].id != ops.size())
    tb_error($sformatf("round %0d: first dispatch in cycle %0d with %0d ops, expected %0d ops in cycle %0d",
                       round, edge_first_cycle(edge_disp), edge_disp.size() == 0 ? 0 : edge_disp[0].id,
                       ops.size(), x + 2));
  for (int k = 0; k < int'(LD_PIPES); k++) begin
    bit found = 0;
    foreach (edge_ld[i]) if (edge_ld[i].id == k && edge_ld[i].cycle == x + 3) found = 1;
    if (!found) tb_error($sformatf("round %0d: no load issue on pipe %0d in cycle %0d", round, k, x + 3));
  end
  if (edge_first_cycle(edge_sta) != x + 3 || edge_first_cycle(edge_std) != x + 3)
    tb_error($sformatf("round %0d: store address in cycle %0d and data in %0d, expected %0d", round,
                       edge_first_cycle(edge_sta), edge_first_cycle(edge_std), x + 3));
  if (edge_first_cycle(edge_ptw_rsp) != edge_ptw_rsp_offered)
    tb_error($sformatf("round %0d: first walker response offered in cycle %0d, taken in %0d", round,
                       edge_ptw_rsp_offered, edge_first_cycle(edge_ptw_rsp)));
  if (edge_first_cycle(edge_l2_rsp) != edge_l2_rsp_offered)
    tb_error($sformatf("round %0d: first L2 response offered in cycle %0d, taken in %0d", round,
                       edge_l2_rsp_offered, edge_first_cycle(edge_l2_rsp)));
  $display("spec_first round %0d: reset edge %0d, snoop, invalidation and dispatch in %0d, issue in %0d, walker response in %0d, L2 response in %0d",
           round, x, edge_first_cycle(edge_snp), edge_first_cycle(edge_ld),
           edge_first_cycle(edge_ptw_rsp), edge_first_cycle(edge_l2_rsp));
  edge_log = 0;
  run_program();
  drain();
  edge_first_rounds++;
endtask

task automatic test_spec_first();
  watchdog = 3000;
  spec_limit(60000);
  calm_core();
  need_barriers();
  u_core.dispatch_full = 1;
  u_core.age_gap_percent = 0;
  u_walker.ready_percent = 100;
  u_walker.latency_min = 0;
  u_walker.latency_max = 0;
  u_l2.latency_min = 0;
  u_l2.latency_max = 0;
  u_l2.req_ready_percent = 100;
  u_l2.ack_ready_percent = 100;
  u_l2.beat_gap_percent = 0;
  space_paged(0);
  set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
  for (int round = 0; round < 4; round++) edge_first_round(round);
  if (edge_first_rounds != 4) tb_error($sformatf("%0d of 4 resets done", edge_first_rounds));
endtask

//--------------------------------------------------------------------
// Retirement in the completion cycle, and beside a flush
//--------------------------------------------------------------------

// A store whose address comes late, with a younger load of the same bytes
// that reads the cache first. The core retires the store in the cycle its
// completion is on o_cmpl, so the violation must be on o_viol by then.
task automatic test_meet_retire_cmpl();
  longint unsigned base = 64'h4_d200_0000;
  int exercised = 0;
  watchdog = 3000;
  spec_limit(60000);
  calm_core();
  u_core.age_gap_percent = 0;
  warm(base, 4);
  drain();
  u_core.retire_at_cmpl = 1;
  edge_log = 1;
  for (int t = 0; t < 24; t++) begin
    longint unsigned x = base + 64'h40 * longint'(t % 4) + 64'h8 * longint'(t % 8);
    bit alias_load = t % 4 != 3;
    int retired_before = u_core.early_retires;
    int s, l, w;
    age_t store_age, load_age;
    longint unsigned completed, reported, sta_cycle;
    edge_clear();
    s = u_core.push_store(SIZE_D, x, random_data());
    edge_delays(s, 0, 6 + t % 5, t % 3);
    l = u_core.push_load(SIZE_D, 0, alias_load ? x : x ^ 64'h20);
    edge_delays(l, 0, 0, 0);
    u_core.run = 1;
    edge_wait_age(s, store_age);
    load_age = store_age + 1;
    run_program();
    drain();

    if (u_core.early_retires != retired_before + 1 || edge_cmpl.size() != 1)
      tb_error($sformatf("trial %0d: store not retired in its completion cycle (%0d completions)", t,
                         edge_cmpl.size()));
    completed = edge_first_cycle(edge_cmpl);
    if (u_core.prog[s].retire_cycle != completed)
      tb_error($sformatf("trial %0d: store completed in cycle %0d, retired in %0d", t, completed,
                         u_core.prog[s].retire_cycle));
    w = edge_wb_index(load_age);
    sta_cycle = edge_first_cycle(edge_sta);
    reported = edge_viol_cycle(load_age);
    if (alias_load && w >= 0 && edge_wb[w].cycle < sta_cycle) begin
      exercised++;
      if (reported == 0 || reported > completed)
        tb_error($sformatf("trial %0d: load written back in cycle %0d before the store address (%0d), store completed in %0d, violation in %0d",
                           t, edge_wb[w].cycle, sta_cycle, completed, reported));
    end
  end
  edge_log = 0;
  u_core.retire_at_cmpl = 0;
  $display("meet_retire_cmpl: %0d stores retired in their completion cycle, %0d with a load that read the cache first",
           u_core.early_retires, exercised);
  if (exercised < 12) tb_error($sformatf("only %0d trials had the load read the cache first", exercised));
endtask

// The retire pointer passes a store in the cycle of a flush of the younger
// load of the same bytes, once a cycle after the completion and once in it.
// The store stays, so the load reads its data when it runs again.
task automatic test_meet_flush_retire();
  longint unsigned base = 64'h4_d300_0000;
  int done_same = 0, done_next = 0;
  watchdog = 3000;
  spec_limit(60000);
  calm_core();
  u_core.age_gap_percent = 0;
  warm(base, 2);
  drain();
  edge_log = 1;
  for (int t = 0; t < 12; t++) begin
    longint unsigned x = base + 64'h40 * longint'(t % 2) + 64'h8 * longint'(t % 8);
    longint unsigned data = random_data();
    bit same = t % 2 == 1;
    int s, l, waited = 0;
    age_t store_age, load_age;
    longint unsigned completed, flushed;
    bit found = 0;
    edge_clear();
    u_core.retire_at_cmpl = same;
    s = u_core.push_store(SIZE_D, x, data);
    edge_delays(s, 0, t % 3, 1);
    l = u_core.push_load(SIZE_D, 0, x);
    edge_delays(l, 0, 0, 0);
    u_core.prog[l].hold_ld = 1;
    u_core.run = 1;
    edge_wait_age(s, store_age);
    load_age = store_age + 1;
    while (!((cmpl[0].valid && cmpl[0].age == store_age) || (cmpl[1].valid && cmpl[1].age == store_age))) begin
      cycles(1);
      if (errors != 0) finish(0);
      if (++waited > 500) begin
        tb_error($sformatf("trial %0d: store never completed", t));
        finish(0);
      end
    end
    completed = now;
    if (!same) begin
      @(negedge clk);
      #1;
    end
    u_core.force_flush_prog = l;
    cycles(2);
    u_core.prog[l].hold_ld = 0;
    run_program();
    drain();

    foreach (edge_flush[i]) begin
      if (edge_flush[i].age != load_age) continue;
      found = 1;
      flushed = edge_flush[i].cycle;
      if (flushed != completed + (same ? 0 : 1) || age_t'(edge_flush[i].id) != store_age ||
          !age_older(store_age, age_t'(edge_flush[i].data)))
        tb_error($sformatf("trial %0d: flush in cycle %0d with the retire pointer at %0d (before %0d), store age %0d completed in %0d",
                           t, flushed, edge_flush[i].data, edge_flush[i].id, store_age, completed));
      else if (same) done_same++;
      else done_next++;
      break;
    end
    if (!found) tb_error($sformatf("trial %0d: no flush at the load's age %0d", t, load_age));
    expect_value($sformatf("trial %0d: load after the flush", t), u_core.prog[l].value, data);
  end
  edge_log = 0;
  u_core.retire_at_cmpl = 0;
  $display("meet_flush_retire: %0d flushes in the completion cycle and %0d in the next, each beside the store's retirement",
           done_same, done_next);
  if (done_same != 6 || done_next != 6) tb_error("not every trial met the flush and the retirement");
endtask

//--------------------------------------------------------------------
// Forwarding deadlines and store-queue meetings
//--------------------------------------------------------------------

// Store shapes against an aligned doubleword load at x
localparam int EDGE_FULL = 0;  // one doubleword store to the same bytes
localparam int EDGE_PART = 1;  // a word store, merged with cache bytes
localparam int EDGE_CROSS = 2;  // a doubleword store across the 8-byte boundary
localparam int EDGE_MERGE = 3;  // three byte stores and the cache

int edge_fwd_trials = 0;
int edge_fwd_timed = 0;
int edge_fwd_reported = 0;
int edge_fwd_forwarded = 0;

// Ops go out in one dispatch group. The load is issued in cycle N, the
// last store's address in N + sta_at and its data in N + std_at, and the
// other stores one cycle apart before it.
task automatic edge_fwd_trial(longint unsigned x, int shape, int sta_at, int std_at);
  int stores[$];
  int l, p, w, count;
  age_t first_age, load_age;
  longint unsigned n_cycle, load_done, reported, completed, first_data;
  bit timed, deadline = 1;
  int lead = 8;
  edge_clear();
  case (shape)
    EDGE_FULL: stores.push_back(u_core.push_store(SIZE_D, x, random_data()));
    EDGE_PART: stores.push_back(u_core.push_store(SIZE_W, x + 4, random_data()));
    EDGE_CROSS: stores.push_back(u_core.push_store(SIZE_D, x + 4, random_data()));
    default: begin
      stores.push_back(u_core.push_store(SIZE_B, x + 1, random_data()));
      stores.push_back(u_core.push_store(SIZE_B, x + 3, random_data()));
      stores.push_back(u_core.push_store(SIZE_B, x + 6, random_data()));
    end
  endcase
  count = stores.size();
  foreach (stores[k]) begin
    int back = count - 1 - k;
    edge_delays(stores[k], 0, lead + sta_at - back, lead + std_at - back);
    if (sta_at - back > (shape == EDGE_CROSS ? -2 : -1) || std_at - back > 2) deadline = 0;
  end
  l = u_core.push_load(SIZE_D, 0, x);
  edge_delays(l, lead, 0, 0);
  u_core.run = 1;
  edge_wait_age(stores[0], first_age);
  load_age = first_age + age_t'(count);
  run_program();
  drain();
  edge_fwd_trials++;

  // The stimulus must have met its cycles
  n_cycle = edge_first_cycle(edge_ld);
  timed = edge_ld.size() != 0 && edge_sta.size() >= count && edge_std.size() >= count;
  if (timed) begin
    timed = edge_sta[count-1].cycle == n_cycle + longint'(sta_at) &&
        edge_std[count-1].cycle == n_cycle + longint'(std_at);
  end
  if (!timed) begin
    tb_error($sformatf("shape %0d, address at %0d, data at %0d: the stimulus missed its cycles (load %0d, last address %0d, last data %0d)",
                       shape, sta_at, std_at, n_cycle, edge_sta.size() == 0 ? 0 : edge_sta[edge_sta.size()-1].cycle,
                       edge_std.size() == 0 ? 0 : edge_std[edge_std.size()-1].cycle));
    return;
  end

  w = edge_wb_index(load_age);
  if (w < 0) begin
    tb_error($sformatf("shape %0d: no writeback for the load (age %0d)", shape, load_age));
    return;
  end
  load_done = edge_wb[w].cycle;
  first_data = edge_wb[w].data;
  reported = edge_viol_cycle(load_age);
  completed = 0;
  foreach (edge_cmpl[i]) if (edge_cmpl[i].cycle > completed) completed = edge_cmpl[i].cycle;
  if (edge_cmpl.size() != count)
    tb_error($sformatf("shape %0d: %0d completions for %0d stores", shape, edge_cmpl.size(), count));

  // Load-to-use of five cycles within the deadlines of the stores
  if (deadline) begin
    edge_fwd_timed++;
    if (load_done != n_cycle + 5)
      tb_error($sformatf("shape %0d, address at N+(%0d), data at N+(%0d): load issued in %0d wrote back in %0d, expected N+5",
                         shape, sta_at, std_at, n_cycle, load_done));
  end

  // A load that wrote back another value was reported by the search
  if (first_data != u_core.prog[l].value) begin
    edge_fwd_reported++;
    if (reported == 0 || reported > completed)
      tb_error($sformatf("shape %0d, address at N+(%0d), data at N+(%0d): load wrote back 0x%016h in %0d, its value is 0x%016h, violation in %0d, last completion in %0d",
                         shape, sta_at, std_at, first_data, load_done, u_core.prog[l].value, reported,
                         completed));
  end else begin
    edge_fwd_forwarded++;
  end
endtask

task automatic edge_fwd_setup(longint unsigned base);
  watchdog = 3000;
  spec_limit(200000);
  calm_core();
  u_core.dispatch_full = 1;
  u_core.age_gap_percent = 0;
  warm(base, 4);
  drain();
  edge_log = 1;
endtask

function automatic longint unsigned edge_fwd_address(longint unsigned base, int trial);
  return base + 64'h40 * longint'(trial % 4) + 64'h10 * longint'(trial % 3);
endfunction

task automatic edge_fwd_report(string name);
  edge_log = 0;
  $display("%s: %0d trials, %0d within the deadlines, %0d written back with the final value, %0d reported by a store's search",
           name, edge_fwd_trials, edge_fwd_timed, edge_fwd_forwarded, edge_fwd_reported);
endtask

// Every store address at N-1 or earlier (N-2 for a line-crossing store) and
// its data at N+2 or earlier: the load writes back in N+5
task automatic test_spec_fwd_deadline();
  longint unsigned base = 64'h4_d400_0000;
  int trial = 0;
  edge_fwd_setup(base);
  for (int shape = 0; shape < 4; shape++) begin
    for (int sta_at = -4; sta_at <= -1; sta_at++) begin
      if (shape == EDGE_CROSS && sta_at > -2) continue;
      for (int std_at = -3; std_at <= 2; std_at++) begin
        edge_fwd_trial(edge_fwd_address(base, trial), shape, sta_at, std_at);
        trial++;
      end
    end
  end
  edge_fwd_report("spec_fwd_deadline");
  if (edge_fwd_timed != edge_fwd_trials) tb_error("a trial fell outside the deadlines");
endtask

// Store data in the cycle the load reads the store queue (N+2), and around it
task automatic test_meet_std_lookup();
  longint unsigned base = 64'h4_d500_0000;
  int trial = 0;
  edge_fwd_setup(base);
  for (int shape = 0; shape < 4; shape++) begin
    for (int std_at = 0; std_at <= 5; std_at++) begin
      edge_fwd_trial(edge_fwd_address(base, trial), shape, -3, std_at);
      trial++;
    end
  end
  edge_fwd_report("meet_std_lookup");
endtask

// Store address written into the store queue in the cycle the load reads
// it (accepted in N), and around it. The load forwards, waits, or is
// reported no later than the store completes.
task automatic test_meet_sta_lookup();
  longint unsigned base = 64'h4_d600_0000;
  int trial = 0;
  edge_fwd_setup(base);
  for (int shape = 0; shape < 4; shape++) begin
    for (int sta_at = -2; sta_at <= 3; sta_at++) begin
      edge_fwd_trial(edge_fwd_address(base, trial), shape, sta_at, -4);
      trial++;
      edge_fwd_trial(edge_fwd_address(base, trial), shape, sta_at, sta_at + 4);
      trial++;
    end
  end
  edge_fwd_report("meet_sta_lookup");
  if (edge_fwd_reported == 0) tb_error("no load read the cache ahead of its store's address");
endtask

// Address and data of one store in the same cycle, or the data while the
// address is in the store-address pipe
task automatic test_meet_sta_std();
  longint unsigned base = 64'h4_d700_0000;
  int trial = 0;
  edge_fwd_setup(base);
  for (int shape = 0; shape < 4; shape++) begin
    for (int sta_at = -4; sta_at <= 1; sta_at++) begin
      for (int gap = 0; gap <= 2; gap++) begin
        edge_fwd_trial(edge_fwd_address(base, trial), shape, sta_at, sta_at + gap);
        trial++;
      end
    end
  end
  edge_fwd_report("meet_sta_std");
endtask

//--------------------------------------------------------------------
// Marks of a snoop against a load in flight
//--------------------------------------------------------------------

// Line Y is in E. A younger load of Y is issued in cycle N, and a SnpUnique
// of Y is taken in cycle N + offset. An older load is held until the
// snoop's answer has left: an acquire load of another line, or a load of
// another word of Y. When the younger load wrote back bytes it read from
// the cache before the snoop took Y, it is marked, and the older load's
// writeback in cycle W must lead to a report in W+1 of it (or of an older
// load between the two).
int edge_mark_required = 0;
int edge_mark_missed = 0;
int edge_mark_extra = 0;

task automatic edge_mark_trial(int variant, int trial, int offset);
  longint unsigned y = 64'h4_d800_0000 + 64'h40 * longint'(trial);
  longint unsigned z = 64'h4_d900_0000 + 64'h40 * longint'(trial % 8);
  int older, younger, mark, w_old, w_young, load_at, snoop_at;
  age_t older_age, younger_age;
  longint unsigned t0, issued, snooped, answered, reported;
  bit read_old = 1;

  void'(u_core.push_load(SIZE_D, 0, y));
  void'(u_core.push_load(SIZE_D, 0, z));
  run_program();
  drain();

  mark = u_l2.events.size();
  edge_clear();
  if (variant == 0) older = u_core.push_load_ord(SIZE_D, 0, z + 8, ORD_ACQ_PC);
  else older = u_core.push_load(SIZE_D, 0, y + 8);
  younger = u_core.push_load(SIZE_D, 0, y);
  edge_delays(older, 0, 0, 0);
  edge_delays(younger, 0, 0, 0);
  u_core.prog[older].hold_ld = 1;
  u_core.prog[younger].hold_ld = 1;
  u_core.run = 1;
  edge_wait_age(older, older_age);
  edge_wait_age(younger, younger_age);

  // Release of the load in cycle t0 + load_at, snoop in t0 + snoop_at
  load_at = offset < 0 ? -offset : 0;
  snoop_at = offset < 0 ? 0 : offset;
  u_l2.snoop_latency_min = 0;
  u_l2.snoop_latency_max = 0;
  t0 = now;
  for (int c = 0; c <= (load_at > snoop_at ? load_at : snoop_at) + 40; c++) begin
    if (c == load_at) u_core.prog[younger].hold_ld = 0;
    if (c == snoop_at && !u_l2.home_snoop(0, L2_SNP_UNIQUE, y >> 6))
      tb_error($sformatf("trial %0d: the L2 model could not snoop line 0x%0h", trial, y >> 6));
    cycles(1);
    if (errors != 0) finish(0);
  end
  u_l2.snoop_latency_min = 1;
  u_l2.snoop_latency_max = 1;
  u_core.prog[older].hold_ld = 0;
  run_program();
  drain();

  issued = edge_first_cycle(edge_ld);
  snooped = edge_first_cycle(edge_snp);
  w_old = edge_wb_index(older_age);
  w_young = edge_wb_index(younger_age);
  answered = 0;
  for (int i = mark; i < u_l2.events.size(); i++)
    if (u_l2.events[i].node == 0 && u_l2.events[i].what == "SnoopAck" && u_l2.events[i].line == y >> 6)
      answered = u_l2.events[i].cycle;
  if (issued != t0 + longint'(load_at) || snooped != t0 + longint'(snoop_at) || w_old < 0 ||
      w_young < 0 || answered == 0 || edge_wb[w_old].cycle <= answered) begin
    tb_error($sformatf("variant %0d offset %0d: stimulus missed (load issued %0d, snoop %0d, answer %0d, older load written back %0d, planned %0d and %0d)",
                       variant, offset, issued, snooped, answered, w_old < 0 ? 0 : edge_wb[w_old].cycle,
                       t0 + longint'(load_at), t0 + longint'(snoop_at)));
    return;
  end

  // The younger load read Y before the snoop took it unless it had to fetch Y
  for (int i = mark; i < u_l2.events.size(); i++)
    if (u_l2.events[i].node == 0 && u_l2.events[i].what == "GetS" && u_l2.events[i].line == y >> 6 &&
        u_l2.events[i].cycle <= edge_wb[w_young].cycle)
      read_old = 0;

  reported = 0;
  foreach (edge_viol[i]) begin
    if (edge_viol[i].cycle == edge_wb[w_old].cycle + 1 && age_older(older_age, edge_viol[i].age) &&
        !age_older(younger_age, edge_viol[i].age))
      reported = edge_viol[i].cycle;
  end
  $display("mark sweep variant %0d offset %0d: load issued %0d written back %0d%s, snoop taken %0d, older load written back %0d, report %0d",
           variant, offset, issued, edge_wb[w_young].cycle, read_old ? " from the cache" : " after a fetch",
           snooped, edge_wb[w_old].cycle, reported);
  if (read_old) begin
    edge_mark_required++;
    if (reported == 0) begin
      edge_mark_missed++;
      tb_error($sformatf("variant %0d offset %0d: load of age %0d read line 0x%0h before the snoop of cycle %0d took it, older load of age %0d wrote back in %0d, no report in %0d",
                         variant, offset, younger_age, y >> 6, snooped, older_age, edge_wb[w_old].cycle,
                         edge_wb[w_old].cycle + 1));
    end
  end else if (reported != 0) begin
    edge_mark_extra++;
  end
endtask

task automatic test_spec_mark_sweep();
  int trial = 0;
  watchdog = 3000;
  spec_limit(200000);
  calm_core();
  u_core.age_gap_percent = 0;
  u_l2.share_percent = 0;
  u_l2.keep_events = 1;
  u_l2.req_ready_percent = 100;
  u_l2.ack_ready_percent = 100;
  edge_log = 1;
  for (int variant = 0; variant < 2; variant++) begin
    for (int offset = -8; offset <= 10; offset++) begin
      edge_mark_trial(variant, trial, offset);
      trial++;
    end
  end
  edge_log = 0;
  $display("spec_mark_sweep: %0d trials, %0d loads read their line before the snoop took it (%0d not reported), %0d reports of a fetched load",
           trial, edge_mark_required, edge_mark_missed, edge_mark_extra);
  if (edge_mark_required < 10) tb_error($sformatf("only %0d loads read their line before the snoop", edge_mark_required));
  if (edge_mark_required == trial) tb_error("no load fetched its line after the snoop");
endtask

//--------------------------------------------------------------------
// Illegal ordering class
//--------------------------------------------------------------------

// A load with a release class is not allowed at dispatch. The design's
// assertion must stop the run, so reaching the end is a failure (make
// judges the run by that assertion).
task automatic test_spec_bad_class();
  int p;
  watchdog = 3000;
  calm_core();
  p = u_core.push_load_ord(SIZE_D, 0, 64'h4_da00_0000, ORD_REL_SC);
  run_program_start();
  cycles(50);
  tb_error("a load with a release class was dispatched and no assertion stopped the run");
  finish(0);
endtask

//--------------------------------------------------------------------
// Operand transfers in the cycle of the flush that removes their op
//--------------------------------------------------------------------

// A held op is flushed, and in the flush cycle the core presents its load
// issue, store address or store data anyway, with an address on another
// page or with inverted data. The op is dispatched again and kept waiting
// for 20 cycles while a younger load of its bytes runs. The transfer must
// leave no trace: no writeback or completion for the removed op (the core
// model checks both), no request for the ghost line, and the model's values.
task automatic test_meet_issue_flush();
  longint unsigned base = 64'h4_db00_0000;
  int missed = 0;
  int taken_before[3];
  watchdog = 3000;
  spec_limit(60000);
  calm_core();
  u_core.age_gap_percent = 0;
  u_l2.keep_events = 1;
  warm(base, 2);
  drain();
  u_core.issue_in_flush = 1;
  u_core.ghost_va_delta = 64'h1000;
  u_core.ghost_data_flip = '1;
  for (int t = 0; t < 30; t++) begin
    int kind = t % 3;
    longint unsigned x = base + 64'h40 * longint'(t % 2) + 64'h8 * longint'(t % 8);
    longint unsigned ghost_line = (x + 64'h1000) >> 6;
    int mark = u_l2.events.size();
    int victim, check;
    age_t victim_age;
    foreach (taken_before[k]) taken_before[k] = u_core.ghosts_taken[k];
    if (kind == 0) victim = u_core.push_load(SIZE_D, 0, x);
    else victim = u_core.push_store(SIZE_D, x, random_data());
    edge_delays(victim, 0, 0, 0);
    u_core.prog[victim].hold_ld  = kind == 0;
    u_core.prog[victim].hold_sta = kind == 1;
    u_core.prog[victim].hold_std = kind == 2;
    check = u_core.push_load(SIZE_D, 0, x);
    edge_delays(check, 0, 0, 0);
    u_core.run = 1;
    edge_wait_age(victim, victim_age);
    cycles(3);
    u_core.force_flush_prog = victim;
    cycles(22);
    u_core.prog[victim].hold_ld  = 0;
    u_core.prog[victim].hold_sta = 0;
    u_core.prog[victim].hold_std = 0;
    run_program();
    drain();
    if (u_core.ghosts_taken[kind] == taken_before[kind]) missed++;
    foreach (u_l2.events[i]) begin
      if (i >= mark && u_l2.events[i].node == 0 && u_l2.events[i].line == ghost_line)
        tb_error($sformatf("trial %0d: '%s' for line 0x%0h, which only the flushed transfer named",
                           t, u_l2.events[i].what, ghost_line));
    end
  end
  u_core.issue_in_flush = 0;
  $display("meet_issue_flush: %0d load issues, %0d store addresses and %0d store data taken in the cycle of the flush that removed their op, %0d trials without the transfer",
           u_core.ghosts_taken[0], u_core.ghosts_taken[1], u_core.ghosts_taken[2], missed);
  if (u_core.ghosts_taken[0] < 8 || u_core.ghosts_taken[1] < 8 || u_core.ghosts_taken[2] < 8)
    tb_error("fewer than 8 transfers of a kind were taken in a flush cycle");
endtask
