// The last free fill buffer and walk slot kept for the oldest load

typedef enum int {
  RESERVE_GET,
  RESERVE_ACK,
  RESERVE_WALK,
  RESERVE_WALK_END
} reserve_kind_e;

typedef struct {
  longint unsigned cycle;
  reserve_kind_e kind;
  longint unsigned key;
} reserve_event_t;

// Port handshakes, by the cycle in which they were taken
reserve_event_t reserve_events[$];
bit reserve_watch = 0;

bit reserve_get_fire;
bit reserve_ack_fire;
bit reserve_walk_fire;
bit reserve_walk_end_fire;
line_addr_t reserve_get_line;
logic [VPN_W-1:0] reserve_walk_vpn;

always @(posedge clk) begin
  reserve_get_fire <= l2_req_valid[0] && l2_req_ready[0] && l2_req_op[0] != L2_PUTM;
  reserve_get_line <= l2_req_line[0];
  reserve_ack_fire <= l2_ack_valid[0] && l2_ack_ready[0] && l2_ack_op[0] == L2_COMP_ACK;
  reserve_walk_fire <= ptw_req_valid && ptw_req_ready;
  reserve_walk_vpn <= ptw_req_vpn;
  reserve_walk_end_fire <= ptw_rsp_valid && ptw_rsp_ready;
end

function automatic void reserve_note(reserve_kind_e kind, longint unsigned key);
  reserve_event_t e;
  e.cycle = now - 1;
  e.kind = kind;
  e.key = key;
  reserve_events.push_back(e);
endfunction

