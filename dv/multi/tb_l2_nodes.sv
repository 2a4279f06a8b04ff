// The L2 model against message-level request nodes that follow the protocol's node rules
module tb_l2_nodes
  import sp_lsu_pkg::*;
  import tb_pkg::*;
#(
    parameter int NODES = 3
);

  localparam int LINES = 4;
  localparam int WB_BASE = 16;
  localparam longint unsigned LINE0 = 64'h0_0500_0000 >> 6;

  logic clk = 0;
  always #5 clk = ~clk;
  always @(posedge clk) now = now + 1;

  logic rst_status[NODES];
  logic req_valid[NODES];
  logic req_ready[NODES];
  l2_req_op_e req_op[NODES];
  line_addr_t req_line[NODES];
  logic [L2_ID_W-1:0] req_id[NODES];
  beat_t req_data[NODES];
  logic req_last[NODES];
  logic rsp_valid[NODES];
  logic rsp_ready[NODES];
  l2_rsp_op_e rsp_op[NODES];
  logic [L2_ID_W-1:0] rsp_id[NODES];
  mesi_e rsp_state[NODES];
  beat_t rsp_data[NODES];
  logic rsp_last[NODES];
  logic snp_valid[NODES];
  logic snp_ready[NODES];
  l2_snp_op_e snp_op[NODES];
  line_addr_t snp_line[NODES];
  logic [SNP_ID_W-1:0] snp_id[NODES];
  logic ack_valid[NODES];
  logic ack_ready[NODES];
  l2_ack_op_e ack_op[NODES];
  logic [L2_ID_W-1:0] ack_id[NODES];
  beat_t ack_data[NODES];
  logic ack_last[NODES];

  tb_l2 #(
      .NODES       (NODES),
      .FILL_BUFFERS(LINES),
      .WB_ENTRIES  (LINES)
  ) u_l2 (
      .i_clk       (clk),
      .i_rst_status(rst_status),
      .i_req_valid (req_valid),
      .o_req_ready (req_ready),
      .i_req_op    (req_op),
      .i_req_line  (req_line),
      .i_req_id    (req_id),
      .i_req_data  (req_data),
      .i_req_last  (req_last),
      .o_rsp_valid (rsp_valid),
      .i_rsp_ready (rsp_ready),
      .o_rsp_op    (rsp_op),
      .o_rsp_id    (rsp_id),
      .o_rsp_state (rsp_state),
      .o_rsp_data  (rsp_data),
      .o_rsp_last  (rsp_last),
      .o_snp_valid (snp_valid),
      .i_snp_ready (snp_ready),
      .o_snp_op    (snp_op),
      .o_snp_line  (snp_line),
      .o_snp_id    (snp_id),
      .i_ack_valid (ack_valid),
      .o_ack_ready (ack_ready),
      .i_ack_op    (ack_op),
      .i_ack_id    (ack_id),
      .i_ack_data  (ack_data),
      .i_ack_last  (ack_last)
  );

  // A message to send, one beat each
  typedef struct {
    int    op;
    int    line;
    int    id;
    beat_t data;
    bit    last;
  } beat_msg_t;

  // Node state: one fill buffer (id = line) and one write-back entry
  // (id = 16 + line) per line. A line's data is its first word; the rest of
  // the line stays zero.
  mesi_e state[NODES][LINES];
  longint unsigned data[NODES][LINES];
  bit fill_busy[NODES][LINES];
  l2_req_op_e fill_op[NODES][LINES];
  bit fill_store[NODES][LINES];
  longint unsigned fill_value[NODES][LINES];
  int fill_beats[NODES][LINES];
  line_data_t fill_data[NODES][LINES];
  bit wb_busy[NODES][LINES];
  bit wb_snooped[NODES][LINES];
  longint unsigned wb_data[NODES][LINES];
  beat_msg_t req_out[NODES][$];
  beat_msg_t ack_out[NODES][$];
  int reset_left[NODES];

  // Snoops taken but not yet answered. A node holds up to SNOOP_QUEUE of
  // them and answers them in any order across lines, in order within a line.
  localparam int SNOOP_QUEUE = 4;
  typedef struct {
    int              line;
    int              id;
    bit              with_data;
    longint unsigned value;
    longint unsigned due;
  } parked_t;
  parked_t parked[NODES][$];

  // The last value stored to each line, unknown after a reset lost it
  longint unsigned expected[LINES];
  bit known[LINES];
  longint unsigned serial = 0;

  int count_loads = 0;
  int count_stores = 0;
  int count_evicts = 0;
  int count_resets = 0;
  int count_snoops = 0;
  int count_out_of_order = 0;
  int count_reset_parked = 0;
  int count_dropped_open = 0;
  bit dropped_seen[longint unsigned];

  // Handshakes of the cycle that ends
  bit s_rsp_fire[NODES];
  bit s_snp_fire[NODES];
  bit s_req_fire[NODES];
  bit s_ack_fire[NODES];
  l2_rsp_op_e s_rsp_op[NODES];
  logic [L2_ID_W-1:0] s_rsp_id[NODES];
  mesi_e s_rsp_state[NODES];
  beat_t s_rsp_data[NODES];
  l2_snp_op_e s_snp_op[NODES];
  line_addr_t s_snp_line[NODES];
  logic [SNP_ID_W-1:0] s_snp_id[NODES];

  always @(posedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      s_rsp_fire[n] <= rsp_valid[n] && rsp_ready[n];
      s_snp_fire[n] <= snp_valid[n] && snp_ready[n];
      s_req_fire[n] <= req_valid[n] && req_ready[n];
      s_ack_fire[n] <= ack_valid[n] && ack_ready[n];
      s_rsp_op[n] <= rsp_op[n];
      s_rsp_id[n] <= rsp_id[n];
      s_rsp_state[n] <= rsp_state[n];
      s_rsp_data[n] <= rsp_data[n];
      s_snp_op[n] <= snp_op[n];
      s_snp_line[n] <= snp_line[n];
      s_snp_id[n] <= snp_id[n];
    end
  end

  function automatic longint unsigned line_of(int l);
    return LINE0 + longint'(l);
  endfunction

  function automatic int index_of(line_addr_t line);
    return int'(longint'(line) - LINE0);
  endfunction

  function automatic void send_req(int n, l2_req_op_e op, int l, int id);
    beat_msg_t m;
    m.op = int'(op);
    m.line = l;
    m.id = id;
    m.data = '0;
    m.last = 1;
    req_out[n].push_back(m);
  endfunction

  function automatic void send_ack(int n, l2_ack_op_e op, int id, longint unsigned value,
                                   bit with_data);
    beat_msg_t m;
    m.op = int'(op);
    m.line = 0;
    m.id = id;
    m.data = '0;
    m.last = !with_data;
    if (with_data) m.data[63:0] = value;
    ack_out[n].push_back(m);
    if (with_data) begin
      m.data = '0;
      m.last = 1;
      ack_out[n].push_back(m);
    end
  endfunction

  function automatic void check_value(int n, int l, longint unsigned value, string what);
    if (known[l] && value != expected[l])
      tb_error($sformatf("node %0d line %0d: %s 0x%0h, last store 0x%0h", n, l, what, value,
                         expected[l]));
  endfunction

  function automatic void do_store(int n, int l, longint unsigned value);
    data[n][l] = value;
    state[n][l] = MESI_M;
    expected[l] = value;
    known[l] = 1;
    count_stores++;
  endfunction

  // Response beats
  function automatic void take_response(int n);
    int id = int'(s_rsp_id[n]);
    int l = id >= WB_BASE ? id - WB_BASE : id;
    if (s_rsp_op[n] == L2_PUT_ACK) begin
      if (id < WB_BASE || !wb_busy[n][l]) tb_error($sformatf("node %0d: PutAck id %0d", n, id));
      foreach (parked[n][i]) begin
        if (parked[n][i].line == l)
          tb_error($sformatf("node %0d line %0d: PutAck while a snoop of the line is unanswered", n, l));
      end
      wb_busy[n][l] = 0;
      return;
    end
    if (id >= LINES || !fill_busy[n][l]) begin
      tb_error($sformatf("node %0d: %s for id %0d without a fill", n, s_rsp_op[n].name(), id));
      return;
    end
    if (s_rsp_op[n] == L2_DATA) begin
      fill_data[n][l][BEAT_W*fill_beats[n][l]+:BEAT_W] = s_rsp_data[n];
      fill_beats[n][l]++;
      if (fill_beats[n][l] < 2) return;
      if (fill_op[n][l] == L2_GETS && s_rsp_state[n] == MESI_M)
        tb_error($sformatf("node %0d: GetS granted M", n));
      if (fill_op[n][l] != L2_GETS && s_rsp_state[n] != MESI_M)
        tb_error($sformatf("node %0d: %s granted %s", n, fill_op[n][l].name(), s_rsp_state[n].name()));
      data[n][l]  = fill_data[n][l][63:0];
      state[n][l] = s_rsp_state[n];
      check_value(n, l, data[n][l], "fill carries");
    end else begin
      if (fill_op[n][l] != L2_UPGRADE || state[n][l] != MESI_S)
        tb_error($sformatf("node %0d line %0d: UpgradeAck without a shared copy", n, l));
      state[n][l] = MESI_M;
    end
    if (fill_store[n][l]) do_store(n, l, fill_value[n][l]);
    fill_busy[n][l] = 0;
    send_ack(n, L2_COMP_ACK, l, 0, 0);
  endfunction

  // Snoops are answered from the cache, else from the write-back entry
  function automatic void take_snoop(int n);
    int l = index_of(s_snp_line[n]);
    int id = int'(s_snp_id[n]);
    bit unique_snoop = s_snp_op[n] == L2_SNP_UNIQUE;
    parked_t p;
    count_snoops++;
    if (l < 0 || l >= LINES) begin
      tb_error($sformatf("node %0d: snoop for line 0x%0h", n, s_snp_line[n]));
      return;
    end
    if (fill_busy[n][l] && fill_beats[n][l] != 0)
      tb_error($sformatf("node %0d line %0d: snoop meets a fill holding data", n, l));
    if (parked[n].size() >= SNOOP_QUEUE)
      tb_error($sformatf("node %0d: snoop taken with %0d already parked", n, parked[n].size()));
    p.line = l;
    p.id = id;
    p.with_data = 0;
    p.value = 0;
    p.due = now + longint'(chance(40) ? rand_range(0, 16) : 0);
    if (state[n][l] == MESI_M) begin
      p.with_data = 1;
      p.value = data[n][l];
      state[n][l] = unique_snoop ? MESI_I : MESI_S;
    end else if (state[n][l] != MESI_I) begin
      if (unique_snoop || state[n][l] == MESI_E) state[n][l] = unique_snoop ? MESI_I : MESI_S;
    end else if (wb_busy[n][l] && !wb_snooped[n][l]) begin
      p.with_data = 1;
      p.value = wb_data[n][l];
      wb_snooped[n][l] = 1;
    end
    parked[n].push_back(p);
  endfunction

  // One parked answer a cycle, picked at random among those that are due and
  // have no older parked snoop of their line
  function automatic void answer_parked(int n);
    int ready[$];
    int pick;
    foreach (parked[n][i]) begin
      bit behind = 0;
      for (int j = 0; j < i; j++) behind |= parked[n][j].line == parked[n][i].line;
      if (!behind && parked[n][i].due <= now) ready.push_back(i);
    end
    if (ready.size() == 0) return;
    pick = ready[$urandom % ready.size()];
    if (pick != 0) count_out_of_order++;
    send_ack(n, parked[n][pick].with_data ? L2_SNOOP_ACK_DATA : L2_SNOOP_ACK, parked[n][pick].id,
             parked[n][pick].value, parked[n][pick].with_data);
    parked[n].delete(pick);
  endfunction

  // One random action per node and cycle
  function automatic void act(int n);
    int l = $urandom % LINES;
    int pick = $urandom % 100;
    if (fill_busy[n][l] || wb_busy[n][l]) return;
    if (pick < 40) begin
      count_loads++;
      if (state[n][l] == MESI_I) begin
        fill_busy[n][l] = 1;
        fill_op[n][l] = L2_GETS;
        fill_store[n][l] = 0;
        fill_beats[n][l] = 0;
        send_req(n, L2_GETS, l, l);
      end else begin
        check_value(n, l, data[n][l], "load reads");
      end
    end else if (pick < 75) begin
      longint unsigned value = (longint'(n + 1) << 48) | ++serial;
      if (state[n][l] == MESI_M || state[n][l] == MESI_E) begin
        do_store(n, l, value);
      end else begin
        fill_busy[n][l] = 1;
        fill_op[n][l] = state[n][l] == MESI_S ? L2_UPGRADE : L2_GETM;
        fill_store[n][l] = 1;
        fill_value[n][l] = value;
        fill_beats[n][l] = 0;
        send_req(n, fill_op[n][l], l, l);
      end
    end else if (pick < 95) begin
      if (state[n][l] == MESI_M) begin
        beat_msg_t m;
        wb_busy[n][l] = 1;
        wb_snooped[n][l] = 0;
        wb_data[n][l] = data[n][l];
        m.op = int'(L2_PUTM);
        m.line = l;
        m.id = WB_BASE + l;
        m.data = '0;
        m.data[63:0] = data[n][l];
        m.last = 0;
        req_out[n].push_back(m);
        m.data = '0;
        m.last = 1;
        req_out[n].push_back(m);
      end
      if (state[n][l] != MESI_I) count_evicts++;
      state[n][l] = MESI_I;
    // Resets come more often while snoops are parked, which the run must meet
    end else if (pick == 99 && chance(parked[n].size() != 0 ? 25 : 5) &&
                 count_resets < 40 * (1 + int'(now / 20000))) begin
      reset_left[n] = rand_range(1, 4);
    end
  endfunction

  // A reset loses the node's dirty data, so its lines' values become unknown
  function automatic void reset_node(int n);
    for (int l = 0; l < LINES; l++) begin
      if (state[n][l] == MESI_M || wb_busy[n][l] || fill_busy[n][l]) known[l] = 0;
      state[n][l] = MESI_I;
      fill_busy[n][l] = 0;
      wb_busy[n][l] = 0;
    end
    foreach (ack_out[n][i]) if (ack_out[n][i].op == int'(L2_SNOOP_ACK_DATA)) known = '{default: 0};
    foreach (parked[n][i]) if (parked[n][i].with_data) known[parked[n][i].line] = 0;
    if (parked[n].size() != 0) count_reset_parked++;
    req_out[n].delete();
    ack_out[n].delete();
    parked[n].delete();
  endfunction

  function automatic void check_ownership();
    for (int l = 0; l < LINES; l++) begin
      int owners = 0;
      int holders = 0;
      for (int n = 0; n < NODES; n++) begin
        owners += int'(state[n][l] == MESI_M || state[n][l] == MESI_E);
        holders += int'(state[n][l] != MESI_I);
      end
      if (owners > 1 || (owners == 1 && holders > 1))
        tb_error($sformatf("line %0d: %0d owners and %0d holders", l, owners, holders));
    end
  endfunction

  bit quiesce = 0;

  always @(negedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      if (reset_left[n] != 0) begin
        if (!rst_status[n]) begin
          count_resets++;
          reset_node(n);
        end
        rst_status[n] = 1;
        reset_left[n]--;
        req_valid[n] = 0;
        ack_valid[n] = 0;
        rsp_ready[n] = 0;
        snp_ready[n] = 0;
        continue;
      end
      if (rst_status[n]) begin
        rst_status[n] = 0;
        s_rsp_fire[n] = 0;
        s_snp_fire[n] = 0;
        s_req_fire[n] = 0;
        s_ack_fire[n] = 0;
      end
      if (s_req_fire[n]) void'(req_out[n].pop_front());
      if (s_ack_fire[n]) void'(ack_out[n].pop_front());
      if (s_rsp_fire[n]) take_response(n);
      if (s_snp_fire[n]) take_snoop(n);
      answer_parked(n);
      if (!quiesce) act(n);
      req_valid[n] = req_out[n].size() != 0;
      if (req_valid[n]) begin
        req_op[n] = l2_req_op_e'(req_out[n][0].op);
        req_line[n] = line_addr_t'(line_of(req_out[n][0].line));
        req_id[n] = L2_ID_W'(req_out[n][0].id);
        req_data[n] = req_out[n][0].data;
        req_last[n] = req_out[n][0].last;
      end
      ack_valid[n] = ack_out[n].size() != 0;
      if (ack_valid[n]) begin
        ack_op[n] = l2_ack_op_e'(ack_out[n][0].op);
        ack_id[n] = L2_ID_W'(ack_out[n][0].id);
        ack_data[n] = ack_out[n][0].data;
        ack_last[n] = ack_out[n][0].last;
      end
      rsp_ready[n] = 1;
      snp_ready[n] = parked[n].size() < SNOOP_QUEUE && chance(70);
    end
    check_ownership();
    count_dropped();
  end

  // A reset requester's transaction that still waits for snoop answers
  function automatic void count_dropped();
    longint unsigned key;
    longint unsigned closed[$];
    if (dropped_seen.first(key)) begin
      do if (!u_l2.txn.exists(key) || !u_l2.txn[key].dropped) closed.push_back(key);
      while (dropped_seen.next(key));
    end
    foreach (closed[i]) dropped_seen.delete(closed[i]);
    if (u_l2.txn.first(key)) begin
      do begin
        if (u_l2.txn[key].dropped && !dropped_seen.exists(key)) begin
          dropped_seen[key] = 1;
          count_dropped_open++;
        end
      end while (u_l2.txn.next(key));
    end
  endfunction

  function automatic bit all_races_met();
    return u_l2.count_putm_stale != 0 && u_l2.count_upgrade_data != 0 &&
        u_l2.count_snoop_data != 0 && u_l2.count_dropped_txn != 0 && count_out_of_order != 0 &&
        count_reset_parked != 0 && count_dropped_open != 0 && u_l2.count_putm_open != 0 &&
        u_l2.count_putm_waited != 0 && u_l2.count_putm_own_open != 0;
  endfunction

  initial begin
    int cycles_run = 20000;
    int seed = 1;
    void'($value$plusargs("cycles=%d", cycles_run));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    sp_model_init(1, longint'(seed));
    for (int l = 0; l < LINES; l++) begin
      expected[l] = sp_model_init_word(line_of(l) << 6);
      known[l] = 1;
    end
    for (int n = 0; n < NODES; n++) begin
      rst_status[n] = 0;
      reset_left[n] = 0;
      req_valid[n] = 0;
      ack_valid[n] = 0;
      rsp_ready[n] = 1;
      snp_ready[n] = 1;
      for (int l = 0; l < LINES; l++) begin
        state[n][l] = MESI_I;
        fill_busy[n][l] = 0;
        wb_busy[n][l] = 0;
      end
    end
    u_l2.keep_events = 0;
    repeat (cycles_run) @(posedge clk);
    // Rare races may need a longer run, up to four times the length
    for (int extra = 0; extra < 3 * cycles_run && !all_races_met(); extra += 1000)
      repeat (1000) @(posedge clk);
    quiesce = 1;
    repeat (3000) @(posedge clk);
    for (int n = 0; n < NODES; n++) begin
      for (int l = 0; l < LINES; l++) begin
        if (fill_busy[n][l] || wb_busy[n][l]) tb_error($sformatf("node %0d line %0d never finished", n, l));
      end
      if (parked[n].size() != 0) tb_error($sformatf("node %0d: %0d snoops never answered", n, parked[n].size()));
    end
    if (!u_l2.idle()) tb_error("the L2 model did not become idle");
    $display(
        "summary: %0d loads, %0d stores, %0d evictions, %0d resets (%0d beside parked snoops), %0d snoops taken (%0d answered out of order), %0d reset requesters' transactions left waiting for answers; L2 GetS %0d, GetM %0d, Upgrade %0d (with data %0d), PutM %0d (stale %0d, written with its line open %0d, before its own CompAck %0d, stale with its line open %0d, waiting for a snoop answer %0d), PutAck waiting for a snoop answer %0d, snoop answers with data %0d, dropped transactions %0d, requests taken ahead of an older one %0d, cycle %0d",
        count_loads, count_stores, count_evicts, count_resets, count_reset_parked, count_snoops,
        count_out_of_order, count_dropped_open, u_l2.count_gets,
        u_l2.count_getm, u_l2.count_upgrade, u_l2.count_upgrade_data, u_l2.count_putm,
        u_l2.count_putm_stale, u_l2.count_putm_open, u_l2.count_putm_own_open,
        u_l2.count_putm_stale_open,
        u_l2.count_putm_waited, u_l2.count_putack_waited,
        u_l2.count_snoop_data, u_l2.count_dropped_txn, u_l2.count_passed, now);
    if (errors != 0 || !all_races_met()) begin
      $display("FAIL l2_nodes: %0d errors (every race kind must also occur at least once)", errors);
      sp_tb_exit(1);
    end
    $display("PASS l2_nodes: cycle %0d", now);
    $finish;
  end

endmodule
