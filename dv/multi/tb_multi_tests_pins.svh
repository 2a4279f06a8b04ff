// Two-node test of Upgrade pins that fill a set on both nodes

localparam longint unsigned PINS_BASE = DIRECTED_BASE + 64'h8_0000;

// Waits until a request of node n for the line is queued at the L2
task automatic wait_request(int n, l2_req_op_e op, longint unsigned line, int limit);
  longint unsigned start = now;
  bit found = 0;
  while (!found) begin
    foreach (u_l2.requests[n][k]) begin
      if (u_l2.requests[n][k].op == op && u_l2.requests[n][k].line == line) found = 1;
    end
    if (found) break;
    cycles(1);
    if (errors != 0) finish(0);
    if (now > start + longint'(limit)) begin
      tb_error($sformatf("node %0d: no %s for line 0x%0h queued at the L2 within %0d cycles", n,
                         op.name(), line, limit));
      finish(0);
    end
  end
endtask

// Node A holds lines U in S and node B lines W in S, as many of each as a set
// has ways, all in one set. Each node stores to its own lines and loads the
// other's. The loads' GetS reach the L2 first and their data is held back, so
// each node's Upgrades wait at the L2 behind the other node's open GetS. If
// the Upgrades pinned every way of the set, neither node could install its
// data and send the CompAck the other node's Upgrades wait for.
task automatic test_upgrade_pins_cross();
  longint unsigned lines[2][$];
  longint unsigned value[2][$];
  int waiting[2];
  int upgrades[2];
  int check;

  directed_setup();
  u_l2.share_percent = 100;
  u_l2.fair = 1;
  for (int n = 0; n < 2; n++) begin
    for (int w = 0; w < int'(L1_WAYS); w++) begin
      lines[n].push_back(PINS_BASE + 64'h40 + SET_STRIDE * longint'(n * L1_WAYS + w));
    end
  end

  // Node A takes the U lines in S, node B the W lines
  for (int n = 0; n < 2; n++) begin
    foreach (lines[n][w]) void'(push_load(n, SIZE_D, lines[n][w]));
    wait_idle(n);
  end

  // Stores to the own lines, then loads of the other node's lines, whose
  // data waits at the L2. Each node stores word 0 and loads word 1.
  for (int n = 0; n < 2; n++) foreach (lines[n][w]) u_l2.hold_line[lines[n][w] >> 6] = 1;
  for (int n = 0; n < 2; n++) begin
    foreach (lines[n][w]) begin
      value[n].push_back(unique_value(n));
      void'(push_store(n, SIZE_D, lines[n][w], value[n][w]));
    end
    foreach (lines[1-n][w]) void'(push_load(n, SIZE_D, lines[1-n][w] + 8));
  end
  // The L2 opens no Upgrade until every GetS of both nodes has opened, so
  // that each Upgrade arrives behind the other node's GetS of its line
  u_l2.defer_own = 1;
  for (int n = 0; n < 2; n++) run_node[n] = 1;
  for (int n = 0; n < 2; n++) foreach (lines[1-n][w]) wait_event(n, "GetS", lines[1-n][w] >> 6, 3000);
  u_l2.defer_own = 0;
  wait_cycles_checked(600);

  // The case: each node's first waiting request is an Upgrade of its own
  // line, which the other node's GetS keeps open
  for (int n = 0; n < 2; n++) begin
    foreach (lines[1-n][w]) void'(expect_event(n, "GetS", lines[1-n][w] >> 6));
    waiting[n] = 0;
    foreach (u_l2.requests[n][k]) begin
      if (u_l2.requests[n][k].op == L2_UPGRADE) waiting[n]++;
    end
    if (u_l2.requests[n].size() == 0 || u_l2.requests[n][0].op != L2_UPGRADE
        || !u_l2.txn.exists(u_l2.requests[n][0].line)
        || u_l2.txn[u_l2.requests[n][0].line].node != 1 - n) begin
      tb_error($sformatf("node %0d has no Upgrade waiting behind the other node's GetS, so the case was not reached",
                         n));
    end
    $display("upgrade pins: node %0d has %0d Upgrades waiting at the L2 for %0d lines of one set",
             n, waiting[n], L1_WAYS);
  end
  if (errors != 0) finish(0);

  // The data goes out. Every load and store must complete.
  u_l2.hold_line.delete();
  drain_all();
  for (int n = 0; n < 2; n++) begin
    upgrades[n] = 0;
    foreach (lines[n][w]) begin
      if (u_l2.find_event(n, "Upgrade", lines[n][w] >> 6) >= 0) upgrades[n]++;
    end
    $display("upgrade pins: node %0d sent Upgrades for %0d of its %0d lines", n, upgrades[n],
             L1_WAYS);
  end

  // Both nodes read every stored value
  for (int n = 0; n < 2; n++) begin
    for (int k = 0; k < 2; k++) begin
      foreach (lines[k][w]) begin
        check = push_load(n, SIZE_D, lines[k][w]);
        wait_result(n, check);
        if (result_value[n][check] != value[k][w])
          tb_error($sformatf("upgrade pins: node %0d read 0x%0h from node %0d's line 0x%0h, expected 0x%0h",
                             n, result_value[n][check], k, lines[k][w], value[k][w]));
      end
    end
  end
  u_l2.fair = 0;
endtask
