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
