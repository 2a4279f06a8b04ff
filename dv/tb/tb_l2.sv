// L2 home model: MESI directory, memory and protocol checks for the request nodes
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
  } request_t;

  typedef struct {
    l2_rsp_op_e      op;
    int              id;
    mesi_e           state;
    line_data_t      data;
    longint unsigned line;
    longint unsigned due;
  } response_t;

  typedef struct {
    int node;
    int id;
    bit await_ack;
  } txn_t;

  // Knobs
  int req_ready_percent = 85;
  int ack_ready_percent = 85;
  int latency_min = 4;
  int latency_max = 30;
  int share_percent = 20;
  int beat_gap_percent = 20;
  bit hold_all = 0;
  int line_delay[longint unsigned];
  bit hold_line[longint unsigned];
  longint unsigned data_cycle[longint unsigned];

  // Memory and directory
  line_data_t mem[longint unsigned];
  bit written_back[longint unsigned];
  dir_e dir[longint unsigned];  // key: line * 4 + node
  txn_t txn[longint unsigned];

  // Per node
  request_t requests[NODES][$];
  response_t responses[NODES][$];
  bit putm_open[NODES];
  request_t putm_msg[NODES];
  bit rsp_active[NODES];
  response_t rsp_cur[NODES];
  int rsp_beat[NODES];
  bit fb_busy[NODES][FB_MAX];
  longint unsigned fb_line[NODES][FB_MAX];
  // Delivered fills waiting for CompAck, oldest first; an id can be reused
  // before the CompAck of its earlier fill has been taken
  typedef struct {
    int node;
    int id;
    longint unsigned line;
  } ack_wait_t;
  ack_wait_t ack_wait[$];
  bit wb_busy[NODES][WB_MAX];
  longint unsigned wb_line[NODES][WB_MAX];

  // Counts
  int count_gets = 0;
  int count_getm = 0;
  int count_upgrade = 0;
  int count_upgrade_data = 0;
  int count_putm = 0;
  int count_share = 0;
  int count_m_dropped = 0;
  int max_fills = 0;

  bit trace = 0;
  initial trace = $test$plusargs("l2trace");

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

  // Drop a node: its messages, transactions and directory entries
  task automatic drop_node(int n);
    longint unsigned key;
    longint unsigned keys[$];
    requests[n].delete();
    responses[n].delete();
    putm_open[n]  = 0;
    rsp_active[n] = 0;
    for (int i = 0; i < FB_MAX; i++) fb_busy[n][i] = 0;
    for (int i = ack_wait.size() - 1; i >= 0; i--) begin
      if (ack_wait[i].node == n) ack_wait.delete(i);
    end
    for (int i = 0; i < WB_MAX; i++) wb_busy[n][i] = 0;
    if (txn.first(key)) begin
      do if (txn[key].node == n) keys.push_back(key); while (txn.next(key));
    end
    foreach (keys[i]) txn.delete(keys[i]);
    keys.delete();
    if (dir.first(key)) begin
      do if (int'(key & 3) == n) keys.push_back(key); while (dir.next(key));
    end
    foreach (keys[i]) dir.delete(keys[i]);
    o_rsp_valid[n] = 0;
    o_snp_valid[n] = 0;
    o_req_ready[n] = 0;
    o_ack_ready[n] = 0;
  endtask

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
    responses[n].push_back(r);
  endfunction

  // Request beats
  task automatic take_request_beat(int n);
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
      requests[n].push_back(putm_msg[n]);
      putm_open[n] = 0;
      return;
    end

    r.op   = s_req_op[n];
    r.line = line;
    r.id   = id;
    r.data = '0;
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
  endtask

  // Acknowledges
  task automatic take_ack(int n);
    int id = int'(s_ack_id[n]);
    if (trace) tb_note($sformatf("L2 node %0d acknowledge %s id %0d", n, s_ack_op[n].name(), id));
    if (s_ack_op[n] != L2_COMP_ACK) begin
      tb_error($sformatf("L2 node %0d: %s but no snoop was sent", n, s_ack_op[n].name()));
      return;
    end
    if (!s_ack_last[n] || s_ack_data[n] != '0) begin
      tb_error($sformatf("L2 node %0d: CompAck id %0d without last or with nonzero data bits", n, id
               ));
    end
    for (int i = 0; i < ack_wait.size(); i++) begin
      if (ack_wait[i].node == n && ack_wait[i].id == id) begin
        longint unsigned line = ack_wait[i].line;
        if (txn.exists(line) && txn[line].await_ack) txn.delete(line);
        else tb_error($sformatf("L2 node %0d: CompAck id %0d has no transaction", n, id));
        ack_wait.delete(i);
        return;
      end
    end
    tb_error($sformatf("L2 node %0d: CompAck id %0d without a delivered response", n, id));
  endtask

  // Home: the oldest request of a node whose line is free
  task automatic serve_request(int n);
    request_t r;
    dir_e held;
    txn_t t;
    if (requests[n].size() == 0) return;
    r = requests[n][0];
    if (txn.exists(r.line)) return;
    void'(requests[n].pop_front());
    held = dir_of(r.line, n);

    if (r.op == L2_PUTM) begin
      if (held != DIR_E && held != DIR_M) begin
        tb_error($sformatf(
                 "L2 node %0d: PutM for %s that the node does not own (%s)",
                 n,
                 line_text(
                     r.line
                 ),
                 held.name()
                 ));
      end else begin
        mem[r.line] = r.data;
        written_back[r.line] = 1;
        set_dir(r.line, n, DIR_I);
      end
      queue_response(n, L2_PUT_ACK, r.id, MESI_I, r.line);
      return;
    end

    if (other_holder(r.line, n)) begin
      tb_error(
          $sformatf(
          "L2: %s needs a snoop of another node, which this model does not send", line_text(r.line)
          ));
    end
    t.node = n;
    t.id = r.id;
    t.await_ack = 0;
    txn[r.line] = t;

    case (r.op)
      L2_GETS: begin
        count_gets++;
        if (held == DIR_M) count_m_dropped++;
        if (chance(share_percent)) begin
          count_share++;
          set_dir(r.line, n, DIR_S);
          queue_response(n, L2_DATA, r.id, MESI_S, r.line);
        end else begin
          set_dir(r.line, n, DIR_E);
          queue_response(n, L2_DATA, r.id, MESI_E, r.line);
        end
      end
      L2_GETM: begin
        count_getm++;
        if (held == DIR_M) count_m_dropped++;
        set_dir(r.line, n, DIR_M);
        queue_response(n, L2_DATA, r.id, MESI_M, r.line);
      end
      default: begin
        count_upgrade++;
        if (held == DIR_E || held == DIR_M) begin
          tb_error($sformatf(
                   "L2 node %0d: Upgrade for %s that it already owns", n, line_text(r.line)));
        end
        set_dir(r.line, n, DIR_M);
        if (held == DIR_S) begin
          queue_response(n, L2_UPGRADE_ACK, r.id, MESI_M, r.line);
        end else begin
          tb_note($sformatf(
                  "L2 node %0d: Upgrade for %s from a node that is not listed, answered with Data",
                  n,
                  line_text(
                      r.line
                  )
                  ));
          count_upgrade_data++;
          queue_response(n, L2_DATA, r.id, MESI_M, r.line);
        end
      end
    endcase
  endtask

  // Response channel
  task automatic drive_response(int n);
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

    if (!rsp_active[n] && !hold_all) begin
      for (int i = 0; i < responses[n].size(); i++) begin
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
  endtask

  always @(negedge i_clk) begin
    for (int n = 0; n < NODES; n++) begin
      if (i_rst_status[n] || s_rst[n]) begin
        drop_node(n);
      end else begin
        if (s_req_fire[n]) take_request_beat(n);
        if (s_ack_fire[n]) take_ack(n);
        serve_request(n);
        drive_response(n);
        o_snp_valid[n] = 0;
        o_snp_op[n] = L2_SNP_SHARED;
        o_snp_line[n] = '0;
        o_snp_id[n] = '0;
        o_req_ready[n] = chance(req_ready_percent);
        o_ack_ready[n] = chance(ack_ready_percent);
      end
    end
  end

  // Lines written back must hold the model's bytes unless a node still owns them
  function automatic int check_memory();
    longint unsigned line;
    int compared = 0;
    int owned = 0;
    int bad = 0;
    if (written_back.first(line)) begin
      do begin
        bit own = 0;
        for (int n = 0; n < NODES; n++) own |= dir_of(line, n) == DIR_E || dir_of(line, n) == DIR_M;
        if (own) begin
          owned++;
        end else begin
          compared++;
          for (int w = 0; w < 8; w++) begin
            longint unsigned pa = (line << 6) + longint'(8 * w);
            longint unsigned expected = sp_model_mem_word(pa);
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

  function automatic bit idle();
    for (int n = 0; n < NODES; n++) begin
      if (requests[n].size() != 0 || responses[n].size() != 0 || rsp_active[n] || putm_open[n])
        return 0;
    end
    return txn.num() == 0;
  endfunction

endmodule
