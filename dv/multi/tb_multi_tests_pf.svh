// Stride prefetcher with snoops and stores from another node

localparam longint unsigned PF_SHARED = SHARED_BASE + 64'h40_0000;

int pf_fills_a = 0;
always @(posedge clk) if (!rst_status[NODE_A] && g_node[NODE_A].u_lsu.o_pf_fill) pf_fills_a++;

// Prefetch fills of every node, for the summary of every test
for (genvar n = 0; n < NODES; n++) begin : g_pf_fills
  int count = 0;
  always @(posedge clk) if (!rst_status[n] && g_node[n].u_lsu.o_pf_fill) count++;
  final $display("summary: node %0d sent %0d prefetch fills", n, count);
end

// Node A loads a buffer of shared lines in order, two loads a line, so that
// its prefetcher runs ahead of it. Node B stores unique values to random
// words of the same lines and loads some, so that its snoops meet A's lines
// while a prefetch fetches them and after one has brought them in. The
// axiomatic checker judges every value.
task automatic test_pf_snoop(int rounds);
  localparam int LINES = 128;
  setup_shared(PF_SHARED, PF_SHARED + 64 * LINES, 1);
  init_shared_words(PF_SHARED, LINES);
  // Node A dispatches slowly, so that its prefetches run ahead of its loads
  knobs[NODE_A] = '{0, 0, 0, 100, 6, 0};
  busy_node(NODE_B);
  g_node[NODE_A].u_core.pc_region_shift = 24;
  for (int r = 0; r < rounds; r++) begin
    for (int k = 0; k < 2 * LINES; k++) begin
      void'(push_load(NODE_A, SIZE_D, PF_SHARED + 32 * longint'(k)));
      if (k % 2 == 0) begin
        longint unsigned pa = PF_SHARED + 8 * longint'($urandom % (8 * LINES));
        if (chance(70)) begin
          longint unsigned value = unique_value(NODE_B);
          void'(push_store(NODE_B, SIZE_D, pa, value));
          stored_value[pa][value] = 1;
        end else begin
          void'(push_load(NODE_B, SIZE_D, pa));
        end
      end
    end
  end
  run_all();
  $display("pf_snoop: node A sent %0d prefetch fills, the L2 sent %0d snoops", pf_fills_a,
           u_l2.count_snoops);
  if (pf_fills_a == 0) tb_error("node A sent no prefetch fill");
  if (u_l2.count_snoops == 0) tb_error("no snoop reached a node");
endtask

// Node A's prefetch GetS, each with the cycle it was taken and the cycle of
// its last data beat
typedef struct {
  longint unsigned line;
  longint unsigned sent;
  longint unsigned data;
} pf_fetch_t;

pf_fetch_t pf_fetches_a[$];
int pf_fetch_open_a[int];

bit pf_a_req_fire;
l2_req_op_e pf_a_req_op;
line_addr_t pf_a_req_line;
int pf_a_req_id;
bit pf_a_fill;
bit pf_a_rsp_fire;
l2_rsp_op_e pf_a_rsp_op;
int pf_a_rsp_id;
bit pf_a_rsp_last;
bit pf_a_rst;
bit pf_a_pending = 0;
longint unsigned pf_a_pending_line;
int pf_a_pending_id;
longint unsigned pf_a_pending_sent;

always @(posedge clk) begin
  pf_a_req_fire <= l2_req_valid[NODE_A] && l2_req_ready[NODE_A];
  pf_a_req_op <= l2_req_op[NODE_A];
  pf_a_req_line <= l2_req_line[NODE_A];
  pf_a_req_id <= int'(l2_req_id[NODE_A]);
  pf_a_fill <= g_node[NODE_A].u_lsu.o_pf_fill;
  pf_a_rsp_fire <= l2_rsp_valid[NODE_A] && l2_rsp_ready[NODE_A];
  pf_a_rsp_op <= l2_rsp_op[NODE_A];
  pf_a_rsp_id <= int'(l2_rsp_id[NODE_A]);
  pf_a_rsp_last <= l2_rsp_last[NODE_A];
  pf_a_rst <= rst_status[NODE_A];
end

