// Test programs of tb_top, selected with +test=NAME

// Address regions the random programs draw from
typedef struct {
  longint unsigned va;
  int bytes;
  int weight;
} region_t;

region_t regions[$];

function automatic int max(int a, int b);
  return a > b ? a : b;
endfunction

function automatic int min(int a, int b);
  return a < b ? a : b;
endfunction

int region_total = 0;

localparam longint unsigned KIB4 = 64'h1000;
localparam longint unsigned SET_STRIDE = 64'h4000;  // same L1 set in every build
localparam int TEST_ASID = 5;

function automatic void add_region(longint unsigned va, int bytes, int weight);
  region_t r;
  r.va = va;
  r.bytes = bytes;
  r.weight = weight;
  regions.push_back(r);
  region_total += weight;
endfunction

function automatic void clear_regions();
  regions.delete();
  region_total = 0;
endfunction

function automatic longint unsigned pick_address(mem_size_e size, int misalign_percent);
  int pick = rand_below(region_total);
  int bytes = 1 << size;
  longint unsigned offset;
  foreach (regions[i]) begin
    if (pick < regions[i].weight) begin
      offset = longint'(rand_below(regions[i].bytes - bytes + 1));
      if (!chance(misalign_percent)) offset &= ~longint'(bytes - 1);
      return regions[i].va + offset;
    end
    pick -= regions[i].weight;
  end
  return regions[0].va;
endfunction

function automatic longint unsigned random_data();
  return {$urandom, $urandom};
endfunction

function automatic mem_size_e random_size();
  return mem_size_e'(rand_below(4));
endfunction

function automatic void gen_random(int count, int store_percent, int misalign_percent);
  for (int i = 0; i < count; i++) begin
    mem_size_e size = random_size();
    longint unsigned va = pick_address(size, misalign_percent);
    if (chance(store_percent)) void'(u_core.push_store(size, va, random_data()));
    else void'(u_core.push_load(size, chance(50), va));
  end
endfunction

// Random programs with every kind of micro-op: a fence every 60 ops on
// average, an ordering class on a tenth of the loads and stores, and LR, SC,
// AMO and increment loops on one op in 25. The model may let any SC fail,
// because evictions it cannot see clear the reservation.
function automatic void gen_program(int count, int store_percent, int misalign_percent);
  int pending_lr = -1;
  for (int i = 0; i < count; i++) begin
    mem_size_e size = random_size();
    longint unsigned va = pick_address(size, misalign_percent);
    int p;
    if (chance_per_mille(16)) begin
      void'(u_core.push_fence(rw_set_t'(rand_below(4)), rw_set_t'(rand_below(4))));
    end else if (chance(4)) begin
      ord_class_e ord = chance(20) ? ord_class_e'(rand_range(1, 5)) : ORD_NONE;
      size = chance(50) ? SIZE_W : SIZE_D;
      va = pick_address(size, 0) & ~longint'((1 << size) - 1);
      if (chance_per_mille(10)) va += 2;
      p = -1;
      case (rand_below(10))
        0, 1, 2: p = u_core.push_amo(amo_op_e'(rand_below(9)), size, va, random_data());
        3, 4: begin
          pending_lr = u_core.push_lr(size, va);
          p = pending_lr;
        end
        5: p = u_core.push_sc(size, va, random_data());
        6, 7: begin
          if (pending_lr >= 0)
            p = u_core.push_sc_after(pending_lr, u_core.prog[pending_lr].size,
                                     u_core.prog[pending_lr].va, random_data());
          pending_lr = -1;
        end
        default: void'(u_core.push_inc_loop(size, va, 64'h1, ord, ORD_NONE));
      endcase
      if (p >= 0) u_core.prog[p].ord = ord;
    end else if (chance(store_percent)) begin
      p = u_core.push_store(size, va, random_data());
      if (chance(10)) u_core.prog[p].ord = chance(50) ? ORD_REL_SC : ORD_REL_PC;
    end else begin
      p = u_core.push_load(size, chance(50), va);
      if (chance(10)) u_core.prog[p].ord = chance(50) ? ORD_ACQ_SC : ORD_ACQ_PC;
    end
  end
endfunction

