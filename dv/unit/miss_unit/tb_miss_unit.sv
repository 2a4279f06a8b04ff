// Directed tests of sp_miss_unit: the protocol cases at the miss unit's ports
//
// The testbench plays the line pipe, with a model of the lines the cache
// holds, and the L2, one scripted step at a time. Every expected message and
// data value comes from the script and the model.
// Testbench integers index small arrays, so their upper bits go unused
/* verilator lint_off UNUSEDSIGNAL */
module tb_miss_unit
  import sp_lsu_pkg::*;
#(
    parameter int unsigned FILL_BUFFERS = 16,
    parameter int unsigned WB_ENTRIES   = 4,
    parameter int unsigned LD_PIPES     = 2,
    parameter int unsigned SNOOP_ENTRIES = 4,
    parameter int unsigned PF_FB_MAX     = 8,
    parameter int unsigned PF_FB_FREE    = 2
);

  localparam int unsigned HOLDS = 3;

  localparam int unsigned TIMEOUT = 200;
  // The second load pipe, where there is one
  localparam int unsigned PIPE1 = (LD_PIPES > 1) ? 1 : 0;
  localparam logic [L2_ID_W-1:0] WB_ID_BASE = L2_ID_W'(FB_MAX);

  typedef struct {
    mesi_e      state;
    line_data_t data;
  } model_line_t;

  typedef struct {
    l2_req_op_e op;
    line_addr_t line;
    logic [L2_ID_W-1:0] id;
    line_data_t data;
    bit pf;
  } req_msg_t;

  typedef struct {
    l2_ack_op_e         op;
    logic [L2_ID_W-1:0] id;
    line_data_t         data;
    int unsigned        cycle;
    int                 beats;
  } ack_msg_t;

  typedef struct {
    line_addr_t line;
    bit         unique_snoop;
    int         done_cycle;
  } snoop_flight_t;

  typedef struct {
    install_req_t req;
    int           done_cycle;
  } install_flight_t;

  logic                        clk;
  logic                        rst_n;

  ld_miss_req_t [LD_PIPES-1:0] ld_miss;
  ld_miss_rsp_t [LD_PIPES-1:0] ld_miss_rsp;
  own_req_t                    own_req;
  logic                        own_ack;
  fb_id_t                      own_fb_id;
  own_req_t                    atomic_own_req;
  logic                        atomic_own_ack;
  fb_id_t                      atomic_own_fb_id;
  install_req_t                install;
  logic                        install_ready;
  logic                        install_no_way;
  logic                        install_done_valid;
  fb_id_t                      install_done_id;
  evict_t                      evict;
  snoop_req_t                  snoop;
  logic                        snoop_ready;
  snoop_rsp_t                  snoop_rsp;
  snp_hold_t    [   HOLDS-1:0] holds;
  logic         [  FB_MAX-1:0] fb_busy;
  logic                        fb_full;
  logic                        fb_spare;
  logic                        head_fb_wait;
  pin_t         [  FB_MAX-1:0] pin;
  logic                        req_valid;
  logic                        req_ready;
  l2_req_op_e                  req_op;
  line_addr_t                  req_line;
  logic         [ L2_ID_W-1:0] req_id;
  beat_t                       req_data;
  logic                        req_last;
  logic                        rsp_valid;
  logic                        rsp_ready;
  l2_rsp_op_e                  rsp_op;
  logic         [ L2_ID_W-1:0] rsp_id;
  mesi_e                       rsp_state;
  beat_t                       rsp_data;
  logic                        rsp_last;
  logic                        snp_valid;
  logic                        snp_ready;
  l2_snp_op_e                  snp_op;
  line_addr_t                  snp_line;
  logic         [SNP_ID_W-1:0] snp_id;
  logic                        ack_valid;
  logic                        ack_ready;
  l2_ack_op_e                  ack_op;
  logic         [ L2_ID_W-1:0] ack_id;
  beat_t                       ack_data;
  logic                        ack_last;
  logic                        pf_fill;

  sp_miss_unit #(
      .FILL_BUFFERS(FILL_BUFFERS),
      .WB_ENTRIES  (WB_ENTRIES),
      .LD_PIPES     (LD_PIPES),
      .SNOOP_ENTRIES(SNOOP_ENTRIES),
      .HOLDS        (HOLDS),
      .PF_FB_MAX    (PF_FB_MAX),
      .PF_FB_FREE   (PF_FB_FREE)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_ld_miss           (ld_miss),
      .o_ld_miss_rsp       (ld_miss_rsp),
      .i_head_fb_wait      (head_fb_wait),
      .i_own_req           (own_req),
      .o_own_ack           (own_ack),
      .o_own_fb_id         (own_fb_id),
      .i_atomic_own_req    (atomic_own_req),
      .o_atomic_own_ack    (atomic_own_ack),
      .o_atomic_own_fb_id  (atomic_own_fb_id),
      .o_install           (install),
      .i_install_ready     (install_ready),
      .i_install_no_way    (install_no_way),
      .i_install_done_valid(install_done_valid),
      .i_install_done_id   (install_done_id),
      .i_evict             (evict),
      .o_snoop             (snoop),
      .i_snoop_ready       (snoop_ready),
      .i_snoop_rsp         (snoop_rsp),
      .i_holds             (holds),
      .o_fb_busy           (fb_busy),
      .o_fb_full           (fb_full),
      .o_fb_spare          (fb_spare),
      .o_pin               (pin),
      .o_l2_req_valid      (req_valid),
      .i_l2_req_ready      (req_ready),
      .o_l2_req_op         (req_op),
      .o_l2_req_line       (req_line),
      .o_l2_req_id         (req_id),
      .o_l2_req_data       (req_data),
      .o_l2_req_last       (req_last),
      .i_l2_rsp_valid      (rsp_valid),
      .o_l2_rsp_ready      (rsp_ready),
      .i_l2_rsp_op         (rsp_op),
      .i_l2_rsp_id         (rsp_id),
      .i_l2_rsp_state      (rsp_state),
      .i_l2_rsp_data       (rsp_data),
      .i_l2_rsp_last       (rsp_last),
      .i_l2_snp_valid      (snp_valid),
      .o_l2_snp_ready      (snp_ready),
      .i_l2_snp_op         (snp_op),
      .i_l2_snp_line       (snp_line),
      .i_l2_snp_id         (snp_id),
      .o_l2_ack_valid      (ack_valid),
      .i_l2_ack_ready      (ack_ready),
      .o_l2_ack_op         (ack_op),
      .o_l2_ack_id         (ack_id),
      .o_l2_ack_data       (ack_data),
      .o_l2_ack_last       (ack_last),
      .o_pf_fill           (pf_fill)
  );

  // Model and testbench state
  model_line_t     cache              [line_addr_t];
  req_msg_t        req_log            [          $];
  ack_msg_t        ack_log            [          $];
  install_flight_t install_queue      [          $];
  snoop_flight_t   snoop_flights      [          $];
  int              snoop_stall_percent;
  int              snoops_in_pipe_most;
  bit              req_high;
  req_msg_t        req_partial;
  bit              ack_high;
  ack_msg_t        ack_partial;
  bit              install_block;
  bit              install_no_way_block;
  int              ack_stall_percent;
  int unsigned     cycle;
  int unsigned     errors;
  int unsigned     checks;
  int unsigned     cases_run;
  int              seed;

  // Fill-buffer model of the allocation cases: the buffer of each live
  // line, its prefetch mark, whether a merge can still clear it (no install
  // yet), the lines in the write-back buffer, the mark each install carried,
  // the buffers of the drain and the atomics unit, and the live buffers whose
  // request has not been seen
  int              model_buffer       [line_addr_t];
  bit              model_mark         [int];
  bit              model_open         [int];
  line_addr_t      model_wb           [          $];
  bit              install_pf         [line_addr_t];
  int unsigned     pf_fill_count;
  line_addr_t      model_own          [int];
  int              model_unsent;
  bit              model_quiet;
  bit              model_mismatch;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic line_data_t random_line();
    /* verilator no_inline_task */
    line_data_t data;
    for (int i = 0; i < int'(LINE_W / 32); i++) data[32*i+:32] = $urandom();
    return data;
  endfunction

  //--------------------------------------------------------------------
  // Line-pipe model and channel monitors, sampled at the rising edge
  //--------------------------------------------------------------------

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) monitor();

  function automatic void monitor();
    if (rst_n) begin
      // Install accepted: done four cycles later, as the line pipe's P4
      if (install.valid && install_ready) begin
        install_flight_t flight;
        flight.req = install;
        flight.done_cycle = int'(cycle) + 4;
        install_queue.push_back(flight);
      end

      // Snoop accepted: answered in its P4
      if (snoop.valid && snoop_ready) begin
        snoop_flight_t flight;
        if (line_held(snoop.line)) fail($sformatf("snoop of held line %0h taken", snoop.line));
        flight.line = snoop.line;
        flight.unique_snoop = snoop.invalidate;
        flight.done_cycle = int'(cycle) + 4;
        snoop_flights.push_back(flight);
        if (snoop_flights.size() > snoops_in_pipe_most) snoops_in_pipe_most = snoop_flights.size();
      end

      // Prefetch fills: only with a GetS that the L2 takes
      if (pf_fill) begin
        pf_fill_count++;
        if (!(req_valid && req_ready && req_op == L2_GETS)) begin
          fail("prefetch fill without a GetS taken");
        end
      end

      // An install under way takes the mark with it
      if (install.valid && model_open.exists(int'(install.fb_id))) begin
        model_open[int'(install.fb_id)] = 1'b0;
      end

      // Requests
      if (req_valid && req_ready) begin
        if (!req_high) begin
          req_partial.op = req_op;
          req_partial.line = req_line;
          req_partial.id = req_id;
          req_partial.pf = pf_fill;
          req_partial.data = '0;
          req_partial.data[BEAT_W-1:0] = req_data;
        end else begin
          req_partial.data[LINE_W-1:BEAT_W] = req_data;
          if (req_op != req_partial.op || req_id != req_partial.id)
            fail("PutM changed between beats");
        end
        if (req_op == L2_PUTM && !req_high) begin
          if (req_last) fail("PutM first beat with last");
          req_high = 1'b1;
        end else begin
          if (!req_last) fail("request beat without last");
          if (req_op != L2_PUTM && req_data != '0) fail("request without data has data bits");
          req_high = 1'b0;
          req_log.push_back(req_partial);
        end
      end

      // Acknowledges
      if (ack_valid && ack_ready) begin
        if (!ack_high) begin
          ack_partial.op = ack_op;
          ack_partial.id = ack_id;
          ack_partial.data = '0;
          ack_partial.data[BEAT_W-1:0] = ack_data;
          ack_partial.beats = 1;
        end else begin
          ack_partial.beats = 2;
          ack_partial.data[LINE_W-1:BEAT_W] = ack_data;
          if (ack_op != ack_partial.op || ack_id != ack_partial.id)
            fail("SnoopAckData changed between beats");
        end
        if (ack_op == L2_SNOOP_ACK_DATA && !ack_high) begin
          if (ack_last) fail("SnoopAckData first beat with last");
          ack_high = 1'b1;
        end else begin
          if (!ack_last) fail("acknowledge beat without last");
          if (ack_op != L2_SNOOP_ACK_DATA && ack_data != '0)
            fail("acknowledge without data has data bits");
          ack_high = 1'b0;
          ack_partial.cycle = cycle;
          ack_log.push_back(ack_partial);
        end
      end
    end
  endfunction

  function automatic bit line_held(line_addr_t line);
    foreach (holds[h]) if (holds[h].valid && holds[h].line == line) return 1'b1;
    return 1'b0;
  endfunction

  // The line pipe refuses a snoop whose line is in P1 to P4 or held
  function automatic bit line_in_pipe(line_addr_t line);
    foreach (snoop_flights[i]) if (snoop_flights[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  // Drive the line-pipe side for the next cycle
  always @(posedge clk) begin
    #1;
    drive_line_pipe();
  end

  function automatic void drive_line_pipe();
    snoop_ready = rst_n && $urandom_range(0, 99) >= snoop_stall_percent && !line_held(snoop.line)
        && !line_in_pipe(snoop.line);
    install_done_valid = 1'b0;
    install_done_id    = '0;
    snoop_rsp          = '0;
    if (!rst_n) begin
      install_queue.delete();
      snoop_flights.delete();
      req_high = 1'b0;
      ack_high = 1'b0;
    end else begin
      if (install_queue.size() != 0 && install_queue[0].done_cycle == int'(cycle)) begin
        install_flight_t flight;
        line_addr_t line;
        flight = install_queue.pop_front();
        line = flight.req.line;
        install_done_valid = 1'b1;
        install_done_id = flight.req.fb_id;
        if (flight.req.upgrade && !flight.req.has_data) begin
          if (!cache.exists(line)) fail($sformatf("UpgradeAck for line %0h the cache lost", line));
          else cache[line].state = MESI_M;
        end else begin
          cache[line].state = flight.req.state;
          cache[line].data  = flight.req.data;
          install_pf[line]  = flight.req.prefetch;
        end
      end
      if (snoop_flights.size() != 0 && snoop_flights[0].done_cycle == int'(cycle)) begin
        snoop_flight_t flight;
        line_addr_t line;
        flight = snoop_flights.pop_front();
        line = flight.line;
        snoop_rsp.valid = 1'b1;
        snoop_rsp.hit = cache.exists(line);
        if (snoop_rsp.hit) begin
          snoop_rsp.dirty = cache[line].state == MESI_M;
          snoop_rsp.data  = snoop_rsp.dirty ? cache[line].data : '0;
          if (flight.unique_snoop) cache.delete(line);
          else cache[line].state = MESI_S;
        end
      end
    end
    install_ready  = rst_n && !install_block && install_queue.size() < 2;
    install_no_way = install_block && install_no_way_block;
    ack_ready     = $urandom_range(0, 99) >= ack_stall_percent;
  endfunction

  //--------------------------------------------------------------------
  // Steps
  //--------------------------------------------------------------------

  task automatic step();
    @(posedge clk);
    #2;
  endtask

  task automatic do_reset();
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    ld_miss = '0;
    own_req = '0;
    atomic_own_req = '0;
    evict = '0;
    holds = '0;
    rsp_valid = 1'b0;
    snp_valid = 1'b0;
    req_ready = 1'b1;
    cache.delete();
    req_log.delete();
    ack_log.delete();
    model_buffer.delete();
    model_mark.delete();
    model_open.delete();
    model_wb.delete();
    model_own.delete();
    model_unsent = 0;
    install_pf.delete();
    pf_fill_count = 0;
    repeat (3) step();
    rst_n = 1'b1;
    // No transfer in the cycle after reset
    if (snp_ready || rsp_ready) fail("snoop or response ready in the cycle after reset");
    step();
  endtask

  task automatic load_miss(line_addr_t line, output int fb);
    ld_miss[0].valid = 1'b1;
    ld_miss[0].line  = line;
    #1;
    if (!ld_miss_rsp[0].ack) fail($sformatf("load miss %0h not taken", line));
    fb = int'(ld_miss_rsp[0].fb_id);
    step();
    ld_miss = '0;
  endtask

  task automatic own(line_addr_t line, bit upgrade, way_t way, output int fb);
    int unsigned start = cycle;
    own_req.valid   = 1'b1;
    own_req.line    = line;
    own_req.upgrade = upgrade;
    own_req.way     = way;
    #1;
    while (!own_ack) begin
      step();
      #1;
      if (cycle - start > TIMEOUT) begin
        fail("ownership request never taken");
        break;
      end
    end
    fb = int'(own_fb_id);
    step();
    own_req = '0;
  endtask

  task automatic atomic_own(line_addr_t line, bit upgrade, way_t way, output int fb);
    int unsigned start = cycle;
    atomic_own_req.valid   = 1'b1;
    atomic_own_req.line    = line;
    atomic_own_req.upgrade = upgrade;
    atomic_own_req.way     = way;
    #1;
    while (!atomic_own_ack) begin
      step();
      #1;
      if (cycle - start > TIMEOUT) begin
        fail("atomic ownership request never taken");
        break;
      end
    end
    fb = int'(atomic_own_fb_id);
    step();
    atomic_own_req = '0;
  endtask

  task automatic expect_req(l2_req_op_e op, line_addr_t line, output req_msg_t msg);
    int unsigned start = cycle;
    while (req_log.size() == 0) begin
      step();
      if (cycle - start > TIMEOUT) begin
        fail($sformatf("no %s for line %0h", op.name(), line));
        msg.op   = L2_GETS;
        msg.line = '0;
        msg.id   = '0;
        msg.data = '0;
        return;
      end
    end
    msg = req_log.pop_front();
    checks++;
    if (msg.op != op || msg.line != line) begin
      fail($sformatf("request %s %0h, expected %s %0h", msg.op.name(), msg.line, op.name(), line));
    end
  endtask

  task automatic expect_ack(l2_ack_op_e op, int id, output ack_msg_t msg);
    int unsigned start = cycle;
    while (ack_log.size() == 0) begin
      step();
      if (cycle - start > TIMEOUT) begin
        fail($sformatf("no %s id %0d", op.name(), id));
        msg.op   = L2_COMP_ACK;
        msg.id   = '0;
        msg.data = '0;
        return;
      end
    end
    msg = ack_log.pop_front();
    checks++;
    if (msg.op != op || int'(msg.id) != id) begin
      fail($sformatf(
           "acknowledge %s id %0d, expected %s id %0d", msg.op.name(), msg.id, op.name(), id));
    end
  endtask

  task automatic expect_quiet(int cycles);
    repeat (cycles) step();
    checks++;
    if (ack_log.size() != 0) fail($sformatf("unexpected %s", ack_log[0].op.name()));
    if (req_log.size() != 0) fail($sformatf("unexpected %s", req_log[0].op.name()));
  endtask

  task automatic respond(l2_rsp_op_e op, int id, mesi_e state, line_data_t data);
    int beats = (op == L2_DATA) ? 2 : 1;
    for (int beat = 0; beat < beats; beat++) begin
      rsp_valid = 1'b1;
      rsp_op    = op;
      rsp_id    = L2_ID_W'(id);
      rsp_state = state;
      rsp_data  = (op == L2_DATA) ? data[beat*BEAT_W+:BEAT_W] : '0;
      rsp_last  = beat == beats - 1;
      #1;
      if (!rsp_ready) fail("response not ready");
      step();
    end
    rsp_valid = 1'b0;
  endtask

  task automatic send_snoop(l2_snp_op_e op, line_addr_t line, int id);
    int unsigned start = cycle;
    snp_valid = 1'b1;
    snp_op    = op;
    snp_line  = line;
    snp_id    = SNP_ID_W'(id);
    #1;
    while (!snp_ready) begin
      step();
      #1;
      if (cycle - start > TIMEOUT) begin
        fail("snoop never taken");
        break;
      end
    end
    step();
    snp_valid = 1'b0;
  endtask

  // The line pipe moves a line to the write-back buffer
  task automatic evict_line(line_addr_t line);
    evict.valid = 1'b1;
    evict.line  = line;
    evict.dirty = cache[line].state == MESI_M;
    evict.data  = evict.dirty ? cache[line].data : '0;
    cache.delete(line);
    step();
    evict = '0;
  endtask

  // A fill from load miss to CompAck, granted the given state
  task automatic fill(line_addr_t line, mesi_e state, line_data_t data);
    int fb;
    req_msg_t req;
    ack_msg_t ack;
    load_miss(line, fb);
    expect_req(L2_GETS, line, req);
    if (int'(req.id) != fb) fail($sformatf("GetS id %0d, fill buffer %0d", req.id, fb));
    respond(L2_DATA, fb, state, data);
    expect_ack(L2_COMP_ACK, fb, ack);
    if (!cache.exists(line) || cache[line].data != data) fail("fill not installed with its data");
  endtask

  function automatic line_addr_t some_line(int k);
    return line_addr_t'({$urandom_range(0, 'hffff), 4'(k)});
  endfunction


  //--------------------------------------------------------------------
  // Fill-buffer model
  //--------------------------------------------------------------------

  function automatic int model_free();
    return int'(FILL_BUFFERS) - model_buffer.num() - model_own.num();
  endfunction

  function automatic int model_marks();
    int marks = 0;
    foreach (model_mark[fb]) marks += int'(model_mark[fb]);
    return marks;
  endfunction

  function automatic bit model_in_wb(line_addr_t line);
    foreach (model_wb[i]) if (model_wb[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit model_live(int fb);
    foreach (model_buffer[l]) if (model_buffer[l] == fb) return 1'b1;
    return model_own.exists(fb);
  endfunction

  function automatic void model_fail(string message);
    if (model_quiet) model_mismatch = 1'b1;
    else fail(message);
  endfunction

  // Buffers that a new load or prefetch must leave free. The last one is the
  // drain's and the atomics unit's, and while the head load waits for a
  // buffer, every other load and every prefetch leaves one more for it.
  function automatic int model_keep(bit prefetch, bit head);
    int keep = (head_fb_wait && !head) ? 2 : 1;
    if (prefetch && int'(PF_FB_FREE) > keep) keep = int'(PF_FB_FREE);
    return keep;
  endfunction

  // The model's answer to one request, checked against the answer seen; the
  // model then takes the request. Requests of one cycle go through in rank
  // order, so each one sees the buffers and marks that those ahead of it
  // took.
  function automatic void model_answer(line_addr_t line, bit prefetch, bit head, ld_miss_rsp_t rsp,
                                       string what);
    bit exp_ack = 1'b0;
    bit exp_full = 1'b0;
    bit exp_wb = 1'b0;
    bit exp_merge = 1'b0;
    bit exp_alloc = 1'b0;
    if (!model_quiet) checks++;
    if (model_buffer.exists(line)) begin
      int fb = model_buffer[line];
      exp_ack = 1'b1;
      exp_merge = !prefetch && model_mark[fb] && model_open[fb];
      if (int'(rsp.fb_id) != fb) begin
        model_fail($sformatf("%s: buffer %0d, the line's is %0d", what, rsp.fb_id, fb));
      end
      if (exp_merge) model_mark[fb] = 1'b0;
    end else if (prefetch && model_in_wb(line)) begin
      exp_wb = 1'b1;
    end else if (model_free() - 1 >= model_keep(prefetch, head) &&
                 (!prefetch || model_marks() < int'(PF_FB_MAX))) begin
      exp_ack = 1'b1;
      exp_alloc = 1'b1;
    end else begin
      exp_full = 1'b1;
    end
    if (rsp.ack != exp_ack || rsp.full != exp_full || rsp.wb_match != exp_wb ||
        rsp.pf_merge != exp_merge) begin
      model_fail($sformatf("%s: ack %0d full %0d wb_match %0d pf_merge %0d, model %0d %0d %0d %0d",
                           what, rsp.ack, rsp.full, rsp.wb_match, rsp.pf_merge, exp_ack, exp_full,
                           exp_wb, exp_merge));
    end
    if (exp_alloc && rsp.ack) begin
      int fb = int'(rsp.fb_id);
      if (model_live(fb)) model_fail($sformatf("%s: buffer %0d is still live", what, fb));
      model_buffer[line] = fb;
      model_mark[fb] = prefetch;
      model_open[fb] = 1'b1;
      model_unsent++;
    end
  endfunction

  // Two requests of one cycle, on pipe 0 and pipe 1. Demands rank ahead of
  // a prefetch. Between two of one kind the order is left to the design, so
  // the model takes whichever order explains both answers, and pipe 0 first
  // when neither does.
  function automatic void model_answer_pair(line_addr_t line0, bit prefetch0, bit head0,
                                            ld_miss_rsp_t rsp0, line_addr_t line1, bit prefetch1,
                                            bit head1, ld_miss_rsp_t rsp1, string what);
    int buffer_copy[line_addr_t] = model_buffer;
    bit mark_copy[int] = model_mark;
    bit open_copy[int] = model_open;
    int unsent_copy = model_unsent;
    bit pipe1_first = prefetch0 && !prefetch1;
    if (prefetch0 == prefetch1) begin
      model_quiet = 1'b1;
      model_mismatch = 1'b0;
      model_answer(line0, prefetch0, head0, rsp0, what);
      model_answer(line1, prefetch1, head1, rsp1, what);
      if (model_mismatch) begin
        model_buffer = buffer_copy;
        model_mark = mark_copy;
        model_open = open_copy;
        model_mismatch = 1'b0;
        model_answer(line1, prefetch1, head1, rsp1, what);
        model_answer(line0, prefetch0, head0, rsp0, what);
        pipe1_first = !model_mismatch;
      end
      model_quiet = 1'b0;
      model_buffer = buffer_copy;
      model_mark = mark_copy;
      model_open = open_copy;
      model_unsent = unsent_copy;
    end
    if (pipe1_first) begin
      model_answer(line1, prefetch1, head1, rsp1, {what, ", pipe 1"});
      model_answer(line0, prefetch0, head0, rsp0, {what, ", pipe 0"});
    end else begin
      model_answer(line0, prefetch0, head0, rsp0, {what, ", pipe 0"});
      model_answer(line1, prefetch1, head1, rsp1, {what, ", pipe 1"});
    end
  endfunction

  // One miss request on one pipe, answered in its cycle
  task automatic miss_request(int pipe, line_addr_t line, bit prefetch, bit head,
                              output ld_miss_rsp_t rsp);
    ld_miss[pipe].valid    = 1'b1;
    ld_miss[pipe].line     = line;
    ld_miss[pipe].prefetch = prefetch;
    ld_miss[pipe].head     = head;
    #1;
    rsp = ld_miss_rsp[pipe];
    step();
    ld_miss = '0;
  endtask

  // Requests on both pipes in one cycle
  task automatic pair_request(line_addr_t line0, bit prefetch0, bit head0, line_addr_t line1,
                              bit prefetch1, bit head1, output ld_miss_rsp_t rsp0,
                              output ld_miss_rsp_t rsp1);
    ld_miss[0] = '{valid: 1'b1, line: line0, prefetch: prefetch0, head: head0};
    ld_miss[PIPE1] = '{valid: 1'b1, line: line1, prefetch: prefetch1, head: head1};
    #1;
    rsp0 = ld_miss_rsp[0];
    rsp1 = ld_miss_rsp[PIPE1];
    step();
    ld_miss = '0;
  endtask

  task automatic pf_request(int pipe, line_addr_t line, bit prefetch, string what);
    ld_miss_rsp_t rsp;
    miss_request(pipe, line, prefetch, 1'b0, rsp);
    model_answer(line, prefetch, 1'b0, rsp, what);
  endtask

  task automatic head_request(line_addr_t line, string what);
    ld_miss_rsp_t rsp;
    miss_request(0, line, 1'b0, 1'b1, rsp);
    model_answer(line, 1'b0, 1'b1, rsp, what);
  endtask

  // One ownership request of the drain or the atomics unit, held for one
  // cycle. It takes any free buffer, the last one too.
  task automatic model_own_request(bit atomic, line_addr_t line, string what);
    bit ack;
    bit exp_ack = model_free() > 0;
    int fb;
    if (atomic) atomic_own_req = '{valid: 1'b1, line: line, upgrade: 1'b0, way: '0};
    else own_req = '{valid: 1'b1, line: line, upgrade: 1'b0, way: '0};
    #1;
    ack = atomic ? atomic_own_ack : own_ack;
    fb  = atomic ? int'(atomic_own_fb_id) : int'(own_fb_id);
    step();
    own_req = '0;
    atomic_own_req = '0;
    checks++;
    if (ack != exp_ack) begin
      fail($sformatf("%s: ack %0d with %0d free, model %0d", what, ack, model_free(), exp_ack));
    end
    if (ack && exp_ack) begin
      if (model_live(fb)) fail($sformatf("%s: buffer %0d is still live", what, fb));
      model_own[fb] = line;
      model_unsent++;
    end
  endtask

  // Every live buffer whose request has not gone sends it: a GetS marked as
  // the model says, or the GetM of an ownership request
  task automatic model_expect_requests(int count);
    for (int k = 0; k < count; k++) begin
      int unsigned start = cycle;
      req_msg_t msg;
      bit own_line = 1'b0;
      while (req_log.size() == 0 && cycle - start < TIMEOUT) step();
      checks++;
      if (req_log.size() == 0) begin
        fail($sformatf("%0d of %0d requests arrived", k, count));
        return;
      end
      msg = req_log.pop_front();
      model_unsent--;
      foreach (model_own[fb]) if (model_own[fb] == msg.line) own_line = 1'b1;
      if (msg.op == L2_GETM && own_line) begin
        if (!model_own.exists(int'(msg.id)) || model_own[int'(msg.id)] != msg.line) begin
          fail($sformatf("GetM %0h with id %0d of no ownership buffer of the line", msg.line,
                         msg.id));
        end
        if (msg.pf) fail($sformatf("GetM %0h counted as a prefetch fill", msg.line));
      end else if (msg.op != L2_GETS || !model_buffer.exists(msg.line)) begin
        fail($sformatf("request %s %0h, expected a GetS of a live buffer", msg.op.name(),
                       msg.line));
      end else begin
        int fb = model_buffer[msg.line];
        if (int'(msg.id) != fb) fail($sformatf("GetS id %0d, buffer %0d", msg.id, fb));
        if (msg.pf != model_mark[fb]) begin
          fail($sformatf("GetS %0h: prefetch fill %0d, mark %0d", msg.line, msg.pf,
                         model_mark[fb]));
        end
      end
    end
  endtask

  task automatic model_expect_unsent();
    model_expect_requests(model_unsent);
  endtask

  // Fill one live buffer to its CompAck and check the mark its install
  // carried
  task automatic model_complete(line_addr_t line);
    int fb = model_buffer[line];
    bit mark = model_mark[fb];
    ack_msg_t ack;
    respond(L2_DATA, fb, MESI_E, random_line());
    expect_ack(L2_COMP_ACK, fb, ack);
    checks++;
    if (!install_pf.exists(line)) fail($sformatf("line %0h never installed", line));
    else if (install_pf[line] != mark) begin
      fail($sformatf("install of %0h carried prefetch %0d, mark %0d", line, install_pf[line],
                     mark));
    end
    model_release(line);
  endtask

  function automatic void model_release(line_addr_t line);
    int fb = model_buffer[line];
    model_buffer.delete(line);
    model_mark.delete(fb);
    model_open.delete(fb);
  endfunction

  // Grant an ownership buffer M and take its CompAck
  task automatic model_complete_own(int fb);
    line_addr_t line = model_own[fb];
    ack_msg_t ack;
    respond(L2_DATA, fb, MESI_M, random_line());
    expect_ack(L2_COMP_ACK, fb, ack);
    checks++;
    if (!cache.exists(line) || cache[line].state != MESI_M) begin
      fail($sformatf("GetM of %0h not installed in M", line));
    end
    model_own.delete(fb);
  endtask

  task automatic model_complete_all();
    line_addr_t lines[$];
    int owners[$];
    foreach (model_buffer[l]) lines.push_back(l);
    foreach (model_own[fb]) owners.push_back(fb);
    foreach (lines[i]) model_complete(lines[i]);
    foreach (owners[i]) model_complete_own(owners[i]);
  endtask

  // Buffer levels against the model's free count: full below two free,
  // spare from three, whether or not the head waits
  task automatic check_levels(string what);
    int free = model_free();
    int busy = 0;
    for (int fb = 0; fb < int'(FILL_BUFFERS); fb++) busy += int'(fb_busy[fb]);
    for (int wait_flag = 0; wait_flag < 2; wait_flag++) begin
      logic saved = head_fb_wait;
      head_fb_wait = wait_flag[0];
      #1;
      checks++;
      if (fb_full != (free < 2) || fb_spare != (free >= 3)) begin
        fail($sformatf("%s: full %0d spare %0d with %0d free and head wait %0d", what, fb_full,
                       fb_spare, free, wait_flag));
      end
      head_fb_wait = saved;
    end
    checks++;
    if (busy != int'(FILL_BUFFERS) - free) begin
      fail($sformatf("%s: %0d buffers busy, model %0d", what, busy, int'(FILL_BUFFERS) - free));
    end
  endtask

  function automatic line_addr_t pf_line(int k);
    return line_addr_t'({16'(k + 'h300), 4'(k)});
  endfunction

  function automatic int min_int(int a, int b);
    return a < b ? a : b;
  endfunction

  //--------------------------------------------------------------------
  // Cases
  //--------------------------------------------------------------------

  // Snoops on a line in M, E, S and not held
  task automatic case_snoop_states();
    line_addr_t x = some_line(1);
    line_addr_t y = some_line(2);
    line_data_t d0 = random_line();
    line_data_t d1 = random_line();
    ack_msg_t   ack;
    do_reset();
    fill(x, MESI_E, d0);
    cache[x].state = MESI_M;
    cache[x].data  = d1;
    send_snoop(L2_SNP_SHARED, x, 5);
    expect_ack(L2_SNOOP_ACK_DATA, 5, ack);
    if (ack.data != d1) fail("SnoopAckData from M carries other data");
    if (cache[x].state != MESI_S) fail("SnpShared left M");
    send_snoop(L2_SNP_SHARED, x, 6);
    expect_ack(L2_SNOOP_ACK, 6, ack);
    send_snoop(L2_SNP_UNIQUE, x, 7);
    expect_ack(L2_SNOOP_ACK, 7, ack);
    if (cache.exists(x)) fail("SnpUnique left the line");
    send_snoop(L2_SNP_UNIQUE, y, 15);
    expect_ack(L2_SNOOP_ACK, 15, ack);
    expect_quiet(10);
    cases_run++;
  endtask

  // Snoop finds the dirty line in the write-back buffer; the PutM is then
  // stale, and a second snoop there gets SnoopAck
  task automatic case_snoop_hits_writeback(bit unique_snoop);
    line_addr_t x = some_line(3);
    line_data_t d0 = random_line();
    line_data_t d1 = random_line();
    req_msg_t req;
    ack_msg_t ack;
    int fb;
    do_reset();
    fill(x, MESI_E, d0);
    cache[x].state = MESI_M;
    cache[x].data = d1;
    req_ready = 1'b0;
    evict_line(x);
    send_snoop(unique_snoop ? L2_SNP_UNIQUE : L2_SNP_SHARED, x, 2);
    expect_ack(L2_SNOOP_ACK_DATA, 2, ack);
    if (ack.data != d1) fail("SnoopAckData from the write-back buffer carries other data");
    send_snoop(L2_SNP_UNIQUE, x, 3);
    expect_ack(L2_SNOOP_ACK, 3, ack);

    // No Get for the line until PutAck
    load_miss(x, fb);
    req_ready = 1'b1;
    expect_req(L2_PUTM, x, req);
    if (req.data != d1) fail("PutM carries other data");
    if (req.id < WB_ID_BASE || req.id >= WB_ID_BASE + L2_ID_W'(WB_ENTRIES)) begin
      fail($sformatf("PutM id %0d outside the write-back ids", req.id));
    end
    expect_quiet(10);
    respond(L2_PUT_ACK, int'(req.id), MESI_I, '0);
    expect_req(L2_GETS, x, req);
    respond(L2_DATA, fb, MESI_E, d1);
    expect_ack(L2_COMP_ACK, fb, ack);
    expect_quiet(10);
    cases_run++;
  endtask

  // GetM, then the line leaves as a PutM that a SnpUnique overtakes: the
  // answer comes from the write-back buffer and the PutM is stale
  task automatic case_stale_putm();
    line_addr_t x = some_line(15);
    line_data_t d0 = random_line();
    req_msg_t req;
    ack_msg_t ack;
    int fb;
    do_reset();
    own(x, 1'b0, '0, fb);
    expect_req(L2_GETM, x, req);
    if (int'(req.id) != fb) fail($sformatf("GetM id %0d, fill buffer %0d", req.id, fb));
    respond(L2_DATA, fb, MESI_M, d0);
    expect_ack(L2_COMP_ACK, fb, ack);
    if (!cache.exists(x) || cache[x].state != MESI_M) fail("GetM not installed in M");
    req_ready = 1'b0;
    evict_line(x);
    send_snoop(L2_SNP_UNIQUE, x, 11);
    expect_ack(L2_SNOOP_ACK_DATA, 11, ack);
    if (ack.data != d0) fail("SnoopAckData after GetM carries other data");
    req_ready = 1'b1;
    expect_req(L2_PUTM, x, req);
    if (req.data != d0) fail("stale PutM carries other data");
    respond(L2_PUT_ACK, int'(req.id), MESI_I, '0);
    own(x, 1'b0, '0, fb);
    expect_req(L2_GETM, x, req);
    respond(L2_DATA, fb, MESI_M, d0);
    expect_ack(L2_COMP_ACK, fb, ack);
    expect_quiet(10);
    cases_run++;
  endtask

  // An Upgrade whose shared copy a SnpUnique took gets Data in M
  task automatic case_upgrade_after_losing_copy();
    line_addr_t x = some_line(4);
    line_data_t d0 = random_line();
    line_data_t d2 = random_line();
    req_msg_t req;
    ack_msg_t ack;
    int fb;
    do_reset();
    fill(x, MESI_E, d0);
    send_snoop(L2_SNP_SHARED, x, 1);
    expect_ack(L2_SNOOP_ACK, 1, ack);
    own(x, 1'b1, way_t'(1), fb);
    expect_req(L2_UPGRADE, x, req);
    step();
    if (!pin[fb].valid || pin[fb].way != way_t'(1)) fail("Upgrade does not pin its way");
    send_snoop(L2_SNP_UNIQUE, x, 9);
    expect_ack(L2_SNOOP_ACK, 9, ack);
    if (cache.exists(x)) fail("SnpUnique left the shared copy");
    respond(L2_DATA, fb, MESI_M, d2);
    expect_ack(L2_COMP_ACK, fb, ack);
    if (!cache.exists(x) || cache[x].state != MESI_M || cache[x].data != d2) begin
      fail("Upgrade answered with Data did not install the data in M");
    end
    if (pin[fb].valid) fail("pin left after the Upgrade");
    expect_quiet(10);
    cases_run++;
  endtask

  // A snoop meets a fill buffer that has no data yet, and after CompAck
  // the line itself
  task automatic case_snoop_around_fill();
    line_addr_t x = some_line(5);
    line_data_t d0 = random_line();
    req_msg_t req;
    ack_msg_t ack;
    int fb;
    do_reset();
    load_miss(x, fb);
    expect_req(L2_GETS, x, req);
    send_snoop(L2_SNP_UNIQUE, x, 4);
    expect_ack(L2_SNOOP_ACK, 4, ack);
    install_block = 1'b1;
    respond(L2_DATA, fb, MESI_E, d0);
    expect_quiet(20);
    install_block = 1'b0;
    expect_ack(L2_COMP_ACK, fb, ack);
    send_snoop(L2_SNP_SHARED, x, 8);
    expect_ack(L2_SNOOP_ACK, 8, ack);
    if (cache[x].state != MESI_S) fail("SnpShared left E");
    cases_run++;
  endtask

  // Three fills wait to install. While the line pipe refuses the install for
  // a busy set, the offered buffer must stay the same, so that later fills
  // cannot pass it. Once it reports no open way, another buffer takes over.
  task automatic case_install_order();
    line_addr_t lines[3];
    int fbs[3];
    req_msg_t req;
    ack_msg_t acks[$];
    fb_id_t first;
    bit swapped;
    do_reset();
    install_block = 1'b1;
    for (int k = 0; k < 3; k++) begin
      lines[k] = some_line(k + 1);
      load_miss(lines[k], fbs[k]);
      expect_req(L2_GETS, lines[k], req);
    end
    for (int k = 0; k < 3; k++) respond(L2_DATA, fbs[k], MESI_E, random_line());

    // Busy set: the same buffer stays
    step();
    checks++;
    if (!install.valid) fail("no install offered with three fills ready");
    first = install.fb_id;
    repeat (12) begin
      step();
      if (!install.valid || install.fb_id != first) begin
        fail($sformatf("install of fill buffer %0d given up for a busy set", first));
        break;
      end
    end

    // No open way: another ready buffer is offered
    install_no_way_block = 1'b1;
    swapped = 1'b0;
    repeat (4) begin
      step();
      if (install.valid && install.fb_id != first) swapped = 1'b1;
    end
    checks++;
    if (!swapped) fail($sformatf("install of fill buffer %0d kept without an open way", first));
    install_no_way_block = 1'b0;
    install_block = 1'b0;

    collect_acks(3, acks);
    checks++;
    foreach (acks[i]) begin
      if (acks[i].op != L2_COMP_ACK) begin
        fail($sformatf("acknowledge %s, expected CompAck", acks[i].op.name()));
      end
    end
    foreach (lines[k]) begin
      if (!cache.exists(lines[k])) fail($sformatf("fill of line %0h not installed", lines[k]));
    end
    cases_run++;
  endtask

  // Snoop answers and CompAcks share the channel under back-pressure. The
  // fills are load misses, so the smallest build has room for three.
  task automatic case_ack_mix();
    line_addr_t lines[4];
    line_data_t data[4];
    ack_msg_t ack;
    int fbs[4];
    int loads = min_int(4, int'(FILL_BUFFERS) - 1);
    req_msg_t req;
    int snoop_seen;
    int comp_seen;
    do_reset();
    for (int i = 0; i < 4; i++) begin
      lines[i] = some_line(6 + i);
      data[i]  = random_line();
      fill(lines[i], MESI_E, data[i]);
      cache[lines[i]].state = MESI_M;
    end
    ack_stall_percent = 50;
    for (int i = 0; i < loads; i++) begin
      line_addr_t other = some_line(10 + i);
      load_miss(other, fbs[i]);
      expect_req(L2_GETS, other, req);
    end
    fork
      for (int i = 0; i < loads; i++) respond(L2_DATA, fbs[i], MESI_S, random_line());
      for (int i = 0; i < 4; i++) send_snoop(L2_SNP_UNIQUE, lines[i], i);
    join
    snoop_seen = 0;
    comp_seen  = 0;
    for (int k = 0; k < 4 + loads; k++) begin
      int unsigned start = cycle;
      while (ack_log.size() == 0 && cycle - start < TIMEOUT) step();
      if (ack_log.size() == 0) begin
        fail("acknowledges missing under back-pressure");
        break;
      end
      ack = ack_log.pop_front();
      if (ack.op == L2_COMP_ACK) comp_seen++;
      else if (ack.op == L2_SNOOP_ACK_DATA && ack.data == data[ack.id[1:0]]) snoop_seen++;
      else fail($sformatf("%s id %0d unexpected or with other data", ack.op.name(), ack.id));
    end
    checks++;
    if (snoop_seen != 4 || comp_seen != loads) fail("back-pressure lost acknowledges");
    ack_stall_percent = 0;
    cases_run++;
  endtask

  // Reset with a snoop in the line pipe, and a snoop in the first cycle
  // the port is ready again
  task automatic case_reset_during_snoop();
    line_addr_t x = some_line(14);
    ack_msg_t   ack;
    do_reset();
    fill(x, MESI_E, random_line());
    snp_valid = 1'b1;
    snp_op    = L2_SNP_SHARED;
    snp_line  = x;
    snp_id    = 4'd3;
    step();
    snp_valid = 1'b0;
    step();
    rst_n = 1'b0;
    cache.delete();
    repeat (2) step();
    rst_n = 1'b1;
    if (snp_ready) fail("snoop ready in the cycle after reset");
    step();
    req_log.delete();
    ack_log.delete();
    if (!snp_ready) fail("snoop not ready two cycles after reset");
    send_snoop(L2_SNP_UNIQUE, x, 12);
    expect_ack(L2_SNOOP_ACK, 12, ack);
    expect_quiet(10);
    cases_run++;
  endtask

  // The atomics unit's ownership requests: GetM from I, Upgrade from S with
  // its way pinned, and no Get while the line is in the write-back buffer
  task automatic case_atomic_ownership();
    line_addr_t x = some_line(1);
    line_addr_t y = some_line(2);
    line_addr_t z = some_line(3);
    line_data_t d0 = random_line();
    line_data_t d1 = random_line();
    req_msg_t req;
    ack_msg_t ack;
    int fb;
    do_reset();
    atomic_own(x, 1'b0, '0, fb);
    expect_req(L2_GETM, x, req);
    if (int'(req.id) != fb) fail($sformatf("atomic GetM id %0d, fill buffer %0d", req.id, fb));
    if (!fb_busy[fb]) fail("atomic fill buffer not busy");
    respond(L2_DATA, fb, MESI_M, d0);
    expect_ack(L2_COMP_ACK, fb, ack);
    if (!cache.exists(x) || cache[x].state != MESI_M || cache[x].data != d0) begin
      fail("atomic GetM not installed in M with its data");
    end
    if (fb_busy[fb]) fail("atomic fill buffer busy after its install");

    fill(y, MESI_S, d1);
    atomic_own(y, 1'b1, way_t'(2), fb);
    expect_req(L2_UPGRADE, y, req);
    if (!pin[fb].valid || pin[fb].way != way_t'(2) || pin[fb].set != set_t'(y)) begin
      fail("atomic Upgrade does not pin its way");
    end
    respond(L2_UPGRADE_ACK, fb, MESI_M, '0);
    expect_ack(L2_COMP_ACK, fb, ack);
    if (!cache.exists(y) || cache[y].state != MESI_M || cache[y].data != d1) begin
      fail("UpgradeAck did not leave the shared line in M");
    end
    if (pin[fb].valid) fail("pin left after the atomic Upgrade");

    fill(z, MESI_E, d0);
    cache[z].state = MESI_M;
    cache[z].data = d1;
    req_ready = 1'b0;
    evict_line(z);
    atomic_own(z, 1'b0, '0, fb);
    req_ready = 1'b1;
    expect_req(L2_PUTM, z, req);
    if (req.data != d1) fail("PutM carries other data");
    expect_quiet(10);
    respond(L2_PUT_ACK, int'(req.id), MESI_I, '0);
    expect_req(L2_GETM, z, req);
    if (int'(req.id) != fb) fail("atomic GetM after PutAck from another buffer");
    respond(L2_DATA, fb, MESI_M, d1);
    expect_ack(L2_COMP_ACK, fb, ack);
    expect_quiet(10);
    cases_run++;
  endtask

  // An atomic request merges into the buffer of its line, whether a load's
  // or the drain's, also in the cycle the drain asks; it is refused once that
  // buffer has installed
  task automatic case_atomic_merge();
    line_addr_t x = some_line(4);
    line_addr_t y = some_line(5);
    line_data_t d0 = random_line();
    req_msg_t req;
    ack_msg_t ack;
    int fb;
    int fb2;
    int stalled;
    do_reset();
    load_miss(x, fb);
    atomic_own(x, 1'b0, '0, fb2);
    if (fb2 != fb) fail($sformatf("atomic request on %0d, the line's buffer is %0d", fb2, fb));
    expect_req(L2_GETS, x, req);
    respond(L2_DATA, fb, MESI_E, d0);
    expect_ack(L2_COMP_ACK, fb, ack);
    expect_quiet(10);

    own_req.valid        = 1'b1;
    own_req.line         = y;
    atomic_own_req.valid = 1'b1;
    atomic_own_req.line  = y;
    #1;
    checks++;
    if (!own_ack || !atomic_own_ack || own_fb_id != atomic_own_fb_id) begin
      fail("drain and atomic requests on one line in one cycle do not share a buffer");
    end
    fb = int'(own_fb_id);
    step();
    own_req        = '0;
    atomic_own_req = '0;
    expect_req(L2_GETM, y, req);
    expect_quiet(5);

    // Installed but CompAck held back: the atomic request is refused
    ack_stall_percent = 100;
    respond(L2_DATA, fb, MESI_M, d0);
    stalled = 0;
    while (!line_installed(
        y, fb
    ) && stalled < TIMEOUT) begin
      step();
      stalled++;
    end
    if (stalled >= TIMEOUT) fail("GetM never installed");
    atomic_own_req.valid = 1'b1;
    atomic_own_req.line  = y;
    for (int k = 0; k < 4; k++) begin
      #1;
      checks++;
      if (atomic_own_ack) fail("atomic request merged into an installed buffer");
      step();
    end
    atomic_own_req = '0;
    ack_stall_percent = 0;
    expect_ack(L2_COMP_ACK, fb, ack);
    expect_quiet(10);
    cases_run++;
  endtask

  function automatic bit line_installed(line_addr_t line, int fb);
    return cache.exists(line) && !fb_busy[fb];
  endfunction

  // With one free buffer, the drain and the atomics unit take turns
  task automatic case_atomic_turns();
    line_addr_t held[$];
    int held_fb[$];
    int order[$];
    line_addr_t drain_line;
    line_addr_t atomic_line;
    bit drain_waiting;
    bit atomic_waiting;
    req_msg_t req;
    ack_msg_t ack;
    int fb;
    do_reset();
    for (int f = 0; f < int'(FILL_BUFFERS) - 1; f++) begin
      held.push_back(some_line(f));
      load_miss(held[$], fb);
      held_fb.push_back(fb);
      expect_req(L2_GETS, held[$], req);
    end
    drain_waiting  = 1'b0;
    atomic_waiting = 1'b0;
    for (int round = 0; round < 4; round++) begin
      if (!drain_waiting) begin
        drain_line    = line_addr_t'({16'(round + 'h100), 4'(round)});
        drain_waiting = 1'b1;
      end
      if (!atomic_waiting) begin
        atomic_line    = line_addr_t'({16'(round + 'h200), 4'(round)});
        atomic_waiting = 1'b1;
      end
      own_req.valid        = 1'b1;
      own_req.line         = drain_line;
      atomic_own_req.valid = 1'b1;
      atomic_own_req.line  = atomic_line;
      #1;
      checks++;
      if (own_ack == atomic_own_ack) fail("not exactly one of two requests took the free buffer");
      if (own_ack) begin
        order.push_back(0);
        drain_waiting = 1'b0;
        fb = int'(own_fb_id);
      end else begin
        order.push_back(1);
        atomic_waiting = 1'b0;
        fb = int'(atomic_own_fb_id);
      end
      step();
      own_req        = '0;
      atomic_own_req = '0;
      expect_req(L2_GETM, order[$] == 0 ? drain_line : atomic_line, req);
      respond(L2_DATA, fb, MESI_M, random_line());
      expect_ack(L2_COMP_ACK, fb, ack);
    end
    checks++;
    if (order[0] == order[1] || order[1] == order[2] || order[2] == order[3]) begin
      fail($sformatf("turns %p do not alternate", order));
    end
    foreach (held[i]) begin
      respond(L2_DATA, held_fb[i], MESI_E, random_line());
      expect_ack(L2_COMP_ACK, held_fb[i], ack);
    end
    expect_quiet(10);
    cases_run++;
  endtask

  // A fill granted E that the core has since written
  task automatic fill_dirty(line_addr_t line, line_data_t data);
    fill(line, MESI_E, random_line());
    cache[line].state = MESI_M;
    cache[line].data  = data;
  endtask

  // Collect count acknowledges, in the order they left
  task automatic collect_acks(int count, output ack_msg_t acks[$]);
    acks.delete();
    for (int k = 0; k < count; k++) begin
      int unsigned start = cycle;
      while (ack_log.size() == 0 && cycle - start < TIMEOUT) step();
      if (ack_log.size() == 0) begin
        fail($sformatf("%0d of %0d acknowledges arrived", k, count));
        return;
      end
      acks.push_back(ack_log.pop_front());
    end
  endtask

  // Snoops to six lines, every other one dirty, offered back to back with
  // the line pipe and the channel always ready. Several are in the line pipe
  // at once, and each answer leaves no more than one idle cycle after the
  // one before it.
  task automatic case_snoop_burst();
    localparam int LINES = 6;
    line_addr_t lines[LINES];
    line_data_t data[LINES];
    ack_msg_t   acks[$];
    int         late = 0;
    do_reset();
    for (int i = 0; i < LINES; i++) begin
      lines[i] = some_line(i);
      data[i]  = random_line();
      fill(lines[i], MESI_E, i % 2 == 0 ? random_line() : data[i]);
      if (i % 2 == 0) begin
        cache[lines[i]].state = MESI_M;
        cache[lines[i]].data  = data[i];
      end
    end
    snoop_stall_percent = 0;
    ack_stall_percent = 0;
    snoops_in_pipe_most = 0;
    for (int i = 0; i < LINES; i++) send_snoop(L2_SNP_UNIQUE, lines[i], i);
    collect_acks(LINES, acks);
    foreach (acks[k]) begin
      int i = int'(acks[k].id);
      checks++;
      if (i >= LINES) begin
        fail($sformatf("answer with id %0d", i));
        continue;
      end
      if (i % 2 == 0 && (acks[k].op != L2_SNOOP_ACK_DATA || acks[k].data != data[i]))
        fail($sformatf("snoop %0d: %s or other data, expected SnoopAckData", i, acks[k].op.name()));
      if (i % 2 == 1 && acks[k].op != L2_SNOOP_ACK)
        fail($sformatf("snoop %0d: %s, expected SnoopAck", i, acks[k].op.name()));
      if (k > 0 && acks[k].cycle - acks[k-1].cycle > acks[k].beats + 1) begin
        $display("  burst: answer %0d (%0d beats) in cycle %0d, the one before in cycle %0d", i,
                 acks[k].beats, acks[k].cycle, acks[k-1].cycle);
        late++;
      end
    end
    checks++;
    if (snoops_in_pipe_most < 2) fail("the snoops never overlapped in the line pipe");
    if (late != 0) fail($sformatf("%0d answers left more than one cycle after the one before", late));
    snoop_stall_percent = 33;
    expect_quiet(10);
    cases_run++;
  endtask

  // A snoop to a held line parks, snoops to two other lines pass it, and it
  // is answered from the line's state once the hold ends
  task automatic case_parked_pass();
    line_addr_t x = some_line(1);
    line_addr_t y = some_line(2);
    line_addr_t z = some_line(3);
    line_data_t dx = random_line();
    line_data_t dy = random_line();
    ack_msg_t   ack;
    do_reset();
    fill_dirty(x, dx);
    fill_dirty(y, dy);
    fill(z, MESI_E, random_line());
    holds[1] = '{valid: 1'b1, line: x};
    send_snoop(L2_SNP_UNIQUE, x, 1);
    send_snoop(L2_SNP_SHARED, y, 2);
    send_snoop(L2_SNP_UNIQUE, z, 3);
    expect_ack(L2_SNOOP_ACK_DATA, 2, ack);
    if (ack.data != dy) fail("SnoopAckData of the passing snoop carries other data");
    expect_ack(L2_SNOOP_ACK, 3, ack);
    expect_quiet(20);
    checks++;
    if (!cache.exists(x) || cache[x].state != MESI_M) fail("the parked snoop reached the line");
    cache[x].data = random_line();
    dx = cache[x].data;
    holds[1] = '0;
    expect_ack(L2_SNOOP_ACK_DATA, 1, ack);
    if (ack.data != dx) fail("the parked snoop did not answer from the line's state at its end");
    if (cache.exists(x)) fail("the parked SnpUnique left the line");
    expect_quiet(10);
    cases_run++;
  endtask

  // Snoops to one line keep their order, parked or not, while a snoop to
  // another line passes the parked pair
  task automatic case_same_line_order();
    line_addr_t x = some_line(4);
    line_addr_t y = some_line(5);
    line_data_t dx = random_line();
    ack_msg_t   ack;
    do_reset();
    fill_dirty(x, dx);
    fill(y, MESI_E, random_line());
    holds[0] = '{valid: 1'b1, line: x};
    send_snoop(L2_SNP_SHARED, x, 4);
    send_snoop(L2_SNP_UNIQUE, x, 5);
    // With two entries the pair fills the queue
    if (SNOOP_ENTRIES > 2) begin
      send_snoop(L2_SNP_SHARED, y, 6);
      expect_ack(L2_SNOOP_ACK, 6, ack);
    end
    expect_quiet(10);
    holds[0] = '0;
    expect_ack(L2_SNOOP_ACK_DATA, 4, ack);
    if (ack.data != dx) fail("first snoop of the line carries other data");
    expect_ack(L2_SNOOP_ACK, 5, ack);
    if (cache.exists(x)) fail("the second snoop of the line did not take it");

    // Without a hold, back to back
    fill_dirty(x, dx);
    snoop_stall_percent = 0;
    send_snoop(L2_SNP_SHARED, x, 7);
    send_snoop(L2_SNP_UNIQUE, x, 8);
    expect_ack(L2_SNOOP_ACK_DATA, 7, ack);
    expect_ack(L2_SNOOP_ACK, 8, ack);
    snoop_stall_percent = 33;
    expect_quiet(10);
    cases_run++;
  endtask

  // Parked snoops fill every entry, so the snoop port stays low and a snoop
  // to a free line waits outside until the hold ends
  task automatic case_queue_full();
    line_addr_t x = some_line(6);
    line_addr_t y = some_line(7);
    ack_msg_t   acks[$];
    int unsigned start;
    int         next_x;
    bit         taken;
    bit         y_seen;
    do_reset();
    fill(x, MESI_S, random_line());
    fill(y, MESI_E, random_line());
    holds[2] = '{valid: 1'b1, line: x};
    for (int i = 0; i < int'(SNOOP_ENTRIES); i++) send_snoop(L2_SNP_SHARED, x, i);
    snp_valid = 1'b1;
    snp_op    = L2_SNP_UNIQUE;
    snp_line  = y;
    snp_id    = SNP_ID_W'(SNOOP_ENTRIES);
    taken     = 1'b0;
    for (int c = 0; c < 30; c++) begin
      #1;
      if (snp_ready) taken = 1'b1;
      step();
    end
    checks++;
    if (taken) fail("the snoop port was ready with every entry parked");
    if (ack_log.size() != 0) fail("a parked snoop was answered");
    holds[2] = '0;
    start = cycle;
    #1;
    while (!snp_ready && cycle - start < TIMEOUT) begin
      step();
      #1;
    end
    step();
    snp_valid = 1'b0;
    // The snoop of y may pass the later snoops of x, which wait on each other
    collect_acks(int'(SNOOP_ENTRIES) + 1, acks);
    next_x = 0;
    y_seen = 1'b0;
    foreach (acks[k]) begin
      checks++;
      if (acks[k].op != L2_SNOOP_ACK) fail($sformatf("%s, expected SnoopAck", acks[k].op.name()));
      if (int'(acks[k].id) == int'(SNOOP_ENTRIES)) y_seen = 1'b1;
      else if (int'(acks[k].id) == next_x) next_x++;
      else fail($sformatf("snoop %0d of the held line answered out of order", acks[k].id));
    end
    if (!y_seen || next_x != int'(SNOOP_ENTRIES)) fail("answers missing after the hold ended");
    if (cache.exists(y)) fail("the snoop that waited at the port did not take its line");
    expect_quiet(10);
    cases_run++;
  endtask

  // Reset with one snoop parked and one queued behind it: the node forgets
  // both, and the port stays low in reset and the cycle after
  task automatic case_reset_parked();
    line_addr_t x = some_line(8);
    line_addr_t y = some_line(9);
    ack_msg_t   ack;
    do_reset();
    fill_dirty(x, random_line());
    fill_dirty(y, random_line());
    holds[0] = '{valid: 1'b1, line: x};
    holds[1] = '{valid: 1'b1, line: y};
    send_snoop(L2_SNP_UNIQUE, x, 9);
    send_snoop(L2_SNP_SHARED, y, 10);
    repeat (5) step();
    rst_n = 1'b0;
    holds = '0;
    cache.delete();
    // Ready falls at the first edge that samples reset
    step();
    checks++;
    if (snp_ready) fail("snoop ready in reset");
    step();
    rst_n = 1'b1;
    #1;
    if (snp_ready) fail("snoop ready in the cycle after reset");
    step();
    expect_quiet(20);
    send_snoop(L2_SNP_UNIQUE, x, 11);
    expect_ack(L2_SNOOP_ACK, 11, ack);
    expect_quiet(10);
    cases_run++;
  endtask


  // Prefetches take buffers until PF_FB_MAX are marked or PF_FB_FREE would
  // be left, demand loads then take all but the last, and every prefetch's
  // GetS is a prefetch fill
  task automatic case_pf_budget();
    int allowed = min_int(int'(PF_FB_MAX), int'(FILL_BUFFERS) - int'(PF_FB_FREE));
    int fills;
    ld_miss_rsp_t rsp;
    do_reset();
    for (int k = 0; k <= allowed; k++) begin
      miss_request(0, pf_line(k), 1'b1, 1'b0, rsp);
      model_answer(pf_line(k), 1'b1, 1'b0, rsp, $sformatf("prefetch %0d", k));
      checks++;
      if (rsp.ack != (k < allowed)) begin
        fail($sformatf("prefetch %0d of a budget of %0d: ack %0d", k, allowed, rsp.ack));
      end
    end
    model_expect_requests(allowed);
    fills = int'(pf_fill_count);
    for (int k = 0; k <= int'(FILL_BUFFERS) - allowed; k++) begin
      pf_request(0, pf_line(k + 32), 1'b0, $sformatf("demand %0d after the prefetches", k));
    end
    check_levels("one free after the demand loads");
    model_expect_requests(int'(FILL_BUFFERS) - allowed - 1);
    checks++;
    if (fills != allowed || int'(pf_fill_count) != allowed) begin
      fail($sformatf("%0d then %0d prefetch fills for %0d prefetches", fills, pf_fill_count,
                     allowed));
    end
    model_complete_all();
    pf_request(0, pf_line(60), 1'b1, "prefetch after the buffers freed");
    model_expect_requests(1);
    model_complete_all();
    expect_quiet(10);
    cases_run++;
  endtask

  // A prefetch takes a buffer only if PF_FB_FREE others stay free, and the
  // demand loads still find all of them but the last
  task automatic case_pf_free();
    int demands = int'(FILL_BUFFERS) - int'(PF_FB_FREE) - 1;
    ld_miss_rsp_t rsp;
    do_reset();
    for (int k = 0; k < demands; k++) pf_request(0, pf_line(k), 1'b0, $sformatf("demand %0d", k));
    miss_request(0, pf_line(20), 1'b1, 1'b0, rsp);
    model_answer(pf_line(20), 1'b1, 1'b0, rsp, "prefetch leaving PF_FB_FREE free");
    checks++;
    if (!rsp.ack) fail("prefetch refused with PF_FB_FREE + 1 buffers free");
    miss_request(0, pf_line(21), 1'b1, 1'b0, rsp);
    model_answer(pf_line(21), 1'b1, 1'b0, rsp, "prefetch leaving fewer than PF_FB_FREE");
    checks++;
    if (!rsp.full) fail("prefetch took one of the last PF_FB_FREE buffers");
    for (int k = 0; k <= int'(PF_FB_FREE); k++) begin
      pf_request(0, pf_line(k + 24), 1'b0, $sformatf("demand %0d into the last buffers", k));
    end
    check_levels("one free after the demand loads");
    model_expect_requests(demands + int'(PF_FB_FREE));
    model_complete_all();
    expect_quiet(10);
    cases_run++;
  endtask

  // A demand load that merges into a prefetch's buffer before its install
  // clears the mark once, which frees the budget; a merge once the install
  // is under way leaves the mark to the install; a fill counts when the L2
  // takes the GetS
  task automatic case_pf_merge();
    line_addr_t x = pf_line(1);
    line_addr_t y = pf_line(2);
    line_addr_t z = pf_line(3);
    line_addr_t w = pf_line(4);
    int fills;
    int stalled;
    ld_miss_rsp_t rsp;
    ack_msg_t ack;
    do_reset();
    // Fill the budget, then merge into the first prefetch
    pf_request(0, x, 1'b1, "prefetch x");
    for (int k = 1; k < int'(PF_FB_MAX); k++) begin
      pf_request(0, pf_line(8 + k), 1'b1, $sformatf("prefetch %0d to the budget", k));
    end
    model_expect_requests(int'(PF_FB_MAX));
    pf_request(0, z, 1'b1, "prefetch z over the budget");
    pf_request(0, x, 1'b0, "demand merging into prefetch x");
    pf_request(0, x, 1'b0, "second demand on x");
    pf_request(0, z, 1'b1, "prefetch z after the merge");
    model_expect_requests(1);
    model_complete_all();

    // The install holds its mark against a late merge
    pf_request(0, y, 1'b1, "prefetch y");
    model_expect_requests(1);
    install_block = 1'b1;
    respond(L2_DATA, model_buffer[y], MESI_E, random_line());
    stalled = 0;
    while (model_open[model_buffer[y]] && stalled < TIMEOUT) begin
      step();
      stalled++;
    end
    checks++;
    if (stalled >= TIMEOUT) fail("install of y never offered");
    pf_request(0, y, 1'b0, "demand on y with its install under way");
    install_block = 1'b0;
    expect_ack(L2_COMP_ACK, model_buffer[y], ack);
    checks++;
    if (!install_pf.exists(y) || !install_pf[y]) fail("install of y lost its mark");
    model_release(y);

    // The L2 holds the GetS back: no fill until it takes it, then one
    req_ready = 1'b0;
    pf_request(0, w, 1'b1, "prefetch w");
    fills = int'(pf_fill_count);
    expect_quiet(6);
    checks++;
    if (int'(pf_fill_count) != fills) fail("prefetch fill before the L2 took the GetS");
    req_ready = 1'b1;
    model_expect_requests(1);
    checks++;
    if (int'(pf_fill_count) != fills + 1) fail("not one prefetch fill for the GetS taken");

    // A merge ahead of the GetS makes it a demand fill
    req_ready = 1'b0;
    pf_request(0, x, 1'b1, "prefetch x again");
    pf_request(0, x, 1'b0, "demand on x before its GetS");
    req_ready = 1'b1;
    model_expect_requests(1);
    model_complete_all();
    expect_quiet(10);
    cases_run++;
  endtask

  // A prefetch ends on a line in the write-back buffer, also in the cycle
  // the victim arrives, and sends nothing; once PutAck has come it fetches
  task automatic case_pf_writeback();
    line_addr_t x = some_line(10);
    line_addr_t y = some_line(11);
    req_msg_t req;
    req_msg_t req2;
    ld_miss_rsp_t rsp;
    do_reset();
    fill_dirty(x, random_line());
    fill_dirty(y, random_line());
    req_ready = 1'b0;
    evict_line(x);
    model_wb.push_back(x);
    pf_request(0, x, 1'b1, "prefetch of a line in the write-back buffer");

    // Victim and prefetch in one cycle
    evict.valid = 1'b1;
    evict.line  = y;
    evict.dirty = 1'b1;
    evict.data  = cache[y].data;
    cache.delete(y);
    model_wb.push_back(y);
    ld_miss[0].valid    = 1'b1;
    ld_miss[0].line     = y;
    ld_miss[0].prefetch = 1'b1;
    #1;
    rsp = ld_miss_rsp[0];
    step();
    evict   = '0;
    ld_miss = '0;
    model_answer(y, 1'b1, 1'b0, rsp, "prefetch in the victim's cycle");
    req_ready = 1'b1;
    expect_req(L2_PUTM, x, req);
    expect_req(L2_PUTM, y, req2);
    expect_quiet(10);
    checks++;
    if (fb_busy != '0) fail("a prefetch on the write-back buffer took a fill buffer");
    respond(L2_PUT_ACK, int'(req.id), MESI_I, '0);
    respond(L2_PUT_ACK, int'(req2.id), MESI_I, '0);
    model_wb.delete();
    pf_request(0, x, 1'b1, "prefetch after PutAck");
    model_expect_requests(1);
    model_complete_all();
    expect_quiet(10);
    cases_run++;
  endtask

  // Two requests in one cycle: a prefetch shares a demand's new buffer
  // unmarked, two demands merging into a marked buffer report one use, a
  // demand ranks ahead of a prefetch for the last buffers, and two
  // prefetches share the budget
  task automatic case_pf_two_pipes();
    ld_miss_rsp_t rsp0;
    ld_miss_rsp_t rsp1;
    line_addr_t x = pf_line(1);
    line_addr_t y = pf_line(2);
    int demands;
    do_reset();

    pair_request(x, 1'b1, 1'b0, x, 1'b0, 1'b0, rsp0, rsp1);
    model_answer(x, 1'b0, 1'b0, rsp1, "demand beside a prefetch of its line");
    checks++;
    if (!rsp0.ack || rsp0.fb_id != rsp1.fb_id || rsp0.pf_merge || rsp0.full || rsp0.wb_match) begin
      fail("prefetch beside a demand of its line did not end on the demand's buffer");
    end

    pf_request(0, y, 1'b1, "prefetch y");
    pair_request(y, 1'b0, 1'b0, y, 1'b0, 1'b0, rsp0, rsp1);
    model_answer_pair(y, 1'b0, 1'b0, rsp0, y, 1'b0, 1'b0, rsp1, "two demands on prefetch y");
    checks++;
    if (rsp0.pf_merge == rsp1.pf_merge) fail("two demands on prefetch y did not report one use");
    model_expect_requests(2);
    model_complete_all();

    // Demand on pipe 1 and prefetch on pipe 0 for the last buffers
    demands = int'(FILL_BUFFERS) - int'(PF_FB_FREE) - 1;
    for (int k = 0; k < demands; k++) begin
      pf_request(0, pf_line(k + 8), 1'b0, $sformatf("demand %0d", k));
    end
    pair_request(pf_line(40), 1'b1, 1'b0, pf_line(41), 1'b0, 1'b0, rsp0, rsp1);
    model_answer_pair(pf_line(40), 1'b1, 1'b0, rsp0, pf_line(41), 1'b0, 1'b0, rsp1,
                      "prefetch beside a demand");
    checks++;
    if (!rsp0.full || !rsp1.ack) fail("the prefetch took a buffer ahead of the demand");
    model_expect_requests(demands + 1);
    model_complete_all();

    // Two prefetches with room for one more mark
    for (int k = 0; k < int'(PF_FB_MAX) - 1; k++) begin
      pf_request(0, pf_line(k + 8), 1'b1, $sformatf("prefetch %0d", k));
    end
    pair_request(pf_line(42), 1'b1, 1'b0, pf_line(43), 1'b1, 1'b0, rsp0, rsp1);
    model_answer_pair(pf_line(42), 1'b1, 1'b0, rsp0, pf_line(43), 1'b1, 1'b0, rsp1,
                      "two prefetches at the budget");
    checks++;
    if (rsp0.ack == rsp1.ack) fail("two prefetches at the budget edge not answered one and one");
    model_expect_requests(int'(PF_FB_MAX));
    model_complete_all();
    expect_quiet(10);
    cases_run++;
  endtask

  task automatic model_complete_own_all();
    int owners[$];
    foreach (model_own[fb]) owners.push_back(fb);
    foreach (owners[i]) model_complete_own(owners[i]);
  endtask

  // With one buffer free, a load, the head load and a prefetch are refused
  // as full, and the drain and then the atomics unit take it
  task automatic case_last_buffer();
    ld_miss_rsp_t rsp;
    int loads = 0;
    do_reset();
    for (int k = 0; k < int'(FILL_BUFFERS); k++) begin
      miss_request(0, pf_line(k), 1'b0, 1'b0, rsp);
      model_answer(pf_line(k), 1'b0, 1'b0, rsp, $sformatf("load %0d", k));
      loads += int'(rsp.ack);
    end
    checks++;
    if (loads != int'(FILL_BUFFERS) - 1) begin
      fail($sformatf("loads took %0d buffers of %0d", loads, FILL_BUFFERS));
    end
    check_levels("one free after the loads");

    miss_request(0, pf_line(20), 1'b0, 1'b0, rsp);
    model_answer(pf_line(20), 1'b0, 1'b0, rsp, "load at one free");
    checks++;
    if (rsp.ack || !rsp.full) fail("a load took the last free buffer");
    miss_request(0, pf_line(21), 1'b0, 1'b1, rsp);
    model_answer(pf_line(21), 1'b0, 1'b1, rsp, "head load at one free");
    checks++;
    if (rsp.ack || !rsp.full) fail("the head load took the last free buffer");
    miss_request(0, pf_line(22), 1'b1, 1'b0, rsp);
    model_answer(pf_line(22), 1'b1, 1'b0, rsp, "prefetch at one free");
    checks++;
    if (rsp.ack || !rsp.full) fail("a prefetch took the last free buffer");
    model_expect_unsent();

    model_own_request(1'b0, pf_line(23), "drain at one free");
    check_levels("none free after the drain");
    model_own_request(1'b1, pf_line(24), "atomic at none free");
    model_expect_unsent();
    model_complete_own_all();
    step();
    check_levels("one free after the drain's CompAck");
    model_own_request(1'b1, pf_line(24), "atomic at one free");
    model_expect_unsent();
    model_complete_all();
    expect_quiet(10);
    cases_run++;
  endtask

  // Two loads in one cycle with two buffers free: one of them takes a buffer
  // and the other is refused, which leaves the last one to the atomics unit.
  // With one load pipe the two loads come in turn.
  task automatic case_two_loads_two_free();
    ld_miss_rsp_t rsp0;
    ld_miss_rsp_t rsp1;
    do_reset();
    for (int k = 0; k < int'(FILL_BUFFERS) - 2; k++) begin
      pf_request(0, pf_line(k), 1'b0, $sformatf("load %0d", k));
    end
    check_levels("two free");
    if (LD_PIPES > 1) begin
      pair_request(pf_line(20), 1'b0, 1'b0, pf_line(21), 1'b0, 1'b0, rsp0, rsp1);
      model_answer_pair(pf_line(20), 1'b0, 1'b0, rsp0, pf_line(21), 1'b0, 1'b0, rsp1,
                        "two loads at two free");
      checks++;
      if (rsp0.ack == rsp1.ack || rsp0.full == rsp1.full) begin
        fail("two loads at two free did not take exactly one buffer");
      end
    end else begin
      pf_request(0, pf_line(20), 1'b0, "load at two free");
      pf_request(0, pf_line(21), 1'b0, "load at one free");
    end
    check_levels("one free after two loads");
    model_own_request(1'b1, pf_line(22), "atomic for the buffer the loads left");
    model_expect_unsent();
    model_complete_all();
    expect_quiet(10);
    cases_run++;
  endtask

  // While the head load waits for a buffer, another load or a prefetch takes
  // one only with three free, which leaves one for the head and the last one
  // for the drain and the atomics unit. Merges go on, and a load on the
  // head's line in the head's cycle shares the head's buffer. The drain may
  // take the head's buffer, and the head never takes the last one.
  task automatic case_head_reserve();
    ld_miss_rsp_t rsp0;
    ld_miss_rsp_t rsp1;
    do_reset();
    head_fb_wait = 1'b1;
    for (int k = 0; k < int'(FILL_BUFFERS) - 3; k++) begin
      pf_request(0, pf_line(k), 1'b0, $sformatf("load %0d while the head waits", k));
    end
    check_levels("three free while the head waits");

    if (LD_PIPES > 1) begin
      pair_request(pf_line(20), 1'b0, 1'b0, pf_line(21), 1'b0, 1'b0, rsp0, rsp1);
      model_answer_pair(pf_line(20), 1'b0, 1'b0, rsp0, pf_line(21), 1'b0, 1'b0, rsp1,
                        "two loads at three free while the head waits");
      checks++;
      if (rsp0.ack == rsp1.ack) fail("two loads at three free did not take exactly one buffer");
    end else begin
      pf_request(0, pf_line(20), 1'b0, "load at three free while the head waits");
    end
    check_levels("two free while the head waits");

    pf_request(0, pf_line(22), 1'b0, "load at two free while the head waits");
    pf_request(0, pf_line(23), 1'b1, "prefetch at two free while the head waits");
    pf_request(0, pf_line(0), 1'b0, "load merging while the head waits");

    // The drain takes the head's buffer, and the head is left the last one
    model_own_request(1'b0, pf_line(30), "drain at two free while the head waits");
    head_request(pf_line(24), "head load at one free");
    check_levels("one free after the drain");
    model_expect_unsent();
    model_complete_own_all();
    step();
    check_levels("two free after the drain's CompAck");

    if (LD_PIPES > 1) begin
      pair_request(pf_line(25), 1'b0, 1'b0, pf_line(25), 1'b0, 1'b1, rsp0, rsp1);
      model_answer(pf_line(25), 1'b0, 1'b1, rsp1, "head load on pipe 1");
      model_answer(pf_line(25), 1'b0, 1'b0, rsp0, "load on the head's line on pipe 0");
      checks++;
      if (!rsp0.ack || !rsp1.ack || rsp0.fb_id != rsp1.fb_id) begin
        fail("a load on the head's line did not share the head's new buffer");
      end
    end else begin
      head_request(pf_line(25), "head load at two free");
    end
    check_levels("one free after the head's miss");
    head_request(pf_line(26), "second head load at one free");
    model_own_request(1'b1, pf_line(31), "atomic at one free while the head waits");
    check_levels("none free");
    model_expect_unsent();
    model_complete_all();

    // Once the head's wait is over, a load needs two free
    head_fb_wait = 1'b0;
    for (int k = 0; k < int'(FILL_BUFFERS); k++) begin
      pf_request(0, pf_line(k + 32), 1'b0, $sformatf("load %0d after the head's wait", k));
    end
    check_levels("one free after the head's wait");
    model_expect_unsent();
    model_complete_all();
    expect_quiet(10);
    cases_run++;
  endtask

  // The buffer levels at three, two, one and no free buffers, on the way
  // down and on the way back
  task automatic case_fb_levels();
    line_addr_t lines[$];
    do_reset();
    check_levels("every buffer free");
    for (int k = 0; k < int'(FILL_BUFFERS) - 3; k++) begin
      pf_request(0, pf_line(k), 1'b0, $sformatf("load %0d", k));
    end
    check_levels("three free");
    pf_request(0, pf_line(20), 1'b0, "load at three free");
    check_levels("two free");
    pf_request(0, pf_line(21), 1'b0, "load at two free");
    check_levels("one free");
    model_own_request(1'b0, pf_line(22), "drain at one free");
    check_levels("none free");
    model_expect_unsent();

    model_complete_own_all();
    step();
    check_levels("one free after the drain's CompAck");
    foreach (model_buffer[l]) lines.push_back(l);
    for (int i = 0; i < 2; i++) begin
      model_complete(lines[i]);
      step();
      check_levels($sformatf("%0d free after CompAcks", i + 2));
    end
    model_complete_all();
    step();
    check_levels("every buffer free again");
    expect_quiet(10);
    cases_run++;
  endtask

  // GetS requests of loads, the drain's GetM and a PutM wait for the channel
  // when the atomics unit takes a buffer. The request already on the channel
  // leaves first, because the channel keeps its payload until it is taken,
  // and the atomic's GetM goes next. The PutM comes first or last, so that
  // either it or a GetS is on the channel.
  task automatic case_atomic_request_first(bit victim_first);
    line_addr_t victim = some_line(9);
    line_addr_t drain_line = pf_line(40);
    line_addr_t atomic_line = pf_line(41);
    int loads = min_int(6, int'(FILL_BUFFERS) - 2);
    bit offered;
    l2_req_op_e offered_op;
    line_addr_t offered_line;
    req_msg_t msgs[$];
    req_msg_t putm;
    int position = -1;
    int putms = 0;
    do_reset();
    fill_dirty(victim, random_line());
    req_ready = 1'b0;
    if (victim_first) evict_line(victim);
    for (int k = 0; k < loads; k++) begin
      pf_request(0, pf_line(k), 1'b0, $sformatf("load %0d behind the held channel", k));
    end
    model_own_request(1'b0, drain_line, "drain behind the held channel");
    if (!victim_first) evict_line(victim);
    repeat (4) step();
    offered = req_valid;
    offered_op = req_op;
    offered_line = req_line;
    model_own_request(1'b1, atomic_line, "atomic behind the waiting requests");
    repeat (4) begin
      checks++;
      if (offered && (!req_valid || req_op != offered_op || req_line != offered_line)) begin
        fail("the request on the channel changed before it was taken");
      end
      step();
    end

    req_ready = 1'b1;
    for (int k = 0; k < loads + 3; k++) begin
      int unsigned start = cycle;
      while (req_log.size() == 0 && cycle - start < TIMEOUT) step();
      if (req_log.size() == 0) begin
        fail($sformatf("%0d of %0d requests arrived", k, loads + 3));
        break;
      end
      msgs.push_back(req_log.pop_front());
      if (msgs[$].op == L2_GETM && msgs[$].line == atomic_line && position < 0) position = k;
    end
    checks++;
    if (offered && msgs.size() > 0 && (msgs[0].op != offered_op || msgs[0].line != offered_line))
    begin
      fail($sformatf("first request %s %0h, the channel offered %s %0h", msgs[0].op.name(),
                     msgs[0].line, offered_op.name(), offered_line));
    end
    checks++;
    if (position != int'(offered)) begin
      fail($sformatf("the atomic's GetM left as request %0d, expected %0d", position,
                     int'(offered)));
    end

    // The rest as the model has them, the PutM apart
    foreach (msgs[i]) begin
      if (msgs[i].op == L2_PUTM && msgs[i].line == victim) begin
        putm = msgs[i];
        putms++;
      end else begin
        req_log.push_back(msgs[i]);
      end
    end
    checks++;
    if (putms != 1) fail($sformatf("%0d PutM for the victim", putms));
    model_expect_requests(loads + 2);
    if (putms == 1) respond(L2_PUT_ACK, int'(putm.id), MESI_I, '0);
    model_complete_all();
    expect_quiet(10);
    cases_run++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    checks = 0;
    cases_run = 0;
    install_block = 1'b0;
    install_no_way_block = 1'b0;
    ack_stall_percent = 0;
    snoop_stall_percent = 33;
    holds = '0;
    rst_n = 1'b0;
    ld_miss = '0;
    own_req = '0;
    atomic_own_req = '0;
    evict = '0;
    rsp_valid = 1'b0;
    rsp_op = L2_DATA;
    rsp_id = '0;
    rsp_state = MESI_I;
    rsp_data = '0;
    rsp_last = 1'b0;
    snp_valid = 1'b0;
    snp_op = L2_SNP_SHARED;
    snp_line = '0;
    snp_id = '0;
    req_ready = 1'b1;
    pf_fill_count = 0;
    head_fb_wait = 1'b0;
    model_quiet = 1'b0;
    model_mismatch = 1'b0;
    model_unsent = 0;

    for (int round = 0; round < 2; round++) begin
      // The second round adds acknowledge back-pressure throughout
      ack_stall_percent = round * 30;
      case_snoop_states();
      case_snoop_hits_writeback(1'b0);
      case_snoop_hits_writeback(1'b1);
      case_stale_putm();
      case_upgrade_after_losing_copy();
      case_snoop_around_fill();
      case_reset_during_snoop();
    end
    case_ack_mix();
    case_install_order();
    case_atomic_ownership();
    case_atomic_merge();
    case_atomic_turns();
    case_snoop_burst();
    case_parked_pass();
    case_same_line_order();
    case_queue_full();
    case_reset_parked();
    case_pf_budget();
    case_pf_free();
    case_pf_merge();
    case_pf_writeback();
    if (LD_PIPES > 1) case_pf_two_pipes();
    case_last_buffer();
    case_two_loads_two_free();
    case_head_reserve();
    case_fb_levels();
    case_atomic_request_first(1'b1);
    case_atomic_request_first(1'b0);

    $display("tb_miss_unit: %0d fill buffers, %0d write-back entries, seed %0d", FILL_BUFFERS,
             WB_ENTRIES, seed);
    $display("  cases %0d, checks %0d", cases_run, checks);
    if (cases_run != 34 + int'(LD_PIPES > 1) || checks < 75) fail("the run missed a case");
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
