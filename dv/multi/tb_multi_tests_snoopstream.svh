// Fill and snoop bounds under a steady stream of snoops to the thrashed set

// Snoop stream knobs, drawn from the seed unless given as plusargs
int stream_unique_percent;
int stream_rate_percent;
int stream_loaded_percent;
int stream_other_set_percent;
int stream_aim_max;

int stream_sent_shared;
int stream_sent_unique;
int stream_refused;

function automatic void stream_knobs(bit aim);
  int rates[4] = '{100, 100, 60, 30};
  stream_unique_percent = $urandom % 101;
  stream_rate_percent = rates[$urandom % 4];
  stream_loaded_percent = $urandom % 101;
  stream_other_set_percent = chance(50) ? 0 : rand_range(5, 25);
  stream_aim_max = aim ? 12 : 0;
  void'($value$plusargs("unique_percent=%d", stream_unique_percent));
  void'($value$plusargs("rate_percent=%d", stream_rate_percent));
  void'($value$plusargs("loaded_percent=%d", stream_loaded_percent));
  void'($value$plusargs("other_set_percent=%d", stream_other_set_percent));
  void'($value$plusargs("aim_max=%d", stream_aim_max));
  stream_sent_shared = 0;
  stream_sent_unique = 0;
  stream_refused = 0;
endfunction