// Physical space without translation
function automatic void space_flat();
  clear_regions();
  add_region(64'h0_8000_0000, 256, 30);
  for (int k = 0; k < 12; k++) add_region(64'h1_0000_0040 + SET_STRIDE * longint'(k), 64, 3);
  add_region(64'h2_0000_0fc0, 128, 10);
  add_region(64'h3_0000_0000, 1 << 20, 10);
  add_region(64'h80_1234_5000, 256, 5);
endfunction

// Virtual space: 4 KiB pages with synonyms, a 2 MiB and a 1 GiB page, and
// pages in the upper half of the address space
longint unsigned page_va[$];
longint unsigned page_pa[$];

function automatic void map_page(longint unsigned va, longint unsigned pa, page_size_e size,
                                 int perm);
  sp_model_pt_map(TEST_ASID, va, pa, int'(size), perm);
endfunction

function automatic void space_paged(int fault_weight);
  clear_regions();
  page_va.delete();
  page_pa.delete();
  for (int i = 0; i < 16; i++) begin
    longint unsigned va = 64'h10_0000_0000 + KIB4 * longint'(i);
    // Physical page bits 13:12 differ from the virtual ones, so an index taken
    // from the wrong address picks the wrong set
    longint unsigned pa = 64'h5_0000_0000 + KIB4 * longint'(8 * i + ((i + 1) % 4));
    map_page(va, pa, PAGE_4K, PTE_RW | (i % 4 == 3 ? PTE_U : 0) | (i == 5 ? PTE_G : 0));
    page_va.push_back(va);
    page_pa.push_back(pa);
    add_region(va, 256, 4);
    if (i < 15) add_region(va + KIB4 - 32, 64, 2);
  end
  for (int j = 0; j < 4; j++) begin
    map_page(64'h10_0010_0000 + KIB4 * longint'(j), page_pa[j], PAGE_4K, PTE_RW);
    add_region(64'h10_0010_0000 + KIB4 * longint'(j), 256, 3);
  end
  map_page(64'h20_0000_0000, 64'h6_0000_0000, PAGE_2M, PTE_RW);
  add_region(64'h20_0000_0000, 512, 4);
  add_region(64'h20_001f_f000, 8192, 2);
  map_page(64'h0_8000_0000, 64'h40_0000_0000, PAGE_1G, PTE_RW);
  add_region(64'h0_8000_0000, 512, 4);
  add_region(64'h0_bfff_ffc0, 64, 1);
  map_page(64'hffff_ffc0_0000_0000, 64'h7_0000_0000, PAGE_4K, PTE_RW);
  map_page(64'hffff_ffc0_0000_1000, 64'h7_0000_3000, PAGE_4K, PTE_RW);
  add_region(64'hffff_ffc0_0000_0fe0, 64, 3);
  if (fault_weight != 0) begin
    map_page(64'h11_0000_0000, 64'h5_1000_0000, PAGE_4K, PTE_RW);
    map_page(64'h11_0000_1000, 64'h5_1000_1000, PAGE_4K, 0);
    map_page(64'h11_0000_2000, 64'h5_1000_2000, PAGE_4K, PTE_V | PTE_R | PTE_A);
    map_page(64'h11_0000_3000, 64'h5_1000_3000, PAGE_4K, PTE_V | PTE_R | PTE_W | PTE_A);
    add_region(64'h11_0000_0fe0, 64, fault_weight);
    add_region(64'h11_0000_2000, 128, fault_weight);
    add_region(64'h11_0000_3000, 128, fault_weight);
  end
endfunction

// Waits on one program op
task automatic wait_done(int p);
  while (!u_core.op_done(
      p
  )) begin
    cycles(1);
    if (errors != 0) finish(0);
  end
endtask

task automatic wait_issued(int p);
  while (!u_core.op_issued(
      p
  )) begin
    cycles(1);
    if (errors != 0) finish(0);
  end
endtask

task automatic warm(longint unsigned va, int lines);
  for (int i = 0; i < lines; i++) begin
    void'(u_core.push_store(SIZE_B, va + 64 * longint'(i) + 7, random_data()));
    void'(u_core.push_load(SIZE_D, 0, va + 64 * longint'(i)));
  end
  run_program();
endtask

// Knob sets
task automatic calm_core();
  u_core.flush_per_mille = 0;
  u_core.delay_min = 0;
  u_core.delay_max = 0;
  u_core.issue_percent = 100;
  u_core.dispatch_percent = 100;
  u_core.retire_stall_percent = 0;
endtask

task automatic busy_core();
  u_core.flush_per_mille = 4;
  u_core.delay_min = 0;
  u_core.delay_max = 12;
  u_core.issue_percent = 80;
  u_core.dispatch_percent = 70;
  u_core.retire_stall_percent = 20;
endtask

//--------------------------------------------------------------------
// Random
//--------------------------------------------------------------------

task automatic test_random(int profile);
  busy_core();
  sp_model_resv_strict(0, 0);
  case (profile)
    0: begin
      space_flat();
      gen_program(5000, 40, 20);
    end
    1: begin
      space_paged(2);
      set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
      gen_program(5000, 40, 20);
    end
    default: begin
      clear_regions();
      add_region(64'h0_9000_0000, 128, 10);
      add_region(64'h0_9000_0ff0, 32, 2);
      u_core.flush_per_mille = 8;
      gen_program(5000, 50, 30);
    end
  endcase
  run_program();
  begin
    int acquires = 0;
    int releases = 0;
    foreach (u_core.prog[p]) begin
      if (!u_core.prog[p].retired) continue;
      acquires += int'(u_core.prog[p].ord inside {ORD_ACQ_PC, ORD_ACQ_SC, ORD_ACQ_REL});
      releases += int'(u_core.prog[p].ord inside {ORD_REL_PC, ORD_REL_SC, ORD_ACQ_REL});
    end
    $display("random: %0d fences and %0d LR, SC and AMO retired, %0d fences dropped, %0d ops with an acquire class and %0d with a release class retired",
             u_core.retired_fences, u_core.retired_atomics, u_core.fences_skipped, acquires, releases);
    if (acquires == 0 || releases == 0) tb_error("no op with an acquire class or none with a release class retired");
  end
  if (u_core.fences && u_core.retired_fences == 0) tb_error("fences on but no fence retired");
  if (u_core.retired_atomics == 0) tb_error("no LR, SC or AMO retired");
endtask

//--------------------------------------------------------------------
// Requirement corner cases
//--------------------------------------------------------------------

// A line-crossing load built from three stores and the cache
task automatic test_corner_split3();
  calm_core();
  for (int v = 0; v < 8; v++) begin
    longint unsigned base;
    int s1, s2, s3, ld;
    if (v == 4) begin
      space_paged(0);
      set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
    end
    base = v < 4 ? 64'h4_0000_0000 + 64'h1000 * longint'(v) : page_va[2*(v-4)+1] + KIB4 - 64;
    if (v % 2 == 0) warm(base + 64 * longint'(v / 4), 1 + v / 4);
    if (v < 6) begin
      s1 = u_core.push_store(SIZE_H, base + 60, random_data());
      s2 = u_core.push_store(SIZE_B, base + 63, random_data());
      s3 = u_core.push_store(SIZE_H, base + 65, random_data());
    end else begin
      s1 = u_core.push_store(SIZE_W, base + 58, random_data());
      s2 = u_core.push_store(SIZE_B, base + 62, random_data());
      s3 = u_core.push_store(SIZE_D, base + 66, random_data());
    end
    ld = u_core.push_load(SIZE_D, v % 3 == 0, base + 60);
    u_core.prog[ld].hold_ld = 1;
    u_core.prog[s1].hold_retire = v % 4 != 3;
    run_program_start();
    wait_done(s1);
    wait_done(s2);
    wait_done(s3);
    if (v % 4 == 3) cycles(rand_range(0, 8));
    u_core.prog[ld].hold_ld = 0;
    wait_done(ld);
    u_core.prog[s1].hold_retire = 0;
    run_program();
  end
endtask

// A store address resolving after a younger load forwarded from an even older store
task automatic test_corner_late_sta();
  int viol_before;
  calm_core();
  for (int v = 0; v < 16; v++) begin
    longint unsigned x = 64'h4_1000_0000 + 64'h100 * longint'(v);
    int s1, s2, ld;
    mem_size_e size2 = mem_size_e'(v % 4);
    warm(x, 1);
    s1 = u_core.push_store(SIZE_D, x, random_data());
    s2 = u_core.push_store(size2, x + longint'((v / 4) % 2) * (8 - (1 << size2)), random_data());
    ld = u_core.push_load(SIZE_D, 0, x);
    u_core.prog[s2].hold_sta = 1;
    u_core.prog[ld].hold_ld = 1;
    u_core.prog[s1].hold_retire = v % 2 == 0;
    viol_before = u_core.violations;
    run_program_start();
    wait_done(s1);
    u_core.prog[ld].hold_ld = 0;
    wait_done(ld);
    cycles(v % 8);
    u_core.prog[s2].hold_sta = 0;
    u_core.prog[s1].hold_retire = 0;
    run_program();
    if (u_core.violations == viol_before)
      tb_error($sformatf("variant %0d: no violation reported", v));
  end
endtask

// A TLB miss on the second half of a split access
task automatic test_corner_split_tlb();
  calm_core();
  space_paged(0);
  set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
  for (int v = 0; v < 8; v++) begin
    longint unsigned page = page_va[v];
    int p;
    tlbi(TLBI_ALL, 0, 0);
    void'(u_core.push_load(SIZE_B, 0, page + 100));
    run_program();
    u_walker.latency_min = v < 4 ? 2 : 60;
    u_walker.latency_max = v < 4 ? 10 : 120;
    if (v % 2 == 1) void'(u_core.push_store(SIZE_H, page + KIB4 + 1, random_data()));
    case (v % 4)
      0: p = u_core.push_load(SIZE_D, 0, page + KIB4 - 4);
      1: p = u_core.push_load(SIZE_W, 1, page + KIB4 - 2);
      2: p = u_core.push_store(SIZE_D, page + KIB4 - 3, random_data());
      default: p = u_core.push_load(SIZE_H, 0, page + KIB4 - 1);
    endcase
    void'(u_core.push_load(SIZE_D, 0, page + KIB4 - 8));
    void'(u_core.push_load(SIZE_D, 0, page + KIB4));
    run_program();
  end
  u_walker.latency_min = 2;
  u_walker.latency_max = 20;
endtask

//--------------------------------------------------------------------
// Design-review findings
//--------------------------------------------------------------------

// A committed store waits for ownership while more than 256 younger ops
// retire; then a flush and a load of the same address
task automatic test_dr2_drain_wrap();
  longint unsigned x = 64'h4_2000_0008;
  longint unsigned hot = 64'h4_2100_0000;
  int st, ld1, mark, flush_at;
  int retired_at_store;
  string fill_text;
  calm_core();
  u_core.age_gap_percent = 0;
  watchdog = 30000;
  warm(hot, 16);
  u_l2.line_delay[x>>6] = 4000;
  st = u_core.push_store(SIZE_D, x, random_data());
  for (int i = 0; i < 420; i++) begin
    longint unsigned va = hot + 64 * longint'(rand_below(16)) + 8 * longint'(rand_below(8));
    if (i % 100 == 50) void'(u_core.push_store(SIZE_D, va, random_data()));
    else void'(u_core.push_load(SIZE_D, 0, va));
  end
  flush_at = u_core.prog.size() - 10;
  ld1 = u_core.push_load(SIZE_D, 0, x);
  void'(u_core.push_load(SIZE_W, 1, x + 4));
  u_core.prog[ld1].hold_ld = 1;
  u_core.force_flush_prog  = flush_at;
  run_program_start();
  wait_done(st);
  while (!u_core.prog[st].retired) cycles(1);
  retired_at_store = u_core.retired_loads + u_core.retired_stores;
  while (u_core.force_flush_prog >= 0) cycles(1);
  mark = u_core.retired_loads + u_core.retired_stores - retired_at_store;
  u_core.prog[ld1].hold_ld = 0;
  run_program();
  fill_text = "the store's line is not filled yet";
  if (u_l2.fill_cycle(x >> 6) != 0)
    fill_text = $sformatf("the store's line was filled in cycle %0d", u_l2.fill_cycle(x >> 6));
  $display("dr2: %0d ops retired after the store before the flush; load done in cycle %0d; %s",
           mark, u_core.prog[ld1].done_cycle, fill_text);
  if (mark <= 256)
    tb_error($sformatf("only %0d retirements between the store and the flush", mark));
  if (u_l2.fill_cycle(x >> 6) != 0 && u_l2.fill_cycle(x >> 6) < u_core.prog[ld1].done_cycle)
    tb_error(
        "the store's line arrived before the load, so forwarding from the committed entry was not tested");
  u_l2.line_delay.delete();
endtask

// Store data in the cycle a load matches the store, swept over timing
task automatic test_dr6_std_race();
  calm_core();
  warm(64'h4_3000_0000, 16);
  for (int d = -3; d <= 8; d++) begin
    for (int v = 0; v < 2; v++) begin
      longint unsigned x = 64'h4_3000_0000 + 64 * longint'((d + 3) % 16);
      int st = u_core.push_store(v == 0 ? SIZE_D : SIZE_W, x + longint'(v * 2), random_data());
      int ld = u_core.push_load(SIZE_D, 0, x);
      u_core.prog[st].hold_std = 1;
      u_core.prog[ld].hold_ld  = 1;
      run_program_start();
      wait_issued(st);
      cycles(3);
      if (d >= 0) begin
        u_core.prog[ld].hold_ld = 0;
        cycles(d);
        u_core.prog[st].hold_std = 0;
      end else begin
        u_core.prog[st].hold_std = 0;
        cycles(-d);
        u_core.prog[ld].hold_ld = 0;
      end
      run_program();
    end
  end
endtask

// A fill installed while a second load to the line is in stages 2 and 3
task automatic test_dr6_fill_race();
  calm_core();
  u_l2.beat_gap_percent = 0;
  u_l2.latency_min = 2;
  u_l2.latency_max = 2;
  for (int d = -4; d <= 10; d++) begin
    for (int v = 0; v < 2; v++) begin
      longint unsigned x = 64'h4_4000_0000 + 64 * longint'(2 * (d + 4) + v);
      longint unsigned y = v == 0 ? x + 8 : x + SET_STRIDE;
      int b;
      void'(u_core.push_load(SIZE_D, 0, x));
      b = u_core.push_load(SIZE_D, 0, y);
      u_core.prog[b].hold_ld = 1;
      u_l2.hold_line[x>>6] = 1;
      run_program_start();
      while (!u_l2.txn.exists(x >> 6)) cycles(1);
      cycles(4);
      if (d >= 0) begin
        u_core.prog[b].hold_ld = 0;
        cycles(d);
        u_l2.hold_line.delete(x >> 6);
      end else begin
        u_l2.hold_line.delete(x >> 6);
        cycles(-d);
        u_core.prog[b].hold_ld = 0;
      end
      run_program();
    end
  end
  u_l2.beat_gap_percent = 20;
  u_l2.latency_min = 4;
  u_l2.latency_max = 30;
endtask

// A walker answer while a second load to the page is in stages 2 and 3
task automatic test_dr6_walk_race();
  calm_core();
  space_paged(0);
  set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
  for (int d = -3; d <= 8; d++) begin
    longint unsigned page = page_va[(d+3)%16];
    int b, walks;
    tlbi(TLBI_ALL, 0, 0);
    void'(u_core.push_load(SIZE_D, 0, page + 16));
    b = u_core.push_load(SIZE_W, 0, page + 200);
    u_core.prog[b].hold_ld = 1;
    walks = u_walker.requests;
    u_walker.hold = 1;
    run_program_start();
    while (u_walker.requests == walks) cycles(1);
    cycles(3);
    if (d >= 0) begin
      u_core.prog[b].hold_ld = 0;
      cycles(d);
      u_walker.hold = 0;
    end else begin
      u_walker.hold = 0;
      cycles(-d);
      u_core.prog[b].hold_ld = 0;
    end
    run_program();
  end
endtask

//--------------------------------------------------------------------
// Reset, back-pressure and faults
//--------------------------------------------------------------------

task automatic test_reset_mid();
  longint unsigned released;
  busy_core();
  space_flat();
  gen_random(6000, 45, 20);
  u_core.run = 1;
  for (int r = 0; r < 3; r++) begin
    int length = rand_range(1, 6);
    cycles(rand_range(800, 1600));
    fork
      tlbi(TLBI_ALL, 0, 0);
    join_none
    reset_lsu(length);
    resync_after_reset();
    u_core.delay_max = 0;
    u_core.dispatch_percent = 100;
    u_core.issue_percent = 100;
    u_core.first_dispatch = 0;
    wait (!rst_status);
    released = now;
    cycles(20);
    $display(
        "reset %0d: %0d cycles long, o_rst_status fell in cycle %0d, first dispatch in cycle %0d",
        r, length, released, u_core.first_dispatch);
    if (u_core.first_dispatch != released)
      tb_error("no dispatch in the first cycle after reset although the program had work");
    busy_core();
  end
  run_program();
endtask

task automatic test_backpressure();
  busy_core();
  space_paged(0);
  set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
  u_walker.ready_percent = 15;
  u_walker.latency_min = 10;
  u_walker.latency_max = 80;
  u_l2.req_ready_percent = 15;
  u_l2.ack_ready_percent = 15;
  u_l2.latency_min = 10;
  u_l2.latency_max = 150;
  u_l2.beat_gap_percent = 60;
  gen_random(2500, 40, 20);
  u_core.run = 1;
  fork
    begin
      while (!u_core.idle()) begin
        cycles(rand_range(200, 600));
        tlbi(tlbi_kind_e'(rand_below(4)), chance(50) ? TEST_ASID : 3, page_va[rand_below(16)]);
      end
    end
  join_none
  run_program();
endtask

// Faults on either half of a split access, and every fault kind
task automatic test_split_fault();
  longint unsigned ok = 64'h30_0000_0000;
  calm_core();
  map_page(ok, 64'h5_2000_0000, PAGE_4K, PTE_RW);
  map_page(ok + KIB4, 64'h5_2000_1000, PAGE_4K, 0);
  map_page(ok + 2 * KIB4, 64'h5_2000_2000, PAGE_4K, PTE_RW);
  map_page(ok + 3 * KIB4, 64'h5_2000_3000, PAGE_4K, PTE_V | PTE_R | PTE_A);
  map_page(ok + 4 * KIB4, 64'h5_2000_4000, PAGE_4K, PTE_RW);
  map_page(ok + 5 * KIB4, 64'h5_2000_5000, PAGE_4K, PTE_V | PTE_R | PTE_W | PTE_A);
  map_page(ok + 6 * KIB4, 64'h5_2000_6000, PAGE_4K, PTE_RW | PTE_U);
  map_page(ok + 7 * KIB4, 64'h5_2000_7000, PAGE_4K, PTE_V | PTE_W | PTE_A | PTE_D);
  map_page(ok + 8 * KIB4, 64'h5_2000_8000, PAGE_4K, PTE_V | PTE_R | PTE_W | PTE_D);
  map_page(64'h30_001f_f000, 64'h5_2000_9000, PAGE_4K, PTE_RW);
  sp_model_pt_bad(TEST_ASID, 64'h30_0020_0000, 1);
  map_page(64'h3f_ffff_f000, 64'h5_2000_a000, PAGE_4K, PTE_RW);
  set_xlate(1, TEST_ASID, PRIV_S, 0, 0);
  for (int round = 0; round < 2; round++) begin
    u_core.delay_max = round * 6;
    for (int k = 0; k < 9; k++) begin
      longint unsigned boundary = ok + KIB4 * longint'(k + 1);
      for (int s = 1; s < 4; s++) begin
        int bytes = 1 << s;
        void'(u_core.push_load(mem_size_e'(s), 1, boundary - longint'(bytes / 2)));
        void'(u_core.push_store(mem_size_e'(s), boundary - 1, random_data()));
        void'(u_core.push_load(SIZE_D, 0, ok + 8));
        void'(u_core.push_load(mem_size_e'(s), 0, boundary + 8));
        void'(u_core.push_store(mem_size_e'(s), boundary + 16, random_data()));
      end
    end
    void'(u_core.push_load(SIZE_D, 0, 64'h30_001f_fffc));
    void'(u_core.push_store(SIZE_D, 64'h30_001f_fffa, random_data()));
    void'(u_core.push_load(SIZE_W, 0, 64'h30_0020_0100));
    void'(u_core.push_load(SIZE_D, 0, 64'h3f_ffff_fffc));
    void'(u_core.push_store(SIZE_W, 64'h3f_ffff_fffe, random_data()));
    void'(u_core.push_load(SIZE_D, 0, 64'h40_0000_0000));
    void'(u_core.push_store(SIZE_B, 64'hffff_ff00_0000_0000, random_data()));
    run_program();
  end
  if (u_core.traps < 40) tb_error($sformatf("only %0d faults taken", u_core.traps));
  set_xlate(1, TEST_ASID, PRIV_U, 0, 0);
  void'(u_core.push_load(SIZE_D, 0, ok + 6 * KIB4));
  void'(u_core.push_load(SIZE_D, 0, ok + 16));
  void'(u_core.push_store(SIZE_D, ok + 6 * KIB4 + 8, random_data()));
  run_program();
  set_xlate(1, TEST_ASID, PRIV_S, 0, 1);
  void'(u_core.push_load(SIZE_D, 0, ok + 7 * KIB4));
  run_program();
endtask

//--------------------------------------------------------------------
// Miss handling
//--------------------------------------------------------------------

task automatic test_cold_miss();
  busy_core();
  u_core.flush_per_mille = 0;
  clear_regions();
  add_region(64'h6_0000_0000, 4 << 20, 1);
  gen_random(1200, 15, 10);
  run_program();
endtask

task automatic test_merge_miss();
  calm_core();
  u_l2.latency_min = 60;
  u_l2.latency_max = 150;
  for (int i = 0; i < 40; i++) begin
    longint unsigned line = 64'h6_1000_0000 + 64'h40 * longint'(i * 5);
    for (int k = 0; k < 6; k++) begin
      mem_size_e size = random_size();
      longint unsigned va = line + longint'(rand_below(64 - (1 << size) + 1));
      if (k == 3 && i % 3 == 0) void'(u_core.push_store(size, va, random_data()));
      else void'(u_core.push_load(size, 0, va));
    end
  end
  run_program();
  u_l2.latency_min = 4;
  u_l2.latency_max = 30;
endtask

task automatic test_evict_wb();
  busy_core();
  u_core.flush_per_mille = 2;
  for (int round = 0; round < 4; round++) begin
    for (int k = 0; k < 3 * 8; k++) begin
      longint unsigned line = 64'h7_0000_0000 + SET_STRIDE * longint'(k) + 64 * longint'(round % 2);
      void'(u_core.push_store(random_size(), line + 8, random_data()));
      void'(u_core.push_load(SIZE_D, 0, line + 8));
    end
  end
  run_program();
endtask

// Upgrades from S, and misses that want the set of a line waiting for its upgrade
task automatic test_upgrade();
  calm_core();
  u_l2.share_percent = 100;
  for (int i = 0; i < 24; i++) begin
    void'(u_core.push_load(SIZE_D, 0, 64'h7_1000_0000 + 64 * longint'(i)));
  end
  run_program();
  for (int i = 0; i < 24; i++) begin
    void'(u_core.push_store(random_size(), 64'h7_1000_0000 + 64 * longint'(i) + 16, random_data()));
  end
  run_program();
  for (int i = 0; i < 6; i++) begin
    longint unsigned x = 64'h7_2000_0000 + 64 * longint'(i);
    void'(u_core.push_load(SIZE_D, 0, x));
    run_program();
    u_l2.line_delay[x>>6] = 200;
    void'(u_core.push_store(SIZE_D, x, random_data()));
    for (int k = 1; k <= 3; k++) void'(u_core.push_load(SIZE_D, 0, x + SET_STRIDE * longint'(k)));
    void'(u_core.push_load(SIZE_D, 0, x));
    run_program();
  end
  u_l2.line_delay.delete();
  u_l2.share_percent = 20;
  if (u_l2.count_upgrade == 0) tb_error("no Upgrade was sent");
endtask

// More misses than fill buffers, answered back to back
task automatic test_fb_exhaust();
  calm_core();
  for (int round = 0; round < 3; round++) begin
    u_l2.hold_all = 1;
    u_l2.beat_gap_percent = 0;
    u_l2.latency_min = 0;
    u_l2.latency_max = 0;
    for (int i = 0; i < 3 * FILL_BUFFERS; i++) begin
      void'(u_core.push_load(SIZE_D, 0,
                             64'h8_0000_0000 + 64'h10000 * longint'(round) + 64 * longint'(i)));
    end
    run_program_start();
    cycles(200);
    u_l2.hold_all = 0;
    run_program();
  end
  // Loads leave the last buffer to the drain and the atomics unit
  $display("fill buffers: most in flight %0d of %0d, loads may take %0d", u_l2.max_fills, FILL_BUFFERS,
           FILL_BUFFERS - 1);
  if (u_l2.max_fills > int'(FILL_BUFFERS) - 1) tb_error("loads took the fill buffer kept for the drain and the atomics unit");
  if (u_l2.max_fills < int'(FILL_BUFFERS) - 1) tb_error("the fill buffers that loads may take were never all in use");
  u_l2.beat_gap_percent = 20;
  u_l2.latency_min = 4;
  u_l2.latency_max = 30;
endtask

// Byte and halfword stores that fill lines, coalescing before the drain
task automatic test_wc_coalesce();
  calm_core();
  for (int line = 0; line < 12; line++) begin
    longint unsigned base = 64'h8_1000_0000 + 64 * longint'(line);
    for (int b = 0; b < 64; b += (line % 2 == 0 ? 1 : 2)) begin
      void'(u_core.push_store(line % 2 == 0 ? SIZE_B : SIZE_H, base + longint'(b), random_data()));
    end
    for (int w = 0; w < 8; w++) void'(u_core.push_load(SIZE_D, 0, base + 8 * longint'(w)));
  end
  run_program();
endtask

// Stores draining while both load pipes keep one bank busy
task automatic test_bank_drain();
  longint unsigned base = 64'h8_2000_0000;
  calm_core();
  warm(base, 32);
  for (int i = 0; i < 1500; i++) begin
    longint unsigned line = base + 64 * longint'(rand_below(32));
    if (i % 6 == 0) begin
      void'(u_core.push_store(SIZE_B, line + 24 + longint'(rand_below(8)), random_data()));
    end else begin
      void'(u_core.push_load(SIZE_D, 0, line + 24));
    end
  end
  run_program();
