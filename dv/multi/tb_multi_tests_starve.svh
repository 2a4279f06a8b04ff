// Snoop and fill bounds while installs keep one L1 set busy

// Line 0x2000098 and the lines SET_STRIDE apart from it share one set in every build
localparam longint unsigned STARVE_BASE = 64'h8000_2600;
localparam int STARVE_IDS = 1 << L2_ID_W;
localparam int STARVE_REPORTS = 8;

function automatic longint unsigned starve_line(int k);
  return STARVE_BASE + SET_STRIDE * longint'(k);
endfunction

// Bound monitor
bit starve_watch = 0;
bit starve_fills = 1;
longint unsigned starve_snoop_bound = 0;
longint unsigned starve_fill_bound = 0;

bit fill_open[NODES][STARVE_IDS];
bit fill_flagged[NODES][STARVE_IDS];
longint unsigned fill_beat[NODES][STARVE_IDS];
longint unsigned fill_line[NODES][STARVE_IDS];
int fills_judged[NODES];
int fills_over[NODES];
longint unsigned fill_slowest[NODES];

int snoop_judged_from[NODES];
bit snoop_flagged[NODES][int];
int snoops_judged[NODES];
int snoops_over[NODES];
longint unsigned snoop_slowest[NODES];
int starve_reports = 0;

function automatic void starve_report(string text);
  starve_reports++;
  if (starve_reports <= STARVE_REPORTS) $display("starve: cycle %0d: %s", now, text);
endfunction

function automatic void starve_clear();
  for (int n = 0; n < NODES; n++) begin
    for (int id = 0; id < STARVE_IDS; id++) begin
      fill_open[n][id] = 0;
      fill_flagged[n][id] = 0;
    end
    fills_judged[n] = 0;
    fills_over[n] = 0;
    fill_slowest[n] = 0;
    snoop_judged_from[n] = snoop_log[n].size();
    snoop_flagged[n].delete();
    snoops_judged[n] = 0;
    snoops_over[n] = 0;
    snoop_slowest[n] = 0;
  end
  starve_reports = 0;
endfunction

