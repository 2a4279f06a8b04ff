// Held drains and atomics of node A while installs of their own set keep coming

// Line X lies in the set of the starve lines, far past the ones A loads
localparam longint unsigned HELD_X = STARVE_BASE + SET_STRIDE * 64'd100;

// Retirement watchdog of this test, below the testbench's own, so that node B
// can be stopped and the verdict still printed
localparam int HELD_STALL = 10000;
localparam int HELD_REPORTS = 12;

// A's ownership requests for X and the last beats of their answers, as the
// L2 took them, and the cycle in which the L2 took each value of X
bit held_watch = 0;
bit held_answer_open = 0;
int held_answer_id = 0;
longint unsigned held_request[$];
longint unsigned held_data[$];
longint unsigned held_value_taken[longint unsigned];
int held_history_seen[8];

always @(posedge clk) begin
  if (held_watch && !rst_status[NODE_A]) begin
    if (l2_req_valid[NODE_A] && l2_req_ready[NODE_A] && l2_req_op[NODE_A] inside {L2_GETM, L2_UPGRADE} &&
        longint'(l2_req_line[NODE_A]) == HELD_X >> 6) begin
      held_request.push_back(now);
      held_answer_open = 1;
      held_answer_id = int'(l2_req_id[NODE_A]);
    end
    if (held_answer_open && l2_rsp_valid[NODE_A] && l2_rsp_ready[NODE_A] && l2_rsp_last[NODE_A] &&
        l2_rsp_op[NODE_A] inside {L2_DATA, L2_UPGRADE_ACK} && int'(l2_rsp_id[NODE_A]) == held_answer_id) begin
      held_data.push_back(now);
      held_answer_open = 0;
    end
  end
  if (held_watch) begin
    for (int w = 0; w < 8; w++) begin
      automatic longint unsigned pa = HELD_X + 8 * longint'(w);
      if (!word_history.exists(pa)) continue;
      while (held_history_seen[w] < word_history[pa].size()) begin
        automatic longint unsigned value = word_history[pa][held_history_seen[w]];
        if (!held_value_taken.exists(value)) held_value_taken[value] = now;
        held_history_seen[w]++;
      end
    end
  end
end

// Node A loads doublewords of 8 * L1_WAYS lines of one set in turn, with one
// op on line X of that set after every LQ_ENTRIES + 8 loads, a store of a
// unique value to word 1 to 7 and an AMO add of 1 to word 0 in turn. The
// loads behind each op keep the set's installs coming while it waits, and
// nothing holds them back behind a store. With +amo_only every op is an AMO.
// Node B runs AMO adds of 1 to word 0 of X, two at a time, for as long as A
// runs, so its snoops reach A while A holds X. The L2 model serves the
// requests for X in arrival order with its readies high.
//
// Every op of A that asked for X must perform within B_own (N = 2) of the L2
// taking its first request for it. An AMO performs at least three cycles
// before its writeback. A drain is not seen at the ports, so it is taken as
// performed when the L2 takes a line of X with its value, or three cycles
// before the next AMO's writeback if that is earlier. The L2 takes the value
// with the answer to B's snoop, which the L2 sends within L_S of the CompAck
// and A answers within D_snoop of the drain, so drains are held to
// B_own + L_S + D_snoop.
//
// Every snoop must be answered within HOLD_CYCLES and D_snoop of its
// acceptance, every fill must send CompAck within D_fill, and the adds must
// read every count exactly once. The test also fails unless some op lost X
// to a snoop answered HOLD_CYCLES or more after X's data reached A, and had
// to ask for X again.
task automatic test_hold_behind_installs(int ops);
  int lines = 8 * int'(L1_WAYS);
  int loads_per_op = int'(LQ_ENTRIES) + 8;
  int loaded = 0;
  int x_op[$];
  bit x_amo[$];
  longint unsigned x_value[$];
  longint unsigned performed[$];
  int b_amos[$];
  longint unsigned bound;
  longint unsigned drain_bound;
  longint unsigned old_values[$];
  longint unsigned stall_start = 0;
  int stall_gets = 0;
  int stall_fills = 0;
  bit done = 0;
  int reports = 0;
  int fetched[2] = '{0, 0};
  int refetched[2] = '{0, 0};
  int lost_after_hold[2] = '{0, 0};
  int over[2] = '{0, 0};
  int most_requests = 0;
  longint unsigned widest[2] = '{0, 0};
  longint unsigned widest_held[2] = '{0, 0};
  longint unsigned longest_hold = 0;
  int request_from = 0;
  int total[2] = '{0, 0};
  longint unsigned longest_commit = 0;
  string kind_name[2] = '{"store", "AMO"};
  bit amo_only = $test$plusargs("amo_only");

  // Setup
  starve_setup();
  u_l2.latency_min = 2;
  u_l2.latency_max = 4;
  u_l2.snoop_latency_min = 0;
  u_l2.snoop_latency_max = 0;
  u_l2.fair = 1;
  starve_snoop_bound = HOLD_CYCLES + snoop_cycles();
  setup_shared(HELD_X, HELD_X + 64, 1);
  clear_line(HELD_X);
  for (int w = 0; w < 8; w++) begin
    sp_ax_init_word(HELD_X + 8 * longint'(w), 0);
    held_history_seen[w] = 0;
  end
  bound = ownership_bound(2, 0);
  drain_bound = bound + l2_snoop_latency() + snoop_cycles();
  held_request.delete();
  held_data.delete();
  held_value_taken.delete();
  held_answer_open = 0;
  held_watch = 1;
  $display("hold behind installs: B_own %0d cycles (N 2, L_S %0d, W %0d, D_snoop %0d, L_R %0d, D_fill %0d), %0d for drains, snoop bound %0d, retirement watchdog %0d cycles",
           bound, l2_snoop_latency(), HOLD_CYCLES, snoop_cycles(), l2_response_latency(),
           fill_cycles(), drain_bound, starve_snoop_bound, HELD_STALL);

  // Node A's program, ending with an AMO
  for (int k = 0; k < ops; k++) begin
    for (int i = 0; i < loads_per_op; i++) begin
      void'(push_load(NODE_A, SIZE_D, starve_line(loaded % lines) + 8 * longint'((loaded / lines) % 8)));
      loaded++;
    end
    if (k % 2 == 1 || amo_only) begin
      x_op.push_back(node_push_atomic(NODE_A, KIND_AMO, ORD_NONE, AMO_ADD, HELD_X, 1));
      x_value.push_back(0);
      x_amo.push_back(1);
    end else begin
      x_value.push_back(unique_value(NODE_A));
      x_op.push_back(node_push_ord(NODE_A, KIND_STORE, ORD_REL_PC, 0, 0, HELD_X + 8 * longint'(1 + k % 7),
                                   x_value[$]));
      x_amo.push_back(0);
    end
  end
  for (int i = 0; i < loads_per_op; i++) begin
    void'(push_load(NODE_A, SIZE_D, starve_line(loaded % lines) + 8 * longint'((loaded / lines) % 8)));
    loaded++;
  end

  // Run, with B's adds topped up until A is done
  fork
    begin
      run_node[NODE_A] = 1;
      wait_idle(NODE_A);
      done = 1;
    end
    begin
      run_node[NODE_B] = 1;
      while (!done) begin
        if (stall_start == 0 && now > node_last_retire[NODE_A] + longint'(HELD_STALL)) begin
          int head = result_value[NODE_A].size();
          stall_start = now;
          stall_gets = u_l2.count_gets;
          stall_fills = fills_judged[NODE_A];
          $display("hold behind installs: cycle %0d: node A retired nothing since cycle %0d, op %0d (%s of pa 0x%0h) waiting, %0d requests for X so far, so node B stops",
                   now, node_last_retire[NODE_A], head, op_kind[NODE_A][head].name(), op_va[NODE_A][head],
                   held_request.size());
        end
        // A node that stays stuck once B has stopped is reported and the run ends
        // here, before the testbench's own watchdog
        if (stall_start != 0 && now > stall_start + longint'(HELD_STALL / 2) &&
            node_last_retire[NODE_A] < stall_start) begin
          $display("hold behind installs: cycle %0d: node A still retired nothing %0d cycles after node B stopped, while the L2 took %0d GetS from it and it sent %0d CompAcks, and %0d requests for X",
                   now, HELD_STALL / 2, u_l2.count_gets - stall_gets, fills_judged[NODE_A] - stall_fills,
                   held_request.size());
          tb_error($sformatf("node A retired nothing for %0d cycles and did not recover after node B stopped",
                             now - node_last_retire[NODE_A]));
          finish(0);
        end
        if (stall_start == 0 && pushed[NODE_B] - result_value[NODE_B].size() < 2)
          b_amos.push_back(node_push_atomic(NODE_B, KIND_AMO, ORD_NONE, AMO_ADD, HELD_X, 1));
        cycles(1);
      end
    end
  join
  wait_idle(NODE_B);
  drain_all();
  held_watch = 0;
  starve_watch = 0;

  // When each op performed, at the latest
  foreach (x_op[k]) begin
    if (x_amo[k]) begin
      performed.push_back(result_cycle[NODE_A][x_op[k]] - 3);
    end else begin
      longint unsigned next_amo = result_cycle[NODE_A][x_op[k+1]] - 3;
      if (held_value_taken.exists(x_value[k]) && held_value_taken[x_value[k]] < next_amo)
        performed.push_back(held_value_taken[x_value[k]]);
      else
        performed.push_back(next_amo);
    end
  end

  // Per op: the requests A made for X since the op before it performed
  foreach (x_op[k]) begin
    int kind = int'(x_amo[k]);
    int requests = 0;
    longint unsigned first = 0;
    longint unsigned first_data = 0;
    longint unsigned last_request = 0;
    longint unsigned last_data = 0;
    longint unsigned wait_cycles;
    int lost = -1;
    total[kind]++;
    while (request_from < held_request.size() && held_request[request_from] <= performed[k]) begin
      if (requests == 0) begin
        first = held_request[request_from];
        first_data = request_from < held_data.size() ? held_data[request_from] : 0;
      end
      last_request = held_request[request_from];
      last_data = request_from < held_data.size() ? held_data[request_from] : 0;
      requests++;
      request_from++;
    end
    if (requests == 0) continue;
    fetched[kind]++;
    if (requests > most_requests) most_requests = requests;
    wait_cycles = performed[k] - first;
    if (wait_cycles > widest[kind]) widest[kind] = wait_cycles;
    if (last_data != 0 && performed[k] - last_data > widest_held[kind]) widest_held[kind] = performed[k] - last_data;
    if (requests > 1) refetched[kind]++;
    if (!x_amo[k] && first - result_retired[NODE_A][x_op[k]] > longest_commit)
      longest_commit = first - result_retired[NODE_A][x_op[k]];

    // The snoop that took X from A between its first and its last request
    foreach (snoop_log[NODE_A][i]) begin
      snoop_record_t r = snoop_log[NODE_A][i];
      if (lost < 0 && r.line == HELD_X >> 6 && r.taken > first && r.answered != 0 &&
          r.answered <= last_request)
        lost = i;
    end
    if (lost >= 0 && first_data != 0) begin
      longint unsigned hold = snoop_log[NODE_A][lost].answered - first_data;
      string answer = "without data";
      if (snoop_log[NODE_A][lost].with_data) answer = "with data";
      if (hold > longest_hold) longest_hold = hold;
      if (hold >= HOLD_CYCLES) lost_after_hold[kind]++;
      if (reports++ < HELD_REPORTS)
        $display("hold behind installs: %s op %0d retired in cycle %0d: first request %0d, data %0d, snoop taken %0d and answered %s %0d (%0d cycles after the data), %0d requests, last data %0d, performed by %0d, %0d cycles after the first request (value at the L2 %0d, writeback %0d)",
                 kind_name[kind], x_op[k], result_retired[NODE_A][x_op[k]], first, first_data,
                 snoop_log[NODE_A][lost].taken, answer,
                 snoop_log[NODE_A][lost].answered, hold, requests, last_data, performed[k], wait_cycles,
                 held_value_taken.exists(x_value[k]) ? held_value_taken[x_value[k]] : 0, result_cycle[NODE_A][x_op[k]]);
    end
    if (wait_cycles > (x_amo[k] ? bound : drain_bound) && over[kind]++ < HELD_REPORTS)
      $display("hold behind installs: %s op %0d of node A performed by cycle %0d, %0d cycles after the L2 took its first request for X in cycle %0d, over its bound of %0d",
               kind_name[kind], x_op[k], performed[k], wait_cycles, first, x_amo[k] ? bound : drain_bound);
  end
  if (request_from != held_request.size())
    tb_error($sformatf("%0d requests of node A for X came after its last op on X",
                       held_request.size() - request_from));

  // Verdict
  for (int kind = 1; kind >= 0; kind--) begin
    $display("hold behind installs: %0d %ss of A on X, %0d asked for X, %0d asked more than once, %0d lost X to a snoop answered HOLD_CYCLES or more after its data",
             total[kind], kind_name[kind], fetched[kind], refetched[kind], lost_after_hold[kind]);
    $display("hold behind installs: %ss: longest from the first request to performing %0d cycles against %0d, %0d over; longest from the last data to performing %0d cycles",
             kind_name[kind], widest[kind], kind == 1 ? bound : drain_bound, over[kind], widest_held[kind]);
  end
  $display("hold behind installs: at most %0d requests for one op, longest from X's data to the snoop answer that took it %0d cycles (HOLD_CYCLES %0d), longest from a store's retirement to its first request %0d cycles",
           most_requests, longest_hold, HOLD_CYCLES, longest_commit);
  $display("hold behind installs: node B ran %0d AMO adds, node A %0d loads", b_amos.size(), loaded);
  starve_verdict(NODE_A, 1, 1);
  starve_verdict(NODE_B, 1, 1);
  foreach (x_op[k]) if (x_amo[k]) old_values.push_back(result_value[NODE_A][x_op[k]]);
  foreach (b_amos[i]) old_values.push_back(result_value[NODE_B][b_amos[i]]);
  check_sequence(old_values, old_values.size(), "values the AMO adds read");
  check_count(HELD_X, old_values.size());
  if (over[0] + over[1] != 0)
    tb_error($sformatf("%0d of %0d ops of node A on X performed later than their bound after their first request",
                       over[0] + over[1], fetched[0] + fetched[1]));

  // Stimulus checks
  if (stall_start != 0) tb_error($sformatf("node A retired nothing for %0d cycles", HELD_STALL));
  if (fetched[0] + fetched[1] == 0) tb_error("no op of node A asked for X");
  if (lost_after_hold[0] + lost_after_hold[1] == 0)
    tb_error("no op of node A lost X to a snoop after a hold of HOLD_CYCLES, so the case was not reached");
endtask
