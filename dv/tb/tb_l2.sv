// L2 home model: MESI directory, snoops, memory and protocol checks for one to four request nodes
module tb_l2
  import sp_lsu_pkg::*;
  import tb_pkg::*;
#(
    parameter int NODES = 1,
    parameter int FILL_BUFFERS = 16,
    parameter int WB_ENTRIES = 4
) (
    input logic i_clk,
    input logic i_rst_status[NODES],

    input  logic                     i_req_valid[NODES],
    output logic                     o_req_ready[NODES],
    input  l2_req_op_e               i_req_op   [NODES],
    input  line_addr_t               i_req_line [NODES],
    input  logic       [L2_ID_W-1:0] i_req_id   [NODES],
    input  beat_t                    i_req_data [NODES],
    input  logic                     i_req_last [NODES],

    output logic                     o_rsp_valid[NODES],
    input  logic                     i_rsp_ready[NODES],
    output l2_rsp_op_e               o_rsp_op   [NODES],
    output logic       [L2_ID_W-1:0] o_rsp_id   [NODES],
    output mesi_e                    o_rsp_state[NODES],
    output beat_t                    o_rsp_data [NODES],
    output logic                     o_rsp_last [NODES],

    output logic                      o_snp_valid[NODES],
    input  logic                      i_snp_ready[NODES],
    output l2_snp_op_e                o_snp_op   [NODES],
    output line_addr_t                o_snp_line [NODES],
    output logic       [SNP_ID_W-1:0] o_snp_id   [NODES],

    input  logic                     i_ack_valid[NODES],
    output logic                     o_ack_ready[NODES],
    input  l2_ack_op_e               i_ack_op   [NODES],
    input  logic       [L2_ID_W-1:0] i_ack_id   [NODES],
    input  beat_t                    i_ack_data [NODES],
    input  logic                     i_ack_last [NODES]
);

  localparam int WB_BASE = 16;
  localparam int SNP_IDS = 1 << SNP_ID_W;
  localparam int HOME = -1;

  typedef enum int {
    DIR_I,
    DIR_S,
    DIR_E,
    DIR_M
  } dir_e;

  typedef struct {
    l2_req_op_e      op;
    longint unsigned line;
    int              id;
    line_data_t      data;
    longint unsigned arrival;
    bit              waited;
  } request_t;

  typedef struct {
    l2_rsp_op_e      op;
    int              id;
    mesi_e           state;
    line_data_t      data;
    longint unsigned line;
    longint unsigned due;
    bit              waited;
  } response_t;

  // One open transaction per line. The requester is a node, or HOME for the
  // collection at the end of a run.
  typedef struct {
    int node;
    int id;
    l2_req_op_e op;
    bit await_ack;
    int snoops_open;
    bit dropped;
  } txn_t;

  typedef struct {
    l2_snp_op_e      op;
    longint unsigned line;
    int              id;
    longint unsigned due;
  } snoop_t;

  // Snoop ids in use per node, from queueing until the answer is taken
  typedef struct {
    bit              busy;
    bit              sent;
    l2_snp_op_e      op;
    longint unsigned line;
    bit              owner;
  } snoop_slot_t;

  // Delivered fills waiting for CompAck, oldest first. An id can be reused
  // before the CompAck of its earlier fill has been taken.
  typedef struct {
    int node;
    int id;
    longint unsigned line;
  } ack_wait_t;

  // Messages as the L2 saw them, for the directed tests
  typedef struct {
    longint unsigned cycle;
    int              node;
    string           what;
    longint unsigned line;
  } event_t;

  typedef struct {
    int              node;
    longint unsigned pa;
    longint unsigned value;
  } coherence_t;

  // Knobs
  int req_ready_percent = 85;
  int ack_ready_percent = 85;
  int latency_min = 4;
  int latency_max = 30;
  int snoop_latency_min = 1;
  int snoop_latency_max = 20;
  int share_percent = 20;
  int beat_gap_percent = 20;
  bit hold_all = 0;
  bit hold_req[NODES];
  bit hold_ack[NODES];
  bit hold_putm[NODES];
  bit hold_snoops[NODES];
  int line_delay[longint unsigned];
  int snoop_delay[longint unsigned];
  bit hold_line[longint unsigned];
  longint unsigned data_cycle[longint unsigned];
  bit keep_events = 0;
  bit log_coherence = 0;
  // Serve the requests for one line in arrival order, and the nodes in the
  // order of their oldest requests, instead of a random order
  bit fair = 0;
  // A GetS also snoops the nodes listed as sharers, and every request also
  // snoops the nodes not listed at all, as an L2 with a coarser directory
  // may. The node answers these snoops with SnoopAck.
  bit snoop_sharers = 0;
  bit snoop_unlisted = 0;
  // GetM and Upgrade are taken but not opened, and do not hold back later
  // requests for their line, so that a test can have them open after a GetS
  bit defer_own = 0;

  // Memory and directory
  line_data_t mem[longint unsigned];
  bit written_back[longint unsigned];
  dir_e dir[longint unsigned];  // key: line * 4 + node
  txn_t txn[longint unsigned];

  // Per node
  request_t requests[NODES][$];
  response_t responses[NODES][$];
  snoop_t snoops[NODES][$];
  snoop_slot_t snoop_slot[NODES][SNP_IDS];
  bit putm_open[NODES];
  request_t putm_msg[NODES];
  bit rsp_active[NODES];
  response_t rsp_cur[NODES];
  int rsp_beat[NODES];
  bit snp_active[NODES];
  snoop_t snp_cur[NODES];
  bit answer_open[NODES];
  int answer_id[NODES];
  beat_t answer_low[NODES];
  bit fb_busy[NODES][FB_MAX];
  longint unsigned fb_line[NODES][FB_MAX];
  ack_wait_t ack_wait[$];
  bit wb_busy[NODES][WB_MAX];
  longint unsigned wb_line[NODES][WB_MAX];
  // A write-back entry that answered a snoop: its PutM is stale and must
  // carry the same data
  line_data_t stale_data[longint unsigned];  // key: line * 4 + node
  // How a listed owner answered the snoop of a transaction that has not
  // granted yet, when no PutM came first. After SnoopAckData its PutM is
  // stale, and after SnoopAck it has no PutM to send.
  bit answered_data[longint unsigned];  // key: line * 4 + node
  bit released[longint unsigned];

  event_t events[$];
  coherence_t coherence[$];

  // Counts
  int count_gets = 0;
  int count_getm = 0;
  int count_upgrade = 0;
  int count_upgrade_data = 0;
  int count_putm = 0;
  int count_putm_stale = 0;
  int count_share = 0;
  int count_m_dropped = 0;
  int count_snoops = 0;
  int count_snoop_data = 0;
  int count_dropped_txn = 0;
  int count_putm_open = 0;
  int count_putm_own_open = 0;
  int count_putm_stale_open = 0;
  int count_putm_waited = 0;
  int count_putack_waited = 0;
  int count_passed = 0;
  int max_queued = 0;
  int max_fills = 0;
  bit collecting = 0;
  longint unsigned arrivals = 0;

  bit trace = 0;
  initial trace = $test$plusargs("l2trace");

  // Every request and acknowledge taken at once, and each response sent
  // whole, back to back, this many cycles after its request opened
  function automatic void fixed_latency(int latency);
    req_ready_percent = 100;
    ack_ready_percent = 100;
    beat_gap_percent = 0;
    latency_min = latency;
    latency_max = latency;
  endfunction

  function automatic void random_latency();
    req_ready_percent = 85;
    ack_ready_percent = 85;
    beat_gap_percent = 20;
    latency_min = 4;
    latency_max = 30;
  endfunction

  initial begin
    for (int n = 0; n < NODES; n++) begin
      hold_req[n] = 0;
      hold_ack[n] = 0;
      hold_putm[n] = 0;
      hold_snoops[n] = 0;
    end
  end

  // Handshakes of the cycle that ends
  bit s_req_fire[NODES];
  l2_req_op_e s_req_op[NODES];
  line_addr_t s_req_line[NODES];
  logic [L2_ID_W-1:0] s_req_id[NODES];
  beat_t s_req_data[NODES];
  beat_t s_ack_data[NODES];
  logic s_ack_last[NODES];
  logic s_req_last[NODES];
  bit s_rsp_fire[NODES];
  bit s_snp_fire[NODES];
  bit s_ack_fire[NODES];
  l2_ack_op_e s_ack_op[NODES];
  logic [L2_ID_W-1:0] s_ack_id[NODES];
  bit s_rst[NODES];

  always @(posedge i_clk) begin
    for (int n = 0; n < NODES; n++) begin
      s_req_fire[n] <= i_req_valid[n] && o_req_ready[n];
      s_req_op[n] <= i_req_op[n];
      s_req_line[n] <= i_req_line[n];
      s_req_id[n] <= i_req_id[n];
      s_req_data[n] <= i_req_data[n];
      s_req_last[n] <= i_req_last[n];
      s_rsp_fire[n] <= o_rsp_valid[n] && i_rsp_ready[n];
      s_snp_fire[n] <= o_snp_valid[n] && i_snp_ready[n];
      s_ack_fire[n] <= i_ack_valid[n] && o_ack_ready[n];
      s_ack_op[n] <= i_ack_op[n];
      s_ack_id[n] <= i_ack_id[n];
      s_ack_data[n] <= i_ack_data[n];
      s_ack_last[n] <= i_ack_last[n];
      s_rst[n] <= i_rst_status[n];
    end
  end

  function automatic longint unsigned dir_key(longint unsigned line, int node);
    return (line << 2) | longint'(node);
  endfunction

  function automatic dir_e dir_of(longint unsigned line, int node);
    longint unsigned key = dir_key(line, node);
    return dir.exists(key) ? dir[key] : DIR_I;
  endfunction

  function automatic bit owner(dir_e state);
    return state == DIR_E || state == DIR_M;
  endfunction

  function automatic void set_dir(longint unsigned line, int node, dir_e state);
    longint unsigned key = dir_key(line, node);
    if (state == DIR_I) begin
      if (dir.exists(key)) dir.delete(key);
    end else begin
      dir[key] = state;
    end
  endfunction

  function automatic line_data_t line_data(longint unsigned line);
    line_data_t data;
    if (mem.exists(line)) return mem[line];
    for (int w = 0; w < 8; w++) data[64*w+:64] = sp_model_init_word((line << 6) + longint'(8 * w));
    return data;
  endfunction

  function automatic longint unsigned read_word(longint unsigned pa);
    line_data_t data = line_data(pa >> 6);
    return data[64*int'(pa[5:3])+:64];
  endfunction

  function automatic string line_text(longint unsigned line);
    return $sformatf("line 0x%0h (pa 0x%0h)", line, line << 6);
  endfunction

  function automatic void note_event(int node, string what, longint unsigned line);
    event_t e;
    if (trace) tb_note($sformatf("L2 node %0d %s %s", node, what, line_text(line)));
    if (!keep_events) return;
    e.cycle = now;
    e.node = node;
    e.what = what;
    e.line = line;
    events.push_back(e);
  endfunction

  // Index of the first matching event at or after from, or -1
  function automatic int find_event(int node, string what, longint unsigned line, int from = 0);
    for (int i = from; i < events.size(); i++) begin
      if (events[i].node == node && events[i].what == what && events[i].line == line) return i;
    end
    return -1;
  endfunction

  function automatic int fills_in_flight(int node);
    int count = 0;
    for (int i = 0; i < FB_MAX; i++) count += int'(fb_busy[node][i]);
    return count;
  endfunction

  function automatic bit other_holder(longint unsigned line, int node);
    for (int m = 0; m < NODES; m++) begin
      if (m != node && dir_of(line, m) != DIR_I) return 1;
    end
    return 0;
  endfunction

  // Whether a request of node n for the line snoops node m
  function automatic bit snoops_node(l2_req_op_e op, longint unsigned line, int n, int m);
    dir_e state = dir_of(line, m);
    if (m == n) return 0;
    if (op != L2_GETS) return state != DIR_I || snoop_unlisted;
    return owner(state) || (snoop_sharers && state == DIR_S) || (snoop_unlisted && state == DIR_I);
  endfunction

  function automatic int free_snoop_id(int node);
    for (int i = 0; i < SNP_IDS; i++) begin
      if (!snoop_slot[node][i].busy) return i;
    end
    return -1;
  endfunction

  // Write data that a node hands back into the L2 copy. Every word that
  // changes is reported in the order the L2 serializes the line.
  function automatic void take_line_data(int node, longint unsigned line, line_data_t data);
    line_data_t old = line_data(line);
    for (int w = 0; w < 8; w++) begin
      if (log_coherence && data[64*w+:64] != old[64*w+:64]) begin
        coherence_t c;
        c.node  = node;
        c.pa    = (line << 6) + longint'(8 * w);
        c.value = data[64*w+:64];
        coherence.push_back(c);
      end
    end
    mem[line] = data;
    written_back[line] = 1;
  endfunction

  function automatic void queue_response(int n, l2_rsp_op_e op, int id, mesi_e state,
                                         longint unsigned line);
    response_t r;
    r.op = op;
    r.id = id;
    r.state = state;
    r.line = line;
    r.data = line_data(line);
    r.due = now + longint'(rand_range(latency_min, latency_max));
    if (line_delay.exists(line)) r.due += longint'(line_delay[line]);
    r.waited = 0;
    responses[n].push_back(r);
  endfunction

  function automatic void queue_snoop(int n, l2_snp_op_e op, longint unsigned line);
    snoop_t s;
    int id = free_snoop_id(n);
    s.op = op;
    s.line = line;
    s.id = id;
    s.due = now + longint'(rand_range(snoop_latency_min, snoop_latency_max));
    if (snoop_delay.exists(line)) s.due += longint'(snoop_delay[line]);
    snoop_slot[n][id].busy = 1;
    snoop_slot[n][id].sent = 0;
    snoop_slot[n][id].op = op;
    snoop_slot[n][id].line = line;
    snoop_slot[n][id].owner = owner(dir_of(line, n));
    snoops[n].push_back(s);
    txn[line].snoops_open++;
    count_snoops++;
    note_event(n, op == L2_SNP_SHARED ? "queue SnpShared" : "queue SnpUnique", line);
  endfunction

  // All snoop answers are in: update the directory and respond
  function automatic void grant(longint unsigned line);
    txn_t t = txn[line];
    int n = t.node;
    dir_e held;
    for (int m = 0; m < NODES; m++) begin
      if (released.exists(dir_key(line, m))) released.delete(dir_key(line, m));
      if (answered_data.exists(dir_key(line, m))) answered_data.delete(dir_key(line, m));
    end
    // A dropped requester gets no response, but the snoops it caused have
    // changed the other copies all the same
    if (n == HOME || t.dropped) begin
      for (int m = 0; m < NODES; m++) begin
        if (m == n) continue;
        if (t.op != L2_GETS) set_dir(line, m, DIR_I);
        else if (owner(dir_of(line, m))) set_dir(line, m, DIR_S);
      end
      if (t.dropped) count_dropped_txn++;
      txn.delete(line);
      return;
    end
    held = dir_of(line, n);
    case (t.op)
      L2_GETS: begin
        for (int m = 0; m < NODES; m++) begin
          if (m != n && owner(dir_of(line, m))) set_dir(line, m, DIR_S);
        end
        if (other_holder(line, n) || chance(share_percent)) begin
          count_share++;
          set_dir(line, n, DIR_S);
          queue_response(n, L2_DATA, t.id, MESI_S, line);
        end else begin
          set_dir(line, n, DIR_E);
          queue_response(n, L2_DATA, t.id, MESI_E, line);
        end
      end
      L2_GETM: begin
        for (int m = 0; m < NODES; m++) if (m != n) set_dir(line, m, DIR_I);
        set_dir(line, n, DIR_M);
        queue_response(n, L2_DATA, t.id, MESI_M, line);
      end
      default: begin
        for (int m = 0; m < NODES; m++) if (m != n) set_dir(line, m, DIR_I);
        set_dir(line, n, DIR_M);
        if (held == DIR_S) begin
          queue_response(n, L2_UPGRADE_ACK, t.id, MESI_M, line);
        end else begin
          count_upgrade_data++;
          note_event(n, "Upgrade answered with Data", line);
          queue_response(n, L2_DATA, t.id, MESI_M, line);
        end
      end
    endcase
  endfunction

  function automatic void snoop_answered(longint unsigned line);
    if (!txn.exists(line) || txn[line].snoops_open == 0) begin
      tb_error($sformatf("L2: snoop answer for %s, whose transaction has closed", line_text(line)));
      return;
    end
    txn[line].snoops_open--;
    if (txn[line].snoops_open == 0) grant(line);
  endfunction

  // Drop a node: its messages, transactions, snoops and directory entries
  function automatic void drop_node(int n);
    longint unsigned key;
    longint unsigned keys[$];
    requests[n].delete();
    responses[n].delete();
    snoops[n].delete();
    putm_open[n] = 0;
    rsp_active[n] = 0;
    snp_active[n] = 0;
    answer_open[n] = 0;
    for (int i = 0; i < FB_MAX; i++) fb_busy[n][i] = 0;
    for (int i = ack_wait.size() - 1; i >= 0; i--) begin
      if (ack_wait[i].node == n) ack_wait.delete(i);
    end
    for (int i = 0; i < WB_MAX; i++) wb_busy[n][i] = 0;
    if (stale_data.first(key)) begin
      do if (int'(key & 3) == n) keys.push_back(key); while (stale_data.next(key));
    end
    foreach (keys[i]) stale_data.delete(keys[i]);
    keys.delete();
    if (released.first(key)) begin
      do if (int'(key & 3) == n) keys.push_back(key); while (released.next(key));
    end
    foreach (keys[i]) released.delete(keys[i]);
    keys.delete();
    if (answered_data.first(key)) begin
      do if (int'(key & 3) == n) keys.push_back(key); while (answered_data.next(key));
    end
    foreach (keys[i]) answered_data.delete(keys[i]);
    keys.delete();
    if (dir.first(key)) begin
      do if (int'(key & 3) == n) keys.push_back(key); while (dir.next(key));
    end
    foreach (keys[i]) dir.delete(keys[i]);
    keys.delete();

    // Own transactions end without a response. One that still waits for
    // snoop answers of other nodes stays open until they are in.
    if (txn.first(key)) begin
      do if (txn[key].node == n) keys.push_back(key); while (txn.next(key));
    end
    foreach (keys[i]) begin
      if (txn[keys[i]].snoops_open != 0) begin
        if (!txn[keys[i]].dropped) note_event(n, "transaction dropped while snooping", keys[i]);
        txn[keys[i]].dropped = 1;
      end else begin
        note_event(n, "transaction dropped", keys[i]);
        count_dropped_txn++;
        txn.delete(keys[i]);
      end
    end

    // Snoops to this node count as answered without data
    for (int i = 0; i < SNP_IDS; i++) begin
      if (snoop_slot[n][i].busy) begin
        snoop_slot[n][i].busy = 0;
        note_event(n, "snoop dropped", snoop_slot[n][i].line);
        snoop_answered(snoop_slot[n][i].line);
      end
    end

    o_rsp_valid[n] = 0;
    o_snp_valid[n] = 0;
    o_req_ready[n] = 0;
    o_ack_ready[n] = 0;
  endfunction

  // Request beats
  function automatic void take_request_beat(int n);
    longint unsigned line = longint'(s_req_line[n]);
    int id = int'(s_req_id[n]);
    request_t r;
    if (trace)
      tb_note($sformatf(
              "L2 node %0d request %s id %0d %s last %0d",
              n,
              s_req_op[n].name(),
              id,
              line_text(
                  line
              ),
              s_req_last[n]
              ));
    if (putm_open[n]) begin
      if (s_req_op[n] != L2_PUTM || id != putm_msg[n].id || line != putm_msg[n].line ||
          !s_req_last[n]) begin
        tb_error($sformatf(
                 "L2 node %0d: second PutM beat expected for id %0d, got op %s id %0d %s",
                 n,
                 putm_msg[n].id,
                 s_req_op[n].name(),
                 id,
                 line_text(
                     line
                 )
                 ));
      end
      putm_msg[n].data[BEAT_W+:BEAT_W] = s_req_data[n];
      note_event(n, "PutM received", line);
      requests[n].push_back(putm_msg[n]);
      if (requests[n].size() > max_queued) max_queued = requests[n].size();
      putm_open[n] = 0;
      return;
    end

    r.op   = s_req_op[n];
    r.line = line;
    r.id   = id;
    r.data = '0;
    r.arrival = arrivals++;
    r.waited = 0;
    if (r.op == L2_PUTM) begin
      int w = id - WB_BASE;
      if (w < 0 || w >= WB_ENTRIES) begin
        tb_error($sformatf("L2 node %0d: PutM with id %0d outside the write-back ids", n, id));
        return;
      end
      if (wb_busy[n][w])
        tb_error($sformatf("L2 node %0d: PutM id %0d reused before PutAck", n, id));
      if (s_req_last[n]) tb_error($sformatf("L2 node %0d: PutM id %0d has one beat", n, id));
      wb_busy[n][w] = 1;
      wb_line[n][w] = line;
      r.data[BEAT_W-1:0] = s_req_data[n];
      putm_msg[n] = r;
      putm_open[n] = 1;
      count_putm++;
      return;
    end

    if (id >= FILL_BUFFERS) begin
      tb_error($sformatf(
               "L2 node %0d: %s with id %0d outside the fill-buffer ids", n, r.op.name(), id));
      return;
    end
    if (!s_req_last[n]) tb_error($sformatf("L2 node %0d: %s without last", n, r.op.name()));
    if (s_req_data[n] != '0)
      tb_error($sformatf("L2 node %0d: %s with nonzero data bits", n, r.op.name()));
    if (fb_busy[n][id]) begin
      tb_error($sformatf("L2 node %0d: %s id %0d reused before its response", n, r.op.name(), id));
    end
    for (int i = 0; i < FB_MAX; i++) begin
      if (fb_busy[n][i] && fb_line[n][i] == line) begin
        tb_error($sformatf(
                 "L2 node %0d: %s id %0d for %s while id %0d has it in flight",
                 n,
                 r.op.name(),
                 id,
                 line_text(
                     line
                 ),
                 i
                 ));
      end
    end
    for (int i = 0; i < WB_MAX; i++) begin
      if (wb_busy[n][i] && wb_line[n][i] == line) begin
        tb_error($sformatf(
                 "L2 node %0d: %s for %s before the PutAck of its write-back",
                 n,
                 r.op.name(),
                 line_text(
                     line
                 )
                 ));
      end
    end
    fb_busy[n][id] = 1;
    fb_line[n][id] = line;
    if (fills_in_flight(n) > max_fills) max_fills = fills_in_flight(n);
    requests[n].push_back(r);
    if (requests[n].size() > max_queued) max_queued = requests[n].size();
  endfunction

  // Snoop answer, complete with its data
  function automatic void take_snoop_answer(int n, int id, bit has_data, line_data_t data);
    snoop_slot_t slot;
    string what = has_data ? "SnoopAckData" : "SnoopAck";
    if (id >= SNP_IDS || !snoop_slot[n][id].busy || !snoop_slot[n][id].sent) begin
      tb_error($sformatf("L2 node %0d: %s id %0d without a snoop sent with that id", n, what, id));
      return;
    end
    slot = snoop_slot[n][id];
    snoop_slot[n][id].busy = 0;
    note_event(n, what, slot.line);
    if (!has_data && slot.owner) begin
      released[dir_key(slot.line, n)] = 1;
    end else if (has_data) begin
      count_snoop_data++;
      if (!slot.owner) begin
        tb_error($sformatf(
                 "L2 node %0d: SnoopAckData id %0d for %s, which the node did not own when snooped",
                 n,
                 id,
                 line_text(
                     slot.line
                 )
                 ));
      end else begin
        // Any PutM of this node for the line that the L2 has not yet served
        // is now stale and must carry the same data
        stale_data[dir_key(slot.line, n)] = data;
        answered_data[dir_key(slot.line, n)] = 1;
        take_line_data(n, slot.line, data);
      end
    end
    snoop_answered(slot.line);
  endfunction

  // Acknowledges
  function automatic void take_ack(int n);
    int id = int'(s_ack_id[n]);
    if (trace)
      tb_note($sformatf(
              "L2 node %0d acknowledge %s id %0d last %0d", n, s_ack_op[n].name(), id, s_ack_last[n]
              ));
    if (answer_open[n]) begin
      line_data_t data;
      answer_open[n] = 0;
      if (s_ack_op[n] != L2_SNOOP_ACK_DATA || id != answer_id[n] || !s_ack_last[n]) begin
        tb_error($sformatf(
                 "L2 node %0d: second SnoopAckData beat expected for id %0d, got %s id %0d last %0d",
                 n,
                 answer_id[n],
                 s_ack_op[n].name(),
                 id,
                 s_ack_last[n]
                 ));
        return;
      end
      data = {s_ack_data[n], answer_low[n]};
      take_snoop_answer(n, id, 1, data);
      return;
    end

    case (s_ack_op[n])
      L2_SNOOP_ACK_DATA: begin
        if (s_ack_last[n]) begin
          tb_error($sformatf("L2 node %0d: SnoopAckData id %0d has one beat", n, id));
          return;
        end
        answer_open[n] = 1;
        answer_id[n]   = id;
        answer_low[n]  = s_ack_data[n];
      end
      L2_SNOOP_ACK: begin
        if (!s_ack_last[n] || s_ack_data[n] != '0)
          tb_error($sformatf(
                   "L2 node %0d: SnoopAck id %0d without last or with nonzero data bits", n, id));
        take_snoop_answer(n, id, 0, '0);
      end
      L2_COMP_ACK: begin
        if (!s_ack_last[n] || s_ack_data[n] != '0) begin
          tb_error($sformatf(
                   "L2 node %0d: CompAck id %0d without last or with nonzero data bits", n, id));
        end
        for (int i = 0; i < ack_wait.size(); i++) begin
          if (ack_wait[i].node == n && ack_wait[i].id == id) begin
            longint unsigned line = ack_wait[i].line;
            note_event(n, "CompAck", line);
            if (txn.exists(line) && txn[line].await_ack && txn[line].node == n) txn.delete(line);
            else tb_error($sformatf("L2 node %0d: CompAck id %0d has no transaction", n, id));
            ack_wait.delete(i);
            return;
          end
        end
        tb_error($sformatf("L2 node %0d: CompAck id %0d without a delivered response", n, id));
      end
      default: tb_error($sformatf("L2 node %0d: acknowledge with opcode %0d", n, s_ack_op[n]));
    endcase
  endfunction

  // Whether a snoop of the line to node n is queued, sent or unanswered
  function automatic bit snoop_out(int n, longint unsigned line);
    for (int i = 0; i < SNP_IDS; i++) begin
      if (snoop_slot[n][i].busy && snoop_slot[n][i].line == line) return 1;
    end
    return 0;
  endfunction

  // Whether a PutAck for the line is on node n's response channel
  function automatic bit putack_active(int n, longint unsigned line);
    return rsp_active[n] && rsp_cur[n].op == L2_PUT_ACK && rsp_cur[n].line == line;
  endfunction

  // A PutM never waits for a transaction, only for the answer to a snoop of
  // its line to its sender. The node must see no PutAck while it holds such
  // a snoop, and the answer tells whether the PutM is stale.
  function automatic void serve_putm(int n, request_t r);
    dir_e held = dir_of(r.line, n);
    longint unsigned key = dir_key(r.line, n);
    if (owner(held) && !answered_data.exists(key)) begin
      if (released.exists(key)) begin
        tb_error($sformatf(
                 "L2 node %0d: PutM for %s after answering its snoop with SnoopAck",
                 n,
                 line_text(
                     r.line
                 )
                 ));
      end
      note_event(n, "PutM", r.line);
      take_line_data(n, r.line, r.data);
      set_dir(r.line, n, DIR_I);
      if (stale_data.exists(key)) stale_data.delete(key);
      if (txn.exists(r.line)) begin
        count_putm_open++;
        note_event(n, "PutM while open", r.line);
        if (txn[r.line].node == n) begin
          count_putm_own_open++;
          note_event(n, "PutM before CompAck", r.line);
        end
      end
    end else if (stale_data.exists(key)) begin
      note_event(n, "PutM stale", r.line);
      count_putm_stale++;
      if (txn.exists(r.line)) count_putm_stale_open++;
      if (stale_data[key] != r.data) begin
        tb_error($sformatf(
                 "L2 node %0d: stale PutM for %s differs from the data its snoop answer carried",
                 n,
                 line_text(
                     r.line
                 )
                 ));
      end
      stale_data.delete(key);
      // The node keeps no copy of a line it writes back, so it is listed as
      // none even if a GetS has listed it as sharer since its snoop answer
      set_dir(r.line, n, DIR_I);
      if (answered_data.exists(key)) answered_data.delete(key);
    end else begin
      tb_error($sformatf(
               "L2 node %0d: PutM for %s that the node does not own (%s) and that answered no snoop",
               n,
               line_text(
                   r.line
               ),
               held.name()
               ));
    end
    queue_response(n, L2_PUT_ACK, r.id, MESI_I, r.line);
  endfunction

  // Whether a Get or Upgrade can open its transaction now
  function automatic bit can_open(int n, request_t r);
    if (txn.exists(r.line)) return 0;
    if (defer_own && r.op != L2_GETS) return 0;
    for (int m = 0; m < NODES; m++) begin
      if (((m != n && dir_of(r.line, m) != DIR_I) || snoops_node(r.op, r.line, n, m)) &&
          free_snoop_id(m) < 0)
        return 0;
    end
    if (fair) begin
      for (int m = 0; m < NODES; m++) begin
        if (m == n) continue;
        foreach (requests[m][i]) begin
          if (requests[m][i].op != L2_PUTM && requests[m][i].line == r.line &&
              requests[m][i].arrival < r.arrival && !(defer_own && requests[m][i].op != L2_GETS))
            return 0;
        end
      end
    end
    return 1;
  endfunction

  // Home: the oldest request of a node that can go. A Get or Upgrade waits
  // only while its own line is busy, never for another request of its node,
  // because the node's installs may wait on the PutAcks behind it.
  function automatic void serve_request(int n);
    request_t r;
    dir_e held;
    txn_t t;
    int pick = -1;
    foreach (requests[n][i]) begin
      if (requests[n][i].op != L2_PUTM) begin
        if (can_open(n, requests[n][i])) begin
          pick = i;
          break;
        end
      end else if (!hold_putm[n]) begin
        if (!snoop_out(n, requests[n][i].line)) begin
          pick = i;
          break;
        end
        if (!requests[n][i].waited) count_putm_waited++;
        requests[n][i].waited = 1;
      end
    end
    if (pick < 0) return;
    r = requests[n][pick];
    requests[n].delete(pick);
    if (pick != 0) count_passed++;
    if (r.op == L2_PUTM) begin
      serve_putm(n, r);
      return;
    end
    held = dir_of(r.line, n);

    if (r.op == L2_UPGRADE && owner(held)) begin
      tb_error($sformatf("L2 node %0d: Upgrade for %s that it already owns", n, line_text(r.line)));
    end
    // A listed owner asking again has dropped its clean copy
    if (r.op != L2_UPGRADE && owner(held)) begin
      count_m_dropped++;
      set_dir(r.line, n, DIR_I);
    end
    if (r.op == L2_GETS) count_gets++;
    else if (r.op == L2_GETM) count_getm++;
    else count_upgrade++;
    note_event(n, r.op == L2_GETS ? "GetS" : r.op == L2_GETM ? "GetM" : "Upgrade", r.line);

    t.node = n;
    t.id = r.id;
    t.op = r.op;
    t.await_ack = 0;
    t.snoops_open = 0;
    t.dropped = 0;
    txn[r.line] = t;
    for (int m = 0; m < NODES; m++) begin
      if (snoops_node(r.op, r.line, n, m))
        queue_snoop(m, r.op == L2_GETS ? L2_SNP_SHARED : L2_SNP_UNIQUE, r.line);
    end
    if (txn[r.line].snoops_open == 0) grant(r.line);
  endfunction

  // A snoop from the home alone for one line, as in the collection below.
  // Returns zero while the line has a transaction or the node no free id.
  function automatic bit home_snoop(int n, l2_snp_op_e op, longint unsigned line);
    txn_t t;
    if (txn.exists(line) || free_snoop_id(n) < 0) return 0;
    t.node = HOME;
    t.id = 0;
    t.op = op == L2_SNP_SHARED ? L2_GETS : L2_GETM;
    t.await_ack = 0;
    t.snoops_open = 0;
    t.dropped = 0;
    txn[line] = t;
    queue_snoop(n, op, line);
    return 1;
  endfunction

  // End of run: take every owned line back with SnpUnique
  function automatic void serve_collection();
    longint unsigned key;
    longint unsigned lines[$];
    if (dir.first(key)) begin
      do if (owner(dir[key])) lines.push_back(key >> 2); while (dir.next(key));
    end
    foreach (lines[i]) begin
      longint unsigned line = lines[i];
      txn_t t;
      bit ids_free = 1;
      if (txn.exists(line)) continue;
      for (int m = 0; m < NODES; m++) begin
        if (dir_of(line, m) != DIR_I && free_snoop_id(m) < 0) ids_free = 0;
      end
      if (!ids_free) continue;
      t.node = HOME;
      t.id = 0;
      t.op = L2_GETM;
      t.await_ack = 0;
      t.snoops_open = 0;
      t.dropped = 0;
      txn[line] = t;
      for (int m = 0; m < NODES; m++) begin
        if (dir_of(line, m) != DIR_I) queue_snoop(m, L2_SNP_UNIQUE, line);
      end
      if (txn[line].snoops_open == 0) grant(line);
    end
  endfunction

  // Response channel
  function automatic void drive_response(int n);
    if (s_rsp_fire[n]) begin
      if (trace)
        tb_note($sformatf(
                "L2 node %0d response %s id %0d state %s last %0d",
                n,
                o_rsp_op[n].name(),
                o_rsp_id[n],
                o_rsp_state[n].name(),
                o_rsp_last[n]
                ));
      if (o_rsp_last[n]) begin
        if (rsp_cur[n].op == L2_DATA) data_cycle[rsp_cur[n].line] = now - 1;
        if (rsp_cur[n].op == L2_PUT_ACK) begin
          wb_busy[n][rsp_cur[n].id-WB_BASE] = 0;
        end else begin
          ack_wait_t w;
          note_event(n, rsp_cur[n].op == L2_DATA ? "Data" : "UpgradeAck", rsp_cur[n].line);
          if (txn.exists(rsp_cur[n].line)) txn[rsp_cur[n].line].await_ack = 1;
          w.node = n;
          w.id = rsp_cur[n].id;
          w.line = rsp_cur[n].line;
          fb_busy[n][rsp_cur[n].id] = 0;
          ack_wait.push_back(w);
        end
        rsp_active[n] = 0;
      end else begin
        rsp_beat[n]++;
      end
      o_rsp_valid[n] = 0;
    end

    // A PutAck waits while a snoop of its line to the node is out, and such
    // a snoop is not presented while the PutAck is on the channel
    if (!rsp_active[n] && !hold_all) begin
      for (int i = 0; i < responses[n].size(); i++) begin
        if (responses[n][i].op == L2_PUT_ACK && responses[n][i].due <= now &&
            snoop_out(n, responses[n][i].line)) begin
          if (!responses[n][i].waited) count_putack_waited++;
          responses[n][i].waited = 1;
          continue;
        end
        if (responses[n][i].due <= now && !hold_line.exists(responses[n][i].line)) begin
          rsp_cur[n] = responses[n][i];
          responses[n].delete(i);
          rsp_active[n] = 1;
          rsp_beat[n]   = 0;
          break;
        end
      end
    end

    // A valid beat stays until taken; a gap may come before the next one
    if (rsp_active[n] && !o_rsp_valid[n] && (rsp_beat[n] == 0 || !chance(beat_gap_percent))) begin
      o_rsp_valid[n] = 1;
      o_rsp_op[n] = rsp_cur[n].op;
      o_rsp_id[n] = L2_ID_W'(rsp_cur[n].id);
      o_rsp_state[n] = rsp_cur[n].state;
      o_rsp_data[n] = rsp_cur[n].op == L2_DATA ? rsp_cur[n].data[BEAT_W*rsp_beat[n]+:BEAT_W] :
          beat_t'(0);
      o_rsp_last[n] = rsp_cur[n].op != L2_DATA || rsp_beat[n] == 1;
    end
  endfunction

  // Snoop channel, in queue order once due
  function automatic void drive_snoop(int n);
    if (s_snp_fire[n]) begin
      snoop_slot[n][snp_cur[n].id].sent = 1;
      note_event(n, snp_cur[n].op == L2_SNP_SHARED ? "SnpShared" : "SnpUnique", snp_cur[n].line);
      snp_active[n] = 0;
      o_snp_valid[n] = 0;
    end
    if (!snp_active[n] && !hold_snoops[n] && snoops[n].size() != 0 && snoops[n][0].due <= now &&
        !putack_active(n, snoops[n][0].line)) begin
      snp_cur[n] = snoops[n].pop_front();
      snp_active[n] = 1;
      note_event(n, snp_cur[n].op == L2_SNP_SHARED ? "present SnpShared" : "present SnpUnique",
                 snp_cur[n].line);
    end
    o_snp_valid[n] = snp_active[n];
    o_snp_op[n] = snp_active[n] ? snp_cur[n].op : L2_SNP_SHARED;
    o_snp_line[n] = snp_active[n] ? line_addr_t'(snp_cur[n].line) : '0;
    o_snp_id[n] = snp_active[n] ? SNP_ID_W'(snp_cur[n].id) : '0;
  endfunction

  initial begin
    for (int n = 0; n < NODES; n++) begin
      o_rsp_valid[n] = 0;
      o_snp_valid[n] = 0;
      o_req_ready[n] = 0;
      o_ack_ready[n] = 0;
    end
  end

  // The nodes are served in a random order each cycle, so that no node wins
  // every race for a line
  int order[NODES];

  function automatic bit waits_longer(int a, int b);
    if (requests[a].size() == 0) return 0;
    if (requests[b].size() == 0) return 1;
    return requests[a][0].arrival < requests[b][0].arrival;
  endfunction

  always @(negedge i_clk) begin
    for (int n = 0; n < NODES; n++) begin
      if (s_rst[n] && !i_rst_status[n]) begin
        // Handshakes of the last reset cycle are void
        s_req_fire[n] = 0;
        s_ack_fire[n] = 0;
        s_rsp_fire[n] = 0;
        s_snp_fire[n] = 0;
      end
      if (i_rst_status[n]) begin
        drop_node(n);
      end else begin
        if (s_req_fire[n]) take_request_beat(n);
        if (s_ack_fire[n]) take_ack(n);
      end
    end
    for (int n = 0; n < NODES; n++) order[n] = n;
    if (NODES > 1) order.shuffle();
    if (fair) begin
      for (int k = 1; k < NODES; k++) begin
        for (int j = k; j > 0 && waits_longer(order[j], order[j-1]); j--) begin
          automatic int swap = order[j];
          order[j] = order[j-1];
          order[j-1] = swap;
        end
      end
    end
    for (int k = 0; k < NODES; k++) begin
      if (!i_rst_status[order[k]]) serve_request(order[k]);
    end
    if (collecting) serve_collection();
    for (int n = 0; n < NODES; n++) begin
      if (i_rst_status[n]) continue;
      drive_response(n);
      drive_snoop(n);
      o_req_ready[n] = !hold_req[n] && chance(req_ready_percent);
      o_ack_ready[n] = !hold_ack[n] && chance(ack_ready_percent);
    end
  end

  // Lines written back must hold the model's bytes unless a node still owns
  // them. Words from lo to hi are left to the coherence checker.
  function automatic int check_memory(longint unsigned skip_lo = 0, longint unsigned skip_hi = 0);
    longint unsigned line;
    int compared = 0;
    int owned = 0;
    int bad = 0;
    if (written_back.first(line)) begin
      do begin
        bit own = 0;
        for (int n = 0; n < NODES; n++) own |= owner(dir_of(line, n));
        if (own) begin
          owned++;
        end else begin
          compared++;
          for (int w = 0; w < 8; w++) begin
            longint unsigned pa = (line << 6) + longint'(8 * w);
            longint unsigned expected = sp_model_mem_word(pa);
            if (pa >= skip_lo && pa < skip_hi) continue;
            if (read_word(pa) != expected) begin
              bad++;
              tb_error(
                  $sformatf(
                  "L2 memory at pa 0x%0h holds 0x%016h, model 0x%016h", pa, read_word(pa), expected
                  ));
            end
          end
        end
      end while (written_back.next(
          line
      ));
    end
    $display("L2 memory check: %0d written-back lines compared, %0d still owned, %0d bad words",
             compared, owned, bad);
    return bad;
  endfunction

  function automatic longint unsigned fill_cycle(longint unsigned line);
    return data_cycle.exists(line) ? data_cycle[line] : 0;
  endfunction

  function automatic bit owned_anywhere();
    longint unsigned key;
    if (dir.first(key)) begin
      do if (owner(dir[key])) return 1; while (dir.next(key));
    end
    return 0;
  endfunction

  function automatic bit idle();
    for (int n = 0; n < NODES; n++) begin
      if (requests[n].size() != 0 || responses[n].size() != 0 || rsp_active[n] || putm_open[n] ||
          snoops[n].size() != 0 || snp_active[n] || answer_open[n])
        return 0;
    end
    return txn.num() == 0;
  endfunction

endmodule