// A fill runs from the acceptance of its response's last beat to the
// acceptance of its CompAck. One that is still open at its bound is counted
// then, so that a run that hangs has reported it before the watchdog fires.
function automatic void watch_fills(int n);
  if (l2_req_valid[n] && l2_req_ready[n] && l2_req_op[n] != L2_PUTM)
    fill_line[n][int'(l2_req_id[n])] = longint'(l2_req_line[n]);
  if (l2_ack_valid[n] && l2_ack_ready[n] && l2_ack_op[n] == L2_COMP_ACK) begin
    int id = int'(l2_ack_id[n]);
    if (fill_open[n][id]) begin
      longint unsigned wait_cycles = now - fill_beat[n][id];
      fill_open[n][id] = 0;
      fills_judged[n]++;
      if (wait_cycles > fill_slowest[n]) fill_slowest[n] = wait_cycles;
      // A CompAck taken one cycle over the bound closes the fill before the
      // open-fill check below can see it, so it is counted here
      if (starve_fills && !fill_flagged[n][id] && wait_cycles > starve_fill_bound) begin
        fill_flagged[n][id] = 1;
        fills_over[n]++;
      end
      if (fill_flagged[n][id])
        starve_report($sformatf("node %0d: CompAck of fill id %0d for line 0x%0h taken %0d cycles after its last beat (cycle %0d)",
                                n, id, fill_line[n][id], wait_cycles, fill_beat[n][id]));
    end
  end
  if (l2_rsp_valid[n] && l2_rsp_ready[n] && l2_rsp_last[n] &&
      l2_rsp_op[n] inside {L2_DATA, L2_UPGRADE_ACK}) begin
    int id = int'(l2_rsp_id[n]);
    fill_open[n][id] = 1;
    fill_flagged[n][id] = 0;
    fill_beat[n][id] = now;
  end
  for (int id = 0; id < STARVE_IDS; id++) begin
    if (starve_fills && fill_open[n][id] && !fill_flagged[n][id] &&
        now - fill_beat[n][id] > starve_fill_bound) begin
      fill_flagged[n][id] = 1;
      fills_over[n]++;
      starve_report($sformatf("node %0d: fill id %0d for line 0x%0h has no CompAck %0d cycles after its last beat in cycle %0d, over D_fill of %0d",
                              n, id, fill_line[n][id], now - fill_beat[n][id], fill_beat[n][id],
                              starve_fill_bound));
    end
  end
endfunction

// A snoop runs from its acceptance to the acceptance of its answer's last beat
function automatic void watch_snoops(int n);
  for (int i = snoop_judged_from[n]; i < snoop_log[n].size(); i++) begin
    snoop_record_t r = snoop_log[n][i];
    longint unsigned wait_cycles = (r.answered != 0 ? r.answered : now) - r.taken;
    longint unsigned limit = starve_snoop_bound + longint'(r.answered == 0);
    if (r.dropped) continue;
    // An open snoop gets one cycle more, because its answer is logged by
    // another process in the same cycle
    if (wait_cycles > limit && !snoop_flagged[n].exists(i)) begin
      snoop_flagged[n][i] = 1;
      snoops_over[n]++;
      starve_report($sformatf("node %0d: %s for line 0x%0h taken in cycle %0d, %s %0d cycles later, over the bound of %0d",
                              n, r.unique_snoop ? "SnpUnique" : "SnpShared", r.line, r.taken,
                              r.answered != 0 ? "answered" : "still open", wait_cycles,
                              starve_snoop_bound));
    end
  end
  while (snoop_judged_from[n] < snoop_log[n].size() &&
         (snoop_log[n][snoop_judged_from[n]].answered != 0 || snoop_log[n][snoop_judged_from[n]].dropped)) begin
    snoop_record_t r = snoop_log[n][snoop_judged_from[n]];
    if (!r.dropped) begin
      longint unsigned wait_cycles = r.answered - r.taken;
      snoops_judged[n]++;
      if (wait_cycles > snoop_slowest[n]) snoop_slowest[n] = wait_cycles;
      if (snoop_flagged[n].exists(snoop_judged_from[n]) && r.answered - r.taken > starve_snoop_bound + 1)
        starve_report($sformatf("node %0d: snoop for line 0x%0h taken in cycle %0d answered %0d cycles later",
                                n, r.line, r.taken, wait_cycles));
    end
    snoop_judged_from[n]++;
  end
endfunction

always @(posedge clk) begin
  if (starve_watch) begin
    for (int n = 0; n < NODES; n++) begin
      if (rst_status[n]) continue;
      watch_fills(n);
      watch_snoops(n);
    end
  end
end

// Verdict on one node's bounds, once every snoop is answered
function automatic void starve_verdict(int n, bit fills, bit snoops);
  $display("starve: node %0d: %0d fills, slowest %0d cycles from last beat to CompAck (D_fill %0d), %0d over",
           n, fills_judged[n], fill_slowest[n], starve_fill_bound, fills_over[n]);
  $display("starve: node %0d: %0d snoops, slowest %0d cycles from acceptance to answer (bound %0d), %0d over",
           n, snoops_judged[n], snoop_slowest[n], starve_snoop_bound, snoops_over[n]);
  if (fills && fills_over[n] != 0)
    tb_error($sformatf("node %0d: %0d of %0d fills sent CompAck later than D_fill (%0d cycles) after their last beat",
                       n, fills_over[n], fills_judged[n], starve_fill_bound));
  if (snoops && snoops_over[n] != 0)
    tb_error($sformatf("node %0d: %0d of %0d snoops were answered later than their bound (%0d cycles)",
                       n, snoops_over[n], snoops_judged[n], starve_snoop_bound));
endfunction

// Every op is dispatched as soon as credits allow and issued oldest first,
// and the L2 model takes every request and acknowledge at once and answers
// each Get within 2 to 14 cycles. The prefetcher is off, so that every fill
// is a load's or a store's own.
task automatic starve_setup();
  bounded_l2();
  u_l2.latency_min = 2;
  u_l2.latency_max = 14;
  pf_enable = 1'b0;
  for (int n = 0; n < NODES; n++) knobs[n] = '{0, 0, 0, 100, 100, 0};
  g_node[NODE_A].u_core.issue_oldest_percent = 100;
  g_node[NODE_B].u_core.issue_oldest_percent = 100;
  starve_snoop_bound = snoop_cycles();
  starve_fill_bound = fill_cycles();
  starve_fills = 1;
  starve_clear();
  starve_watch = 1;
endtask

function automatic bit starve_listed(longint unsigned line, int n);
  return u_l2.dir.exists(u_l2.dir_key(line, n));
endfunction

// Node A loads doublewords of three times as many lines of one set as the
// set has ways, plus two, in turn. Every 30 to 150 cycles the L2 takes one of
// those lines that lists A, as a read (SnpShared, only where A owns it) or a
// write (SnpUnique) of another node would. A holds nothing, so every snoop
// must be answered within D_snoop of its acceptance and every fill must send
// CompAck within D_fill of its last beat. The L2's values never change, so the
// reference model checks every load.
task automatic test_snoop_starve(int loads);
  int lines = 3 * int'(L1_WAYS) + 2;
  int sent_shared = 0;
  int sent_unique = 0;
  bit done = 0;
  starve_setup();
  for (int i = 0; i < loads; i++)
    void'(push_load(NODE_A, SIZE_D, starve_line(i % lines) + 8 * longint'((i / lines) % 8)));
  fork
    begin
      run_all();
      done = 1;
    end
    while (!done) begin
      longint unsigned line = starve_line($urandom % lines) >> 6;
      bit unique_snoop = chance(50);
      cycles(rand_range(30, 150));
      if (!starve_listed(line, NODE_A)) continue;
      if (!u_l2.owner(u_l2.dir_of(line, NODE_A))) unique_snoop = 1;
      if (u_l2.home_snoop(NODE_A, unique_snoop ? L2_SNP_UNIQUE : L2_SNP_SHARED, line)) begin
        if (unique_snoop) sent_unique++;
        else sent_shared++;
      end
    end
  join
  drain_all();
  starve_watch = 0;
  $display("snoop starve: %0d loads of %0d lines, the L2 sent %0d SnpShared and %0d SnpUnique", loads,
           lines, sent_shared, sent_unique);
  starve_verdict(NODE_A, 1, 1);
  if (sent_shared == 0 || sent_unique == 0) tb_error("the L2 did not send both kinds of snoop");
  if (snoops_judged[NODE_A] != sent_shared + sent_unique)
    tb_error($sformatf("A answered %0d snoops of the %0d sent", snoops_judged[NODE_A],
                       sent_shared + sent_unique));
