// L1 hits of node A under a flood of snoops to lines of other sets

// Lines 0 to 3 are A's, one per set. The snoop lines lie in the eight sets
// after them, four lines SET_STRIDE apart in each. Every build has at least
// 128 sets, so no snoop line shares a set with A's lines.
localparam longint unsigned FLOOD_BASE = 64'h7_0000_0000;
localparam int FLOOD_LINES = 4;
localparam int FLOOD_SNOOP_LINES = 32;

function automatic longint unsigned flood_line(int k);
  return FLOOD_BASE + 64'h40 * longint'(k);
endfunction

function automatic longint unsigned flood_snoop_line(int k);
  return FLOOD_BASE + 64'h40 * longint'(FLOOD_LINES + k % 8) + SET_STRIDE * longint'(k / 8);
endfunction

int flood_sent_shared;
int flood_sent_unique;
int flood_held_back;

// One snoop from the home, as another node's read (SnpShared) or write
// (SnpUnique) would send it through a directory that does not list A. The
// L2 model refuses a line whose earlier snoop is still open, so the lines are
// tried in turn from a random one.
function automatic void flood_send();
  int first = $urandom % FLOOD_SNOOP_LINES;
  if (u_l2.free_snoop_id(NODE_A) >= 0) begin
    for (int k = 0; k < FLOOD_SNOOP_LINES; k++) begin
      longint unsigned line = flood_snoop_line((first + k) % FLOOD_SNOOP_LINES) >> 6;
      bit unique_snoop = chance(50);
      if (u_l2.home_snoop(NODE_A, unique_snoop ? L2_SNP_UNIQUE : L2_SNP_SHARED, line)) begin
        if (unique_snoop) flood_sent_unique++;
        else flood_sent_shared++;
        return;
      end
    end
  end
  flood_held_back++;
endfunction

