// Atomics unit testbench with models of the core, the store-queue head, the line pipe, the miss unit and load pipe 0

// Testbench helpers take whole structs and use part of them
// verilator lint_off UNUSEDSIGNAL
module tb_atomic;
  import sp_lsu_pkg::*;

  parameter int unsigned HOLD_CYCLES = 64;

  localparam int LINES = 4;
  localparam int FBS = 8;
  localparam int SQ_SIZE = 16;
  localparam int OP_TIMEOUT = 4 * HOLD_CYCLES + 2000;
  localparam int SNOOP_BOUND = 2 * HOLD_CYCLES + 24;
  localparam int RESEND_CYCLES = 6;

  `include "amo_ref.svh"

  //--------------------------------------------------------------------
  // DUT
  //--------------------------------------------------------------------

  logic                      clk;
  logic                      rst_n;
  atomic_head_t              head;
  atomic_done_t              done;
  age_t                      retire_age;
  logic                      flush_valid;
  age_t                      flush_age;
  atomic_req_t               dc_req;
  logic                      dc_ready;
  logic                      dc_resv;
  logic                      dc_kill;
  atomic_rsp_t               dc_rsp;
  atomic_rsp_t               dc_rsp_model;
  logic         [ FB_ID_W:0] install_now;
  line_mark_t                mark;
  snp_hold_t                 snp_hold;
  own_req_t                  own_req;
  logic                      own_ack;
  fb_id_t                    own_fb_id;
  logic         [FB_MAX-1:0] fb_busy;
  reexec_req_t               reexec;
  logic                      reexec_ready;
  atomic_wb_t                wb;
  logic                      wb_ack;
  logic                      amo_busy;
  logic                      resv_flush;

  // The store queue's report of a flush that removes the LR or SC at the
  // retire pointer, here for the op at the head
  assign resv_flush = flush_valid && head.valid && !head.fault && head.age == retire_age &&
      (head.kind == KIND_LR || head.kind == KIND_SC) && !age_older(head.age, flush_age);

  sp_atomic #(
      .HOLD_CYCLES(HOLD_CYCLES)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_head        (head),
      .o_done        (done),
      .o_read        (),
      .i_resv_flush  (resv_flush),
      .i_retire_age  (retire_age),
      .i_flush_valid (flush_valid),
      .i_flush_age   (flush_age),
      .o_dc_req      (dc_req),
      .i_dc_ready    (dc_ready),
      .o_dc_resv     (dc_resv),
      .o_dc_kill     (dc_kill),
      .i_dc_rsp      (dc_rsp),
      .i_install_now (install_now),
      .i_mark        (mark),
      .o_snp_hold    (snp_hold),
      .o_own_req     (own_req),
      .i_own_ack     (own_ack),
      .i_own_fb_id   (own_fb_id),
      .i_fb_busy     (fb_busy),
      .o_reexec      (reexec),
      .i_reexec_ready(reexec_ready),
      .o_wb          (wb),
      .i_wb_ack      (wb_ack),
      .o_amo_busy    (amo_busy)
  );

  // The line pipe samples the kill in P4
  always_comb begin
    dc_rsp = dc_rsp_model;
    dc_rsp.killed = dc_rsp_model.valid && dc_kill;
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  //--------------------------------------------------------------------
  // Knobs
  //--------------------------------------------------------------------

  string test_name;
  int    n_ops;
  int    p_flush;
  int    p_fault;
  int    p_snoop;
  int    p_evict;
  int    p_gets;
  int    p_ready;
  int    p_own_ack;
  int    p_reexec_ready;
  int    p_wb_ack;
  int    p_pair;
  int    p_stale_head;
  int    init_owned;
  int    sweep;
  bit    refuse_installed;

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  //--------------------------------------------------------------------
  // Memory and cache state
  //--------------------------------------------------------------------

  xdata_t mem[LINES] [8];
  mesi_e  st [LINES];

  function automatic line_addr_t line_of(int l);
    return line_addr_t'(34'h0_0abc_0000) + line_addr_t'(l * 5);
  endfunction

  function automatic int line_index(line_addr_t a);
    for (int l = 0; l < LINES; l++) if (line_of(l) == a) return l;
    return -1;
  endfunction

  //--------------------------------------------------------------------
  // Ops
  //--------------------------------------------------------------------

  typedef struct {
    mem_kind_e           kind;
    amo_op_e             amo_op;
    mem_size_e           size;
    bit                  high;
    int                  line;
    int                  word;
    xdata_t              data;
    logic                fault;
    cause_e              cause;
    va_t                 tval;
    age_t                age;
    rd_t                 rd;
    logic [SQ_IDX_W-1:0] sq_idx;
    lq_pos_t             lq_pos;
  } op_s;

  op_s     cur;
  bit      cur_live;  // in the store queue
  bit      cur_started;  // taken by the unit, as the model predicts
  bit      cur_sent;
  bit      cur_in_pipe;
  bit      cur_committed;
  bit      cur_cancelled;
  bit      cur_reexec_taken;
  bit      cur_wb_taken;
  bit      cur_done;
  bit      cur_wb_port;  // writeback on the pipe's port this cycle
  bit      cur_wb_seen;
  bit      cur_retired;
  int      cur_t0;
  int      cur_head_at;
  int      cur_ready_at;
  int      cur_retire_at;
  int      cur_reexec_cycle;
  int      cur_wb_ack_cycle;
  int      cur_commit_cycle;
  int      cur_flush_at;
  int      cur_retire_delay;
  int      cur_wait_fb;
  bit      cur_stale;
  bit      cur_own_fetch;
  xdata_t  cur_exp_data;

  // The refused ownership request: the first refusal, the buffer it found,
  // and the cycles the resent op then waited at P0 once that buffer was free
  int      cur_refused_at;
  int      cur_refused_fb;
  bit      cur_refused_freed;
  int      cur_refused_wait;
  int      cur_refused_free_at;
  int      cur_ack_wait;

  age_t    next_age;
  age_t    retire_model;
  bit      core_flush_pending;
  age_t    core_flush_age;
  int      cur_start_cycle;
  int      cur_done_cycle;
  int      n_fault_wb;
  int      next_gap;
  int      ops_started;
  int      ops_created;
  int      ops_done;
  int      ops_cancelled;
  int      flush_refused;
  int      sq_next;
  lq_pos_t lq_next;
  int      last_sc_line;
  bit      last_was_lr;

  // Unit state as the model predicts it: idle, or still waiting for the
  // answer of a killed op
  bit      dut_idle;
  bit      dut_pending_kill;

  // Reservation and hold as the interface rules give them
  bit      resv_valid;
  int      resv_line;
  bit      hold_valid;
  bit      hold_window;
  int      hold_line;
  int      hold_cnt;
  bit      busy_exp;

  int      errors;
  int      cycle;
  int      checks;
  bit      trace;

  // Outcome counters
  int      n_kind                                                   [mem_kind_e];
  int      n_sc_ok;
  int      n_sc_fail;
  int      n_local_fail;
  int      n_fetch;
  int      n_fill_gone;
  int      n_snoop_held;
  int      max_snoop_wait;
  int      n_cancel_in_pipe;
  int      n_commit_flush_cycle;
  int      n_refused;
  int      n_refused_ops;
  int      max_refused_cost;
  int      max_refused_bound;
  int      max_resend;

  task automatic error(string msg);
    errors++;
    if (errors <= 20) $display("ERROR: cycle %0d: %s", cycle, msg);
    if (errors > 50) $fatal(1, "too many errors");
  endtask

  function automatic word_addr_t op_word_addr(op_s o);
    return {line_of(o.line), 3'(o.word)};
  endfunction

  function automatic byte_mask_t op_mask(op_s o);
    if (o.size == SIZE_D) return 8'hff;
    return o.high ? 8'hf0 : 8'h0f;
  endfunction

  function automatic xdata_t sign_word(xdata_t w, op_s o);
    logic [31:0] h;
    if (o.size == SIZE_D) return w;
    h = o.high ? w[63:32] : w[31:0];
    return {{32{h[31]}}, h};
  endfunction

  function automatic xdata_t rand64();
    xdata_t v;
    v = {$urandom(), $urandom()};
    case ($urandom_range(
        0, 5
    ))
      0: v[63:32] = v[31] ? 32'hffff_ffff : 32'h0;
      1: v[62:0] = '1;
      2: v = '0;
      default: ;
    endcase
    return v;
  endfunction

  function automatic bit flush_hits(age_t op_age);
    return flush_valid && !age_older(op_age, flush_age);
  endfunction

  // Next op, in program order
  task automatic new_op();
    op_s o;
    int  r;
    int  held_line;
    r = $urandom_range(0, 99);
    if (last_was_lr && chance(p_pair)) begin
      o.kind = KIND_SC;
      o.line = last_sc_line;
    end else begin
      o.kind = (r < 30) ? KIND_LR : (r < 50) ? KIND_SC : KIND_AMO;
      o.line = $urandom_range(0, LINES - 1);
    end

    // An AMO or LR on a line that a load's fill brings in shared just ahead
    // of it, so that its Upgrade finds that buffer installed
    held_line = -1;
    if (refuse_installed) begin
      int free_lines[$];
      for (int l = 0; l < LINES; l++) begin
        bit quiet;
        quiet = !line_in_fill(l) && !line_busy(l);
        if (quiet && !(hold_valid && hold_line == l) && !resv_on(l)) free_lines.push_back(l);
      end
      o.kind = chance(70) ? KIND_AMO : KIND_LR;
      if (free_lines.size() > 0) begin
        held_line = free_lines[$urandom_range(0, free_lines.size()-1)];
        o.line = held_line;
      end
    end
    o.amo_op         = amo_op_e'($urandom_range(0, 8));
    o.size           = chance(50) ? SIZE_D : SIZE_W;
    o.high           = o.size == SIZE_W && chance(50);
    o.word           = $urandom_range(0, 7);
    o.data           = rand64();
    o.fault          = chance(p_fault);
    o.cause          = (o.kind == KIND_LR) ? CAUSE_LD_PAGE : CAUSE_ST_MISALIGNED;
    o.tval           = va_t'({$urandom(), $urandom()});
    o.age            = next_age;
    o.rd             = rd_t'($urandom());
    o.sq_idx         = SQ_IDX_W'(sq_next);
    o.lq_pos         = lq_next;
    sq_next          = (sq_next + 1) % SQ_SIZE;
    lq_next          = lq_add(lq_next, $urandom_range(0, 3), 24);
    last_was_lr      = o.kind == KIND_LR;
    last_sc_line     = o.line;

    cur              = o;
    cur_live         = 1'b1;
    cur_started      = 1'b0;
    cur_sent         = 1'b0;
    cur_in_pipe      = 1'b0;
    cur_committed    = 1'b0;
    cur_cancelled    = 1'b0;
    cur_reexec_taken = 1'b0;
    cur_wb_taken     = 1'b0;
    cur_done         = 1'b0;
    cur_wb_port      = 1'b0;
    cur_wb_seen      = 1'b0;
    cur_retired      = 1'b0;
    cur_wait_fb      = -1;
    cur_own_fetch    = 1'b0;
    cur_stale        = chance(p_stale_head);
    cur_t0           = cycle;
    cur_head_at      = cycle + $urandom_range(0, 4);
    cur_ready_at     = cur_head_at + (chance(50) ? 0 : $urandom_range(0, 6));
    cur_retire_at    = cycle + $urandom_range(0, 8);
    cur_retire_delay = $urandom_range(0, 3);
    cur_flush_at     = -1;
    if (sweep >= 0) begin
      cur_flush_at = cur_t0 + sweep;
    end else if (chance(p_flush)) begin
      cur_flush_at = cur_t0 + $urandom_range(0, 40);
    end
    cur_refused_at = -1;
    cur_refused_fb = -1;
    cur_ack_wait   = 0;
    if (held_line >= 0) start_held_fill(held_line);
    n_kind[o.kind]++;
    ops_created++;
  endtask

  // A GetS fill granted S whose CompAck waits on a held-back acknowledge
  // channel. It leaves at most 3F(1 + L_A) cycles after the install,
  // the acknowledge term of D_fill in the interface document (Forward
  // progress), and in half the trials exactly then.
  task automatic start_held_fill(int l);
    int ack_latency;
    for (int f = 0; f < FBS; f++) begin
      if (l >= 0 && fb_state[f] == FB_FREE) begin
        ack_latency     = $urandom_range(0, 24);
        cur_ack_wait    = 3 * FBS * (1 + ack_latency);
        st[l]           = MESI_I;
        fb_state[f]     = FB_WAIT;
        fb_line[f]      = l;
        fb_time[f]      = cycle + $urandom_range(0, 8);
        fb_grant[f]     = MESI_S;
        fb_ack_delay[f] = chance(50) ? cur_ack_wait : $urandom_range(1, cur_ack_wait);
        l               = -1;
      end
    end
  endtask

  //--------------------------------------------------------------------
  // Line pipe: P0 to P4, installs, snoops, evictions and the atomic
  //--------------------------------------------------------------------

  typedef enum int {
    PK_NONE,
    PK_ATOMIC,
    PK_SNOOP,
    PK_EVICT,
    PK_INSTALL
  } pipe_kind_e;

  typedef struct {
    pipe_kind_e kind;
    int         line;
    int         fb;
    bit         invalidate;
    bit         resv;
    bit         flushed;
  } pipe_op_s;

  pipe_op_s pipe[5];

  // Fill buffers of the miss unit model
  typedef enum int {
    FB_FREE,
    FB_WAIT,
    FB_INSTALLING,
    FB_INSTALLED
  } fb_state_e;

  fb_state_e fb_state         [FBS];
  int        fb_line          [FBS];
  int        fb_time          [FBS];
  mesi_e     fb_grant         [FBS];
  int        fb_ack_delay     [FBS];
  bit        own_refused;

  // Snoops waiting at the miss unit
  bit        snoop_pending;
  int        snoop_line;
  int        snoop_arrival;
  bit        snoop_invalidate;

  function automatic bit line_busy(int l);
    for (int s = 1; s < 5; s++) begin
      if (pipe[s].kind != PK_NONE && pipe[s].line == l) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit line_held(int l);
    return snp_hold.valid && snp_hold.line == line_of(l);
  endfunction

  function automatic bit line_in_fill(int l);
    for (int f = 0; f < FBS; f++) begin
      if (fb_state[f] != FB_FREE && fb_line[f] == l) return 1'b1;
    end
    return 1'b0;
  endfunction

  //--------------------------------------------------------------------
  // Inputs for the cycle, driven after the falling edge
  //--------------------------------------------------------------------

  always @(negedge clk) begin
    if (rst_n) drive_cycle();
  end

  task automatic drive_cycle();
    int inst_fb;
    bit took_p0;
    pipe_op_s none;

    none.kind = PK_NONE;
    none.line = -1;
    none.fb = -1;
    none.invalidate = 1'b0;
    none.resv = 1'b0;
    none.flushed = 1'b0;
    pipe[0] = none;
    took_p0 = 1'b0;
    dc_ready = 1'b0;

    // P0: installs, then snoops, then evictions, then the atomic
    inst_fb = -1;
    for (int f = 0; f < FBS; f++) begin
      if (inst_fb < 0 && fb_state[f] == FB_WAIT && cycle >= fb_time[f] && !line_busy(
              fb_line[f]
          )) begin
        inst_fb = f;
      end
    end
    if (inst_fb >= 0) begin
      pipe[0].kind = PK_INSTALL;
      pipe[0].line = fb_line[inst_fb];
      pipe[0].fb = inst_fb;
      fb_state[inst_fb] = FB_INSTALLING;
      took_p0 = 1'b1;
    end
    if (!took_p0 && snoop_pending && !line_busy(snoop_line)) begin
      if (line_held(snoop_line)) begin
        n_snoop_held++;
      end else begin
        pipe[0].kind = PK_SNOOP;
        pipe[0].line = snoop_line;
        pipe[0].invalidate = snoop_invalidate;
        snoop_pending = 1'b0;
        took_p0 = 1'b1;
        if (cycle - snoop_arrival > max_snoop_wait) max_snoop_wait = cycle - snoop_arrival;
        if (cycle - snoop_arrival > SNOOP_BOUND) begin
          error($sformatf("snoop to line %0d waited %0d cycles", snoop_line, cycle - snoop_arrival
                ));
        end
      end
    end
    if (!took_p0 && chance(p_evict)) begin
      int l;
      l = $urandom_range(0, LINES - 1);
      if (st[l] != MESI_I && !line_busy(l) && !line_held(l)) begin
        pipe[0].kind = PK_EVICT;
        pipe[0].line = l;
        took_p0 = 1'b1;
      end
    end
    if (!took_p0 && dc_req.valid && !line_busy(cur.line) && chance(p_ready)) begin
      dc_ready = 1'b1;
      pipe[0].kind = PK_ATOMIC;
      pipe[0].line = cur.line;
    end

    // P4 answers
    dc_rsp_model = '0;
    install_now  = '0;
    mark         = '0;
    if (pipe[4].kind == PK_ATOMIC) begin
      mesi_e s;
      s                     = st[pipe[4].line];
      dc_rsp_model.valid    = 1'b1;
      dc_rsp_model.way      = way_t'($urandom_range(0, 3));
      dc_rsp_model.old_data = mem[pipe[4].line][cur.word];
      if (cur.kind == KIND_SC) begin
        dc_rsp_model.result = (pipe[4].resv && (s == MESI_E || s == MESI_M)) ? ATOMIC_DONE :
            ATOMIC_SC_FAIL;
      end else if (s == MESI_E || s == MESI_M) begin
        dc_rsp_model.result = ATOMIC_DONE;
      end else begin
        dc_rsp_model.result = (s == MESI_S) ? ATOMIC_NEED_UPGRADE : ATOMIC_NEED_GETM;
      end
    end
    if (pipe[4].kind == PK_INSTALL) begin
      install_now = {1'b1, FB_ID_W'(pipe[4].fb)};
    end
    if (pipe[4].kind == PK_SNOOP || pipe[4].kind == PK_EVICT) begin
      if (st[pipe[4].line] != MESI_I) begin
        mark.valid = 1'b1;
        mark.line  = line_of(pipe[4].line);
      end
    end

    // Miss unit: the answer to an ownership request, decided before it is
    // seen. A live buffer of the line is shared, unless the test refuses
    // installed ones as the miss unit does.
    own_ack     = 1'b0;
    own_fb_id   = '0;
    own_refused = 1'b0;
    if (pipe[4].kind == PK_ATOMIC && chance(p_own_ack)) begin
      for (int f = 0; f < FBS; f++) begin
        if (!own_ack && !own_refused && fb_state[f] != FB_FREE && fb_line[f] == pipe[4].line) begin
          if (refuse_installed && fb_state[f] == FB_INSTALLED) begin
            own_refused = 1'b1;
          end else begin
            own_ack = 1'b1;
          end
          own_fb_id = FB_ID_W'(f);
        end
      end
      for (int f = 0; f < FBS; f++) begin
        if (!own_ack && !own_refused && fb_state[f] == FB_FREE) begin
          own_ack   = 1'b1;
          own_fb_id = FB_ID_W'(f);
        end
      end
    end

    // Core: flush, retire pointer
    flush_valid = 1'b0;
    flush_age   = '0;
    if (cur_live && !cur_retired && cur_flush_at >= 0 && cycle >= cur_flush_at) begin
      age_t a;
      // At the op, at an older op that has not retired, or younger
      case ($urandom_range(
          0, 3
      ))
        0: a = (retire_age != cur.age) ? retire_age : cur.age;
        1: a = cur.age + 1'b1;
        default: a = cur.age;
      endcase
      if (sweep >= 0) a = cur.age;
      if (amo_busy && !age_older(cur.age, a)) begin
        // The core may not flush the op while it is busy
        flush_refused++;
      end else begin
        flush_valid = 1'b1;
        flush_age   = a;
      end
      cur_flush_at = -1;
    end

    if (core_flush_pending) begin
      flush_valid = 1'b1;
      flush_age = core_flush_age;
      core_flush_pending = 1'b0;
    end

    if (cur_live && !cur_done && !cur_retired && cycle >= cur_retire_at) begin
      retire_model = cur.age;
    end
    retire_age = retire_model;

    // Store-queue head
    head = '0;
    // A head output one cycle late shows the freed op once more
    if (cur_live && (!cur_done || (cur_stale && cycle == cur_done_cycle + 1)) &&
        cycle >= cur_head_at) begin
      head.valid     = 1'b1;
      head.ready     = cycle >= cur_ready_at;
      head.sq_idx    = cur.sq_idx;
      head.kind      = cur.kind;
      head.amo_op    = cur.amo_op;
      head.size      = cur.size;
      head.ord       = ord_class_e'($urandom_range(0, 5));
      head.age       = cur.age;
      head.rd        = cur.rd;
      head.lq_pos    = cur.lq_pos;
      head.fault     = cur.fault;
      head.cause     = cur.cause;
      head.tval      = cur.tval;
      head.word_addr = op_word_addr(cur);
      head.mask      = op_mask(cur);
      head.data      = cur.data;
      if (cur.size == SIZE_W) begin
        // The other half of a word operand is left over from the entry
        head.data = cur.high ? {cur.data[63:32], 32'hdead_beef} : {32'hbeef_dead, cur.data[31:0]};
      end
    end

    reexec_ready = chance(p_reexec_ready);
    wb_ack = chance(p_wb_ack);

    for (int f = 0; f < FBS; f++) begin
      fb_busy[f] = fb_state[f] == FB_WAIT || fb_state[f] == FB_INSTALLING;
    end
  endtask

  //--------------------------------------------------------------------
  // Checks and model updates at the rising edge
  //--------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) check_cycle();
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit resv_on(int l);
    return resv_valid && resv_line == l;
  endfunction

  task automatic commit_effects(bit local_fail);
    cur_committed = 1'b1;
    cur_commit_cycle = cycle;
  endtask

  task automatic check_cycle();
    bit hold_set;
    bit hold_clear;
    bit resv_clear;
    bit cancel_now;
    bit lr_commit;
    bit sc_commit;
    bit amo_commit;
    bit fill_hit;
    bit busy_nxt;
    int new_hold_line;

    hold_set   = 1'b0;
    hold_clear = 1'b0;
    resv_clear = 1'b0;
    lr_commit  = 1'b0;
    sc_commit  = 1'b0;
    amo_commit = 1'b0;
    fill_hit   = 1'b0;
    cancel_now = 1'b0;
    checks++;
    if (trace) begin
      $display(
          "%0d: st %0d live %0d started %0d sent %0d pipe %0d cancel %0d done %0d idle %0d pk %0d | head v%0d r%0d age %0d ret %0d fl %0d/%0d | req %0d/%0d rsp %0d k%0d r%0d reex %0d wb %0d done %0d | cur age %0d %s line %0d",
          cycle, u_dut.state_r, cur_live, cur_started, cur_sent, cur_in_pipe, cur_cancelled,
          cur_done, dut_idle, dut_pending_kill, head.valid, head.ready, head.age, retire_age,
          flush_valid, flush_age, dc_req.valid, dc_ready, dc_rsp.valid, dc_kill, dc_rsp.result,
          reexec.valid, wb.valid, done.valid, cur.age, cur.kind.name(), cur.line);
    end

    // Outputs the model predicts for this cycle
    if (amo_busy !== busy_exp) error($sformatf("o_amo_busy %0d, expected %0d", amo_busy, busy_exp));
    if (snp_hold.valid !== hold_valid || (hold_valid && snp_hold.line !== line_of(hold_line))) begin
      error($sformatf(
            "hold %0d line %h, expected %0d line %h",
            snp_hold.valid,
            snp_hold.line,
            hold_valid,
            line_of(
                hold_line
            )
            ));
    end

    // Start, as the unit should take it
    if (dut_idle && cur_live && !cur_started && !cur_done && head.valid && head.ready &&
        retire_age == cur.age && !flush_hits(
            cur.age
        )) begin
      cur_started = 1'b1;
      cur_start_cycle = cycle;
      dut_idle = 1'b0;
      ops_started++;
    end

    // Flush of the op: before its commit point it cancels it
    if (cur_live && flush_hits(cur.age) && !cur_done) begin
      if (cur_committed && cur.kind != KIND_LR && !cur.fault) begin
        error("flush of a committed SC or AMO reached the model");
      end
      if (cur_started) begin
        cancel_now = 1'b1;
        if (cur_in_pipe) begin
          pipe_mark_flushed();
          n_cancel_in_pipe++;
        end
      end
      cur_cancelled = 1'b1;
    end

    // An SC without the reservation on its line fails in the cycle after the
    // start, without the line pipe
    if (cur_started && cycle == cur_start_cycle + 1 && !cancel_now && !cur.fault &&
        cur.kind == KIND_SC &&
        !(resv_on(
            cur.line
        ) && !(mark.valid && mark.line == line_of(
            cur.line
        )))) begin
      sc_commit = 1'b1;
      cur_exp_data = 64'd1;
      n_local_fail++;
      commit_effects(1'b1);
    end

    // Once the refused buffer is free, the resent op may still wait at P0
    if (cur_refused_at >= 0) begin
      if (fb_state[cur_refused_fb] == FB_FREE && !cur_refused_freed) begin
        cur_refused_freed   = 1'b1;
        cur_refused_free_at = cycle - 1;
      end
      if (cur_refused_freed && dc_req.valid && !dc_ready) cur_refused_wait++;
    end

    // Line pipe request
    if (dc_req.valid && dc_ready) begin
      if (!cur_started || cur_in_pipe || cur_committed)
        error("line pipe request without an op to send");
      if (cur.fault) error("faulting op sent to the line pipe");
      if (dc_req.kind !== cur.kind || dc_req.size !== cur.size || dc_req.word_addr !== op_word_addr(
              cur
          ) || dc_req.mask !== op_mask(
              cur
          ) || (cur.kind == KIND_AMO && dc_req.amo_op !== cur.amo_op)) begin
        error("line pipe request fields");
      end
      if (cur.kind != KIND_LR && (dc_req.data & {{32{dc_req.mask[4]}}, {32{dc_req.mask[0]}}}) !==
          (cur.data & {{32{dc_req.mask[4]}}, {32{dc_req.mask[0]}}})) begin
        error("line pipe request data");
      end
      cur_sent = 1'b1;
      cur_in_pipe = 1'b1;
      pipe[0].flushed = cur_cancelled;
    end

    // Reservation sample in P2
    if (pipe[2].kind == PK_ATOMIC) begin
      pipe[2].resv = dc_resv;
      if (dc_resv !== (resv_on(cur.line) && !(mark.valid && mark.line == line_of(cur.line)))) begin
        error($sformatf("reservation level %0d for line %0d", dc_resv, cur.line));
      end
    end

    // Answer in P4
    if (own_req.valid && !(dc_rsp.valid && !dc_kill &&
        (dc_rsp.result == ATOMIC_NEED_GETM || dc_rsp.result == ATOMIC_NEED_UPGRADE))) begin
      error("ownership request without a line pipe answer that needs it");
    end
    if (pipe[4].kind == PK_ATOMIC) begin
      cur_in_pipe = 1'b0;
      if (dc_kill !== pipe[4].flushed) begin
        error($sformatf("kill %0d in P4, op flushed %0d", dc_kill, pipe[4].flushed));
      end
      if (dc_kill) begin
        if (dut_pending_kill) begin
          dut_pending_kill = 1'b0;
          dut_idle = 1'b1;
        end
        if (cur.kind inside {KIND_LR, KIND_SC}) resv_clear = 1'b1;
      end else begin
        case (dc_rsp.result)
          ATOMIC_DONE: begin
            check_refused_cost();
            mem[cur.line][cur.word] = expect_word(cur.kind, cur.amo_op, cur.size, cur.high,
                                                  mem[cur.line][cur.word], cur.data);
            if (cur.kind != KIND_LR) st[cur.line] = MESI_M;
            if (cur.kind == KIND_LR) begin
              lr_commit = 1'b1;
              cur_exp_data = sign_word(dc_rsp.old_data, cur);
            end else if (cur.kind == KIND_SC) begin
              sc_commit = 1'b1;
              cur_exp_data = '0;
              n_sc_ok++;
            end else begin
              amo_commit   = 1'b1;
              cur_exp_data = sign_word(dc_rsp.old_data, cur);
            end
            if (flush_valid) n_commit_flush_cycle++;
            commit_effects(1'b0);
          end
          ATOMIC_SC_FAIL: begin
            sc_commit = 1'b1;
            cur_exp_data = 64'd1;
            n_sc_fail++;
            commit_effects(1'b0);
          end
          ATOMIC_NEED_GETM, ATOMIC_NEED_UPGRADE: begin
            if (!own_req.valid || own_req.line !== line_of(
                    cur.line
                ) || own_req.upgrade !== (dc_rsp.result == ATOMIC_NEED_UPGRADE) ||
                    own_req.way !== dc_rsp.way) begin
              error("ownership request fields");
            end
            if (own_refused) begin
              n_refused++;
              if (cur_refused_at < 0) begin
                cur_refused_at    = cycle;
                cur_refused_fb    = int'(own_fb_id);
                cur_refused_freed = 1'b0;
                cur_refused_wait  = 0;
                n_refused_ops++;
              end else if (cur_refused_freed) begin
                error("ownership request refused again after the buffer sent its CompAck");
              end
            end
            if (own_ack) begin
              int f;
              check_refused_cost();
              f = int'(own_fb_id);
              // A shared buffer that has already installed gives no hold,
              // and the op resends
              if (fb_state[f] != FB_INSTALLED) cur_wait_fb = f;
              cur_own_fetch = 1'b1;
              n_fetch++;
              if (fb_state[f] == FB_FREE) begin
                fb_state[f] = FB_WAIT;
                fb_line[f]  = cur.line;
                fb_time[f]  = cycle + $urandom_range(3, 40);
                fb_grant[f] = chance(50) ? MESI_E : MESI_M;
              end else if (fb_state[f] == FB_INSTALLED) begin
                // Kept until the unit has seen it idle, as the miss unit
                // does while the CompAck is out
                if (fb_time[f] < cycle + 2) fb_time[f] = cycle + 2;
                n_fill_gone++;
              end
            end
          end
          default: ;
        endcase
      end
    end

    // Installs
    if (install_now[FB_ID_W]) begin
      int f;
      f = int'(install_now[FB_ID_W-1:0]);
      st[fb_line[f]] = fb_grant[f];
      fb_state[f] = FB_INSTALLED;
      fb_time[f] = cycle + $urandom_range(1, 16);
      if (fb_ack_delay[f] > 0) begin
        fb_time[f] = cycle + fb_ack_delay[f];
        fb_ack_delay[f] = 0;
      end
      if (cur_started && !cur_done && f == cur_wait_fb && !cancel_now) begin
        fill_hit = 1'b1;
      end
      if (f == cur_wait_fb) cur_wait_fb = -1;
    end
    for (int f = 0; f < FBS; f++) begin
      if (fb_state[f] == FB_INSTALLED && cycle >= fb_time[f] && !install_now[FB_ID_W]) begin
        fb_state[f] = FB_FREE;
      end
    end

    // Marks
    if (mark.valid) begin
      int l;
      l = line_index(mark.line);
      if (resv_on(l)) begin
        resv_clear = 1'b1;
      end
      if (hold_valid && hold_line == l) begin
        hold_clear = 1'b1;
      end
      st[l] = (pipe[4].kind == PK_SNOOP && !pipe[4].invalidate && st[l] != MESI_I) ? MESI_S : MESI_I;
    end

    // Re-execution request
    if (reexec.valid) begin
      if (!cur_started || cur.fault || cur_reexec_taken) error("re-execution request out of turn");
      if (reexec.pos !== cur.lq_pos) error("re-execution position");
      if (!cur_committed) error("re-execution request before the op performed");
      if (reexec_ready) begin
        cur_reexec_taken = 1'b1;
        cur_reexec_cycle = cycle;
      end
    end

    // Writeback
    if (wb.valid) begin
      if (!cur_started || cur_done || cur_cancelled && !cancel_now)
        error("writeback without an op");
      if (!cur.fault && (!cur_reexec_taken || cur_reexec_cycle >= cycle)) begin
        error("writeback before the re-execution request was taken");
      end
      if (wb.age !== cur.age || wb.rd !== cur.rd || wb.fault !== cur.fault) error("writeback tags");
      if (cur.fault && (wb.cause !== cur.cause || wb.tval !== cur.tval)) error("writeback fault");
      if (cur.fault && wb_ack) n_fault_wb++;
      if (!cur.fault && wb.data !== cur_exp_data) begin
        error($sformatf(
              "writeback data %h, expected %h (%s)", wb.data, cur_exp_data, cur.kind.name()));
      end
      if (wb_ack) begin
        cur_wb_taken = 1'b1;
        cur_wb_ack_cycle = cycle;
      end
    end

    // Free
    if (done.valid) begin
      if (!cur_wb_taken || cur_wb_ack_cycle >= cycle) error("free without a writeback before it");
      if (retire_age == cur.age) error("free while the retire pointer is on the op");
      if (done.sq_idx !== cur.sq_idx) error("free of the wrong entry");
      if (cancel_now) error("free in the cycle of a flush that removes the op");
      cur_done = 1'b1;
      cur_done_cycle = cycle;
      dut_idle = 1'b1;
      ops_done++;
    end

    // Busy: set after an SC or AMO commit point, cleared after the retire
    // pointer leaves the op
    busy_nxt = busy_exp;
    if (busy_exp && retire_age != cur.age) busy_nxt = 1'b0;
    if (sc_commit || amo_commit) busy_nxt = 1'b1;

    // Reservation and hold
    if (hold_valid) begin
      hold_cnt++;
      if (hold_cnt == HOLD_CYCLES) hold_clear = 1'b1;
    end
    if (resv_clear && hold_window) hold_clear = 1'b1;
    if (hold_clear) hold_valid = 1'b0;
    if (resv_clear) resv_valid = 1'b0;
    if (fill_hit) begin
      hold_valid = 1'b1;
      hold_window = 1'b0;
      hold_line = cur.line;
      hold_cnt = 0;
    end
    if (lr_commit) begin
      resv_valid = 1'b1;
      resv_line = cur.line;
      hold_valid = 1'b1;
      hold_window = 1'b1;
      hold_line = cur.line;
      hold_cnt = 0;
    end
    if (sc_commit) begin
      resv_valid = 1'b0;
      hold_valid = 1'b0;
    end
    if (amo_commit && !hold_window) hold_valid = 1'b0;
    // A flush that removes an LR or SC at the head and the retire pointer
    // clears the reservation, whether or not the unit has taken it
    if ((cancel_now && !cur.fault && cur.kind inside {KIND_LR, KIND_SC}) ||
        (head.valid && !head.fault && head.kind inside {KIND_LR, KIND_SC} &&
         head.age == retire_age && flush_hits(
            head.age
        ))) begin
      resv_valid = 1'b0;
      hold_valid = 1'b0;
    end
    if (cancel_now && hold_valid && !hold_window) hold_valid = 1'b0;
    if (cancel_now && !(cur.kind inside {KIND_LR, KIND_SC}) && resv_clear) resv_valid = 1'b0;

    // The op leaves the model
    if (cancel_now) begin
      ops_cancelled++;
      cur_wait_fb = -1;
      if (cur_in_pipe || (dc_req.valid && !dc_ready)) begin
        dut_pending_kill = 1'b1;
      end else if (!(dc_req.valid && dc_ready)) begin
        dut_idle = 1'b1;
      end else begin
        dut_pending_kill = 1'b1;
      end
    end
    busy_exp = busy_nxt;

    // Retire after the writeback reaches the port
    if (cur_wb_port) begin
      cur_wb_port   = 1'b0;
      cur_wb_seen   = 1'b1;
      cur_retire_at = cycle + 1 + cur_retire_delay;
    end
    if (wb.valid && wb_ack) cur_wb_port = 1'b1;

    // The core retires the op, or takes its fault with a flush at it
    if (cur_live && cur_wb_seen && !cur_cancelled && !cur_retired && cycle >= cur_retire_at) begin
      cur_retired = 1'b1;
      if (cur.fault && chance(50)) begin
        core_flush_pending = 1'b1;
        core_flush_age = cur.age;
      end else begin
        retire_model = cur.age + 1'b1;
      end
    end

    // Next op
    if (cur_live && (cur_cancelled || cur_done)) begin
      if (cur_cancelled) begin
        next_age = flush_hits(cur.age) ? flush_age : cur.age;
      end else begin
        next_age = cur.age + 1'b1;
      end
      next_age = next_age + age_t'($urandom_range(0, 2));
      cur_live = 1'b0;
      next_gap = $urandom_range(0, 3);
    end else if (!cur_live) begin
      if (next_gap > 0) begin
        next_gap--;
      end else if (ops_created < n_ops && !dut_pending_kill) begin
        new_op();
      end
    end

    if (cur_live && !cur_done && !cur_cancelled && cycle - cur_t0 > OP_TIMEOUT) begin
      $fatal(1, "watchdog: op of age %0d not finished after %0d cycles", cur.age, OP_TIMEOUT);
    end

    // Snoops and background fills
    if (!snoop_pending && chance(p_snoop)) begin
      snoop_pending    = 1'b1;
      snoop_line       = $urandom_range(0, LINES - 1);
      snoop_invalidate = chance(60);
      snoop_arrival    = cycle;
    end
    if (chance(p_gets)) begin
      int l;
      l = $urandom_range(0, LINES - 1);
      if (st[l] == MESI_I && !line_in_fill(l) && !line_busy(l)) begin
        for (int f = 0; f < FBS; f++) begin
          if (l >= 0 && fb_state[f] == FB_FREE) begin
            fb_state[f] = FB_WAIT;
            fb_line[f] = l;
            fb_time[f] = cycle + $urandom_range(2, 20);
            fb_grant[f] = MESI_S;
            l = -1;
          end
        end
      end
    end

    // Pipe advance
    for (int s = 4; s > 0; s--) pipe[s] = pipe[s-1];
  endtask

  // From the first refusal to the accepted request or the op's write: the
  // CompAck's wait, the resend, and the resent op's wait at P0
  task automatic check_refused_cost();
    int cost;
    int bound;
    if (cur_refused_at < 0) return;
    cost  = cycle - cur_refused_at;
    bound = cur_ack_wait + RESEND_CYCLES + cur_refused_wait;
    if (cost > max_refused_cost) max_refused_cost = cost;
    if (bound > max_refused_bound) max_refused_bound = bound;
    if (cur_refused_freed && cycle - cur_refused_free_at - cur_refused_wait > max_resend) begin
      max_resend = cycle - cur_refused_free_at - cur_refused_wait;
    end
    if (cost > bound) begin
      error($sformatf(
            "refused request took %0d cycles, bound %0d (CompAck %0d, P0 wait %0d)",
            cost,
            bound,
            cur_ack_wait,
            cur_refused_wait
            ));
    end
    cur_refused_at = -1;
  endtask

  task automatic pipe_mark_flushed();
    for (int s = 0; s < 5; s++) begin
      if (pipe[s].kind == PK_ATOMIC) pipe[s].flushed = 1'b1;
    end
  endtask

  //--------------------------------------------------------------------
  // Test sequence
  //--------------------------------------------------------------------

  task automatic set_knobs(string name);
    n_ops = 400;
    p_flush = 0;
    p_fault = 0;
    p_snoop = 0;
    p_evict = 0;
    p_gets = 0;
    p_ready = 70;
    p_own_ack = 90;
    p_reexec_ready = 80;
    p_wb_ack = 70;
    p_pair = 50;
    p_stale_head = 20;
    init_owned = 1;
    sweep = -1;
    refuse_installed = 1'b0;
    case (name)
      "basic": ;
      "fetch": begin
        init_owned = 0;
        p_evict = 3;
        p_gets = 5;
      end
      "lrsc": begin
        p_pair  = 90;
        p_snoop = 2;
        p_evict = 1;
      end
      "hold": begin
        n_ops = 200;
        p_pair = 20;
        p_snoop = 30;
        p_wb_ack = 30;
      end
      "flush": begin
        p_flush = 60;
        p_snoop = 2;
        init_owned = 0;
        p_gets = 3;
      end
      "fault": begin
        p_fault = 40;
        p_flush = 10;
      end
      "refused": begin
        n_ops = 300;
        p_own_ack = 100;
        p_pair = 0;
        init_owned = 0;
        refuse_installed = 1'b1;
      end
      "random": begin
        n_ops = 3000;
        p_flush = 15;
        p_fault = 5;
        p_snoop = 3;
        p_evict = 2;
        p_gets = 3;
        p_ready = 50;
        p_own_ack = 70;
        init_owned = 0;
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  task automatic reset_model();
    for (int l = 0; l < LINES; l++) begin
      st[l] = (init_owned != 0) ? (chance(50) ? MESI_E : MESI_M) : MESI_I;
      for (int w = 0; w < 8; w++) mem[l][w] = rand64();
    end
    for (int f = 0; f < FBS; f++) begin
      fb_state[f] = FB_FREE;
      fb_ack_delay[f] = 0;
    end
    for (int s = 0; s < 5; s++) begin
      pipe[s].kind = PK_NONE;
      pipe[s].line = -1;
      pipe[s].flushed = 1'b0;
    end
    cur_live = 1'b0;
    cur_done = 1'b0;
    cur_flush_at = -1;
    dut_idle = 1'b1;
    dut_pending_kill = 1'b0;
    resv_valid = 1'b0;
    hold_valid = 1'b0;
    hold_window = 1'b0;
    busy_exp = 1'b0;
    snoop_pending = 1'b0;
    next_gap = 0;
    sq_next = 0;
    lq_next = '0;
    last_was_lr = 1'b0;
  endtask

  task automatic run_ops(int count);
    int start_cycle;
    start_cycle = cycle;
    n_ops = ops_created + count;
    while (ops_created < n_ops || cur_live || !dut_idle || dut_pending_kill) begin
      @(posedge clk);
      if (cycle - start_cycle > 2000 * (count + 10)) begin
        $display("live %0d started %0d done %0d cancelled %0d idle %0d pending kill %0d state %0d",
                 cur_live, cur_started, cur_done, cur_cancelled, dut_idle, dut_pending_kill,
                 u_dut.state_r);
        $fatal(1, "watchdog: run did not finish by cycle %0d", cycle);
      end
    end
    repeat (4) @(posedge clk);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    set_knobs(test_name);

    errors = 0;
    cycle = 0;
    next_age = age_t'($urandom_range(0, 511));
    retire_model = next_age - 1'b1;
    retire_age = retire_model;
    core_flush_pending = 1'b0;
    head = '0;
    flush_valid = 1'b0;
    flush_age = '0;
    dc_ready = 1'b0;
    dc_rsp_model = '0;
    install_now = '0;
    mark = '0;
    own_ack = 1'b0;
    own_fb_id = '0;
    fb_busy = '0;
    reexec_ready = 1'b0;
    wb_ack = 1'b0;
    reset_model();

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    if (test_name == "flush") begin
      // Sweep the flush over every cycle of one op, from before its start to
      // after its writeback, then random flushes
      for (int k = 0; k < 40; k++) begin
        sweep = k;
        run_ops(3);
      end
      sweep = -1;
    end
    run_ops(n_ops - ops_created);

    $display("%s: %0d ops, %0d done, %0d cancelled (%0d in the line pipe), %0d flushes refused",
             test_name, ops_started, ops_done, ops_cancelled, n_cancel_in_pipe, flush_refused);
    $display("%s: LR %0d, SC %0d, AMO %0d; SC ok %0d, failed %0d, failed without the pipe %0d",
             test_name, n_kind[KIND_LR], n_kind[KIND_SC], n_kind[KIND_AMO], n_sc_ok, n_sc_fail,
             n_local_fail);
    $display(
        "%s: %0d ownership fetches (%0d on an installed buffer), %0d snoop cycles held, longest snoop wait %0d",
        test_name, n_fetch, n_fill_gone, n_snoop_held, max_snoop_wait);
    if (refuse_installed) begin
      $display("%s: %0d refusals in %0d ops, longest cost %0d cycles, largest bound %0d",
               test_name, n_refused, n_refused_ops, max_refused_cost, max_refused_bound);
      $display("%s: at most %0d cycles from the CompAck to the accepted request, besides P0 waits",
               test_name, max_resend);
    end

    // Each test must reach the cases it is for
    if (ops_done == 0) error("no op finished");
    case (test_name)
      "basic": if (n_sc_ok == 0 || n_local_fail == 0) error("basic: SC outcomes not both seen");
      "fetch": if (n_fetch == 0) error("fetch: no ownership fetch");
      "lrsc": if (n_sc_ok == 0 || n_sc_fail + n_local_fail == 0) error("lrsc: SC outcomes");
      "hold": if (n_snoop_held == 0) error("hold: no snoop was held");
      "flush":
      if (ops_cancelled == 0 || n_cancel_in_pipe == 0 || flush_refused == 0) begin
        error("flush: cancel in the pipe, cancel and refused flush not all seen");
      end
      "fault": if (n_fault_wb == 0) error("fault: no fault written back");
      "random": if (n_fetch == 0 || ops_cancelled == 0) error("random: fetches and cancels");
      "refused": if (n_refused_ops == 0) error("refused: no ownership request was refused");
      default: ;
    endcase

    if (errors != 0) $fatal(1, "tb_atomic %s: %0d errors", test_name, errors);
    $display("tb_atomic %s: PASS", test_name);
    $finish;
  end

endmodule