endtask

// A TLB invalidation against a walk in flight, and against a cached entry
task automatic test_tlbi_walk();
  calm_core();
  space_paged(0);
  set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
  for (int v = 0; v < 8; v++) begin
    longint unsigned page = page_va[6+v];
    longint unsigned new_pa = 64'h9_0000_0000 + KIB4 * longint'(v);
    int walks, ld;
    tlbi_kind_e kind = tlbi_kind_e'(v % 4);
    tlbi(TLBI_ALL, 0, 0);
    ld = u_core.push_load(SIZE_D, 0, page + 64);
    walks = u_walker.requests;
    u_walker.hold = 1;
    run_program_start();
    while (u_walker.requests == walks) cycles(1);
    cycles(2);
    map_page(page, new_pa, PAGE_4K, PTE_RW);
    tlbi(kind, TEST_ASID, page);
    cycles(v);
    u_walker.hold = 0;
    run_program();

    void'(u_core.push_load(SIZE_D, 0, page + 128));
    run_program();
    map_page(page, new_pa + 64'h100000, PAGE_4K, PTE_RW);
    tlbi(kind, TEST_ASID, page);
    void'(u_core.push_load(SIZE_D, 0, page + 128));
    void'(u_core.push_store(SIZE_D, page + 136, random_data()));
    run_program();
  end

  // One virtual page in two address spaces, switched without an invalidation
  for (int v = 0; v < 4; v++) begin
    longint unsigned va = 64'h12_0000_0000 + KIB4 * longint'(v);
    int other = TEST_ASID + 1;
    sp_model_pt_map(TEST_ASID, va, 64'h9_1000_0000 + KIB4 * longint'(v), int'(PAGE_4K), PTE_RW);
    sp_model_pt_map(other, va, 64'h9_2000_0000 + KIB4 * longint'(v), int'(PAGE_4K), PTE_RW);
    sp_model_pt_map(other, 64'h13_0000_0000, 64'h9_3000_0000, int'(PAGE_4K), PTE_RW | PTE_G);
    sp_model_pt_map(TEST_ASID, 64'h13_0000_0000, 64'h9_3000_0000, int'(PAGE_4K), PTE_RW | PTE_G);
    set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
    void'(u_core.push_load(SIZE_D, 0, va + 8));
    void'(u_core.push_store(SIZE_D, va + 16, random_data()));
    void'(u_core.push_load(SIZE_D, 0, 64'h13_0000_0000 + 8 * longint'(v)));
    run_program();
    set_xlate(1, other, PRIV_S, 1, 0);
    void'(u_core.push_load(SIZE_D, 0, va + 8));
    void'(u_core.push_load(SIZE_D, 0, va + 16));
    void'(u_core.push_store(SIZE_D, 64'h13_0000_0000 + 8 * longint'(v), random_data()));
    run_program();
    if (v % 2 == 1) tlbi(TLBI_ASID, other, 0);
    else tlbi(TLBI_ADDR_ASID, other, va);
    sp_model_pt_map(other, va, 64'h9_4000_0000 + KIB4 * longint'(v), int'(PAGE_4K), PTE_RW);
    void'(u_core.push_load(SIZE_D, 0, va + 8));
    void'(u_core.push_load(SIZE_D, 0, 64'h13_0000_0000 + 8 * longint'(v)));
    run_program();
    set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
    void'(u_core.push_load(SIZE_D, 0, va + 16));
    run_program();
  end
endtask

//--------------------------------------------------------------------
// Store-queue head and miss sleep
//--------------------------------------------------------------------

// A store at the store-queue head resolving its address after a younger load
// to the same bytes read the cache, at every queue position with both wrap
// values, first alone in the queue and then with a younger store behind it
task automatic test_late_sta_head();
  longint unsigned base = 64'h4_9000_0000;
  bit seen[2*SQ_MAX] = '{default: 0};
  int covered = 0;
  calm_core();
  warm(base, 4);
  for (int v = 0; v < 3 * SQ_ENTRIES; v++) begin
    longint unsigned x = base + 64 * longint'(v % 4) + 8 * longint'((v / 4) % 8);
    mem_size_e size = mem_size_e'(v % 4);
    longint unsigned offset = longint'((v / 2) % 2) * (8 - (1 << size));
    int st, ld, late, viol_before;
    drain();
    if (!seen[int'(sq_tail.wrap)*SQ_ENTRIES+int'(sq_tail.idx)]) covered++;
    seen[int'(sq_tail.wrap)*SQ_ENTRIES+int'(sq_tail.idx)] = 1;
    st = u_core.push_store(SIZE_D, x, random_data());
    if (v >= 2 * SQ_ENTRIES) begin
      void'(u_core.push_store(SIZE_D, base + 64'h1000 + 8 * longint'(v % 8), random_data()));
    end
    ld = u_core.push_load(size, v % 3 == 0, x + offset);
    late = u_core.push_load(SIZE_D, 0, x);
    u_core.prog[st].hold_sta = 1;
    u_core.prog[late].hold_ld = 1;
    viol_before = u_core.violations;
    run_program_start();
    wait_done(ld);
    cycles(v % 5);
    u_core.prog[st].hold_sta = 0;
    wait_issued(st);
    cycles(2);
    u_core.prog[late].hold_ld = 0;
    run_program();
    if (u_core.violations == viol_before)
      tb_error($sformatf("variant %0d: no violation reported for the load of the head store", v));
  end
  $display("late_sta_head: %0d of %0d store-queue positions taken by the head store", covered,
           2 * SQ_ENTRIES);
  if (covered != 2 * SQ_ENTRIES) tb_error("the head store did not take every queue position");
endtask

// Hits on one pipe while a load waits on a long fill. The waiting load sleeps
// until its fill buffer has installed the line, so no replay takes the pipe
// away from the core in the meantime.
bit sleep_window = 0;
int sleep_pipe = 0;
int sleep_ready_low = 0;
int sleep_slots_lost = 0;

always @(posedge clk) count_sleep();

task automatic count_sleep();
  if (sleep_window) begin
    sleep_ready_low += int'(!ld_ready[sleep_pipe]);
    sleep_slots_lost += int'(ld_valid[sleep_pipe] && !ld_ready[sleep_pipe]);
  end
endtask

task automatic test_miss_sleep();
  localparam int WINDOW = 300;
  localparam int LOW_LIMIT = 4;
  longint unsigned hot = 64'h4_a000_0000;
  int hits = LQ_ENTRIES - 2;
  calm_core();
  warm(hot, 8);
  drain();
  for (int round = 0; round < 2 * LD_PIPES; round++) begin
    longint unsigned x = 64'h4_a100_0000 + 64'h1000 * longint'(round);
    int miss;
    sleep_pipe = round % LD_PIPES;
    u_l2.line_delay[x>>6] = WINDOW + 100;
    miss = u_core.push_load(SIZE_D, 0, x);
    u_core.prog[miss].pipe = sleep_pipe;
    for (int k = 0; k < hits; k++) begin
      int p = u_core.push_load(
          mem_size_e'(k % 4), k % 2, hot + 64 * longint'(k % 8) + 8 * longint'((k / 8) % 8)
      );
      u_core.prog[p].pipe = sleep_pipe;
      u_core.prog[p].delay_ld = 4 + k * (WINDOW - 20) / hits;
    end
    sleep_ready_low  = 0;
    sleep_slots_lost = 0;
    run_program_start();
    wait_issued(miss);
    cycles(8);
    sleep_window = 1;
    cycles(WINDOW);
    sleep_window = 0;
    if (u_l2.fill_cycle(x >> 6) != 0 || u_core.op_done(miss))
      tb_error($sformatf("round %0d: the miss was filled inside the window", round));
    $display("miss_sleep: round %0d pipe %0d, ready low %0d of %0d cycles, %0d issue slots lost",
             round, sleep_pipe, sleep_ready_low, WINDOW, sleep_slots_lost);
    if (sleep_ready_low > LOW_LIMIT)
      tb_error($sformatf(
               "round %0d: pipe %0d not ready in %0d cycles while one load waited on its fill",
               round,
               sleep_pipe,
               sleep_ready_low
               ));
    run_program();
    u_l2.line_delay.delete();
  end
endtask

//--------------------------------------------------------------------
// Targets
//--------------------------------------------------------------------

function automatic void report_target(string name, string figure, bit met);
  string verdict = "met";
  if (!met) verdict = "missed";
  $display("TARGET %s %s %s", name, figure, verdict);
  if (!met) target_missed++;
endfunction

// Aligned L1 and TLB hits: accept on the issue port to data on the writeback port
task automatic test_target_lat4();
  int worst = 0, best = 1000, samples = 0;
  calm_core();
  space_paged(0);
  for (int phase = 0; phase < 2; phase++) begin
    longint unsigned base = phase == 0 ? 64'h4_5000_0000 : page_va[3];
    if (phase == 1) set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
    warm(base, 4);
    drain();
    for (int i = 0; i < 24; i++) begin
      mem_size_e size = mem_size_e'(i % 4);
      int p = u_core.push_load(size, i % 2, base + 64 * longint'(i % 4) + 8 * longint'(i % 8));
      run_program();
      samples++;
      worst = max(worst, int'(u_core.prog[p].done_cycle - u_core.prog[p].issue_cycle));
      best  = min(best, int'(u_core.prog[p].done_cycle - u_core.prog[p].issue_cycle));
    end
  end
  report_target("load_to_use_hit", $sformatf(
                "cycles=%0d..%0d samples=%0d required=4", best, worst, samples),
                worst == 4 && best == 4);
endtask

// Bytes from older stores, merged from one to four of them with cache bytes
task automatic test_target_lat5();
  int worst = 0, best = 1000, samples = 0;
  longint unsigned base = 64'h4_6000_0000;
  calm_core();
  warm(base, 4);
  drain();
  for (int i = 0; i < 24; i++) begin
    longint unsigned x = base + 64 * longint'(i % 4) + 8 * longint'(i % 8);
    int stores = 1 + i % 4;
    int st[4];
    int ld;
    case (stores)
      1: st[0] = u_core.push_store(SIZE_D, x, random_data());
      2: begin
        st[0] = u_core.push_store(SIZE_W, x, random_data());
        st[1] = u_core.push_store(SIZE_H, x + 4, random_data());
      end
      3: begin
        st[0] = u_core.push_store(SIZE_B, x, random_data());
        st[1] = u_core.push_store(SIZE_H, x + 2, random_data());
        st[2] = u_core.push_store(SIZE_B, x + 5, random_data());
      end
      default: begin
        st[0] = u_core.push_store(SIZE_H, x, random_data());
        st[1] = u_core.push_store(SIZE_B, x + 3, random_data());
        st[2] = u_core.push_store(SIZE_H, x + 4, random_data());
        st[3] = u_core.push_store(SIZE_B, x + 7, random_data());
      end
    endcase
    ld = u_core.push_load(SIZE_D, i % 2, x);
    u_core.prog[ld].hold_ld = 1;
    u_core.prog[st[0]].hold_retire = 1;
    run_program_start();
    for (int k = 0; k < stores; k++) wait_done(st[k]);
    cycles(2);
    u_core.prog[ld].hold_ld = 0;
    wait_done(ld);
    u_core.prog[st[0]].hold_retire = 0;
    run_program();
    samples++;
    worst = max(worst, int'(u_core.prog[ld].done_cycle - u_core.prog[ld].issue_cycle));
    best  = min(best, int'(u_core.prog[ld].done_cycle - u_core.prog[ld].issue_cycle));
  end
  report_target("load_to_use_forward", $sformatf(
                "cycles=%0d..%0d samples=%0d stores=1..4 required=5", best, worst, samples),
                worst == 5 && best == 5);
endtask

// Two loads and one store a cycle over 10,000 cycles of hits, 10% of load
// pairs in one bank
longint unsigned tput_loads = 0;
longint unsigned tput_stores = 0;
longint unsigned tput_pairs = 0;
longint unsigned tput_conflicts = 0;
bit tput_window = 0;

always @(posedge clk) count_throughput();

task automatic count_throughput();
  if (tput_window) begin
    for (int p = 0; p < LD_PIPES; p++) tput_loads += longint'(wb_valid[p] && !wb_fault[p]);
    for (int k = 0; k < 2; k++) tput_stores += longint'(cmpl[k].valid);
    if (LD_PIPES == 2 && (ld_valid & ld_ready) == 2'b11) begin
      longint unsigned a0 = ld_base[0] + longint'(signed'(ld_offset[0]));
      longint unsigned a1 = ld_base[LD_PIPES-1] + longint'(signed'(ld_offset[LD_PIPES-1]));
      tput_pairs++;
      if (a0[5:3] == a1[5:3] && a0[63:3] != a1[63:3]) tput_conflicts++;
    end
  end
endtask

task automatic test_target_throughput();
  longint unsigned loads_base = 64'h4_7000_0000;
  longint unsigned stores_base = 64'h4_7001_0000;
  int bank = 0;
  real load_rate, store_rate;
  calm_core();
  u_core.issue_oldest_percent = 100;
  u_core.age_gap_percent = 0;
  u_core.dispatch_full = 1;
  warm(loads_base, 64);
  warm(stores_base, 64);
  for (int i = 0; i < 64; i++) begin
    void'(u_core.push_store(SIZE_D, stores_base + 64 * longint'(i), random_data()));
  end
  run_program();
  drain();
  for (int i = 0; i < 36000; i++) begin
    if (i % 3 == 2) begin
      mem_size_e size = random_size();
      longint unsigned va = stores_base + 64 * longint'(rand_below(
          64
      )) + 8 * longint'(rand_below(
          8
      ));
      void'(u_core.push_store(
          size, va + longint'(rand_below(8)) & ~longint'((1 << size) - 1), random_data()
      ));
    end else begin
      mem_size_e size = random_size();
      int line = rand_below(64);
      if (!chance(10)) bank = (bank + 1 + rand_below(7)) % 8;
      void'(u_core.push_load(size, 0, loads_base + 64 * longint'(line) + 8 * longint'(bank)));
    end
  end
  run_program_start();
  cycles(1500);
  tput_window = 1;
  cycles(10000);
  tput_window = 0;
  run_program();
  load_rate  = real'(tput_loads) / 10000.0;
  store_rate = real'(tput_stores) / 10000.0;
  $display(
      "throughput: %0d loads and %0d stores in 10000 cycles, %0d load pairs issued together, %0d in one bank",
      tput_loads, tput_stores, tput_pairs, tput_conflicts);
  report_target(
      "throughput", $sformatf(
      "loads_per_cycle=%0.3f stores_per_cycle=%0.3f required=1.8/0.9", load_rate, store_rate),
      load_rate >= 1.8 && store_rate >= 0.9);
endtask

//--------------------------------------------------------------------
// Ordering classes and fences
//--------------------------------------------------------------------

localparam int NO_OP = -1;
localparam rw_set_t SET_NONE = '{r: 0, w: 0};
localparam rw_set_t SET_R = '{r: 1, w: 0};
localparam rw_set_t SET_W = '{r: 0, w: 1};
localparam rw_set_t SET_RW = '{r: 1, w: 1};
localparam int FENCE_LATENCY_LIMIT = 6;

function automatic string set_text(rw_set_t set);
  return u_core.set_text(set);
endfunction

// Random programs with ordering classes on a fifth of the accesses and, with
// fences on, a fence every 40 ops on average
task automatic test_random_ord();
  busy_core();
  space_flat();
  for (int i = 0; i < 5000; i++) begin
    mem_size_e size = random_size();
    longint unsigned va = pick_address(size, 20);
    int p;
    if (chance_per_mille(25)) begin
      void'(u_core.push_fence(rw_set_t'(rand_below(4)), rw_set_t'(rand_below(4))));
      continue;
    end
    if (chance(40)) begin
      p = u_core.push_store(size, va, random_data());
      if (chance(20)) u_core.prog[p].ord = chance(50) ? ORD_REL_SC : ORD_REL_PC;
    end else begin
      p = u_core.push_load(size, chance(50), va);
      if (chance(20)) u_core.prog[p].ord = chance(50) ? ORD_ACQ_SC : ORD_ACQ_PC;
    end
  end
  run_program();
  if (!u_core.fences) $display("random_ord: fences off, %0d fences dropped", u_core.fences_skipped);
  else if (u_core.retired_fences == 0) tb_error("fences on but no fence retired");
endtask

// Barrier credits with the LSU idle. A build without the ordering unit
// reads zero here, so every fence test stops at this point.
int bar_size = 0;

task automatic need_barriers();
  u_core.fences = 1;
  drain();
  cycles(2);
  bar_size = int'(bar_free);
  $display("barrier table: o_bar_free %0d with the LSU idle", bar_size);
  if (bar_size == 0) begin
    tb_error("o_bar_free reads zero with the LSU idle, so no fence can be dispatched");
    finish(0);
  end
  u_core.bar_entries = bar_size;
endtask

task automatic check_barriers_free(string when);
  drain();
  cycles(2);
  if (int'(bar_free) != bar_size)
    tb_error($sformatf("%s: o_bar_free %0d with the LSU idle, %0d before", when, bar_free, bar_size
             ));
endtask

// A fence whose predecessor set is already met completes soon after dispatch
task automatic test_fence_latency();
  rw_set_t preds[4] = '{SET_NONE, SET_RW, SET_R, SET_W};
  rw_set_t succs[4] = '{SET_NONE, SET_RW, SET_RW, SET_W};
  longint unsigned base = 64'h4_c000_0000;
  calm_core();
  need_barriers();
  warm(base, 4);
  for (int set = 0; set < 4; set++) begin
    int worst = 0, best = 1000, samples = 0;
    for (int i = 0; i < 8; i++) begin
      int f;
      longint unsigned x = base + 64 * longint'(i % 4) + 8 * longint'(i % 8);
      void'(u_core.push_store(SIZE_D, x, random_data()));
      void'(u_core.push_load(SIZE_D, 0, x + 64));
      run_program();
      drain();
      f = u_core.push_fence(preds[set], succs[set]);
      if (i % 4 == 3) void'(u_core.push_load(SIZE_W, 0, x + 128));
      run_program();
      samples++;
      worst = max(worst, int'(u_core.prog[f].done_cycle - u_core.prog[f].disp_cycle));
      best  = min(best, int'(u_core.prog[f].done_cycle - u_core.prog[f].disp_cycle));
    end
    $display("fence_latency: pred %s succ %s cycles=%0d..%0d samples=%0d limit=%0d",
             set_text(preds[set]), set_text(succs[set]), best, worst, samples, FENCE_LATENCY_LIMIT);
    if (worst > FENCE_LATENCY_LIMIT)
      tb_error($sformatf(
               "fence pred %s succ %s with its set met completed %0d cycles after dispatch",
               set_text(
                   preds[set]
               ),
               set_text(
                   succs[set]
               ),
               worst
               ));
  end
  check_barriers_free("after the latency runs");
endtask

// The barrier table fills behind a store that waits for ownership, dispatch
// is held by the credit and then by the core, and every fence completes once
task automatic test_fence_table();
  longint unsigned hot = 64'h4_c100_0000;
  int fences_total = 0;
  int full_cycles = 0;
  calm_core();
  need_barriers();
  warm(hot, 8);
  for (int round = 0; round < 3; round++) begin
    longint unsigned x = 64'h4_c200_0000 + 64'h1000 * longint'(round);
    int count = 3 * bar_size;
    int first_fence = NO_OP;
    int waited = 0;
    u_l2.hold_line[x>>6] = 1;
    void'(u_core.push_store(SIZE_D, x, random_data()));
    for (int i = 0; i < count; i++) begin
      int f;
      void'(u_core.push_load(SIZE_D, 0, hot + 64 * longint'(i % 8) + 8 * longint'(round)));
      f = u_core.push_fence(round == 1 ? SET_RW : SET_W, round == 2 ? SET_R : SET_RW);
      if (first_fence == NO_OP) first_fence = f;
    end
    run_program_start();
    while (u_core.live_fences < bar_size && waited < 2000) begin
      cycles(1);
      waited++;
    end
    if (u_core.live_fences < bar_size) begin
      tb_error($sformatf(
               "round %0d: the barrier table never filled (%0d fences in flight, %0d entries)",
               round,
               u_core.live_fences,
               bar_size
               ));
      finish(0);
    end
    for (int c = 0; c < 200; c++) begin
      cycles(1);
      full_cycles += int'(bar_free == 0);
      if (bar_free != 0)
        tb_error($sformatf(
                 "round %0d: o_bar_free %0d with all %0d entries held by fences",
                 round,
                 bar_free,
                 bar_size
                 ));
      if (u_core.op_done(first_fence))
        tb_error($sformatf("round %0d: a pred W fence completed before the store had ownership",
                           round));
    end
    u_core.run = 0;
    u_l2.hold_line.delete(x >> 6);
    cycles(60 + 40 * round);
    run_program();
    fences_total += count;
  end
  $display("fence_table: %0d fences, %0d completions, %0d cycles with the table full", fences_total,
           u_core.fence_completions, full_cycles);
  if (u_core.retired_fences != fences_total || u_core.fence_completions != fences_total)
    tb_error($sformatf(
             "%0d fences in the program, %0d completed, %0d retired",
             fences_total,
             u_core.fence_completions,
             u_core.retired_fences
             ));
  check_barriers_free("after the full-table rounds");
endtask

// A pred W fence behind a store that misses completes only after the store's
// ownership request has been answered on the L2 wires
task automatic test_fence_drain();
  longint unsigned hot = 64'h4_c300_0000;
  rw_set_t preds[4] = '{SET_W, SET_RW, SET_W, SET_RW};
  rw_set_t succs[4] = '{SET_W, SET_RW, SET_R, SET_W};
  calm_core();
  need_barriers();
  warm(hot, 4);
  for (int v = 0; v < 8; v++) begin
    longint unsigned x = 64'h4_c400_0000 + 64'h1000 * longint'(v);
    int st, f;
    u_l2.line_delay[x>>6] = 150 + 50 * (v % 3);
    st = u_core.push_store(mem_size_e'(v % 4), x + 8, random_data());
    if (v >= 4) void'(u_core.push_store(SIZE_D, hot + 8 * longint'(v), random_data()));
    if (v % 2 == 1) void'(u_core.push_load(SIZE_D, 0, hot + 64));
    f = u_core.push_fence(preds[v%4], succs[v%4]);
    void'(u_core.push_load(SIZE_D, 0, hot + 8 * longint'(v)));
    void'(u_core.push_store(SIZE_D, hot + 128 + 8 * longint'(v), random_data()));
    run_program();
    drain();
    $display("fence_drain %0d: GetM in cycle %0d, answered in %0d, fence completed in %0d", v,
             own_asked_at(x), owned_at(x), u_core.prog[f].done_cycle);
    if (own_asked_at(x) == 0) tb_error($sformatf("variant %0d: the store never asked for ownership", v));
    else if (u_core.prog[f].done_cycle <= owned_at(x))
      tb_error($sformatf(
               "variant %0d: fence pred %s completed in cycle %0d, before the store's line was owned in cycle %0d",
               v,
               set_text(
                   preds[v%4]
               ),
               u_core.prog[f].done_cycle,
               owned_at(
                   x
               )
               ));
    u_l2.line_delay.delete();
  end

  // pred R behind a load that misses, where the core model checks that the
  // fence completes only after the load's writeback
  for (int v = 0; v < 4; v++) begin
    longint unsigned y = 64'h4_c480_0000 + 64'h1000 * longint'(v);
    int ld, f;
    u_l2.line_delay[y>>6] = 150;
    ld = u_core.push_load(SIZE_D, 0, y);
    if (v % 2 == 1) void'(u_core.push_load(SIZE_D, 0, hot + 8 * longint'(v)));
    f = u_core.push_fence(v < 2 ? SET_R : SET_RW, v % 2 == 0 ? SET_RW : SET_R);
    void'(u_core.push_load(SIZE_D, 0, hot + 64 + 8 * longint'(v)));
    run_program();
    $display("fence_drain read %0d: load written back in cycle %0d, fence completed in %0d", v,
             u_core.prog[ld].done_cycle, u_core.prog[f].done_cycle);
    u_l2.line_delay.delete();
  end
  check_barriers_free("after the drain variants");
