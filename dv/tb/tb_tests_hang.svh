// Single-node test of drains and installs that share a set

localparam longint unsigned HANG_BASE = 64'h4_e000_0000;

// Every way of one set holds a line in S, and stores to them drain while
// every fill buffer waits for a fill of another line of the set. Loads take
// all but one buffer, and a store to a further line of the set takes the
// last one for its GetM. The drains of the shared lines find them shared and
// ask for Upgrade, which the miss unit refuses for want of a buffer, so they
// come back for a new lookup again and again. The fills, kept back by the L2
// until then, must still install, evicting the shared lines, and the stores
// then fetch their lines anew.
task automatic test_drain_refused_fill();
  longint unsigned shared[$];
  longint unsigned filler[$];
  longint unsigned value[$];
  longint unsigned filler_old[$];
  longint unsigned owned = HANG_BASE + SET_STRIDE * longint'(L1_WAYS + FILL_BUFFERS - 1);
  longint unsigned owned_value = random_data();
  int st[$];
  int ld[$];
  int st_owned;
  int check;
  int mark;
  int drains;
  longint unsigned start, released, finished, limit;
  bit all_sent;

  calm_core();
  coh_steady_l2();
  u_l2.share_percent = 0;
  u_l2.keep_events = 1;

  // The store that takes the last buffer has a write-combine entry of its
  // own, so the shared lines get the rest
  drains = int'(L1_WAYS) < int'(WC_ENTRIES) - 1 ? int'(L1_WAYS) : int'(WC_ENTRIES) - 1;
  if (drains < 1)
    tb_error($sformatf("the test needs two write-combine entries (WC_ENTRIES %0d)", WC_ENTRIES));
  if (errors != 0) finish(0);

  // Lines of one set, the first L1_WAYS of them shared
  for (int k = 0; k < int'(L1_WAYS); k++) begin
    shared.push_back(HANG_BASE + SET_STRIDE * longint'(k));
    value.push_back(random_data());
    cex_shared_line(shared[k]);
  end
  for (int j = 0; j < int'(FILL_BUFFERS) - 1; j++) begin
    filler.push_back(HANG_BASE + SET_STRIDE * longint'(L1_WAYS + j));
    filler_old.push_back(sp_model_mem_word(filler[j]));
    u_l2.hold_line[filler[j]>>6] = 1;
  end
  u_l2.hold_line[owned>>6] = 1;

  // The stores wait at retirement until every load has sent its GetS, and
  // the shared ones until the first store's GetM has taken the last buffer
  mark = u_l2.events.size();
  st_owned = u_core.push_store(SIZE_D, owned, owned_value);
  for (int k = 0; k < int'(L1_WAYS); k++) st.push_back(u_core.push_store(SIZE_D, shared[k], value[k]));
  foreach (filler[j]) ld.push_back(u_core.push_load(SIZE_D, 0, filler[j]));
  u_core.prog[st_owned].hold_retire = 1;
  u_core.prog[st[0]].hold_retire = 1;
  start = now;
  run_program_start();
  do begin
    all_sent = 1;
    foreach (filler[j]) all_sent &= cex_count("GetS", filler[j], mark) == 1;
    cex_wait("GetS of every filler line", start, 2000);
  end while (!all_sent);
  u_core.prog[st_owned].hold_retire = 0;
  while (cex_count("GetM", owned, mark) == 0) cex_wait("GetM of the store's own line", start, 3000);
  cycles(1);
  if (u_l2.fills_in_flight(0) != int'(FILL_BUFFERS))
    tb_error($sformatf("%0d fills open after the store's GetM, not every one of %0d fill buffers, so the case was not reached",
                       u_l2.fills_in_flight(0), FILL_BUFFERS));
  u_core.prog[st[0]].hold_retire = 0;
  foreach (st[k]) begin
    while (!u_core.prog[st[k]].retired) cex_wait("retirement of the stores", start, 4000);
  end

  // Let the drains come back for a while before the fills arrive
  repeat (200) cex_wait("drain retries", start, 6000);
  foreach (shared[k]) begin
    if (cex_count("Upgrade", shared[k], mark) != 0 || cex_count("GetM", shared[k], mark) != 0)
      tb_error($sformatf("line 0x%0h: the drain got a fill buffer, so the case was not reached",
                         shared[k] >> 6));
  end
  if (u_l2.fills_in_flight(0) != int'(FILL_BUFFERS))
    tb_error($sformatf("%0d fills open while the L2 held every fill, not %0d", u_l2.fills_in_flight(0),
                       FILL_BUFFERS));
  if (errors != 0) finish(0);

  // The fills install and the stores drain within a loose bound, far above
  // what FILL_BUFFERS fills and L1_WAYS ownership fetches take and far
  // below the retirement watchdog
  released = now;
  limit = 40 * cex_fill_cycles();
  foreach (filler[j]) u_l2.hold_line.delete(filler[j] >> 6);
  u_l2.hold_line.delete(owned >> 6);
  foreach (ld[j]) begin
    while (!u_core.prog[ld[j]].retired) begin
      cycles(1);
      if (errors != 0) finish(0);
      if (now > released + limit) begin
        tb_error($sformatf("the load of line 0x%0h has not retired %0d cycles after its fill was sent, so the installs of the set and its drains wait on each other",
                           filler[j] >> 6, limit));
        finish(0);
      end
    end
  end
  run_program();
  finished = now;
  $display("drain_refused_fill: %0d load fills and one store fill held, stores to %0d of %0d shared lines draining, done %0d cycles after the fills were sent",
           filler.size(), drains, L1_WAYS, finished - released);

  foreach (ld[j]) expect_value($sformatf("load of line 0x%0h", filler[j] >> 6), u_core.prog[ld[j]].value,
                               filler_old[j]);
  foreach (shared[k]) begin
    check = u_core.push_load(SIZE_D, 0, shared[k]);
    run_program();
    expect_value($sformatf("store to line 0x%0h", shared[k] >> 6), u_core.prog[check].value, value[k]);
  end
  check = u_core.push_load(SIZE_D, 0, owned);
  run_program();
  expect_value($sformatf("store to line 0x%0h", owned >> 6), u_core.prog[check].value, owned_value);
  coh_collect();
  drain();
endtask
