// Store-address pipe tests: stores parked on TLB misses

// Store addresses the core has handed over
int sta_issues = 0;

always @(posedge clk) if (rst_n && sta_valid && sta_ready) sta_issues++;

// Waits for an op within a bound of cycles
task automatic sta_wait_done(int p, int bound, string what);
  int waited = 0;
  while (!u_core.op_done(p) && waited < bound) begin
    cycles(1);
    waited++;
    if (errors != 0) finish(0);
  end
  if (!u_core.op_done(p)) tb_error($sformatf("%s: not done after %0d cycles", what, bound));
endtask

// Holds the walker and starts the program, then waits for the given walks
task automatic sta_start_held(int walks);
  int first = u_walker.requests;
  int waited = 0;
  u_walker.hold = 1;
  run_program_start();
  while (u_walker.requests < first + walks && waited < 400) begin
    cycles(1);
    waited++;
  end
  if (u_walker.requests < first + walks)
    tb_error($sformatf("%0d walks requested, expected %0d", u_walker.requests - first, walks));
endtask

// Paged space with the first four pages in the TLB and the cache
task automatic sta_setup();
  calm_core();
  space_paged(0);
  set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
  tlbi(TLBI_ALL, 0, 0);
  for (int i = 0; i < 4; i++) warm(page_va[i], 2);
  drain();
endtask