endtask

// Node A loads doublewords of four times as many lines of one set as the set
// has ways, in turn, and no other node runs. Every fill must send CompAck
// within D_fill of its last beat.
task automatic test_fill_order(int loads);
  int lines = 4 * int'(L1_WAYS);
  starve_setup();
  for (int i = 0; i < loads; i++)
    void'(push_load(NODE_A, SIZE_D, starve_line(i % lines) + 8 * longint'((i / lines) % 8)));
  run_all();
  drain_all();
  starve_watch = 0;
  $display("fill order: %0d loads of %0d lines", loads, lines);
  starve_verdict(NODE_A, 1, 0);
  if (fills_judged[NODE_A] < loads / lines)
    tb_error($sformatf("only %0d fills for %0d loads, so the set did not thrash", fills_judged[NODE_A], loads));
endtask

// Both nodes load and store doublewords of three times as many lines of one
// set as the set has ways, in turn, A the low half of each line and B the
// high half, so that the lines move between them and the reference model of
// each node checks every load. About one op in eight is a store, and a fence
// (predecessors W, successors RW) follows every 32 to 96 ops, so that the
// loads keep the set's installs coming while stores wait to drain. A snoop
// may wait for the drain hold of its line, so each must be answered within
// HOLD_CYCLES and D_snoop of its acceptance. A drain here can wait for a
// write-back entry, which the progress bound leaves out, so fills and fences
// are held only to the testbench's retirement watchdog.
task automatic test_snoop_starve_store(int ops);
  int lines = 3 * int'(L1_WAYS);
  int store_percent = 12;
  int fence_gap_min = 32;
  int fence_gap_max = 96;
  longint unsigned fence_wait = 0;
  int fences_of[NODES][$];
  void'($value$plusargs("store_percent=%d", store_percent));
  void'($value$plusargs("fence_gap_min=%d", fence_gap_min));
  void'($value$plusargs("fence_gap_max=%d", fence_gap_max));
  starve_setup();
  starve_snoop_bound = HOLD_CYCLES + snoop_cycles();
  starve_fills = 0;
  fences = 1;
  for (int n = NODE_A; n <= NODE_B; n++) begin
    int gap = rand_range(fence_gap_min, fence_gap_max);
    for (int i = 0; i < ops; i++) begin
      longint unsigned pa = starve_line((i + 5 * n) % lines) + 32 * longint'(n) + 8 * longint'($urandom % 4);
      if (chance(store_percent)) void'(push_store(n, SIZE_D, pa, unique_value(n)));
      else void'(push_load(n, SIZE_D, pa));
      if (--gap == 0) begin
        fences_of[n].push_back(push_fence(n, SET_W, SET_RW));
        gap = rand_range(fence_gap_min, fence_gap_max);
      end
    end
  end
  run_all();
  drain_all();
  starve_watch = 0;
  for (int n = NODE_A; n <= NODE_B; n++) begin
    foreach (fences_of[n][i]) begin
      int p = fences_of[n][i];
      if (p > 0 && result_cycle[n][p] > result_retired[n][p-1] + fence_wait)
        fence_wait = result_cycle[n][p] - result_retired[n][p-1];
    end
    $display("snoop starve store: node %0d ran %0d ops and %0d fences, %0d stores retired", n, ops,
             fences_of[n].size(), node_retired_stores[n]);
  end
  $display("snoop starve store: longest from an op's retirement to the completion of the fence behind it %0d cycles",
           fence_wait);
  for (int n = NODE_A; n <= NODE_B; n++) starve_verdict(n, 0, 1);
  if (snoops_judged[NODE_A] == 0 || snoops_judged[NODE_B] == 0) tb_error("a node took no snoop");
endtask
