// The fill buffer that loads leave to the drain and the atomics unit

localparam longint unsigned KEEP_BASE = 64'h6_8000_0000;
localparam int KEEP_DELAY = 300;
localparam int KEEP_ROUNDS = 3;

typedef struct {
  longint unsigned cycle;
  l2_req_op_e op;
  longint unsigned line;
  int gets_open;
} keep_request_t;

// GetS of this node that the L2 has taken and not answered, and every
// request taken, with that count as it stood after the request
bit keep_watch = 0;
bit keep_open[FB_MAX];
int keep_gets = 0;
int keep_most = 0;
int keep_over = 0;
keep_request_t keep_requests[$];

always @(negedge clk) begin
  if (keep_watch && rst_n) begin
    if (own_rsp_fire && own_rsp_last && own_rsp_op == L2_DATA && keep_open[own_rsp_id]) begin
      keep_open[own_rsp_id] = 0;
      keep_gets--;
    end
    if (own_req_fire && own_req_op != L2_PUTM) begin
      keep_request_t r;
      if (own_req_op == L2_GETS && !keep_open[own_req_id]) begin
        keep_open[own_req_id] = 1;
        keep_gets++;
      end
      r.cycle = now - 1;
      r.op = own_req_op;
      r.line = longint'(own_req_line);
      r.gets_open = keep_gets;
      keep_requests.push_back(r);
    end
    if (keep_gets > keep_most) keep_most = keep_gets;
    if (keep_gets > int'(FILL_BUFFERS) - 1 && keep_over++ < 4)
      tb_error($sformatf("cycle %0d: the L2 holds %0d GetS of the node, more than the %0d fill buffers that loads may take",
                         now - 1, keep_gets, FILL_BUFFERS - 1));
  end
end

// The atomic's term of Forward progress with L_Q zero
function automatic longint unsigned keep_bound();
  return 12 + 5 * longint'(FILL_BUFFERS + SNOOP_ENTRIES);
endfunction

// First ownership request for a line taken at or after a cycle, as an index
// into keep_requests, or -1
function automatic int keep_find_own(longint unsigned line, longint unsigned from);
  foreach (keep_requests[i])
    if (keep_requests[i].cycle >= from && keep_requests[i].line == line &&
        keep_requests[i].op inside {L2_GETM, L2_UPGRADE})
      return i;
  return -1;
endfunction

// One load to each of count new lines, whose answers the L2 holds back
function automatic void keep_loads(longint unsigned base, int count, ref int loads[$]);
  loads.delete();
  for (int i = 0; i < count; i++) begin
    longint unsigned va = base + 64 * longint'(i) + 8 * longint'(i % 8);
    loads.push_back(u_core.push_load(SIZE_D, 0, va));
    u_l2.line_delay[va>>6] = KEEP_DELAY;
  end
endfunction

function automatic int keep_issued(int loads[$]);
  int count = 0;
  foreach (loads[i]) count += int'(u_core.op_issued(loads[i]));
  return count;
endfunction

// Every load issued, and as many GetS taken as the loads may have buffers.
// With the request channel held the count stays zero and only the issue is
// waited for.
task automatic keep_wait_loads(string what, int loads[$], bit channel_held);
  int want = channel_held ? 0 : int'(FILL_BUFFERS) - 1;
  int waited = 0;
  while ((keep_issued(loads) < loads.size() || keep_gets < want) && waited < 400) begin
    cycles(1);
    if (errors != 0) finish(0);
    waited++;
  end
  cycles(20);
  if (keep_issued(loads) < loads.size())
    tb_error($sformatf("%s: only %0d of %0d loads issued", what, keep_issued(loads), loads.size()));
  if (!channel_held && keep_gets != want)
    tb_error($sformatf("%s: %0d GetS open after every load issued, expected %0d", what, keep_gets, want));
endtask

task automatic keep_wait_retired(string what, int p);
  int waited = 0;
  while (!u_core.prog[p].retired && waited < 2000) begin
    cycles(1);
    if (errors != 0) finish(0);
    waited++;
  end
  if (!u_core.prog[p].retired) begin
    tb_error($sformatf("%s: %s did not retire within 2000 cycles", what, u_core.op_text(p)));
    finish(0);
  end
endtask

// A committed store drains, or an AMO reaches the retire pointer, while loads
// to more new lines than there are fill buffers hold every buffer they may
// take, with the L2 holding their answers for KEEP_DELAY cycles. The store or
// AMO is the oldest op, its data is held until the loads have missed, and its
// line is missing. The L2 must never hold more than FILL_BUFFERS - 1 GetS of
// the node. The store's GetM must be taken within keep_bound cycles of its
// retirement, and the AMO's within keep_bound of the cycle it is at the
// retire pointer with its operands issued, both while the loads hold
// FILL_BUFFERS - 1 buffers. In the held rounds the L2 takes no request until
// keep_bound cycles after the AMO is ready, so that the loads' GetS wait on
// the channel beside the AMO's GetM. At most the request already on the
// channel may then go ahead of the GetM.
task automatic test_keep_fill();
  int count = min(int'(LQ_ENTRIES) - 2, 4 * int'(FILL_BUFFERS));
  longint unsigned bound = keep_bound();
  longint unsigned longest_store = 0;
  longint unsigned longest_amo = 0;
  longint unsigned longest_held = 0;
  int reached = 0;
  calm_core();
  pf_enable = 0;
  u_l2.fixed_latency(4);
  keep_watch = 1;
  $display("keep_fill: %0d loads per round on new lines, answers held %0d cycles, request bound %0d cycles",
           count, KEEP_DELAY, bound);

  for (int round = 0; round < 3 * KEEP_ROUNDS; round++) begin
    int kind = round / KEEP_ROUNDS;
    bit held = kind == 2;
    longint unsigned base = KEEP_BASE + 64'h10_0000 * longint'(round);
    longint unsigned x = base + 64'h8_0000 + 8 * longint'(round % 8);
    longint unsigned start, from, taken, wait_cycles;
    string what = $sformatf("keep_fill round %0d", round);
    int loads[$];
    int op, found, ahead;
    bit on_channel;
    longint unsigned channel_line;

    keep_requests.delete();
    u_l2.line_delay.delete();
    if (kind == 0) begin
      op = u_core.push_store(SIZE_D, x, random_data());
    end else begin
      mem_size_e size = chance(50) ? SIZE_W : SIZE_D;
      op = u_core.push_amo(amo_op_e'(rand_below(9)), size, x + (size == SIZE_W ? 4 * longint'(rand_below(2)) : 0),
                           random_data());
    end
    u_core.prog[op].hold_std = 1;
    keep_loads(base, count, loads);

    // Loads in every buffer they may take
    u_l2.hold_req[0] = held;
    run_program_start();
    keep_wait_loads(what, loads, held);
    cycles(11 * (round % KEEP_ROUNDS));
    on_channel = l2_req_valid[0] && l2_req_op[0] == L2_GETS;
    channel_line = longint'(l2_req_line[0]);

    // Store or AMO
    start = now;
    u_core.prog[op].hold_std = 0;
    if (held) begin
      int a = u_core.NONE;
      int waited = 0;
      while ((a == u_core.NONE || u_core.inst[a].ready_cycle == 0) && waited < 200) begin
        cycles(1);
        a = u_core.find_live(op);
        waited++;
      end
      if (a == u_core.NONE || u_core.inst[a].ready_cycle == 0) begin
        tb_error($sformatf("%s: %s was not ready at the retire pointer within 200 cycles", what,
                           u_core.op_text(op)));
        finish(0);
      end
      cycles(int'(bound));
      if (keep_requests.size() != 0)
        tb_error($sformatf("%s: %0d requests taken while the L2 held its ready low", what,
                           keep_requests.size()));
      if (!(l2_req_valid[0] && l2_req_op[0] == L2_GETS && longint'(l2_req_line[0]) == channel_line))
        tb_error($sformatf("%s: the GetS on the channel changed while the L2 held its ready low", what));
      u_l2.hold_req[0] = 0;
    end
    from = now;
    keep_wait_retired(what, op);
    if (held) cycles(int'(from + 4 * longint'(FILL_BUFFERS) + 20 - now));

    // A committed store asks after its retirement
    found = keep_find_own(x >> 6, start);
    while (found < 0 && now < u_core.prog[op].retire_cycle + 4 * bound + 200) begin
      cycles(1);
      if (errors != 0) finish(0);
      found = keep_find_own(x >> 6, start);
    end
    if (found < 0) begin
      tb_error($sformatf("%s: no ownership request for the line of %s within %0d cycles of its retirement", what,
                         u_core.op_text(op), 4 * bound + 200));
      run_program();
      drain();
      continue;
    end
    taken = keep_requests[found].cycle;
    ahead = 0;
    foreach (keep_requests[i]) if (i < found && keep_requests[i].cycle >= from) ahead++;
    if (keep_requests[found].op != L2_GETM)
      tb_error($sformatf("%s: %s asked for its missing line with %s", what, u_core.op_text(op),
                         keep_requests[found].op.name()));

    if (kind == 0) begin
      wait_cycles = taken - u_core.prog[op].retire_cycle;
      if (wait_cycles > longest_store) longest_store = wait_cycles;
      $display("%s: store retired in cycle %0d, GetM taken in cycle %0d (%0d cycles, bound %0d) with %0d GetS open",
               what, u_core.prog[op].retire_cycle, taken, wait_cycles, bound, keep_requests[found].gets_open);
    end else begin
      wait_cycles = taken - u_core.prog[op].ready_cycle;
      if (held) begin
        // The wait on the held channel is L_Q, at least from ready to release
        bound = keep_bound() + (from - u_core.prog[op].ready_cycle);
        if (taken - from > longest_held) longest_held = taken - from;
      end else if (wait_cycles > longest_amo) longest_amo = wait_cycles;
      $display("%s: %s ready in cycle %0d, GetM taken in cycle %0d (%0d cycles, bound %0d) with %0d GetS open%s",
               what, u_core.op_text(op), u_core.prog[op].ready_cycle, taken, wait_cycles, bound,
               keep_requests[found].gets_open,
               held ? $sformatf(", channel released in cycle %0d, %0d requests ahead", from, ahead) : "");
    end
    if (wait_cycles > bound)
      tb_error($sformatf("%s: GetM taken %0d cycles after the %s, over the bound of %0d", what, wait_cycles,
                         kind == 0 ? string'("store retired") : string'("AMO was ready"), bound));
    bound = keep_bound();

    // Order on the released channel: only the GetS that was already on it
    if (held) begin
      int gets_after = 0;
      foreach (keep_requests[i])
        if (keep_requests[i].cycle >= from && keep_requests[i].op == L2_GETS) gets_after++;
      if (!on_channel) tb_error($sformatf("%s: no GetS waited on the channel before the AMO was ready", what));
      if (ahead > 1 || (ahead == 1 && keep_requests[0].line != channel_line))
        tb_error($sformatf("%s: %0d requests went ahead of the AMO's GetM, the first for line 0x%0h, while only line 0x%0h was on the channel",
                           what, ahead, keep_requests[0].line, channel_line));
      if (gets_after < int'(FILL_BUFFERS) - 1)
        tb_error($sformatf("%s: only %0d GetS waited on the held channel, expected %0d", what, gets_after,
                           FILL_BUFFERS - 1));
      else if (on_channel) reached++;
    end else begin
      if (keep_requests[found].gets_open != int'(FILL_BUFFERS) - 1)
        tb_error($sformatf("%s: %0d GetS open when the L2 took the GetM, so the loads did not hold the %0d buffers they may take",
                           what, keep_requests[found].gets_open, FILL_BUFFERS - 1));
      else reached++;
    end

    run_program();
    drain();
  end
  keep_watch = 0;
  u_l2.line_delay.delete();
  u_l2.random_latency();
  pf_enable = 1;

  $display("keep_fill: %0d of %0d rounds reached their case, most GetS open %0d of %0d buffers, longest store wait %0d, AMO wait %0d (bound %0d), AMO wait after the held channel let go %0d",
           reached, 3 * KEEP_ROUNDS, keep_most, FILL_BUFFERS, longest_store, longest_amo, keep_bound(),
           longest_held);
  if (keep_most != int'(FILL_BUFFERS) - 1)
    tb_error($sformatf("keep_fill: at most %0d GetS were open, expected %0d", keep_most, FILL_BUFFERS - 1));
  if (reached != 3 * KEEP_ROUNDS)
    tb_error($sformatf("keep_fill: only %0d of %0d rounds reached their case", reached, 3 * KEEP_ROUNDS));
endtask