// A store that misses the TLB, then stores to pages in the TLB whose
// addresses resolve and forward to younger loads while the walk is held
task automatic test_sta_park_pass();
  sta_setup();
  for (int v = 0; v < 6; v++) begin
    longint unsigned cold = page_va[8+v];
    int miss, st[3], ld[3];
    miss = u_core.push_store(mem_size_e'(v % 4), cold + 8 * longint'(v), random_data());
    for (int k = 0; k < 3; k++) begin
      longint unsigned x = page_va[k] + 64 * longint'(v % 2) + 8 * longint'(k);
      st[k] = u_core.push_store(SIZE_D, x, random_data());
      ld[k] = u_core.push_load(mem_size_e'((v + k) % 4), k % 2, x);
    end
    sta_start_held(1);
    for (int k = 0; k < 3; k++) begin
      sta_wait_done(st[k], 200, $sformatf("variant %0d: store %0d behind a walk", v, k));
      sta_wait_done(ld[k], 200, $sformatf("variant %0d: load %0d behind a walk", v, k));
    end
    if (u_core.op_done(miss)) tb_error($sformatf("variant %0d: store done before its walk", v));
    cycles(v * 7);
    u_walker.hold = 0;
    run_program();
  end
endtask

// Every parking slot taken, and one more store that misses. The fifth store
// waits at the issue port until a walk ends, and a store behind it too.
task automatic test_sta_park_full();
  sta_setup();
  u_core.issue_oldest_percent = 100;
  for (int v = 0; v < 4; v++) begin
    int st[6];
    int issued;
    tlbi(TLBI_ALL, 0, 0);
    for (int i = 0; i < 4; i++) warm(page_va[i], 1);
    drain();
    for (int k = 0; k < 5; k++) begin
      st[k] = u_core.push_store(SIZE_D, page_va[6+k] + 8 * longint'(v), random_data());
    end
    st[5] = u_core.push_store(SIZE_W, page_va[v] + 16, random_data());
    void'(u_core.push_load(SIZE_D, 0, page_va[v] + 16));
    issued = sta_issues;
    sta_start_held(PTW_SLOTS);
    cycles(40);
    if (sta_issues - issued != PTW_SLOTS)
      tb_error($sformatf("variant %0d: %0d store addresses taken with every slot parked, expected %0d",
                         v, sta_issues - issued, PTW_SLOTS));
    for (int k = 0; k < 6; k++) begin
      if (u_core.op_done(st[k])) tb_error($sformatf("variant %0d: store %0d done", v, k));
    end
    u_walker.hold = 0;
    for (int k = 0; k < 6; k++) sta_wait_done(st[k], 2000, $sformatf("variant %0d: store %0d", v, k));
    run_program();
  end
endtask

// A flush that removes parked stores, older and younger ones, with the walk
// held and after it ends
task automatic test_sta_park_flush();
  sta_setup();
  for (int v = 0; v < 8; v++) begin
    int st[4];
    tlbi(TLBI_ALL, 0, 0);
    for (int i = 0; i < 4; i++) warm(page_va[i], 1);
    drain();
    for (int k = 0; k < 4; k++) begin
      st[k] = u_core.push_store(SIZE_D, page_va[6+k] + 8 * longint'(v), random_data());
      void'(u_core.push_load(SIZE_D, 0, page_va[k] + 24));
    end
    sta_start_held(v % 2 == 0 ? 2 : 4);
    cycles(4);
    u_core.force_flush_prog = st[v / 2];
    while (u_core.force_flush_prog != NO_OP) cycles(1);
    cycles(v);
    u_walker.hold = 0;
    run_program();
  end
endtask

// An invalidation that discards the walk of a parked store. The store walks
// again and writes the page the new mapping gives.
task automatic test_sta_park_tlbi();
  sta_setup();
  for (int v = 0; v < 8; v++) begin
    longint unsigned page = page_va[6+v];
    longint unsigned new_pa = 64'h9_8000_0000 + KIB4 * longint'(v);
    tlbi_kind_e kind = tlbi_kind_e'(v % 4);
    int walks;
    int st, behind;
    st = u_core.push_store(SIZE_D, page + 40, random_data());
    behind = u_core.push_store(SIZE_D, page_va[v%4] + 48, random_data());
    void'(u_core.push_load(SIZE_D, 0, page_va[v%4] + 48));
    sta_start_held(1);
    cycles(2);
    map_page(page, new_pa, PAGE_4K, PTE_RW);
    tlbi(kind, TEST_ASID, page);
    walks = u_walker.requests;
    cycles(v);
    u_walker.hold = 0;
    sta_wait_done(st, 1000, $sformatf("variant %0d: store after invalidation", v));
    if (u_walker.requests == walks)
      tb_error($sformatf("variant %0d: the store did not walk again", v));
    run_program();
    drain();
    void'(u_core.push_load(SIZE_D, 0, page + 40));
    run_program();
  end
endtask

// A split store whose second half misses, with its first half resolved and
// younger stores and loads passing it during the walk
task automatic test_sta_park_split();
  longint unsigned boundary;
  sta_setup();
  boundary = page_va[4];
  for (int v = 0; v < 8; v++) begin
    mem_size_e size = mem_size_e'(1 + v % 3);
    int bytes = 1 << size;
    longint unsigned x = boundary - longint'(v < 6 ? bytes / 2 : bytes - 1);
    int sp, st, ld;
    tlbi(TLBI_ADDR, TEST_ASID, boundary);
    sp = u_core.push_store(size, x, random_data());
    st = u_core.push_store(SIZE_D, page_va[v%3] + 32, random_data());
    ld = u_core.push_load(mem_size_e'(v % 4), 0, page_va[v%3] + 32);
    void'(u_core.push_load(size, 0, x));
    sta_start_held(1);
    sta_wait_done(st, 200, $sformatf("variant %0d: store behind a split", v));
    sta_wait_done(ld, 200, $sformatf("variant %0d: load behind a split", v));
    if (u_core.op_done(sp)) tb_error($sformatf("variant %0d: split store done before its walk", v));
    cycles(v * 3);
    u_walker.hold = 0;
    run_program();
  end
endtask

// Walks open in the cycle the core hands over the next store address, the
// cycle of the first walk request for a watched page after it, and the walks
// opened in between
bit sta_watch = 0;
int sta_watch_walks = -1;
longint unsigned sta_watch_vpn = 0;
longint unsigned sta_watch_walk = 0;
int sta_watch_walks_before = 0;

always @(posedge clk) begin
  if (rst_n && ptw_req_valid && ptw_req_ready && !sta_watch && sta_watch_walks >= 0 &&
      sta_watch_walk == 0) begin
    if (longint'(ptw_req_vpn) == sta_watch_vpn) sta_watch_walk = now;
    else sta_watch_walks_before++;
  end
  if (rst_n && sta_valid && sta_ready && sta_watch) begin
    sta_watch_walks = u_walker.in_flight();
    sta_watch = 0;
  end
end

// Walker latency as the LSU sees it, from a request's handshake to that of
// its response
longint unsigned walk_taken[PTW_SLOTS];
longint unsigned walk_slowest = 0;

always @(posedge clk) begin
  if (rst_n && ptw_req_valid && ptw_req_ready) walk_taken[ptw_req_id] = now;
  if (rst_n && ptw_rsp_valid && ptw_rsp_ready && now - walk_taken[ptw_rsp_id] > walk_slowest)
    walk_slowest = now - walk_taken[ptw_rsp_id];
end

// Cycles from a store address's issue to its completion when it finds no
// walk slot free and no other store half waits (n = 1 in the bound of the
// interface's section on store-address issue). Its lookup is one cycle after
// the issue, it opens its walk within T + 2 + 6 cycles of the lookup, and the
// walk is answered within T of that. T is L + 4 for a walker that keeps its
// request ready high and answers within L cycles. The last 12 cycles are the
// testbench's allowance from the walk's response to the completion: the
// install, the half's return to the pipe, the store queue taking the address
// in the second cycle, the search one cycle later and the completion.
function automatic longint unsigned sta_starve_bound(longint unsigned walker_cycles);
  longint unsigned t = walker_cycles + 4;
  return 1 + (t + 2) + 6 + t + 12;
endfunction

// A store address that misses the TLB while younger loads keep every walk
// slot busy, each load on a page of its own. The store must still resolve
// within the bound of the interface, because a parked store with no walk
// slot takes the next free slot ahead of loads. The walker answers every
// walk after exactly its longest latency and takes requests at once, so the
// slots stay busy for as long as loads wait for them.
task automatic test_sta_park_starve();
  localparam longint unsigned LOAD_PAGES = 64'h12_0000_0000;
  localparam longint unsigned STORE_PAGES = 64'h13_0000_0000;
  int loads = 2 * int'(LQ_ENTRIES);
  int reached = 0;
  int late = 0;
  longint unsigned worst = 0;
  longint unsigned bound;
  longint unsigned walker_cycles;
  sta_setup();
  for (int k = 0; k < loads; k++)
    map_page(LOAD_PAGES + KIB4 * longint'(k), 64'h5_8000_0000 + KIB4 * longint'(k), PAGE_4K, PTE_RW);
  for (int v = 0; v < 8; v++)
    map_page(STORE_PAGES + KIB4 * longint'(v), 64'h5_9000_0000 + KIB4 * longint'(v), PAGE_4K, PTE_RW);
  u_walker.ready_percent = 100;
  u_walker.latency_min = u_walker.latency_max;
  walker_cycles = longint'(u_walker.latency_max) + 1;
  bound = sta_starve_bound(walker_cycles);
  walk_slowest = 0;
  for (int v = 0; v < 8; v++) begin
    longint unsigned taken;
    int st;
    tlbi(TLBI_ALL, 0, 0);
    drain();
    st = u_core.push_store(SIZE_D, STORE_PAGES + KIB4 * longint'(v) + 8 * longint'(v), random_data());
    sta_watch_vpn = (STORE_PAGES + KIB4 * longint'(v)) >> 12;
    sta_watch_walk = 0;
    sta_watch_walks_before = 0;
    u_core.prog[st].delay_sta = 4 + 3 * v;
    for (int k = 0; k < loads; k++)
      void'(u_core.push_load(SIZE_D, 0, LOAD_PAGES + KIB4 * longint'(k) + 8 * longint'((k + v) % 8)));
    sta_watch_walks = -1;
    sta_watch = 1;
    run_program();
    taken = u_core.prog[st].issue_cycle;
    $display("sta_park_starve %0d: store address taken in cycle %0d with %0d walks open, its walk requested in %0d after %0d other walks, completed in %0d, %0d cycles (bound %0d)",
             v, taken, sta_watch_walks, sta_watch_walk, sta_watch_walks_before,
             u_core.prog[st].done_cycle, u_core.prog[st].done_cycle - taken, bound);
    if (sta_watch_walks == PTW_SLOTS) reached++;
    if (u_core.prog[st].done_cycle - taken > worst) worst = u_core.prog[st].done_cycle - taken;
    if (u_core.prog[st].done_cycle - taken > bound) late++;
  end
  $display("sta_park_starve: %0d of 8 stores found every walk slot busy, slowest %0d cycles, bound %0d",
           reached, worst, bound);
  if (late != 0)
    tb_error($sformatf("%0d of 8 stores completed later than %0d cycles after their address was taken, the slowest after %0d",
                       late, bound, worst));
  if (reached == 0) tb_error("no store found every walk slot busy, so the case was not reached");
  if (walk_slowest > walker_cycles)
    tb_error($sformatf("a walk took %0d cycles, more than the %0d that the bound assumes",
                       walk_slowest, walker_cycles));
endtask