endtask

// Flushes that remove pending fences. Removed fences never complete, and
// their entries come back.
task automatic test_fence_flush();
  longint unsigned hot = 64'h4_c500_0000;
  calm_core();
  need_barriers();
  warm(hot, 4);
  for (int round = 0; round < 12; round++) begin
    longint unsigned x = 64'h4_c600_0000 + 64'h1000 * longint'(round);
    int count = min(bar_size, 2 + round % 4);
    int fence_ops[$];
    int target;
    int waited = 0;
    u_l2.hold_line[x>>6] = 1;
    void'(u_core.push_store(SIZE_D, x, random_data()));
    for (int i = 0; i < count; i++) begin
      int load = u_core.push_load(SIZE_D, 0, hot + 8 * longint'(i));
      fence_ops.push_back(u_core.push_fence(SET_W, SET_RW));
      // flush at a load younger than the first fence, which cannot retire first
      if (i == 1 && round % 3 == 0) fence_ops.push_back(load);
    end
    target = fence_ops[round%fence_ops.size()];
    run_program_start();
    while (u_core.find_live(fence_ops[fence_ops.size()-1]) == NO_OP && waited < 2000) begin
      cycles(1);
      waited++;
    end
    if (waited >= 2000) begin
      tb_error($sformatf("round %0d: the fences were never all dispatched", round));
      finish(0);
    end
    cycles(round % 5);
    u_core.force_flush_prog = target;
    waited = 0;
    while (u_core.force_flush_prog != NO_OP && waited < 200) begin
      cycles(1);
      waited++;
    end
    if (waited >= 200) begin
      tb_error($sformatf("round %0d: %s retired before the flush", round, u_core.op_text(target)));
      finish(0);
    end
    cycles(round % 3);
    u_l2.hold_line.delete(x >> 6);
    run_program();
  end
  $display("fence_flush: %0d flushes, %0d fence completions, %0d fences retired",
           u_core.flushes_random, u_core.fence_completions, u_core.retired_fences);
  if (u_core.flushes_random != 12) tb_error("not every round flushed");
  check_barriers_free("after the flushes");
endtask

// An RCsc acquire load behind an RCsc release store that misses writes back
// only after the store's ownership request is answered. RCpc pairs may pass.
task automatic test_rcsc();
  longint unsigned hot = 64'h4_c700_0000;
  ord_class_e rel[4] = '{ORD_REL_SC, ORD_REL_PC, ORD_REL_SC, ORD_REL_SC};
  ord_class_e acq[4] = '{ORD_ACQ_SC, ORD_ACQ_PC, ORD_ACQ_SC, ORD_ACQ_PC};
  int early_pc = 0;
  calm_core();
  warm(hot, 4);
  for (int v = 0; v < 12; v++) begin
    longint unsigned x = 64'h4_c800_0000 + 64'h1000 * longint'(v);
    bit must_wait = acq[v%4] == ORD_ACQ_SC && rel[v%4] == ORD_REL_SC;
    int st, ld;
    u_l2.line_delay[x>>6] = 200;
    st = u_core.push_store_ord(SIZE_D, x, random_data(), rel[v%4]);
    if (v % 4 == 2) void'(u_core.push_store(SIZE_W, hot + 64 + 4 * longint'(v), random_data()));
    if (v >= 8) void'(u_core.push_load(SIZE_D, 0, hot + 128));
    ld = u_core.push_load_ord(SIZE_D, v % 2, hot + 8 * longint'(v % 8), acq[v%4]);
    u_core.prog[ld].delay_ld = 0;
    run_program();
    drain();
    $display("rcsc %0d: %s store, %s load; ownership asked in cycle %0d, answered in %0d; load written back in %0d",
             v, rel[v%4].name(), acq[v%4].name(), own_asked_at(x), owned_at(x),
             u_core.prog[ld].done_cycle);
    if (own_asked_at(x) == 0) begin
      tb_error($sformatf("variant %0d: the release store never asked for ownership", v));
    end else if (must_wait && u_core.prog[ld].done_cycle <= owned_at(x)) begin
      tb_error($sformatf(
               "variant %0d: RCsc acquire load written back in cycle %0d, before the RCsc release store's line was owned in cycle %0d",
               v,
               u_core.prog[ld].done_cycle,
               owned_at(
                   x
               )
               ));
    end else if (!must_wait && u_core.prog[ld].done_cycle <= owned_at(x)) begin
      early_pc++;
    end
    u_l2.line_delay.delete();
  end
  $display("rcsc: %0d of 6 pairs without an RCsc wait wrote back before the release drained",
           early_pc);
endtask

// The checker hook on one node: aligned words in a shared range go to the
// axiomatic checker instead of the model's value check, and one core's run
// must be allowed. The final value of each word is the model's, which the
// read-back at the end compares with the LSU.
task automatic test_ax_single();
  localparam longint unsigned SHARED = 64'h4_ca00_0000;
  localparam int WORDS = 64;
`ifdef SP_AXIOM
  int verdict;
  busy_core();
  sp_ax_init(1);
  sp_ax_shared(SHARED, SHARED + 8 * WORDS);
  for (int w = 0; w < WORDS; w++) begin
    longint unsigned pa = SHARED + 8 * longint'(w);
    sp_ax_init_word(pa, sp_model_init_word(pa));
  end
  u_core.ax_log = 1;
  u_core.shared_lo = SHARED;
  u_core.shared_hi = SHARED + 8 * WORDS;
  for (int i = 0; i < 3000; i++) begin
    longint unsigned pa = SHARED + 8 * longint'(rand_below(WORDS));
    int p;
    if (chance_per_mille(30)) begin
      void'(u_core.push_fence(rw_set_t'(rand_below(4)), rw_set_t'(rand_below(4))));
    end else if (chance(10)) begin
      void'(u_core.push_load(random_size(), 0, 64'h4_cb00_0000 + longint'(rand_below(256))));
    end else if (chance(40)) begin
      p = u_core.push_store(SIZE_D, pa, random_data());
      if (chance(20)) u_core.prog[p].ord = chance(50) ? ORD_REL_SC : ORD_REL_PC;
    end else begin
      p = u_core.push_load(SIZE_D, 0, pa);
      if (chance(20)) u_core.prog[p].ord = chance(50) ? ORD_ACQ_SC : ORD_ACQ_PC;
    end
  end
  run_program();
  u_core.ax_log = 0;
  u_core.shared_lo = 0;
  u_core.shared_hi = 0;
  for (int w = 0; w < WORDS; w++) begin
    longint unsigned pa = SHARED + 8 * longint'(w);
    sp_ax_coherence(0, pa, sp_model_mem_word(pa));
  end
  verdict = sp_ax_check({test_name, ".axiom"});
  $display("ax_single: %0d loads not value-checked by the model, checker verdict %0d",
           u_core.unchecked_loads, verdict);
  if (u_core.unchecked_loads == 0) tb_error("no load fell in the shared range");
  if (verdict != 0)
    tb_error($sformatf("the checker gave %0d for one core's run (0 is allowed), see %s.axiom",
                       verdict, test_name));
`else
  tb_error("the axiomatic checker is not built in, so the hook cannot be tested");
`endif
endtask

//--------------------------------------------------------------------
// Dependence predictor
//--------------------------------------------------------------------

localparam longint unsigned LOOP_PC = 64'h0_0040_0000;
localparam longint unsigned ALIAS_BASE = 64'h4_d000_0000;
localparam longint unsigned READ_BASE = 64'h4_d000_1000;
localparam longint unsigned WRITE_BASE = 64'h4_d000_2000;
localparam int LATE_STA = 20;

// One loop iteration: ten loads and two stores, the sixth load reading the
// word that the first store writes, whose address issues late. The same PCs
// repeat every iteration.
function automatic int push_alias_iteration(int iteration);
  longint unsigned a = ALIAS_BASE + 8 * longint'(iteration % 512);
  int ops[$];
  int alias_load;
  ops.push_back(u_core.push_store(SIZE_D, a, random_data()));
  u_core.prog[ops[0]].delay_sta = LATE_STA;
  u_core.prog[ops[0]].delay_std = 0;
  for (int k = 0; k < 10; k++) begin
    longint unsigned r = READ_BASE + 8 * longint'((iteration * 9 + k) % 512);
    int p = k == 5 ? u_core.push_load(SIZE_D, 0, a) : u_core.push_load(SIZE_D, k % 2, r);
    u_core.prog[p].delay_ld = 0;
    if (k == 5) alias_load = p;
    ops.push_back(p);
  end
  ops.push_back(u_core.push_store(SIZE_D, WRITE_BASE + 8 * longint'(iteration % 512), random_data()));
  foreach (ops[i]) u_core.prog[ops[i]].pc = longint'(LOOP_PC + 4 * longint'(i));
  return alias_load;
endfunction

task automatic warm_alias_regions();
  warm(ALIAS_BASE, 64);
  warm(READ_BASE, 64);
  warm(WRITE_BASE, 64);
  drain();
endtask

// Predictor target stream: four loops of three stores and twenty loads each,
// every store address late, two loads of every iteration (10%) reading the
// word an older store of the same iteration writes. Which load pairs with
// which store changes every MDP_PHASE iterations of a loop, and one load PC
// per loop aliases only in a fifth of its iterations, standing in for one of
// the two pairs.
localparam longint unsigned MDP_PC = 64'h0_0050_0000;
localparam longint unsigned MDP_STORE_BASE = 64'h4_d100_0000;
localparam longint unsigned MDP_READ_BASE = 64'h4_d100_4000;
localparam int MDP_LOOPS = 4;
localparam int MDP_STORES = 3;
localparam int MDP_LOADS = 20;
localparam int MDP_PHASE = 150;
localparam int MDP_BLOCK = 25;

// Position of the k-th load after store s, and the loads each store can pair with
function automatic int mdp_load_pos(int s, int k);
  return s == 0 ? k : s == 1 ? 6 + k : 13 + k;
endfunction

function automatic longint unsigned mdp_store_va(int loop, int s, int iteration);
  return MDP_STORE_BASE + 8 * longint'((loop * MDP_STORES + s) * 64 + iteration % 64);
endfunction

// One iteration of one loop; returns the number of aliasing loads
function automatic int push_mdp_iteration(int loop, int iteration);
  int phase = iteration / MDP_PHASE;
  int alias_store[MDP_LOADS];
  int stores[MDP_STORES];
  int pos = 0;
  int aliases = 0;
  for (int k = 0; k < MDP_LOADS; k++) alias_store[k] = -1;

  // Two steady pairs of this phase; the second gives way to the occasional PC
  for (int j = 0; j < 2; j++) begin
    int s = (phase + loop + j) % MDP_STORES;
    int k = mdp_load_pos(s, 2 + (phase + j) % 4);
    if (j == 1 && chance(20)) k = MDP_LOADS - 1;
    if (alias_store[k] < 0) alias_store[k] = s;
    else alias_store[mdp_load_pos(s, 2 + (phase + j + 1) % 4)] = s;
  end

  for (int op = 0; op < MDP_STORES + MDP_LOADS; op++) begin
    int p;
    if (op == 0 || op == 7 || op == 15) begin
      int s = op == 0 ? 0 : op == 7 ? 1 : 2;
      p = u_core.push_store(SIZE_D, mdp_store_va(loop, s, iteration), random_data());
      u_core.prog[p].delay_sta = LATE_STA;
      u_core.prog[p].delay_std = 0;
      stores[s] = p;
    end else begin
      longint unsigned va = MDP_READ_BASE + 8 * longint'((iteration * 7 + pos * 3 + loop * 64) % 512);
      if (alias_store[pos] >= 0) begin
        va = mdp_store_va(loop, alias_store[pos], iteration);
        aliases++;
      end
      p = u_core.push_load(SIZE_D, pos % 2, va);
      u_core.prog[p].delay_ld = 0;
      pos++;
    end
    u_core.prog[p].pc = longint'(MDP_PC + 64'h1000 * longint'(loop) + 4 * longint'(op));
  end
  return aliases;
endfunction

// Violation flushes per 1,000 loads after 4,000 loads of warm-up, over a
// window of more than two clearing periods of the predictor's table
// The violation stream with a trained predictor, then random flushes in about
// a quarter of the cycles, under the retirement watchdog. Loads that wait on
// predicted stores see those stores flushed at every point of their wait.
task automatic test_mdp_flush_storm();
  localparam int TRAIN_LOADS = 2000;
  localparam longint unsigned STORM_CYCLES = 20000;
  int iteration[MDP_LOOPS];
  int block = 0;
  int loads0, flushes0, reports0;
  longint unsigned start;
  calm_core();
  for (int l = 0; l < MDP_LOOPS; l++) iteration[l] = 0;
  warm(MDP_STORE_BASE, MDP_LOOPS * MDP_STORES * 8);
  warm(MDP_READ_BASE, 64);
  drain();
  loads0 = u_core.retired_loads;
  reports0 = u_core.violations;
  run_program_start();
  while (u_core.retired_loads < loads0 + TRAIN_LOADS) begin
    if (u_core.prog.size() - u_core.disp_idx < 200) begin
      int l = block % MDP_LOOPS;
      for (int i = 0; i < MDP_BLOCK; i++) void'(push_mdp_iteration(l, iteration[l]++));
      block++;
    end
    cycles(1);
    if (errors != 0) finish(0);
  end
  if (u_core.violations == reports0) tb_error("mdp_flush_storm: no violation trained the predictor");

  flushes0 = u_core.flushes_random;
  u_core.flush_per_mille = 250;
  start = now;
  while (now < start + STORM_CYCLES) begin
    if (u_core.prog.size() - u_core.disp_idx < 200) begin
      int l = block % MDP_LOOPS;
      for (int i = 0; i < MDP_BLOCK; i++) void'(push_mdp_iteration(l, iteration[l]++));
      block++;
    end
    cycles(1);
    if (errors != 0) finish(0);
  end
  u_core.flush_per_mille = 0;
  run_program();
  $display("mdp_flush_storm: %0d random flushes in %0d cycles, %0d loads retired, %0d violation reports",
           u_core.flushes_random - flushes0, STORM_CYCLES, u_core.retired_loads - loads0,
           u_core.violations - reports0);
  if (u_core.flushes_random - flushes0 < int'(STORM_CYCLES / 20))
    tb_error($sformatf("mdp_flush_storm: only %0d random flushes", u_core.flushes_random - flushes0));
endtask

task automatic test_target_mdp();
  localparam int WARM_LOADS = 4000;
  localparam longint unsigned CLEAR_PERIOD = 65536;
  localparam longint unsigned WINDOW = 2 * CLEAR_PERIOD + 4096;
  int iteration[MDP_LOOPS];
  int block = 0;
  int loads0, loads1, flushes0, flushes1, reports0, reports1, aliases, aliases1;
  longint unsigned start;
  real figure;
  string text;
  calm_core();
  for (int l = 0; l < MDP_LOOPS; l++) iteration[l] = 0;
  warm(MDP_STORE_BASE, MDP_LOOPS * MDP_STORES * 8);
  warm(MDP_READ_BASE, 64);
  drain();
  loads0 = u_core.retired_loads;
  flushes0 = u_core.flushes_viol;
  reports0 = u_core.violations;
  aliases = 0;
  run_program_start();

  // The program grows while it runs, one block of one loop at a time
  while (u_core.retired_loads < loads0 + WARM_LOADS) begin
    if (u_core.prog.size() - u_core.disp_idx < 200) begin
      int l = block % MDP_LOOPS;
      for (int i = 0; i < MDP_BLOCK; i++) aliases += push_mdp_iteration(l, iteration[l]++);
      block++;
    end
    cycles(1);
    if (errors != 0) finish(0);
  end
  loads1 = u_core.retired_loads;
  flushes1 = u_core.flushes_viol;
  reports1 = u_core.violations;
  aliases1 = aliases;
  start = now;
  $display("target_mdp: warm-up of %0d loads ended in cycle %0d with %0d violation flushes and %0d reports",
           loads1 - loads0, now, flushes1 - flushes0, reports1 - reports0);
  if (flushes1 == flushes0)
    tb_error("no violation flush during the warm-up, so the stream does not alias");

  while (now < start + WINDOW) begin
    if (u_core.prog.size() - u_core.disp_idx < 200) begin
      int l = block % MDP_LOOPS;
      for (int i = 0; i < MDP_BLOCK; i++) aliases += push_mdp_iteration(l, iteration[l]++);
      block++;
    end
    cycles(1);
    if (errors != 0) finish(0);
  end
  run_program();
  figure = 1000.0 * real'(u_core.flushes_viol - flushes1) / real'(u_core.retired_loads - loads1);
  text = $sformatf(
      "%0.2f flushes=%0d loads=%0d violation_reports=%0d cycles=%0d aliasing_loads_pushed=%0d loops=%0d iterations=%0d required=<2",
      figure,
      u_core.flushes_viol - flushes1,
      u_core.retired_loads - loads1,
      u_core.violations - reports1,
      now - start,
      aliases - aliases1,
      MDP_LOOPS,
      block * MDP_BLOCK
  );
  if (LD_PIPES == 2 && LQ_ENTRIES == 72) begin
    report_target("violations_per_1000_loads", text, figure < 2.0);
  end else begin
    $display("TARGET violations_per_1000_loads %s reported", text);
  end
endtask

// Training rounds of a store and a load of the same word, the store's address
// late, with the violations they caused
task automatic train_pair(longint unsigned store_pc, longint unsigned load_pc, longint unsigned base,
                          int rounds, output int seen);
  int reports_before = u_core.violations;
  for (int i = 0; i < rounds; i++) begin
    longint unsigned x = base + 8 * longint'(i % 64);
    int st = u_core.push_store(SIZE_D, x, random_data());
    int ld = u_core.push_load(SIZE_D, 0, x);
    u_core.prog[st].pc = longint'(store_pc);
    u_core.prog[st].delay_sta = LATE_STA;
    u_core.prog[ld].pc = longint'(load_pc);
    u_core.prog[ld].delay_ld = 0;
  end
  run_program();
  seen = u_core.violations - reports_before;
endtask

// The load must still be waiting while its predicted store has no address
task automatic expect_waiting(int ld, string what);
  wait_issued(ld);
  cycles(40);
  if (u_core.op_done(ld))
    tb_error($sformatf("%s: the load wrote back while its predicted store had no address", what));
endtask

// A load waiting on a predicted store that is then flushed
task automatic test_mdp_flush();
  longint unsigned base = ALIAS_BASE;
  calm_core();
  warm_alias_regions();
  for (int v = 0; v < 6; v++) begin
    longint unsigned store_pc = LOOP_PC + 64'h100 * longint'(v);
    longint unsigned x = base + 64'h200 + 8 * longint'(v);
    int seen, st, ld;
    train_pair(store_pc, store_pc + 8, base, 16, seen);
    if (seen == 0) tb_error($sformatf("variant %0d: training gave no violation", v));
    drain();
    if (v < 4) begin
      st = u_core.push_store(SIZE_D, x, random_data());
    end else begin
      // the store faults, so the trap removes it and the load is dispatched again alone
      st = u_core.push_store(SIZE_D, 64'h100_0000_0000 + x, random_data());
    end
    ld = u_core.push_load(SIZE_D, 0, x);
    void'(u_core.push_load(SIZE_D, 0, READ_BASE + 8 * longint'(v)));
    u_core.prog[st].pc = longint'(store_pc);
    u_core.prog[ld].pc = longint'(store_pc + 8);
    u_core.prog[st].hold_sta = 1;
    run_program_start();
    expect_waiting(ld, $sformatf("variant %0d", v));
    case (v % 4)
      0, 2: u_core.force_flush_prog = st;
      1: u_core.force_flush_prog = ld;
      default: ;
    endcase
    while (u_core.force_flush_prog != NO_OP) cycles(1);
    cycles(10 + 10 * (v % 2));
    u_core.prog[st].hold_sta = 0;
    run_program();
    if (u_core.prog[ld].dispatches < 2 && v != 3)
      tb_error($sformatf("variant %0d: the load was not flushed and dispatched again", v));
  end
endtask

// Two stores of one set in one dispatch group, the load behind them in the
// same group
task automatic test_mdp_pair();
  longint unsigned store1_pc = LOOP_PC + 64'h1000;
  longint unsigned store2_pc = LOOP_PC + 64'h1008;
  longint unsigned load_pc = LOOP_PC + 64'h1010;
  calm_core();
  u_core.dispatch_full = 1;
  u_core.age_gap_percent = 0;
  warm_alias_regions();
  for (int v = 0; v < 8; v++) begin
    int seen1, seen2, s1, s2, ld;
    longint unsigned x = ALIAS_BASE + 64'h400 + 16 * longint'(v);
    train_pair(store1_pc, load_pc, ALIAS_BASE, 8, seen1);
    train_pair(store2_pc, load_pc, ALIAS_BASE + 64'h100, 8, seen2);
    if (v == 0 && (seen1 == 0 || seen2 == 0))
      tb_error($sformatf("training gave %0d and %0d violations", seen1, seen2));
    drain();
    s1 = u_core.push_store(SIZE_D, x + (v % 2 == 0 ? 8 : 0), random_data());
    s2 = u_core.push_store(SIZE_D, x + (v % 2 == 0 ? 0 : 8), random_data());
    ld = u_core.push_load(SIZE_D, 0, x);
    void'(u_core.push_load(SIZE_D, 0, READ_BASE + 8 * longint'(v)));
    u_core.prog[s1].pc = longint'(store1_pc);
    u_core.prog[s2].pc = longint'(store2_pc);
    u_core.prog[ld].pc = longint'(load_pc);
    if (v % 2 == 0) u_core.prog[s2].hold_sta = 1;
    else u_core.prog[s1].hold_sta = 1;
    run_program_start();
    if (v % 2 == 0) expect_waiting(ld, $sformatf("variant %0d, second store held", v));
    else cycles(40);
    u_core.prog[s1].hold_sta = 0;
    u_core.prog[s2].hold_sta = 0;
    run_program();
    if (u_core.prog[s1].first_disp_cycle != u_core.prog[ld].first_disp_cycle ||
        u_core.prog[s2].first_disp_cycle != u_core.prog[ld].first_disp_cycle)
      tb_error($sformatf("variant %0d: the two stores and the load were not one dispatch group", v));
  end
endtask

// The loop runs across cycle 65,536, where the predictor clears its table
task automatic test_mdp_clear();
  localparam longint unsigned CLEAR_CYCLE = 65536;
  int it = 0;
  int buckets[longint unsigned];
  calm_core();
  warm_alias_regions();
  while (now < CLEAR_CYCLE + 8000) begin
    longint unsigned bucket = now / 8192;
    int flushes = u_core.flushes_viol;
    for (int k = 0; k < 40; k++) void'(push_alias_iteration(it++));
    run_program();
    if (!buckets.exists(bucket)) buckets[bucket] = 0;
    buckets[bucket] += u_core.flushes_viol - flushes;
  end
  foreach (buckets[b])
    $display("mdp_clear: cycles %0d to %0d, %0d violation flushes", b * 8192, b * 8192 + 8191,
             buckets[b]);
  $display("mdp_clear: %0d iterations, last retirement in cycle %0d", it, u_core.last_retire);
  if (u_core.last_retire <= CLEAR_CYCLE) tb_error("the run ended before the predictor's clearing");
endtask

//--------------------------------------------------------------------
// Exclusives and atomics
//--------------------------------------------------------------------

localparam longint unsigned ATOMIC_BASE = 64'h4_e000_0000;

// Nothing else takes these lines, so an SC after an LR to its line must
// succeed, and the model is told so
task automatic atomic_core();
  calm_core();
  sp_model_resv_strict(0, 1);
endtask

function automatic longint unsigned sext_word(longint unsigned value);
  return longint'(signed'(value[31:0]));
endfunction

function automatic longint unsigned sized(mem_size_e size, longint unsigned value);
  return size == SIZE_W ? sext_word(value) : value;
endfunction

// AMO result written from the operation table, apart from the C model
function automatic longint unsigned amo_expect(amo_op_e op, mem_size_e size, longint unsigned old,
                                               longint unsigned operand);
  bit word = size == SIZE_W;
  longint unsigned a = word ? {32'd0, old[31:0]} : old;
  longint unsigned b = word ? {32'd0, operand[31:0]} : operand;
  longint sa = word ? longint'(signed'(old[31:0])) : signed'(old);
  longint sb = word ? longint'(signed'(operand[31:0])) : signed'(operand);
  longint unsigned r;
  case (op)
    AMO_SWAP: r = b;
    AMO_ADD: r = a + b;
    AMO_XOR: r = a ^ b;
    AMO_AND: r = a & b;
    AMO_OR: r = a | b;
    AMO_MIN: r = sa < sb ? a : b;
    AMO_MAX: r = sa > sb ? a : b;
    AMO_MINU: r = a < b ? a : b;
    default: r = a > b ? a : b;
  endcase
  return word ? {32'd0, r[31:0]} : r;
endfunction

function automatic void expect_value(string what, longint unsigned seen, longint unsigned expected);
  if (seen != expected)
    tb_error($sformatf("%s: 0x%016h, expected 0x%016h", what, seen, expected));
endfunction

// Every AMO operation on words and doublewords, with old values and
// operands at the signed and unsigned edges. A word AMO goes to either half
// of a doubleword whose other half must not change.
task automatic test_amo_ops();
  longint unsigned edges[12] = '{
      64'h0,
      64'h1,
      64'h7fff_ffff,
      64'h8000_0000,
      64'hffff_ffff,
      64'h1_0000_0000,
      64'h7fff_ffff_ffff_ffff,
      64'h8000_0000_0000_0000,
      64'hffff_ffff_ffff_ffff,
      64'hffff_ffff_8000_0000,
      64'h0000_0001_7fff_fffe,
      64'h5a5a_a5a5_c3c3_3c3c
  };
  int checked = 0;
  atomic_core();
  warm(ATOMIC_BASE, 8);
  for (int s = 0; s < 2; s++) begin
    mem_size_e size = s == 0 ? SIZE_W : SIZE_D;
    for (int op = 0; op <= int'(AMO_MAXU); op++) begin
      amo_op_e amo_op = amo_op_e'(op);
      for (int i = 0; i < 12; i++) begin
        int amos[12];
        int loads[12];
        longint unsigned fills[12];
        longint unsigned vas[12];
        for (int j = 0; j < 12; j++) begin
          longint unsigned word = ATOMIC_BASE + 8 * longint'((i * 12 + j) % 64);
          bit upper = size == SIZE_W && j % 2 == 1;
          longint unsigned pattern = 64'hdead_beef_0bad_f00d ^ longint'(j);
          fills[j] = size == SIZE_D ? edges[i] : upper ? {edges[i][31:0], pattern[31:0]} :
              {pattern[63:32], edges[i][31:0]};
          vas[j] = word + (upper ? 4 : 0);
          void'(u_core.push_store(SIZE_D, word, fills[j]));
          amos[j] = u_core.push_amo(amo_op, size, vas[j], edges[j]);
          loads[j] = u_core.push_load(SIZE_D, 0, word);
        end
        run_program();
        for (int j = 0; j < 12; j++) begin
          bit upper = size == SIZE_W && j % 2 == 1;
          longint unsigned result = amo_expect(amo_op, size, edges[i], edges[j]);
          longint unsigned word = size == SIZE_D ? result : upper ?
              {result[31:0], fills[j][31:0]} : {fills[j][63:32], result[31:0]};
          string what = $sformatf("%s %s old 0x%0h operand 0x%0h", amo_op.name(),
                                  size.name(), edges[i], edges[j]);
          expect_value({what, ", returned"}, u_core.prog[amos[j]].value, sized(size, edges[i]));
          expect_value({what, ", word after"}, u_core.prog[loads[j]].value, word);
          checked++;
        end
        if (errors != 0) finish(0);
      end
    end
  end
  $display("amo_ops: %0d AMOs checked against the model and the operation table", checked);
  if (checked != 2 * 9 * 144) tb_error($sformatf("only %0d of %0d AMOs checked", checked, 2 * 9 * 144));
endtask

// AMO add, then a load of the same bytes issued at once: the load must see
// the sum, never the old value or the operand. The AMO's address is late in
// some rounds, so that the load has read the cache before it resolves.
task automatic test_amo_load();
  longint unsigned base = ATOMIC_BASE + 64'h1000;
  atomic_core();
  warm(base, 4);
  for (int v = 0; v < 48; v++) begin
    longint unsigned word = base + 64 * longint'(v % 4) + 8 * longint'(v % 8);
    mem_size_e size = v % 2 == 1 ? SIZE_D : SIZE_W;
    longint unsigned va = word + (size == SIZE_W && v % 4 >= 2 ? 4 : 0);
    longint unsigned operand = random_data() | 64'h0000_0100_0000_0100;
    longint unsigned old, sum;
    int amo, load, whole;
    if (v % 3 == 0) void'(u_core.push_store(SIZE_D, word, random_data()));
    amo = u_core.push_amo(AMO_ADD, size, va, operand);
    u_core.prog[amo].delay_sta = v % 6 == 5 ? 12 : v % 4;
    u_core.prog[amo].delay_std = v % 5;
    load = u_core.push_load(size, 1, va);
    u_core.prog[load].delay_ld = 0;
    whole = u_core.push_load(SIZE_D, 0, word);
    u_core.prog[whole].delay_ld = v % 3;
    run_program();
    old = u_core.prog[amo].value;
    sum = amo_expect(AMO_ADD, size, old, operand);
    expect_value($sformatf("round %0d: load after AMO add", v), u_core.prog[load].value,
                 sized(size, sum));
    if (u_core.prog[load].value == sized(size, operand))
      tb_error($sformatf("round %0d: the load returned the AMO's operand", v));
  end
  $display("amo_load: 48 AMO adds each followed by a load of the same bytes, %0d violation flushes",
           u_core.flushes_viol);
endtask

// An SC with no reservation, then a load of the same bytes issued at once:
// the SC returns 1 and the load sees the old value, never the SC's data
task automatic test_sc_fail_load();
  longint unsigned base = ATOMIC_BASE + 64'h2000;
  atomic_core();
  warm(base, 4);
  for (int v = 0; v < 32; v++) begin
    longint unsigned word = base + 64 * longint'(v % 4) + 8 * longint'(v % 8);
    mem_size_e size = v % 2 == 1 ? SIZE_D : SIZE_W;
    longint unsigned va = word + (size == SIZE_W && v % 4 >= 2 ? 4 : 0);
    longint unsigned old = sp_model_mem_word(word);
    longint unsigned data = ~old;
    longint unsigned expected = size == SIZE_D ? old : va == word ? sext_word(old) :
        sext_word(old >> 32);
    int sc, load;
    sc = u_core.push_sc(size, va, data);
    u_core.prog[sc].delay_sta = v % 4;
    u_core.prog[sc].delay_std = v % 3;
    load = u_core.push_load(size, 1, va);
    u_core.prog[load].delay_ld = 0;
    run_program();
    expect_value($sformatf("round %0d: SC without a reservation", v), u_core.prog[sc].value, 1);
    expect_value($sformatf("round %0d: load after the failed SC", v), u_core.prog[load].value,
                 expected);
  end
endtask

function automatic void expect_sc(string what, int sc, longint unsigned expected);
  expect_value($sformatf("%s, %s", what, u_core.op_text(sc)), u_core.prog[sc].value, expected);
endfunction

// SC with no LR before it, after an SC, and after an LR to another line
task automatic test_sc_no_lr();
  longint unsigned x = ATOMIC_BASE + 64'h3000;
  longint unsigned y = ATOMIC_BASE + 64'h3100;
  int cold, first, pair, again, other, cleared;
  atomic_core();
  cold = u_core.push_sc(SIZE_D, x, 64'h11);
  run_program();
  warm(x, 1);
  warm(y, 1);
  first = u_core.push_sc(SIZE_W, x + 4, 64'h12);
  void'(u_core.push_lr(SIZE_D, x));
  pair = u_core.push_sc(SIZE_D, x, 64'h13);
  again = u_core.push_sc(SIZE_D, x, 64'h14);
  void'(u_core.push_lr(SIZE_D, y));
  other = u_core.push_sc(SIZE_D, x, 64'h15);
  cleared = u_core.push_sc(SIZE_D, y, 64'h16);
  run_program();
  expect_sc("SC to a cold line before any LR", cold, 1);
  expect_sc("SC before any LR", first, 1);
  expect_sc("SC after its LR", pair, 0);
  expect_sc("second SC after the pair", again, 1);
  expect_sc("SC to a line other than the LR's", other, 1);
  expect_sc("SC after a failed SC cleared the reservation", cleared, 1);
endtask

// A second LR replaces the reservation
task automatic test_lr_replace();
  longint unsigned x = ATOMIC_BASE + 64'h3200;
  longint unsigned y = ATOMIC_BASE + 64'h3300;
  int old_line, new_line, same_line, same_word;
  atomic_core();
  warm(x, 1);
  warm(y, 1);
  void'(u_core.push_lr(SIZE_D, x));
  void'(u_core.push_lr(SIZE_D, y));
  old_line = u_core.push_sc(SIZE_D, x, 64'h21);
  void'(u_core.push_lr(SIZE_D, x));
  void'(u_core.push_lr(SIZE_W, y + 4));
  new_line = u_core.push_sc(SIZE_W, y + 4, 64'h22);
  void'(u_core.push_lr(SIZE_D, y));
  void'(u_core.push_lr(SIZE_D, x + 16));
  same_line = u_core.push_sc(SIZE_D, x, 64'h23);
  void'(u_core.push_lr(SIZE_D, x));
  void'(u_core.push_lr(SIZE_W, x + 40));
  same_word = u_core.push_sc(SIZE_W, x + 40, 64'h24);
  run_program();
  expect_sc("LR x, LR y, SC x", old_line, 1);
  expect_sc("LR x, LR y, SC y", new_line, 0);
  expect_sc("LR y, LR x+16, SC x", same_line, 0);
  expect_sc("LR x, LR x+40, SC x+40", same_word, 0);
endtask

// The reservation is on the line and survives this core's AMOs, stores and
// loads between LR and SC
task automatic test_resv_keep();
  longint unsigned x = ATOMIC_BASE + 64'h3400;
  int after_amo, after_store, other_word, after_load;
  atomic_core();
  warm(x, 1);
  void'(u_core.push_lr(SIZE_D, x));
  void'(u_core.push_amo(AMO_ADD, SIZE_D, x + 8, 64'h31));
  after_amo = u_core.push_sc(SIZE_D, x, 64'h32);
  void'(u_core.push_lr(SIZE_D, x));
  void'(u_core.push_store(SIZE_D, x + 24, 64'h33));
  after_store = u_core.push_sc(SIZE_D, x, 64'h34);
  void'(u_core.push_lr(SIZE_W, x));
  other_word = u_core.push_sc(SIZE_D, x + 32, 64'h35);
  void'(u_core.push_lr(SIZE_D, x));
  void'(u_core.push_load(SIZE_D, 0, x + 48));
  after_load = u_core.push_sc(SIZE_D, x, 64'h36);
  run_program();
  expect_sc("LR, AMO to the line, SC", after_amo, 0);
  expect_sc("LR, store to the line, SC", after_store, 0);
  expect_sc("LR, SC to another word of the line", other_word, 0);
  expect_sc("LR, load of the line, SC", after_load, 0);
endtask

// LR and SC pairs on lines that are absent, shared and modified, with fixed
// and dependent data, and increment loops that must each take one attempt
task automatic test_lrsc_pair();
  longint unsigned base = ATOMIC_BASE + 64'h4000;
  longint unsigned counter = ATOMIC_BASE + 64'h4800;
  int upgrades;
  int loops[$];
  longint unsigned start;
  atomic_core();
  for (int v = 0; v < 12; v++) begin
    longint unsigned line = base + 64 * longint'(v);
    mem_size_e size = v % 2 == 1 ? SIZE_D : SIZE_W;
    longint unsigned va = line + 8 * longint'(v % 8) + (size == SIZE_W && v % 4 == 2 ? 4 : 0);
    longint unsigned data = random_data();
    int lr, sc, load;
    case (v % 3)
      0: ;
      1: begin
        u_l2.share_percent = 100;
        void'(u_core.push_load(SIZE_D, 0, line + 56));
        run_program();
        drain();
        u_l2.share_percent = 0;
      end
      default: warm(line, 1);
    endcase
    upgrades = u_l2.count_upgrade;
    lr = u_core.push_lr(size, va);
    sc = v >= 6 ? u_core.push_sc_after(lr, size, va, 64'h101) : u_core.push_sc(size, va, data);
    load = u_core.push_load(size, 1, va);
    u_core.prog[load].delay_ld = 0;
    run_program();
    expect_sc($sformatf("pair %0d", v), sc, 0);
    expect_value($sformatf("pair %0d: load after the SC", v), u_core.prog[load].value,
                 sized(size, v >= 6 ? u_core.prog[lr].value + 64'h101 : data));
    if (v % 3 == 1 && u_l2.count_upgrade == upgrades)
      tb_error($sformatf("pair %0d: the LR to a shared line asked for no upgrade", v));
  end
  warm(counter, 1);
  start = sp_model_mem_word(counter);
  for (int i = 0; i < 20; i++) begin
    loops.push_back(u_core.push_inc_loop(SIZE_D, counter, 64'h3, ORD_NONE, ORD_NONE));
    if (i % 4 == 3) void'(u_core.push_load(SIZE_D, 0, counter));
  end
  void'(u_core.push_load(SIZE_D, 0, counter));
  run_program();
  drain();
  expect_value("counter after 20 loops of +3", sp_model_mem_word(counter), start + 60);
  foreach (loops[i]) begin
    if (u_core.prog[loops[i]].attempts != 1)
      tb_error($sformatf("loop %0d took %0d attempts with nothing to disturb it", i,
                         u_core.prog[loops[i]].attempts));
  end
endtask

// Flush against the commit point. A calibration run measures the cycle of
// the commit point (the cycle before o_amo_busy rises) from the cycle in
// which the op was at the retire pointer with its operands. Then the flush is
// requested at every offset up to three cycles past it. A flush the core
// makes must cancel the op; one it refuses because o_amo_busy is high must
// leave the op standing.
localparam longint unsigned SWEEP_DELTA = 64'h1111;
localparam longint unsigned SWEEP_OPERAND = 64'h0101_0000_0000_0202;

typedef struct {
  bit flushed;
  bit refused;
  bit missed;
  longint unsigned ready;
  longint unsigned busy;
  longint unsigned result;
  longint unsigned word;
  longint unsigned old;
} sweep_t;

task automatic sweep_trial(bit amo, longint unsigned x, int offset, output sweep_t out);
  int op, lr, load;
  int flushes = u_core.flushes_random;
  longint unsigned busy_before = u_core.busy_rise_cycle;
  out.old = sp_model_mem_word(x);
  if (amo) begin
    op = u_core.push_amo(AMO_ADD, SIZE_D, x, SWEEP_OPERAND);
  end else begin
    lr = u_core.push_lr(SIZE_D, x);
    op = u_core.push_sc_after(lr, SIZE_D, x, SWEEP_DELTA);
  end
  load = u_core.push_load(SIZE_D, 0, x);
  u_core.force_flush_refused = 0;
  u_core.force_flush_missed = 0;
  if (offset >= 0) begin
    u_core.force_flush_prog  = op;
    u_core.force_flush_delay = offset;
  end
  run_program();
  drain();
  u_core.force_flush_prog = NO_OP;
  u_core.force_flush_delay = NO_OP;
  out.flushed = u_core.flushes_random != flushes;
  out.refused = u_core.force_flush_refused;
  out.missed = u_core.force_flush_missed;
  out.ready = out.flushed || out.refused ? u_core.force_flush_cycle - longint'(offset) :
      u_core.prog[op].ready_cycle;
  out.busy = u_core.busy_rise_cycle != busy_before ? u_core.busy_rise_cycle : 0;
  out.result = u_core.prog[op].value;
  out.word = u_core.prog[load].value;
endtask

task automatic flush_sweep(bit amo);
  longint unsigned x = ATOMIC_BASE + (amo ? 64'h5000 : 64'h5400);
  string name = amo ? "AMO add" : "SC";
  sweep_t trial;
  int commit;
  bit flushed_at[int];
  bit refused_at[int];
  atomic_core();
  warm(x, 1);
  drain();
  sweep_trial(amo, x, -1, trial);
  if (trial.busy == 0) begin
    tb_error($sformatf("calibration: o_amo_busy never rose for the %s", name));
    finish(0);
  end
  commit = int'(trial.busy - 1 - trial.ready);
  $display("flush sweep, %s: at the retire pointer with its operands in cycle %0d, o_amo_busy from cycle %0d, so the commit point is %0d cycles later",
           name, trial.ready, trial.busy, commit);
  if (commit < 1 || commit > 60) begin
    tb_error($sformatf("calibration: commit point %0d cycles after the op was ready", commit));
    finish(0);
  end
  for (int offset = 0; offset <= commit + 3; offset++) begin
    longint unsigned want_result, want_word;
    string outcome;
    sweep_trial(amo, x, offset, trial);
    outcome = trial.flushed ? "flushed" : trial.refused ? "refused" : "op retired first";
    if (trial.flushed) flushed_at[offset] = 1;
    if (trial.refused) refused_at[offset] = 1;
    if (trial.flushed || trial.refused) u_core.u_cover.sample_commit_sweep(amo, offset - commit);
    if (amo) begin
      want_result = trial.old;
      want_word = trial.old + SWEEP_OPERAND;
    end else begin
      want_result = trial.flushed ? 1 : 0;
      want_word = trial.flushed ? trial.old : trial.old + SWEEP_DELTA;
    end
    $display("flush sweep, %s: offset %0d (commit point %0d): %s, result %0d, word 0x%0h",
             name, offset, commit, outcome, trial.result, trial.word);
    expect_value($sformatf("%s, flush at offset %0d (%s): result", name, offset, outcome),
                 trial.result, want_result);
    expect_value($sformatf("%s, flush at offset %0d (%s): word after", name, offset, outcome),
                 trial.word, want_word);
    if (trial.flushed && offset > commit)
      tb_error($sformatf("%s: the core could flush at offset %0d, after the commit point at %0d, because o_amo_busy was low",
                         name, offset, commit));
    if (trial.refused && trial.busy != 0 && int'(trial.busy - 1 - trial.ready) != commit)
      $display("flush sweep, %s: offset %0d found the commit point at %0d, not %0d", name, offset,
               int'(trial.busy - 1 - trial.ready), commit);
    if (errors != 0) finish(0);
  end
  if (!flushed_at.exists(commit - 1))
    tb_error($sformatf("%s: no flush one cycle before the commit point", name));
  if (!flushed_at.exists(commit))
    tb_error($sformatf("%s: no flush in the cycle of the commit point", name));
  if (!refused_at.exists(commit + 1))
    tb_error($sformatf("%s: no refused flush one cycle after the commit point", name));
  $display("flush sweep, %s: %0d flushes made, %0d refused, %0d ops cancelled", name,
           flushed_at.num(), refused_at.num(), u_core.atomic_cancels);
endtask

task automatic test_sc_flush_sweep();
  flush_sweep(0);
endtask

task automatic test_amo_flush_sweep();
  flush_sweep(1);
endtask

// Flush of an LR at every cycle from the retire pointer to one past its
// writeback. An LR that has performed can still be flushed, and must then
// not be written back from the cycle after the flush, which the core model
// checks on every writeback. The flushed LR runs again and must read the
// word. A calibration run gives the writeback's cycle, and every offset
// before it must flush the LR.
task automatic lr_sweep_trial(longint unsigned x, int offset, output bit flushed,
                              output longint unsigned result, output longint unsigned word,
                              output longint unsigned wb_offset);
  int lr, load;
  int flushes = u_core.flushes_random;
  lr   = u_core.push_lr(SIZE_D, x);
  load = u_core.push_load(SIZE_D, 0, x);
  u_core.force_flush_refused = 0;
  u_core.force_flush_missed = 0;
  if (offset >= 0) begin
    u_core.force_flush_prog  = lr;
    u_core.force_flush_delay = offset;
  end
  run_program();
  drain();
  u_core.force_flush_prog = NO_OP;
  u_core.force_flush_delay = NO_OP;
  flushed = u_core.flushes_random != flushes;
  result = u_core.prog[lr].value;
  word = u_core.prog[load].value;
  wb_offset = u_core.prog[lr].done_cycle - u_core.prog[lr].ready_cycle;
endtask

task automatic test_lr_flush_sweep();
  longint unsigned x = ATOMIC_BASE + 64'h5800;
  longint unsigned want, result, word, wb_offset;
  bit flushed;
  int writeback;
  int made = 0;
  atomic_core();
  warm(x, 1);
  drain();
  want = sp_model_mem_word(x);
  lr_sweep_trial(x, -1, flushed, result, word, wb_offset);
  writeback = int'(wb_offset);
  $display("LR flush sweep: writeback %0d cycles after the LR was at the retire pointer",
           writeback);
  if (writeback < 2 || writeback > 60) begin
    tb_error($sformatf("calibration: LR writeback %0d cycles after it was ready", writeback));
    finish(0);
  end
  for (int offset = 0; offset <= writeback + 1; offset++) begin
    string outcome;
    lr_sweep_trial(x, offset, flushed, result, word, wb_offset);
    outcome = flushed ? "flushed" : "LR retired first";
    $display("LR flush sweep: offset %0d (writeback at %0d): %s, result 0x%0h", offset,
             writeback, outcome, result);
    expect_value($sformatf("LR, flush at offset %0d: result", offset), result, want);
    expect_value($sformatf("LR, flush at offset %0d: load after", offset), word, want);
    if (flushed) made++;
    else if (offset < writeback)
      tb_error($sformatf("LR: no flush at offset %0d, before the writeback at %0d", offset,
                         writeback));
    if (errors != 0) finish(0);
  end
  $display("LR flush sweep: %0d flushes made", made);
endtask

// LR, SC and AMO with page faults and misaligned addresses. A faulting op
// makes no access and leaves the reservation as it is.
task automatic test_atomic_fault();
  longint unsigned ok = 64'h31_0000_0000;
  longint unsigned absent = ok + KIB4;
  longint unsigned read_only = ok + 2 * KIB4;
  int faults = 0;
  int kept[$];
  atomic_core();
  map_page(ok, 64'h5_3000_0000, PAGE_4K, PTE_RW);
  map_page(absent, 64'h5_3000_1000, PAGE_4K, 0);
  map_page(read_only, 64'h5_3000_2000, PAGE_4K, PTE_V | PTE_R | PTE_A);
  set_xlate(1, TEST_ASID, PRIV_S, 0, 0);
  warm(ok, 4);
  for (int round = 0; round < 2; round++) begin
    u_core.delay_max = round * 5;
    void'(u_core.push_lr(SIZE_D, absent + 64));
    void'(u_core.push_sc(SIZE_W, absent + 68, random_data()));
    void'(u_core.push_amo(AMO_ADD, SIZE_D, absent + 72, random_data()));
    void'(u_core.push_lr(SIZE_D, read_only + 8));
    void'(u_core.push_sc(SIZE_D, read_only + 8, random_data()));
    void'(u_core.push_amo(AMO_SWAP, SIZE_W, read_only + 16, random_data()));
    void'(u_core.push_load(SIZE_D, 0, read_only + 8));
    void'(u_core.push_load(SIZE_D, 0, read_only + 16));
    void'(u_core.push_lr(SIZE_W, ok + 2));
    void'(u_core.push_lr(SIZE_D, ok + 12));
    void'(u_core.push_sc(SIZE_W, ok + 17, random_data()));
    void'(u_core.push_sc(SIZE_D, ok + 20, random_data()));
    void'(u_core.push_amo(AMO_ADD, SIZE_W, ok + 38, random_data()));
    void'(u_core.push_amo(AMO_MAXU, SIZE_D, ok + 44, random_data()));
    for (int w = 0; w < 6; w++) void'(u_core.push_load(SIZE_D, 0, ok + 8 * longint'(w)));
    faults += 11;
    run_program();

    // The reservation stays through a faulting SC or AMO. The SC that must
    // succeed runs after the trap, because the trap's flush also removes the
    // younger ops.
    void'(u_core.push_lr(SIZE_D, ok + 64));
    void'(u_core.push_sc(SIZE_W, ok + 66, random_data()));
    run_program();
    void'(u_core.push_amo(AMO_OR, SIZE_D, ok + 84, random_data()));
    run_program();
    kept.push_back(u_core.push_sc(SIZE_D, ok + 64, random_data()));
    void'(u_core.push_lr(SIZE_D, ok + 128));
    void'(u_core.push_sc(SIZE_D, read_only + 128, random_data()));
    run_program();
    void'(u_core.push_sc(SIZE_D, absent + 128, random_data()));
    run_program();
    kept.push_back(u_core.push_sc(SIZE_D, ok + 128, random_data()));
    faults += 4;
    run_program();
  end
  set_xlate(0, 0, PRIV_M, 0, 0);
  void'(u_core.push_lr(SIZE_W, ATOMIC_BASE + 64'h6002));
  void'(u_core.push_sc(SIZE_D, ATOMIC_BASE + 64'h6004, random_data()));
  void'(u_core.push_amo(AMO_MIN, SIZE_W, ATOMIC_BASE + 64'h6001, random_data()));
  void'(u_core.push_load(SIZE_D, 0, ATOMIC_BASE + 64'h6000));
  faults += 3;
  run_program();
  $display("atomic_fault: %0d faults taken, %0d expected", u_core.traps, faults);
  if (u_core.traps != faults)
    tb_error($sformatf("%0d faults taken, %0d expected", u_core.traps, faults));
  foreach (kept[i]) expect_sc("SC after a faulting op between it and its LR", kept[i], 0);
endtask

// Random programs with LR, SC, AMO and increment loops among loads and
// stores, a fifth of them with an ordering class, and random flushes. Evictions can clear a reservation here, so an
// SC may fail, but it may succeed only after an LR to its line.
task automatic test_random_atomic();
  int pending_lr = NO_OP;
  busy_core();
  space_flat();
  sp_model_resv_strict(0, 0);
  for (int i = 0; i < 4000; i++) begin
    if (chance(12)) begin
      mem_size_e size = chance(50) ? SIZE_W : SIZE_D;
      longint unsigned va = pick_address(size, 0) & ~longint'((1 << size) - 1);
      int pick = rand_below(10);
      ord_class_e ord = chance(20) ? ord_class_e'(rand_range(1, 5)) : ORD_NONE;
      int p = NO_OP;
      if (chance_per_mille(10)) va += 2;
      case (pick)
        0, 1, 2: p = u_core.push_amo(amo_op_e'(rand_below(9)), size, va, random_data());
        3, 4: begin
          pending_lr = u_core.push_lr(size, va);
          p = pending_lr;
        end
        5: p = u_core.push_sc(size, va, random_data());
        6, 7: begin
          if (pending_lr != NO_OP)
            p = u_core.push_sc_after(pending_lr, u_core.prog[pending_lr].size,
                                     u_core.prog[pending_lr].va, random_data());
          pending_lr = NO_OP;
        end
        default: void'(u_core.push_inc_loop(size, va, 64'h1, ord, ORD_NONE));
      endcase
      if (p != NO_OP) u_core.prog[p].ord = ord;
    end else begin
      gen_random(1, 40, 20);
    end
  end
  run_program();
  $display("random_atomic: %0d LR, SC and AMO retired, %0d SC succeeded, %0d failed, %0d loop retries",
           u_core.retired_atomics, u_core.sc_successes, u_core.sc_failures, u_core.loop_retries);
  if (u_core.retired_atomics < 200)
    tb_error($sformatf("only %0d LR, SC and AMO retired", u_core.retired_atomics));
  if (u_core.sc_successes == 0) tb_error("no SC succeeded");
endtask

// The checker hook with LR, SC and AMO on one node: doublewords in a shared
// range take loads, stores, swaps and LR/SC pairs with unique values, and
// the run must be allowed
task automatic test_ax_atomic();
  localparam longint unsigned SHARED = 64'h4_ea00_0000;
  localparam int WORDS = 32;
`ifdef SP_AXIOM
  int verdict;
  busy_core();
  sp_model_resv_strict(0, 0);
  sp_ax_init(1);
  sp_ax_shared(SHARED, SHARED + 8 * WORDS);
  for (int w = 0; w < WORDS; w++) begin
    longint unsigned pa = SHARED + 8 * longint'(w);
    sp_ax_init_word(pa, sp_model_init_word(pa));
  end
  u_core.ax_log = 1;
  u_core.shared_lo = SHARED;
  u_core.shared_hi = SHARED + 8 * WORDS;
  for (int i = 0; i < 1500; i++) begin
    longint unsigned pa = SHARED + 8 * longint'(rand_below(WORDS));
    ord_class_e ord = chance(20) ? ord_class_e'(rand_range(1, 5)) : ORD_NONE;
    int p;
    case (rand_below(10))
      0, 1: p = u_core.push_amo(AMO_SWAP, SIZE_D, pa, random_data());
      2, 3: begin
        p = u_core.push_lr(SIZE_D, pa);
        u_core.prog[p].ord = ord;
        p = u_core.push_sc(SIZE_D, pa, random_data());
      end
      4, 5: p = u_core.push_store(SIZE_D, pa, random_data());
      default: p = u_core.push_load(SIZE_D, 0, pa);
    endcase
    if (u_core.prog[p].atomic) u_core.prog[p].ord = ord;
  end
  run_program();
  u_core.ax_log = 0;
  u_core.shared_lo = 0;
  u_core.shared_hi = 0;
  for (int w = 0; w < WORDS; w++) begin
    longint unsigned pa = SHARED + 8 * longint'(w);
    sp_ax_coherence(0, pa, sp_model_mem_word(pa));
  end
  verdict = sp_ax_check({test_name, ".axiom"});
  $display("ax_atomic: %0d LR, SC and AMO retired, %0d SC succeeded, checker verdict %0d",
           u_core.retired_atomics, u_core.sc_successes, verdict);
  if (u_core.retired_atomics == 0) tb_error("no LR, SC or AMO retired");
  if (verdict != 0)
    tb_error($sformatf("the checker gave %0d for one core's run (0 is allowed), see %s.axiom",
                       verdict, test_name));
`else
  tb_error("the axiomatic checker is not built in, so the hook cannot be tested");
`endif
endtask

//--------------------------------------------------------------------
// Program replays
//--------------------------------------------------------------------

`include "tb_tests_sta.svh"
`include "tb_replay.svh"
`include "tb_tests_coh.svh"
`include "tb_tests_cex.svh"
`include "tb_tests_hang.svh"
// The acknowledge tests read the miss unit and the atomics unit inside the
// LSU, which a netlist lacks
`ifndef TB_NETLIST
`include "tb_tests_ack.svh"
`endif
`include "tb_tests_full.svh"
`include "tb_tests_order.svh"
`include "tb_tests_spec.svh"
`include "tb_tests_pf.svh"
`include "tb_tests_thrash.svh"
`include "tb_tests_reserve.svh"
`include "tb_tests_turn.svh"
`include "tb_tests_keep.svh"

task automatic run_program_start();
  u_core.run = 1;
  cycles(1);
endtask

// Each test runs in a process of its own, so that the simulator gives it a
// C++ function of its own. Called directly, every test is inlined into one
// coroutine, and the whole test program becomes a single long compile.
task automatic run_test(string name);
  case (name)
    "random": fork test_random(0); join
    "random_xlate": fork test_random(1); join
    "random_hot": fork test_random(2); join
    "corner_split3": fork test_corner_split3(); join
    "corner_late_sta": fork test_corner_late_sta(); join
    "corner_split_tlb": fork test_corner_split_tlb(); join
    "dr2_drain_wrap": fork test_dr2_drain_wrap(); join
    "dr6_std_race": fork test_dr6_std_race(); join
    "dr6_fill_race": fork test_dr6_fill_race(); join
    "dr6_walk_race": fork test_dr6_walk_race(); join
    "reset_mid": fork test_reset_mid(); join
    "backpressure": fork test_backpressure(); join
    "split_fault": fork test_split_fault(); join
    "cold_miss": fork test_cold_miss(); join
    "merge_miss": fork test_merge_miss(); join
    "evict_wb": fork test_evict_wb(); join
    "upgrade": fork test_upgrade(); join
    "fb_exhaust": fork test_fb_exhaust(); join
    "wc_coalesce": fork test_wc_coalesce(); join
    "bank_drain": fork test_bank_drain(); join
    "tlbi_walk": fork test_tlbi_walk(); join
    "late_sta_head": fork test_late_sta_head(); join
    "miss_sleep": fork test_miss_sleep(); join
    "target_lat4": fork test_target_lat4(); join
    "target_lat5": fork test_target_lat5(); join
    "target_throughput": fork test_target_throughput(); join
    "target_mdp": fork test_target_mdp(); join
    "random_ord": fork test_random_ord(); join
    "fence_latency": fork test_fence_latency(); join
    "fence_table": fork test_fence_table(); join
    "fence_drain": fork test_fence_drain(); join
    "fence_flush": fork test_fence_flush(); join
    "rcsc": fork test_rcsc(); join
    "mdp_flush": fork test_mdp_flush(); join
    "mdp_pair": fork test_mdp_pair(); join
    "mdp_clear": fork test_mdp_clear(); join
    "mdp_flush_storm": fork test_mdp_flush_storm(); join
    "ax_single": fork test_ax_single(); join
    "amo_ops": fork test_amo_ops(); join
    "amo_load": fork test_amo_load(); join
    "sc_fail_load": fork test_sc_fail_load(); join
    "sc_no_lr": fork test_sc_no_lr(); join
    "lr_replace": fork test_lr_replace(); join
    "resv_keep": fork test_resv_keep(); join
    "lrsc_pair": fork test_lrsc_pair(); join
    "sc_flush_sweep": fork test_sc_flush_sweep(); join
    "amo_flush_sweep": fork test_amo_flush_sweep(); join
    "lr_flush_sweep": fork test_lr_flush_sweep(); join
    "atomic_fault": fork test_atomic_fault(); join
    "random_atomic": fork test_random_atomic(); join
    "ax_atomic": fork test_ax_atomic(); join
    "sta_park_pass": fork test_sta_park_pass(); join
    "sta_park_full": fork test_sta_park_full(); join
    "sta_park_flush": fork test_sta_park_flush(); join
    "sta_park_tlbi": fork test_sta_park_tlbi(); join
    "sta_park_split": fork test_sta_park_split(); join
    "sta_park_starve": fork test_sta_park_starve(); join
    "fence_after_atomic": fork test_fence_after_atomic(); join
    "replay": fork test_replay(); join
    "coh_hold_amo": fork test_coh_hold_amo(); join
    "coh_hold_store": fork test_coh_hold_store(); join
    "coh_hold_lrsc": fork test_coh_hold_lrsc(); join
    "hold_counter_own_install": fork test_hold_counter_own_install(); join
    "held_line_victim": fork test_held_line_victim(); join
    "held_line_lru_victim": fork test_held_line_lru_victim(); join
    "drain_refused_fill": fork test_drain_refused_fill(); join
`ifndef TB_NETLIST
    "coh_upgrade_flush": fork test_coh_upgrade_flush(); join
    "compack_wait": fork test_compack_wait(); join
    "atomic_refused": fork test_atomic_refused(); join
`endif
    "fb_full_issue": fork test_fb_full_issue(); join
    "wb_full_fill": fork test_wb_full_fill(); join
    "split_tlb_forward": fork test_split_tlb_forward(); join
    "spec_credits": fork test_spec_credits(); join
    "spec_reset": fork test_spec_reset(); join
    "pf_stream_p8": fork test_pf_stream("pf_stream_p8", 8); join
    "pf_stream_p24": fork test_pf_stream("pf_stream_p24", 24); join
    "pf_stream_p64": fork test_pf_stream("pf_stream_p64", 64); join
    "pf_stream_p192": fork test_pf_stream("pf_stream_p192", 192); join
    "pf_stream_m64": fork test_pf_stream("pf_stream_m64", -64); join
    "pf_stream_4k": fork test_pf_stream_4k(); join
    "pf_off": fork test_pf_off(); join
    "pf_sweep2": fork test_pf_sweep2(); join
    "pf_random": fork test_pf_random(); join
    "pf_streams8": fork test_pf_streams8(); join
    "pf_streams_many": fork test_pf_streams_many(); join
    "pf_perm_fault": fork test_pf_perm_fault(); join
    "pf_xlate_off": fork test_pf_xlate_off(); join
    "pf_toggle": fork test_pf_toggle(); join
    "pf_asid": fork test_pf_asid(); join
    "pf_budget": fork test_pf_budget(); join
    "pf_split": fork test_pf_split(); join
    "pf_reset": fork test_pf_reset(); join
    "pf_mix": fork test_pf_mix(); join
    "pf_events": fork test_pf_events(); join
    "pf_toggle_walk": fork test_pf_toggle_walk(); join
    "pf_stop_resume": fork test_pf_stop_resume(); join
    "pf_streams_rotate": fork test_pf_streams_rotate(); join
    "spec_first": fork test_spec_first(); join
    "spec_fwd_deadline": fork test_spec_fwd_deadline(); join
    "spec_mark_sweep": fork test_spec_mark_sweep(); join
    "spec_bad_class": fork test_spec_bad_class(); join
    "meet_retire_cmpl": fork test_meet_retire_cmpl(); join
    "meet_flush_retire": fork test_meet_flush_retire(); join
    "meet_std_lookup": fork test_meet_std_lookup(); join
    "meet_sta_lookup": fork test_meet_sta_lookup(); join
    "meet_sta_std": fork test_meet_sta_std(); join
    "meet_issue_flush": fork test_meet_issue_flush(); join
    "thrash_load": fork test_thrash_load(); join
    "thrash_store": fork test_thrash_store(); join
    "thrash_split": fork test_thrash_split(); join
    "reserve_fill": fork test_reserve_fill(); join
    "reserve_fill_odd": fork test_reserve_fill(1); join
    "reserve_walk": fork test_reserve_walk(); join
    "turn_atomic": fork test_turn_atomic(); join
    "turn_drain": fork test_turn_drain(); join
    "keep_fill": fork test_keep_fill(); join
    default: begin
      tb_error({"unknown test ", name});
      finish(0);
    end
  endcase
endtask