// Pick a line for the next snoop. Lines 0 to loaded - 1 are the ones node A
// loads, as many more lines of the set are never touched, and the lines of
// the neighbouring set stand in for the other-set snoops.
function automatic longint unsigned stream_line(int loaded);
  int k;
  if (chance(stream_other_set_percent))
    return (starve_line(rand_range(0, 2 * loaded - 1)) + 64'h40) >> 6;
  if (chance(stream_loaded_percent)) k = rand_range(0, loaded - 1);
  else k = rand_range(loaded, 2 * loaded - 1);
  return starve_line(k) >> 6;
endfunction

// One snoop from the home, due after delay cycles. A line with an open
// transaction (a fill not yet acknowledged, or an earlier snoop) is refused
// by the L2 model, so a few lines are tried.
function automatic bit stream_send(int loaded, int delay);
  u_l2.snoop_latency_min = delay;
  u_l2.snoop_latency_max = delay;
  for (int attempt = 0; attempt < 4; attempt++) begin
    longint unsigned line = stream_line(loaded);
    bit unique_snoop = chance(stream_unique_percent);
    if (u_l2.home_snoop(NODE_A, unique_snoop ? L2_SNP_UNIQUE : L2_SNP_SHARED, line)) begin
      if (unique_snoop) stream_sent_unique++;
      else stream_sent_shared++;
      return 1;
    end
    stream_refused++;
  end
  return 0;
endfunction

// Node A loads doublewords of 4 * L1_WAYS lines of one set in turn, as in
// fill_order, while the L2 model, acting for other nodes, snoops A. In the
// stream form one snoop waits behind the one on the snoop channel, so the
// next is presented in the cycle after A takes the previous one and A's
// snoop queue stays full. A lower rate leaves a gap now and then. In the
// aimed form one snoop follows each response's last beat by 0 to aim_max
// cycles, which sweeps it across the installs of the set, because P0 itself
// is not seen at the ports. Every fill must send CompAck within D_fill of
// its last beat and every snoop must be answered within D_snoop.
task automatic test_snoop_stream(int loads, bit aim);
  int lines = 4 * int'(L1_WAYS);
  int stall_limit = watchdog / 2;
  longint unsigned stall_start = 0;
  longint unsigned stall_end = 0;
  bit done = 0;
  longint unsigned stream_cycles = 0;
  longint unsigned stream_busy = 0;
  stream_knobs(aim);
  starve_setup();
  $display("snoop stream: %s, SnpUnique %0d%%, rate %0d%%, loaded lines %0d%%, other set %0d%%, aim 0 to %0d cycles",
           aim ? string'("aimed") : string'("steady"), stream_unique_percent, stream_rate_percent,
           stream_loaded_percent, stream_other_set_percent, stream_aim_max);
  $display("snoop stream: D_fill %0d cycles, D_snoop %0d cycles (F %0d, Q %0d, A 4, L_A 0)",
           starve_fill_bound, starve_snoop_bound, FILL_BUFFERS, SNOOP_QUEUE);
  for (int i = 0; i < loads; i++)
    void'(push_load(NODE_A, SIZE_D, starve_line(i % lines) + 8 * longint'((i / lines) % 8)));
  fork
    begin
      run_all();
      done = 1;
    end
    while (!done) begin
      if (stall_start == 0 && now > node_last_retire[NODE_A] + longint'(stall_limit)) begin
        int head = result_value[NODE_A].size();
        stall_start = now;
        $display("snoop stream: cycle %0d: node A retired nothing for %0d cycles, op %0d (load of pa 0x%0h) waiting, so the stream stops",
                 now, stall_limit, head, op_va[NODE_A][head]);
      end
      if (stall_start != 0) begin
        if (stall_end == 0 && node_last_retire[NODE_A] > stall_start) stall_end = node_last_retire[NODE_A];
      end else if (aim) begin
        if (l2_rsp_valid[NODE_A] && l2_rsp_ready[NODE_A] && l2_rsp_last[NODE_A] &&
            l2_rsp_op[NODE_A] == L2_DATA)
          void'(stream_send(lines, rand_range(0, stream_aim_max)));
      end else if (u_l2.snoops[NODE_A].size() == 0 && chance(stream_rate_percent)) begin
        void'(stream_send(lines, 0));
      end
      if (stall_start == 0) begin
        stream_cycles++;
        if (l2_snp_valid[NODE_A]) stream_busy++;
      end
      cycles(1);
    end
  join
  if (stall_start != 0)
    $display("snoop stream: node A retired again %0d cycles after the stream stopped",
             (stall_end != 0 ? stall_end : node_last_retire[NODE_A]) - stall_start);
  drain_all();
  starve_watch = 0;
  $display("snoop stream: %0d loads of %0d lines, the L2 sent %0d SnpShared and %0d SnpUnique (%0d lines refused)",
           loads, lines, stream_sent_shared, stream_sent_unique, stream_refused);
  starve_verdict(NODE_A, 1, 1);
  // The stall is judged after the bounds, because an error ends the wait for the loads
  if (stall_start != 0)
    tb_error($sformatf("node A retired nothing for %0d cycles while the snoops kept coming", stall_limit));
  if (fills_judged[NODE_A] < loads / lines)
    tb_error($sformatf("only %0d fills for %0d loads, so the set did not thrash", fills_judged[NODE_A], loads));
  // The steady form is judged by how often a snoop waited on the channel,
  // because the node decides how fast it takes them. The aimed form sends
  // one snoop per response, unless the node takes them so slowly that one
  // nearly always waits, and lines with a snoop open are refused.
  $display("snoop stream: a snoop waited on the channel in %0d of %0d cycles", stream_busy, stream_cycles);
  if (aim && stream_sent_shared + stream_sent_unique < fills_judged[NODE_A] / 2
      && stream_busy * 10 < stream_cycles * 9)
    tb_error($sformatf("only %0d snoops sent during %0d fills", stream_sent_shared + stream_sent_unique,
                       fills_judged[NODE_A]));
  if (!aim && stream_busy * 200 < stream_cycles * longint'(stream_rate_percent))
    tb_error($sformatf("a snoop waited on the channel in only %0d of %0d cycles at a rate of %0d%%",
                       stream_busy, stream_cycles, stream_rate_percent));
  if (snoops_judged[NODE_A] != stream_sent_shared + stream_sent_unique)
    tb_error($sformatf("A answered %0d snoops of the %0d sent", snoops_judged[NODE_A],
                       stream_sent_shared + stream_sent_unique));
endtask