// Node A brings its four lines into the L1 and then loads doublewords of them
// in turn, every load a hit. Meanwhile one snoop always waits behind the one
// on A's snoop channel, so the next is presented in the cycle after A takes
// the previous. Fills, snoops and values are judged as in snoop_stream.
task automatic test_snoop_flood(int loads);
  int stall_limit;
  int gets_before;
  int log_from;
  int log_to;
  int accepted;
  int head = 0;
  longint unsigned stream_start;
  longint unsigned stream_end;
  longint unsigned stall_start = 0;
  longint unsigned stall_end = 0;
  longint unsigned last_retire = 0;
  longint unsigned head_issue = 0;
  bit done = 0;

  // Prefetcher off, as in every snoop-stream test
  starve_setup();
  u_l2.snoop_latency_min = 0;
  u_l2.snoop_latency_max = 0;
  flood_sent_shared = 0;
  flood_sent_unique = 0;
  flood_held_back = 0;

  // These loads hit the L1 and wait for no L2 transaction, so the bounds
  // of Forward progress give them nothing to wait on but the line pipe's own
  // snoop and install terms. Four times D_snoop + D_fill (1,072 cycles on
  // the large build, 656 on the small and 392 on the min) is far more than
  // any of those, and well under the bench's watchdog.
  stall_limit = 4 * int'(starve_snoop_bound + starve_fill_bound);
  $display("snoop flood: D_snoop %0d cycles, D_fill %0d cycles, retirement limit %0d cycles",
           starve_snoop_bound, starve_fill_bound, stall_limit);

  // Warm lines
  for (int k = 0; k < FLOOD_LINES; k++) void'(push_load(NODE_A, SIZE_D, flood_line(k)));
  run_all();
  drain_all();
  gets_before = u_l2.count_gets;

  // Loads and snoop stream
  for (int i = 0; i < loads; i++)
    void'(push_load(NODE_A, SIZE_D, flood_line(i % FLOOD_LINES) + 8 * longint'((i / FLOOD_LINES) % 8)));
  stream_start = now;
  log_from = snoop_log[NODE_A].size();
  fork
    begin
      run_all();
      done = 1;
    end
    while (!done) begin
      last_retire = node_last_retire[NODE_A] > stream_start ? node_last_retire[NODE_A] : stream_start;
      if (stall_start == 0 && now > last_retire + longint'(stall_limit)) begin
        age_t age = g_node[NODE_A].u_core.ret_age;
        head = result_value[NODE_A].size();
        head_issue = g_node[NODE_A].u_core.inst[age].ld_cycle;
        stall_start = now;
        log_to = snoop_log[NODE_A].size();
        $display("snoop flood: cycle %0d: node A retired nothing since cycle %0d, so the stream stops",
                 now, node_last_retire[NODE_A]);
        $display("snoop flood: oldest op %0d (load of pa 0x%0h, age %0d) %s, %s",
                 head, op_va[NODE_A][head], age,
                 g_node[NODE_A].u_core.inst[age].ld_issued ?
                     $sformatf("issued in cycle %0d, %0d cycles ago", head_issue, now - head_issue) :
                     string'("not issued"),
                 g_node[NODE_A].u_core.inst[age].done ? string'("written back") :
                                                         string'("not written back"));
      end
      if (stall_start != 0) begin
        if (stall_end == 0 && node_last_retire[NODE_A] > stall_start) stall_end = node_last_retire[NODE_A];
      end else if (u_l2.snoops[NODE_A].size() == 0) begin
        flood_send();
      end
      cycles(1);
    end
  join
  if (stall_start == 0) log_to = snoop_log[NODE_A].size();
  stream_end = stall_start != 0 ? stall_start : now;
  if (stall_start != 0)
    $display("snoop flood: node A retired again %0d cycles after the stream stopped",
             (stall_end != 0 ? stall_end : node_last_retire[NODE_A]) - stall_start);
  drain_all();
  starve_watch = 0;

  // Stream figures
  accepted = log_to - log_from;
  $display("snoop flood: %0d loads of %0d lines, the L2 sent %0d SnpShared and %0d SnpUnique, %0d cycles without a free line or id",
           loads, FLOOD_LINES, flood_sent_shared, flood_sent_unique, flood_held_back);
  $display("snoop flood: A took %0d snoops in %0d cycles of stream (%0.3f a cycle), last retirement in cycle %0d",
           accepted, stream_end - stream_start, real'(accepted) / real'(stream_end - stream_start),
           node_last_retire[NODE_A]);
  starve_verdict(NODE_A, 1, 1);

  // The stall is judged after the bounds, because an error ends the wait for the loads
  if (stall_start != 0)
    tb_error($sformatf("node A retired nothing for %0d cycles while the snoops kept coming, op %0d oldest",
                       stall_limit, head));

  // Stream really ran. At full rate A takes about two snoops every three
  // cycles, and one in three is required.
  if (3 * longint'(accepted) < stream_end - stream_start)
    tb_error($sformatf("A took only %0d snoops in %0d cycles, fewer than one every three cycles", accepted,
                       stream_end - stream_start));
  if (snoops_judged[NODE_A] != flood_sent_shared + flood_sent_unique)
    tb_error($sformatf("A answered %0d snoops of the %0d sent", snoops_judged[NODE_A],
                       flood_sent_shared + flood_sent_unique));
  for (int i = log_from; i < snoop_log[NODE_A].size(); i++) begin
    if (snoop_log[NODE_A][i].with_data)
      tb_error($sformatf("A answered the snoop of line 0x%0h taken in cycle %0d with data, but holds no snoop line",
                         snoop_log[NODE_A][i].line, snoop_log[NODE_A][i].taken));
  end

  // Every load a hit, retired and checked
  if (u_l2.count_gets != gets_before)
    tb_error($sformatf("A sent %0d GetS during the stream, so not every load hit its warm line",
                       u_l2.count_gets - gets_before));
  if (result_value[NODE_A].size() != FLOOD_LINES + loads)
    tb_error($sformatf("A retired %0d ops of %0d", result_value[NODE_A].size(), FLOOD_LINES + loads));
  if (node_retired_loads[NODE_A] != FLOOD_LINES + loads)
    tb_error($sformatf("A retired %0d loads of %0d", node_retired_loads[NODE_A], FLOOD_LINES + loads));
  if (g_node[NODE_A].u_core.unchecked_loads != 0)
    tb_error($sformatf("%0d loads of A were not checked against the reference model",
                       g_node[NODE_A].u_core.unchecked_loads));
endtask
