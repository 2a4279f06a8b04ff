// Fills of one set while a snoop to that set is nearly always waiting

// Retirement watchdog of this test, below the testbench's own, so that the
// stream can be stopped and the verdict on the bounds still printed
localparam int SNOOP_SET_STALL = 10000;

int snoop_set_shared;
int snoop_set_unique;
int snoop_set_refused;
int snoop_set_own;

// One snoop to A for a line of the set, as a read (SnpShared) or a write
// (SnpUnique) of another node under a coarse directory would send. The L2
// model refuses a line with a transaction open, which covers a fill without
// its CompAck and a snoop not yet answered, so a few lines are tried.
function automatic bit snoop_set_send(int loaded, int lines);
  for (int attempt = 0; attempt < 4; attempt++) begin
    int k = $urandom % lines;
    bit unique_snoop = chance(50);
    if (u_l2.home_snoop(NODE_A, unique_snoop ? L2_SNP_UNIQUE : L2_SNP_SHARED, starve_line(k) >> 6)) begin
      if (unique_snoop) snoop_set_unique++;
      else snoop_set_shared++;
      if (k < loaded) snoop_set_own++;
      return 1;
    end
    snoop_set_refused++;
  end
  return 0;
endfunction

// Node A loads doublewords of 4 * L1_WAYS lines of one set in turn, as in
// fill_order. The L2 model stands in for other nodes that read and write
// twice as many lines of the set, A's and as many more. A snoop is queued
// whenever none waits behind the one on A's snoop channel, so the next is
// presented as soon as A takes one. Every fill must send CompAck within
// D_fill of its last beat and every snoop must be answered within D_snoop
// of its acceptance.
task automatic test_snoop_set(int loads);
  int loaded = 4 * int'(L1_WAYS);
  int lines = 8 * int'(L1_WAYS);
  longint unsigned stream_cycles = 0;
  longint unsigned presented_cycles = 0;
  longint unsigned stall_start = 0;
  longint unsigned stall_end = 0;
  bit done = 0;
  starve_setup();
  u_l2.snoop_latency_min = 0;
  u_l2.snoop_latency_max = 0;
  snoop_set_shared = 0;
  snoop_set_unique = 0;
  snoop_set_refused = 0;
  snoop_set_own = 0;
  $display("snoop set: D_fill %0d cycles, D_snoop %0d cycles (F %0d, Q %0d, A 4, L_A 0), retirement watchdog %0d cycles",
           starve_fill_bound, starve_snoop_bound, FILL_BUFFERS, SNOOP_QUEUE, SNOOP_SET_STALL);
  for (int i = 0; i < loads; i++)
    void'(push_load(NODE_A, SIZE_D, starve_line(i % loaded) + 8 * longint'((i / loaded) % 8)));

  fork
    begin
      run_all();
      done = 1;
    end
    while (!done) begin
      if (stall_start == 0 && now > node_last_retire[NODE_A] + longint'(SNOOP_SET_STALL)) begin
        int head = result_value[NODE_A].size();
        stall_start = now;
        $display("snoop set: cycle %0d: node A retired nothing for %0d cycles, op %0d (load of pa 0x%0h) waiting, so the snoops stop",
                 now, SNOOP_SET_STALL, head, op_va[NODE_A][head]);
      end
      if (stall_start != 0) begin
        if (stall_end == 0 && node_last_retire[NODE_A] > stall_start) stall_end = node_last_retire[NODE_A];
      end else begin
        stream_cycles++;
        if (l2_snp_valid[NODE_A]) presented_cycles++;
        if (u_l2.snoops[NODE_A].size() == 0) void'(snoop_set_send(loaded, lines));
      end
      cycles(1);
    end
  join
  if (stall_start != 0)
    $display("snoop set: node A retired again %0d cycles after the snoops stopped",
             (stall_end != 0 ? stall_end : node_last_retire[NODE_A]) - stall_start);
  drain_all();
  starve_watch = 0;

  // Verdict
  $display("snoop set: %0d loads of %0d lines, the L2 sent %0d SnpShared and %0d SnpUnique over %0d lines, %0d to A's lines (%0d lines refused)",
           loads, loaded, snoop_set_shared, snoop_set_unique, lines, snoop_set_own, snoop_set_refused);
  $display("snoop set: a snoop on A's channel in %0d of %0d cycles (%0d%%)", presented_cycles,
           stream_cycles, stream_cycles == 0 ? 0 : 100 * presented_cycles / stream_cycles);
  $display("snoop set: slowest fill %0d cycles against D_fill %0d, slowest snoop %0d cycles against D_snoop %0d",
           fill_slowest[NODE_A], starve_fill_bound, snoop_slowest[NODE_A], starve_snoop_bound);
  starve_verdict(NODE_A, 1, 1);
  // Stall and stimulus checks
  if (stall_start != 0)
    tb_error($sformatf("node A retired nothing for %0d cycles while the snoops kept coming", SNOOP_SET_STALL));
  if (fills_judged[NODE_A] < loads / loaded)
    tb_error($sformatf("only %0d fills for %0d loads, so the set did not thrash", fills_judged[NODE_A], loads));
  if (10 * presented_cycles < 9 * stream_cycles)
    tb_error("a snoop waited on A's channel in fewer than nine cycles in ten, so the stream was not steady");
  if (snoop_set_shared == 0 || snoop_set_unique == 0) tb_error("the L2 did not send both kinds of snoop");
  if (snoop_set_own == 0 || snoop_set_own == snoop_set_shared + snoop_set_unique)
    tb_error("the snoops did not cover both A's lines and the others of the set");
  if (snoops_judged[NODE_A] != snoop_set_shared + snoop_set_unique)
    tb_error($sformatf("A answered %0d snoops of the %0d sent", snoops_judged[NODE_A],
                       snoop_set_shared + snoop_set_unique));
endtask
