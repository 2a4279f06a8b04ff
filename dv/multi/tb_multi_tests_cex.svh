// Two-node test of the protocol model's cross-node hold counterexample

localparam longint unsigned CEX_BASE = ATOMIC_BASE + 64'h10_0000;

// One run of the cross-node case. B reserves X and A reserves Y with an LR,
// A's LR starting the given number of cycles after B's. Each node then loads
// the line the other holds and puts its SC behind that load, so each load's
// SnpShared waits in the other node's window while each SC waits for its
// node's load. Only a window running out breaks the wait.
task automatic cex_cross_trial(int trial, int offset, output bit both_expired);
  longint unsigned x = CEX_BASE + 64'h80 * longint'(trial);
  longint unsigned y = x + 64'h40;
  longint unsigned line[2];
  longint unsigned value[2];
  longint unsigned fill[2], lr_done[2];
  int lr[2], ld[2], sc[2], from[2], record[2];
  bit failed_first[2];
  int check, mark, mark_retry;
  string name = $sformatf("cross holds at offset %0d", offset);

  // Node A writes Y and loads X; node B writes X and loads Y
  line[NODE_A] = y;
  line[NODE_B] = x;
  clear_line(x);
  clear_line(y);
  mark = u_l2.events.size();
  for (int n = 0; n < 2; n++) from[n] = snoop_log[n].size();

  lr[NODE_B] = node_push_atomic(NODE_B, KIND_LR, ORD_NONE, AMO_SWAP, x, 0);
  run_node[NODE_B] = 1;
  wait_cycles_checked(offset);
  lr[NODE_A] = node_push_atomic(NODE_A, KIND_LR, ORD_NONE, AMO_SWAP, y, 0);
  run_node[NODE_A] = 1;
  for (int n = 0; n < 2; n++) begin
    wait_result(n, lr[n]);
    lr_done[n] = result_cycle[n][lr[n]];
    fill[n] = event_cycle(n, "Data", line[n] >> 6, mark);
    if (fill[n] == 0 || u_l2.find_event(n, "GetM", line[n] >> 6, mark) < 0)
      tb_error($sformatf("%s: node %0d's LR did not fetch its line with GetM", name, n));
  end

  for (int n = 0; n < 2; n++) begin
    value[n] = unique_value(n);
    ld[n] = push_load(n, SIZE_D, line[1-n]);
    sc[n] = node_push_atomic(n, KIND_SC, ORD_NONE, AMO_SWAP, line[n], value[n]);
  end
  for (int n = 0; n < 2; n++) run_node[n] = 1;
  for (int n = 0; n < 2; n++) wait_result(n, sc[n], 8 * HOLD_CYCLES + 4 * snoop_cycles());

  // Each holder took the other's SnpShared while its window was open and
  // answered it with the line's data, no earlier than its window allowed and
  // within D_snoop of the window's latest end
  both_expired = result_value[NODE_A][sc[NODE_A]] == 1 && result_value[NODE_B][sc[NODE_B]] == 1;
  for (int n = 0; n < 2; n++) begin
    longint unsigned presented = event_cycle(n, "present SnpShared", line[n] >> 6, mark);
    longint unsigned answered;
    bit failed = result_value[n][sc[n]] == 1;
    string outcome = "succeeded";
    if (failed) outcome = "failed";
    record[n] = snoop_record(n, line[n] >> 6, from[n]);
    if (record[n] < 0 || presented == 0) begin
      tb_error($sformatf("%s: node %0d was not snooped for its reserved line", name, n));
      continue;
    end
    answered = snoop_log[n][record[n]].answered;
    $display("%s: node %0d Data %0d, LR writeback %0d, SnpShared presented %0d, taken %0d, answered %0d, SC %s",
             name, n, fill[n], lr_done[n], presented, snoop_log[n][record[n]].taken, answered,
             outcome);
    if (presented >= fill[n] + HOLD_CYCLES)
      tb_error($sformatf("%s: node %0d was snooped after its window could have ended, so the case was not reached",
                         name, n));
    if (snoop_log[n][record[n]].unique_snoop || !snoop_log[n][record[n]].with_data)
      tb_error($sformatf("%s: node %0d did not answer a SnpShared with SnoopAckData", name, n));
    if (failed && answered < fill[n] + HOLD_CYCLES)
      tb_error($sformatf("%s: node %0d answered in cycle %0d, inside the window that opened after cycle %0d",
                         name, n, answered, fill[n]));
    if (!failed && (!word_history.exists(line[n]) || !in_list(word_history[line[n]], value[n])))
      tb_error($sformatf("%s: node %0d's SC succeeded, but its snoop answer did not carry the value",
                         name, n));
    if (answered > lr_done[n] + HOLD_CYCLES + snoop_cycles())
      tb_error($sformatf("%s: node %0d answered %0d cycles after its LR's writeback, over HOLD_CYCLES plus D_snoop (%0d)",
                         name, n, answered - lr_done[n], HOLD_CYCLES + snoop_cycles()));
  end
  if (result_value[NODE_A][sc[NODE_A]] == 0 && result_value[NODE_B][sc[NODE_B]] == 0)
    tb_error($sformatf("%s: both SCs succeeded, which needs a snoop answered inside its window", name));

  // Each load read what the other node's line held when its snoop was answered
  for (int n = 0; n < 2; n++) begin
    longint unsigned expected = result_value[1-n][sc[1-n]] == 0 ? value[1-n] : 0;
    if (result_value[n][ld[n]] != expected)
      tb_error($sformatf("%s: node %0d's load read 0x%0h, expected 0x%0h", name, n,
                         result_value[n][ld[n]], expected));
  end

  // A failed SC asks for its line again and succeeds after that install
  mark_retry = u_l2.events.size();
  for (int n = 0; n < 2; n++) begin
    failed_first[n] = result_value[n][sc[n]] == 1;
    if (!failed_first[n]) continue;
    value[n] = unique_value(n);
    lr[n] = node_push_atomic(n, KIND_LR, ORD_NONE, AMO_SWAP, line[n], 0);
    sc[n] = node_push_atomic(n, KIND_SC, ORD_NONE, AMO_SWAP, line[n], value[n]);
  end
  for (int n = 0; n < 2; n++) run_node[n] = 1;
  for (int n = 0; n < 2; n++) begin
    wait_result(n, sc[n], 8 * HOLD_CYCLES + 4 * snoop_cycles());
    if (result_value[n][sc[n]] != 0)
      tb_error($sformatf("%s: node %0d's second SC failed", name, n));
  end
  for (int n = 0; n < 2; n++) begin
    if (failed_first[n] && u_l2.find_event(n, "GetM", line[n] >> 6, mark_retry) < 0 &&
        u_l2.find_event(n, "Upgrade", line[n] >> 6, mark_retry) < 0)
      tb_error($sformatf("%s: node %0d did not ask for its line again", name, n));
  end

  // Both nodes, and the L2 once it has taken the lines back, hold the
  // values of the SCs that succeeded
  drain_all();
  for (int n = 0; n < 2; n++) begin
    for (int k = 0; k < 2; k++) begin
      check = push_load(n, SIZE_D, line[k]);
      wait_result(n, check);
      if (result_value[n][check] != value[k])
        tb_error($sformatf("%s: node %0d read 0x%0h from node %0d's line, expected 0x%0h", name, n,
                           result_value[n][check], k, value[k]));
    end
  end
  collect();
  for (int k = 0; k < 2; k++) begin
    if (u_l2.read_word(line[k]) != value[k])
      tb_error($sformatf("%s: the L2 holds 0x%0h for node %0d's line, expected 0x%0h", name,
                         u_l2.read_word(line[k]), k, value[k]));
  end
  if (errors != 0) finish(0);
endtask

task automatic test_hold_counter_cross_nodes();
  bit both_expired;
  int both = 0;
  int trial = 0;
  atomic_setup();
  bounded_l2();
  u_l2.share_percent = 0;
  u_l2.latency_min = 8;
  u_l2.latency_max = 8;
  u_l2.snoop_latency_min = 1;
  u_l2.snoop_latency_max = 1;
  for (int offset = 0; offset <= 32; offset += 4) begin
    cex_cross_trial(trial, offset, both_expired);
    both += int'(both_expired);
    trial++;
  end
  $display("cross holds: both windows ran out in %0d of %0d trials", both, trial);
  if (both == 0) tb_error("no trial had both windows run out, so the case was not reached");
endtask