// A request and a release taken in one cycle are listed request first,
// because the request's buffer or slot was taken before that release
always @(negedge clk) begin
  if (reserve_watch && rst_n) begin
    if (reserve_get_fire) reserve_note(RESERVE_GET, longint'(reserve_get_line));
    if (reserve_walk_fire) reserve_note(RESERVE_WALK, longint'(reserve_walk_vpn));
    if (reserve_ack_fire) reserve_note(RESERVE_ACK, 0);
    if (reserve_walk_end_fire) reserve_note(RESERVE_WALK_END, 0);
  end
end

// What one round saw while its oldest load waited
typedef struct {
  int busy_at_issue;
  longint unsigned first_free;
  longint unsigned own_request;
  longint unsigned first_after_free;
  bit first_after_free_own;
  int passed;
  int allowed;
} reserve_view_t;

// Walks the round's handshakes with a count of busy buffers or slots. The
// count frees at the CompAck or walker response, which is no later than the
// design frees them, so a request it finds with fewer than needed free was
// certainly taken with fewer free. While the oldest load waits, a younger
// request needs rival_free free. Any request, the oldest load's included,
// needs least_free free, which for fill buffers leaves the one kept for the
// drain and the atomics unit.
function automatic reserve_view_t reserve_review(reserve_kind_e take, reserve_kind_e give,
                                                 int entries, int rival_free, int least_free,
                                                 longint unsigned own_key,
                                                 longint unsigned issued, string what);
  reserve_view_t view;
  int busy = 0;
  view.busy_at_issue = -1;
  view.first_free = 0;
  view.own_request = 0;
  view.first_after_free = 0;
  view.first_after_free_own = 0;
  view.passed = 0;
  view.allowed = 0;
  foreach (reserve_events[i]) begin
    reserve_event_t e = reserve_events[i];
    if (e.cycle > issued && view.busy_at_issue < 0) view.busy_at_issue = busy;
    if (e.kind == give) begin
      busy--;
      if (e.cycle > issued && view.first_free == 0) view.first_free = e.cycle;
    end else if (e.kind == take) begin
      bit own = e.key == own_key;
      bit waiting = e.cycle > issued && view.own_request == 0 && !own;
      if (e.cycle > issued && view.first_free != 0 && view.first_after_free == 0) begin
        view.first_after_free = e.cycle;
        view.first_after_free_own = own;
      end
      if (own && e.cycle >= issued && view.own_request == 0) view.own_request = e.cycle;
      if (entries - busy < least_free) begin
        view.passed++;
        tb_error($sformatf("%s 0x%0h (%s) was requested in cycle %0d with %0d of %0d free, fewer than the %0d a load needs",
                           what, e.key, own ? string'("the oldest load") : string'("a younger load"), e.cycle, entries - busy,
                           entries, least_free));
      end else if (waiting && entries - busy < rival_free) begin
        view.passed++;
        tb_error($sformatf("%s 0x%0h was requested in cycle %0d with %0d of %0d free while the oldest load waited",
                           what, e.key, e.cycle, entries - busy, entries));
      end else if (waiting) begin
        view.allowed++;
      end
      busy++;
    end
  end
  if (view.busy_at_issue < 0) view.busy_at_issue = busy;
  return view;
endfunction

// Cycle of the first handshake of a kind and key, or zero
function automatic longint unsigned reserve_find(reserve_kind_e kind, longint unsigned key);
  foreach (reserve_events[i]) begin
    if (reserve_events[i].kind == kind && reserve_events[i].key == key) return reserve_events[i].cycle;
  end
  return 0;
endfunction

// Handshakes of a failed round, for its log
function automatic void reserve_dump(longint unsigned from, longint unsigned to);
  foreach (reserve_events[i]) begin
    if (reserve_events[i].cycle >= from && reserve_events[i].cycle <= to)
      $display("  cycle %0d %s 0x%0h", reserve_events[i].cycle, reserve_events[i].kind.name(),
               reserve_events[i].key);
  end
endfunction

function automatic string reserve_whose(reserve_view_t view);
  if (view.first_after_free == 0) return "none";
  return view.first_after_free_own ? "its own" : "a younger load's";
endfunction

// Lets go one answer of the held walker
task automatic reserve_walker_one();
  int answered = u_walker.responses;
  int waited = 0;
  u_walker.hold = 0;
  while (!u_walker.o_rsp_valid && waited < 50) begin
    cycles(1);
    waited++;
  end
  u_walker.hold = 1;
  if (waited == 50) tb_error("the walker gave no answer within 50 cycles of its release");
  cycles(2);
  if (u_walker.responses != answered + 1)
    tb_error($sformatf("the walker gave %0d answers for one release", u_walker.responses - answered));
endtask

// Loads only, translation and prefetcher off. Every fill buffer that loads
// may take (all but the one kept for the drain and the atomics unit) takes a
// younger load's GetS, whose answers the L2 model holds for 300 cycles and
// the next ones 150 cycles longer. The oldest load then misses, and younger
// loads to new lines issue right after it and again one a cycle around the
// first fill's arrival, at offsets that each round moves. No younger GetS
// may leave while the oldest waits and fewer than three buffers are free,
// and no GetS at all with fewer than two. With
// odd set, one load runs first so that the oldest load of every round sits at
// an odd load queue index, which replays on pipe 1 with two pipes, and it reads
// bank 0 like the younger loads, so a younger load on pipe 0 can take its
// bank during its replay.
task automatic test_reserve_fill(bit odd = 0);
  localparam int ROUNDS = 6;
  int usable = int'(FILL_BUFFERS) - 1;
  int younger = int'(LQ_ENTRIES) - 1 - usable;
  int reached = 0;
  int rivals_total = 0;
  calm_core();
  pf_enable = 0;
  u_l2.fixed_latency(20);
  watchdog = 1500;
  if (odd) begin
    void'(u_core.push_load(SIZE_D, 0, 64'h6_3f00_0000));
    run_program();
  end
  for (int round = 0; round < ROUNDS; round++) begin
    longint unsigned base = 64'h6_4000_0000 + 64'h10_0000 * longint'(round);
    longint unsigned own_line = base >> 6;
    int offset = 3 * round;
    int oldest, waited, rivals;
    int fillers[$];
    int early[$];
    int late[$];
    longint unsigned issued;
    reserve_view_t view;
    drain();
    u_l2.line_delay.delete();

    oldest = u_core.push_load(SIZE_D, 0, base + (odd ? 0 : 8 * longint'(round % 8)));
    u_core.prog[oldest].hold_ld = 1;
    for (int i = 0; i < usable; i++) begin
      longint unsigned va = base + 64 * longint'(1 + i);
      fillers.push_back(u_core.push_load(SIZE_D, 0, va));
      u_l2.line_delay[va>>6] = i == 0 ? 280 : 430 + 4 * i;
    end
    for (int j = 0; j < younger; j++) begin
      int p = u_core.push_load(mem_size_e'(j % 4), j % 2, base + 64 * longint'(1 + usable + j));
      u_core.prog[p].hold_ld = 1;
      if (j < younger / 2) early.push_back(p);
      else late.push_back(p);
    end

    // Every buffer that loads may take busy, then the oldest load
    reserve_events.delete();
    reserve_watch = 1;
    run_program_start();
    waited = 0;
    while (u_l2.fills_in_flight(0) < usable && waited < 400) begin
      cycles(1);
      waited++;
    end
    if (waited == 400)
      tb_error($sformatf("round %0d: only %0d of the %0d fill buffers that loads may take took a younger load's GetS",
                         round, u_l2.fills_in_flight(0), usable));
    u_core.prog[oldest].hold_ld = 0;
    wait_issued(oldest);
    cycles(2);
    foreach (early[k]) u_core.prog[early[k]].hold_ld = 0;

    // Fresh misses around the first fill
    waited = 0;
    while (!(l2_rsp_valid[0] && l2_rsp_op[0] == L2_DATA) && waited < 1000) begin
      cycles(1);
      waited++;
    end
    if (waited == 1000) tb_error($sformatf("round %0d: no fill arrived", round));
    cycles(offset);
    foreach (late[k]) begin
      u_core.prog[late[k]].hold_ld = 0;
      cycles(1);
    end
    run_program();
    reserve_watch = 0;

    issued = u_core.prog[oldest].issue_cycle;
    view = reserve_review(RESERVE_GET, RESERVE_ACK, int'(FILL_BUFFERS), 3, 2, own_line, issued,
                          $sformatf("round %0d: line", round));
    rivals = 0;
    foreach (early[k]) rivals += int'(view.own_request != 0 && u_core.prog[early[k]].issue_cycle < view.own_request);
    foreach (late[k]) rivals += int'(view.own_request != 0 && u_core.prog[late[k]].issue_cycle < view.own_request);
    rivals_total += rivals;
    $display("reserve_fill round %0d: oldest issued in cycle %0d with %0d of %0d buffers busy, first free %0d, its GetS %0d, first GetS after the free %0d (%s), %0d younger loads issued before its GetS, %0d younger GetS with three free, %0d GetS with fewer than needed",
             round, issued, view.busy_at_issue, FILL_BUFFERS, view.first_free, view.own_request,
             view.first_after_free, reserve_whose(view), rivals,
             view.allowed, view.passed);
    if (view.passed != 0) reserve_dump(issued, view.own_request);
    if (view.own_request == 0) tb_error($sformatf("round %0d: the oldest load's GetS was never seen", round));
    if (view.busy_at_issue == usable && view.first_free > issued + 8 &&
        view.own_request > view.first_free && rivals > 0)
      reached++;
  end
  $display("reserve_fill: %0d of %0d rounds had the oldest load find every fill buffer that loads may take busy with younger misses waiting, %0d younger loads issued while it waited",
           reached, ROUNDS, rivals_total);
  if (reached != ROUNDS)
    tb_error($sformatf("only %0d of %0d rounds reached the case of an oldest load waiting for a fill buffer against younger misses",
                       reached, ROUNDS));
  u_l2.line_delay.delete();
  u_l2.random_latency();
  pf_enable = 1;
  watchdog = 20000;
endtask

// Loads only on pages that are not in the DTLB, translation on and
// prefetcher off. Four younger loads hold every walk slot with the walker's
// answers held, the oldest load then misses on a fifth page, and younger
// loads on new pages issue after it and again one a cycle around the single
// answer that frees a slot. The next walk request must be the oldest load's.
task automatic test_reserve_walk();
  localparam int ROUNDS = 6;
  localparam longint unsigned PAGES = 64'h15_0000_0000;
  int younger = min(int'(LQ_ENTRIES) - 1 - int'(PTW_SLOTS), 24);
  int per_round = 1 + int'(PTW_SLOTS) + younger;
  int reached = 0;
  int rivals_total = 0;
  calm_core();
  pf_enable = 0;
  for (int k = 0; k < ROUNDS * per_round; k++)
    map_page(PAGES + KIB4 * longint'(k), 64'h5_c000_0000 + KIB4 * longint'(k), PAGE_4K, PTE_RW);
  set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
  u_walker.ready_percent = 100;
  u_l2.fixed_latency(20);
  watchdog = 1500;
  for (int round = 0; round < ROUNDS; round++) begin
    longint unsigned first = PAGES + KIB4 * longint'(round * per_round);
    longint unsigned own_vpn = (first >> 12) & ((64'd1 << VPN_W) - 1);
    int lead = 8 - 2 * round;
    int oldest, waited, rivals;
    int early[$];
    int late[$];
    longint unsigned issued;
    reserve_view_t view;
    tlbi(TLBI_ALL, 0, 0);
    drain();

    oldest = u_core.push_load(SIZE_D, 0, first + 64 * longint'(round));
    u_core.prog[oldest].hold_ld = 1;
    for (int i = 0; i < int'(PTW_SLOTS); i++)
      void'(u_core.push_load(SIZE_D, 0, first + KIB4 * longint'(1 + i) + 8 * longint'(i)));
    for (int j = 0; j < younger; j++) begin
      int p = u_core.push_load(mem_size_e'(j % 4), j % 2,
                               first + KIB4 * longint'(1 + int'(PTW_SLOTS) + j) + 64 * longint'(j % 8));
      u_core.prog[p].hold_ld = 1;
      if (j < younger / 2) early.push_back(p);
      else late.push_back(p);
    end

    // Every walk slot busy, then the oldest load
    reserve_events.delete();
    reserve_watch = 1;
    u_walker.hold = 1;
    run_program_start();
    waited = 0;
    while (u_walker.in_flight() < int'(PTW_SLOTS) && waited < 400) begin
      cycles(1);
      waited++;
    end
    if (waited == 400)
      tb_error($sformatf("round %0d: only %0d of %0d walk slots took a younger load's walk", round,
                         u_walker.in_flight(), PTW_SLOTS));
    u_core.prog[oldest].hold_ld = 0;
    wait_issued(oldest);
    cycles(2);
    foreach (early[k]) u_core.prog[early[k]].hold_ld = 0;
    cycles(40);

    // Fresh misses around the one answer
    fork
      begin
        cycles(max(lead, 0));
        reserve_walker_one();
      end
      begin
        cycles(max(-lead, 0));
        foreach (late[k]) begin
          u_core.prog[late[k]].hold_ld = 0;
          cycles(1);
        end
      end
    join
    waited = 0;
    while (reserve_find(RESERVE_WALK, own_vpn) == 0 && waited < 200) begin
      cycles(1);
      waited++;
    end
    u_walker.hold = 0;
    run_program();
    reserve_watch = 0;

    issued = u_core.prog[oldest].issue_cycle;
    view = reserve_review(RESERVE_WALK, RESERVE_WALK_END, int'(PTW_SLOTS), 2, 1, own_vpn, issued,
                          $sformatf("round %0d: page", round));
    rivals = 0;
    foreach (early[k]) rivals += int'(view.own_request != 0 && u_core.prog[early[k]].issue_cycle < view.own_request);
    foreach (late[k]) rivals += int'(view.own_request != 0 && u_core.prog[late[k]].issue_cycle < view.own_request);
    rivals_total += rivals;
    $display("reserve_walk round %0d: oldest issued in cycle %0d with %0d of %0d walks open, first answer %0d, its walk %0d, first walk after the answer %0d (%s), %0d younger loads issued before its walk, %0d younger walks with two free, %0d walks with fewer than needed",
             round, issued, view.busy_at_issue, PTW_SLOTS, view.first_free, view.own_request,
             view.first_after_free, reserve_whose(view), rivals,
             view.allowed, view.passed);
    if (view.own_request == 0) tb_error($sformatf("round %0d: the oldest load's walk was never seen", round));
    if (view.passed != 0 || waited == 200) reserve_dump(issued, issued + 400);
    if (waited == 200)
      tb_error($sformatf("round %0d: the oldest load's walk did not go out within 200 cycles of the answer that freed a slot",
                         round));
    if (view.busy_at_issue == int'(PTW_SLOTS) && view.first_free > issued + 8 &&
        view.own_request > view.first_free && rivals > 0)
      reached++;
  end
  $display("reserve_walk: %0d of %0d rounds had the oldest load find every walk slot busy with younger misses waiting, %0d younger loads issued while it waited",
           reached, ROUNDS, rivals_total);
  if (reached != ROUNDS)
    tb_error($sformatf("only %0d of %0d rounds reached the case of an oldest load waiting for a walk slot against younger misses",
                       reached, ROUNDS));
  u_walker.ready_percent = 80;
  u_l2.random_latency();
  pf_enable = 1;
  watchdog = 20000;
endtask