// o_pf_fill marks the GetS taken in the cycle before it
always @(negedge clk) begin
  if (pf_a_rst) begin
    pf_a_pending = 0;
    pf_fetch_open_a.delete();
  end else begin
    if (pf_a_pending && pf_a_fill) begin
      pf_fetches_a.push_back('{line: pf_a_pending_line, sent: pf_a_pending_sent, data: 0});
      pf_fetch_open_a[pf_a_pending_id] = pf_fetches_a.size() - 1;
    end
    pf_a_pending = pf_a_req_fire && pf_a_req_op == L2_GETS;
    pf_a_pending_line = longint'(pf_a_req_line);
    pf_a_pending_id = pf_a_req_id;
    pf_a_pending_sent = now - 1;
    if (pf_a_rsp_fire && pf_a_rsp_last && pf_a_rsp_op != L2_PUT_ACK &&
        pf_fetch_open_a.exists(pf_a_rsp_id)) begin
      pf_fetches_a[pf_fetch_open_a[pf_a_rsp_id]].data = now - 1;
      pf_fetch_open_a.delete(pf_a_rsp_id);
    end
  end
end

// One op of node B to a random word of a line: a store of a value no other
// store writes, or a load
function automatic void pf_node_b_op(longint unsigned line);
  longint unsigned pa = (line << 6) + 8 * longint'($urandom % 8);
  if (chance(70)) begin
    longint unsigned value = unique_value(NODE_B);
    void'(push_store(NODE_B, SIZE_D, pa, value));
    stored_value[pa][value] = 1;
  end else begin
    void'(push_load(NODE_B, SIZE_D, pa));
  end
endfunction

// Node A reads a buffer of fresh shared lines once, two loads a line, behind
// an L2 that answers in 40 to 80 cycles and has a coarse directory, which
// also snoops nodes it does not list. As each prefetch GetS of A is taken,
// node B is given an op to one of the next two lines, which A is about to
// prefetch, or to that line once it has installed. B's transaction on a line
// ahead then snoops A while A's prefetch GetS for it waits behind it, and
// the others snoop lines that A has brought in and not yet read. The meetings are then counted from A's ports: snoops taken by
// A for a line while A's prefetch of it waits for data, and snoops taken
// after such a prefetch has installed and before any load of A to that line
// issued. Both kinds must occur, and the values stay with the axiomatic
// checker.
task automatic test_pf_snoop_meet(int lines);
  int fetching[2], prefetched[2];
  int by_line[longint unsigned][$];
  longint unsigned first_load[longint unsigned][$];
  int later[$];
  int aimed = 0;
  setup_shared(PF_SHARED, PF_SHARED + 64 * longint'(lines), 1);
  init_shared_words(PF_SHARED, lines);
  u_l2.snoop_sharers = 1;
  u_l2.snoop_unlisted = 1;
  u_l2.latency_min = 40;
  u_l2.latency_max = 80;
  // With four fill buffers A reads a line only every 60 cycles or so, longer
  // than the L2 takes, or its own misses leave its one prefetch no buffer
  knobs[NODE_A] = '{0, 0, 0, 100, FILL_BUFFERS < 8 ? 3 : 6, 0};
  busy_node(NODE_B);
  g_node[NODE_A].u_core.pc_region_shift = 24;
  for (int k = 0; k < 2 * lines; k++) void'(push_load(NODE_A, SIZE_D, PF_SHARED + 32 * longint'(k)));
  run_node[NODE_A] = 1;
  run_node[NODE_B] = 1;
  begin
    int next = 0;
    cycles(2);
    while (!node_idle[NODE_A] || feed[NODE_A].size() != 0) begin
      cycles(1);
      if (errors != 0) finish(0);
      for (; next < pf_fetches_a.size(); next++) begin
        longint unsigned line = pf_fetches_a[next].line;
        if (line < PF_SHARED >> 6 || line >= (PF_SHARED >> 6) + longint'(lines)) continue;
        if (chance(50)) begin
          longint unsigned ahead = line + 1 + longint'($urandom % 2);
          if (ahead < (PF_SHARED >> 6) + longint'(lines)) begin
            pf_node_b_op(ahead);
            aimed++;
          end
        end else if (chance(60)) begin
          later.push_back(next);
        end
      end
      for (int i = 0; i < later.size(); i++) begin
        if (pf_fetches_a[later[i]].data != 0 && now > pf_fetches_a[later[i]].data + 4) begin
          pf_node_b_op(pf_fetches_a[later[i]].line);
          aimed++;
          later.delete(i);
          i--;
        end
      end
    end
  end
  run_all();
  if (pf_fills_a == 0) tb_error("node A sent no prefetch fill");
  $display("pf_snoop_meet: node B was given %0d ops aimed at lines of A's prefetches", aimed);
  foreach (pf_fetches_a[k]) by_line[pf_fetches_a[k].line].push_back(k);
  for (int p = 0; p < g_node[NODE_A].u_core.prog.size(); p++) begin
    if (g_node[NODE_A].u_core.prog[p].store || !g_node[NODE_A].u_core.prog[p].retired) continue;
    first_load[g_node[NODE_A].u_core.prog[p].va >> 6].push_back(g_node[NODE_A].u_core.prog[p].issue_cycle);
  end
  fetching = '{0, 0};
  prefetched = '{0, 0};
  foreach (snoop_log[NODE_A][i]) begin
    longint unsigned line = snoop_log[NODE_A][i].line;
    longint unsigned taken = snoop_log[NODE_A][i].taken;
    int kind = int'(snoop_log[NODE_A][i].unique_snoop);
    int latest = -1;
    if (!by_line.exists(line)) continue;
    foreach (by_line[line][j]) begin
      if (pf_fetches_a[by_line[line][j]].sent <= taken) latest = by_line[line][j];
    end
    if (latest < 0) continue;
    if (pf_fetches_a[latest].data == 0 || taken <= pf_fetches_a[latest].data) begin
      fetching[kind]++;
    end else begin
      pf_fetch_t f = pf_fetches_a[latest];
      bit gone = 0;
      if (first_load.exists(line)) begin
        foreach (first_load[line][l]) gone |= first_load[line][l] >= f.sent && first_load[line][l] < taken;
      end
      for (int e = 0; e < i; e++) begin
        gone |= snoop_log[NODE_A][e].line == line && snoop_log[NODE_A][e].unique_snoop &&
            snoop_log[NODE_A][e].taken > f.data;
      end
      if (!gone) prefetched[kind]++;
    end
  end
  $display("pf_snoop_meet: %0d prefetch GetS of node A; snoops to A while its prefetch waited: %0d SnpShared, %0d SnpUnique; after it installed and before use: %0d SnpShared, %0d SnpUnique",
           pf_fetches_a.size(), fetching[0], fetching[1], prefetched[0], prefetched[1]);
  if (fetching[0] + fetching[1] == 0) tb_error("no snoop met a line while node A prefetched it");
  if (prefetched[1] == 0) tb_error("no SnpUnique met a line that node A had prefetched and not yet used");
endtask

// The random mix of test_random on every node, with fences, classes and
// atomics, around two streams of each node's own in private memory, one up
// at +64 and one down at -192. Loads of nodes A and B share a PC per 1 MiB
// region, so that the streams train the prefetcher while the random ops go
// on, and both must send prefetch fills. Private values are judged by the reference
// model and shared ones by the axiomatic checker.
task automatic test_pf_random_mix(int ops, int shared_percent);
  localparam longint unsigned UP = 64'h200_0000;
  localparam longint unsigned DOWN = 64'h210_0000 + 64'hf_0000;
  fences = 1;
  setup_shared(SHARED_BASE, SHARED_BASE + 64'h1000 + SET_STRIDE * 8, 1);
  init_shared_words(SHARED_BASE, 8);
  init_shared_words(COUNTER_BASE, 1);
  for (int k = 0; k < 8; k++) init_shared_words(SHARED_BASE + 64'h1000 + SET_STRIDE * longint'(k), 1);
  g_node[NODE_A].u_core.pc_region_shift = 20;
  g_node[NODE_B].u_core.pc_region_shift = 20;
  for (int n = 0; n < NODES; n++) begin
    longint unsigned base = PRIVATE_BASE + PRIVATE_SPAN * longint'(n);
    int up = 0, down = 0;
    busy_node(n);
    for (int i = 0; i < ops; i++) begin
      if (chance(shared_percent)) push_shared_op(n);
      else push_private_op(n);
      if (i % 2 == 0) begin
        if (chance(60)) void'(push_load(n, SIZE_D, base + UP + 64 * longint'(up++) + 8));
        else void'(push_load(n, SIZE_D, base + DOWN - 192 * longint'(down++)));
      end
    end
  end
  run_all();
  $display("pf_random_mix: prefetch fills of node 0 %0d, of node 1 %0d", g_pf_fills[0].count,
           g_pf_fills[1].count);
  if (g_pf_fills[0].count == 0 || g_pf_fills[1].count == 0)
    tb_error("a node sent no prefetch fill in the random mix");
endtask
