// Full miss tables, and split loads that forward after a walk

// Loads hold every fill buffer that they may take with an open GetS, because
// the L2 model holds all responses, and then three loads issue: a hit, a miss
// to a new line and a load of a line whose fill is open. Loads leave the last
// buffer free. In the first two rounds it stays free, and in the last two a
// committed store's drain takes it, so that every buffer is busy. The hit
// writes back four cycles after its issue, like any aligned hit, while every
// fill is still held. The new miss sends its GetS only once a fill buffer
// has freed (the L2 model checks the ids), and the third load merges into
// the open fill without a request of its own. The model checks every value.
task automatic test_fb_full_issue();
  longint unsigned warm_line = 64'h8_1000_0000 + 64'h40 * 100;
  int load_buffers = int'(FILL_BUFFERS) - 1;
  calm_core();
  u_l2.keep_events = 1;
  u_l2.beat_gap_percent = 0;
  for (int round = 0; round < 4; round++) begin
    longint unsigned base = 64'h8_2000_0000 + 64'h10000 * longint'(round);
    longint unsigned fresh = base + 64'h8000;
    longint unsigned drained = base + 64'hc000;
    longint unsigned start, released;
    bit with_drain = round >= 2;
    int busy = with_drain ? int'(FILL_BUFFERS) : load_buffers;
    int misses[$];
    int hit, miss, merge, mark, waited, store;
    void'(u_core.push_store(SIZE_D, warm_line + 8 * longint'(round), random_data()));
    void'(u_core.push_load(SIZE_D, 0, warm_line));
    run_program();
    drain();

    // The store is older than the loads, so that it can retire while they
    // wait, and is held at retirement until the loads have their buffers
    mark = u_l2.events.size();
    u_l2.hold_all = 1;
    if (with_drain) begin
      store = u_core.push_store(SIZE_D, drained, random_data());
      u_core.prog[store].hold_retire = 1;
    end
    for (int i = 0; i < load_buffers; i++) misses.push_back(u_core.push_load(SIZE_D, 0, base + 64 * longint'(i)));
    run_program_start();
    waited = 0;
    while (u_l2.fills_in_flight(0) < load_buffers) begin
      cycles(1);
      if (errors != 0) finish(0);
      if (++waited > 2000) begin
        tb_error($sformatf("round %0d: only %0d of %0d fill buffers took a load's request", round,
                           u_l2.fills_in_flight(0), load_buffers));
        finish(0);
      end
    end
    if (with_drain) begin
      u_core.prog[store].hold_retire = 0;
      waited = 0;
      while (u_l2.find_event(0, "GetM", drained >> 6, mark) < 0) begin
        cycles(1);
        if (errors != 0) finish(0);
        if (++waited > 2000) begin
          tb_error($sformatf("round %0d: the drain took no fill buffer with one left free by the loads", round));
          finish(0);
        end
      end
    end
    cycles(1);
    if (u_l2.fills_in_flight(0) != busy)
      tb_error($sformatf("round %0d: %0d fills open before the hit, not %0d", round, u_l2.fills_in_flight(0),
                         busy));

    // One op at a time, so that the hit meets no other load at issue
    hit = u_core.push_load(mem_size_e'(round % 4), round % 2, warm_line + 8 * longint'(round));
    start = now;
    while (!u_core.op_done(hit) && now < start + 200) begin
      cycles(1);
      if (errors != 0) finish(0);
    end
    if (!u_core.op_done(hit))
      tb_error($sformatf("round %0d: a hit issued while every fill buffer was busy did not write back within 200 cycles",
                         round));
    miss = u_core.push_load(SIZE_D, 0, fresh);
    merge = u_core.push_load(SIZE_W, 1, base + 64 * longint'(round) + 12);
    cycles(100);
    if (u_l2.fills_in_flight(0) != busy)
      tb_error($sformatf("round %0d: %0d fills open while the L2 held every response, not %0d", round,
                         u_l2.fills_in_flight(0), busy));
    if (u_core.op_done(miss) || u_core.op_done(merge))
      tb_error($sformatf("round %0d: a load of a line with no data yet wrote back while every response was held",
                         round));
    released = now;
    u_l2.hold_all = 0;
    run_program();

    $display("fill buffers full: round %0d, %0d busy, hit issued in cycle %0d and written back %0d, fills let go in cycle %0d",
             round, busy, u_core.prog[hit].issue_cycle, u_core.prog[hit].done_cycle, released);
    if (u_core.prog[hit].done_cycle != u_core.prog[hit].issue_cycle + 4)
      tb_error($sformatf("round %0d: the hit wrote back %0d cycles after its issue, not 4", round,
                         u_core.prog[hit].done_cycle - u_core.prog[hit].issue_cycle));
    if (u_core.prog[hit].done_cycle >= released)
      tb_error($sformatf("round %0d: the hit wrote back only after the fills were let go", round));
    if (u_l2.find_event(0, "GetS", fresh >> 6, mark) < 0)
      tb_error($sformatf("round %0d: the new miss sent no GetS", round));
    if (u_l2.find_event(0, "Data", (base + 64 * longint'(round)) >> 6, mark) < 0)
      tb_error($sformatf("round %0d: the merged load's line was never filled", round));
    begin
      int first = u_l2.find_event(0, "GetS", (base + 64 * longint'(round)) >> 6, mark);
      if (first < 0 || u_l2.find_event(0, "GetS", (base + 64 * longint'(round)) >> 6, first + 1) >= 0)
        tb_error($sformatf("round %0d: the load of a line with an open fill did not merge into it", round));
    end
  end
  $display("fill buffers full: most in flight %0d of %0d", u_l2.max_fills, FILL_BUFFERS);
  u_l2.beat_gap_percent = 20;
endtask

// Sets whose ways all hold dirty lines, one set more than there are
// write-back entries, and one miss into each set. The L2 model takes every
// PutM and holds it without a PutAck, so the last fill arrives while every
// write-back entry is busy. Its response is accepted as always, no PutM
// beyond the write-back entries goes out, and the last line is installed,
// and its CompAck sent, only after a PutAck has freed an entry for its dirty
// victim. Afterwards the dirty lines read back with their stored values.
task automatic test_wb_full_fill();
  localparam longint unsigned BASE = 64'h8_4000_0000;
  int sets = int'(WB_ENTRIES) + 1;
  int mark, received, last_data, last_ack, first_putm;
  longint unsigned last_line;
  int loads[$];
  calm_core();
  u_l2.keep_events = 1;
  u_l2.beat_gap_percent = 0;
  for (int s = 0; s < sets; s++) begin
    for (int w = 0; w < int'(L1_WAYS); w++)
      void'(u_core.push_store(SIZE_D, BASE + 64'h40 * longint'(s) + SET_STRIDE * longint'(w), random_data()));
  end
  run_program();
  drain();

  mark = u_l2.events.size();
  u_l2.hold_putm[0] = 1;
  u_l2.latency_min = 30;
  u_l2.latency_max = 30;
  last_line = (BASE + 64'h40 * longint'(sets - 1) + SET_STRIDE * longint'(L1_WAYS)) >> 6;
  u_l2.line_delay[last_line] = 200;
  for (int s = 0; s < sets; s++)
    loads.push_back(u_core.push_load(SIZE_D, 0, BASE + 64'h40 * longint'(s) + SET_STRIDE * longint'(L1_WAYS)));
  run_program_start();
  cycles(500);

  received = 0;
  last_data = u_l2.find_event(0, "Data", last_line, mark);
  for (int i = mark; i < u_l2.events.size(); i++) begin
    if (u_l2.events[i].what == "PutM received" && (last_data < 0 || i < last_data)) received++;
  end
  $display("write-back full: %0d PutMs open when the last fill arrived (event %0d), %0d write-back entries",
           received, last_data, WB_ENTRIES);
  if (last_data < 0) tb_error("the last fill never arrived");
  if (received != int'(WB_ENTRIES))
    tb_error($sformatf("%0d PutMs were open when the last fill arrived, not all %0d write-back entries",
                       received, WB_ENTRIES));
  if (u_l2.find_event(0, "CompAck", last_line, mark) >= 0)
    tb_error("the last line was installed, and its CompAck sent, while every write-back entry was busy and its set held only dirty lines");
  u_l2.hold_putm[0] = 0;
  run_program();
  drain();
  first_putm = -1;
  for (int i = mark; i < u_l2.events.size(); i++) begin
    if (u_l2.events[i].what == "PutM") begin
      first_putm = i;
      break;
    end
  end
  last_ack = u_l2.find_event(0, "CompAck", last_line, mark);
  if (first_putm < 0 || last_ack < 0 || last_ack < first_putm)
    tb_error($sformatf("the last fill's CompAck (event %0d) did not follow the first PutM the L2 served (event %0d)",
                       last_ack, first_putm));
  u_l2.latency_min = 4;
  u_l2.latency_max = 30;
  u_l2.line_delay.delete();
  u_l2.beat_gap_percent = 20;
  for (int s = 0; s < sets; s++) begin
    for (int w = 0; w < int'(L1_WAYS); w++)
      void'(u_core.push_load(SIZE_D, 0, BASE + 64'h40 * longint'(s) + SET_STRIDE * longint'(w)));
  end
  run_program();
endtask

// Split loads whose first half forwards from an older store that is held
// uncommitted, after a walk of the second page only or of both pages. Both
// walks are held for a while. The interface asks that the load waits for the
// walk and replays both halves, so it writes back only after the last walk
// it needed has answered (as seen one cycle late, when the walker model
// frees the slot), and before the store retires. The model checks the value
// once the store is let go.
task automatic test_split_tlb_forward();
  calm_core();
  space_paged(0);
  set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
  for (int v = 0; v < 8; v++) begin
    longint unsigned page = page_va[4 + v];
    longint unsigned next = page + KIB4;
    bit both = v % 2 == 1;
    mem_size_e size = v < 4 ? SIZE_D : SIZE_W;
    longint unsigned va = next - (v < 4 ? 4 : 2);
    longint unsigned first_vpn = (page >> 12) & ((64'd1 << 27) - 1);
    longint unsigned next_vpn = (next >> 12) & ((64'd1 << 27) - 1);
    longint unsigned released;
    longint unsigned walk_end = 0;
    int st, ld, waited, walks;
    tlbi(TLBI_ALL, 0, 0);
    drain();

    // The store's own walk brings in the first page, which a second
    // invalidation then removes where both halves must miss
    st = u_core.push_store(SIZE_H, next - 2, random_data());
    u_core.prog[st].hold_retire = 1;
    run_program_start();
    wait_done(st);
    if (both) tlbi(TLBI_ADDR, 0, page);
    cycles(4);

    u_walker.hold = 1;
    ld = u_core.push_load(size, v % 3 == 0, va);
    waited = 0;
    while (u_walker.in_flight() < (both ? 2 : 1) && waited < 400) begin
      cycles(1);
      waited++;
    end
    cycles(40);
    if (u_core.op_done(ld)) tb_error($sformatf("variant %0d: the split load wrote back while its walk was held", v));
    released = now;
    u_walker.hold = 0;
    waited = 0;
    walks = u_walker.in_flight();
    while (!u_core.op_done(ld) && waited < 400) begin
      cycles(1);
      waited++;
      if (walks != 0 && u_walker.in_flight() == 0) walk_end = now - 1;
      walks = u_walker.in_flight();
    end
    if (!u_core.op_done(ld))
      tb_error($sformatf("variant %0d: the split load did not write back with its store still uncommitted", v));
    u_core.prog[st].hold_retire = 0;
    run_program();

    $display("split forward: variant %0d, load of %0d bytes at 0x%0h issued in cycle %0d, written back %0d, walks let go %0d, last walk answered %0d",
             v, 1 << size, va, u_core.prog[ld].issue_cycle, u_core.prog[ld].done_cycle, released,
             walk_end);
    if (!u_core.u_cover.page_walk.exists(next_vpn) ||
        u_core.u_cover.page_walk[next_vpn] < u_core.prog[ld].issue_cycle)
      tb_error($sformatf("variant %0d: no walk of the second page after the load issued", v));
    if (both != (u_core.u_cover.page_walk.exists(first_vpn) &&
                 u_core.u_cover.page_walk[first_vpn] >= u_core.prog[ld].issue_cycle))
      tb_error($sformatf("variant %0d: the first page was %swalked for the load", v, both ? "not " : ""));
    if (walk_end == 0 || u_core.prog[ld].done_cycle <= walk_end)
      tb_error($sformatf("variant %0d: the load wrote back in cycle %0d, before its last walk answered in cycle %0d",
                         v, u_core.prog[ld].done_cycle, walk_end));
    if (u_core.prog[ld].done_cycle >= u_core.prog[st].retire_cycle)
      tb_error($sformatf("variant %0d: the store retired before the load wrote back, so nothing was forwarded", v));
  end
endtask
