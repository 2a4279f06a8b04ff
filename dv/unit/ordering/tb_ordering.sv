// Ordering unit testbench against its own model of loads, stores and fences in program order

// Testbench helpers take whole integers and structs and use part of them
// verilator lint_off UNUSEDSIGNAL
module tb_ordering;
  import sp_lsu_pkg::*;

  parameter int unsigned BAR_ENTRIES = 4;
  parameter int unsigned LQ_ENTRIES = 72;
  parameter int unsigned SQ_ENTRIES = 56;
  parameter int unsigned LD_PIPES = 2;
  parameter int unsigned RANDOM_CYCLES = 40000;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int WINDOW = 200;

  //--------------------------------------------------------------------
  // DUT
  //--------------------------------------------------------------------

  logic clk;
  logic rst_n;
  bar_alloc_t [DISP_SLOTS-1:0] bar_alloc;
  sq_alloc_t [DISP_SLOTS-1:0] sq_alloc;
  lq_pos_t lq_tail;
  sq_pos_t sq_tail;
  logic flush_valid;
  age_t flush_age;
  logic [LQ_IDX_W:0] ld_unperf;
  ld_perf_t [LD_PIPES-1:0] ld_perf;
  logic [SQ_IDX_W:0] st_uncommitted;
  logic [SQ_IDX_W:0] st_undrained;
  logic [SQ_IDX_W:0] st_commit_cnt;
  logic [SQ_IDX_W:0] st_drain_cnt;
  logic [SQ_IDX_W:0] rd_open;
  logic rd_done;
  reexec_req_t reexec;
  logic reexec_ready;
  cmpl_t cmpl;
  logic [BAR_CNT_W-1:0] bar_free;

  sp_ordering #(
      .BAR_ENTRIES(BAR_ENTRIES),
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .LD_PIPES   (LD_PIPES)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_bar_alloc     (bar_alloc),
      .i_sq_alloc      (sq_alloc),
      .i_lq_tail       (lq_tail),
      .i_sq_tail       (sq_tail),
      .i_flush_valid   (flush_valid),
      .i_flush_age     (flush_age),
      .i_ld_unperf     (ld_unperf),
      .i_ld_perf       (ld_perf),
      .i_st_uncommitted(st_uncommitted),
      .i_st_undrained  (st_undrained),
      .i_st_commit_cnt (st_commit_cnt),
      .i_st_drain_cnt  (st_drain_cnt),
      .i_rd_open       (rd_open),
      .i_rd_done       (rd_done),
      .o_reexec        (reexec),
      .i_reexec_ready  (reexec_ready),
      .o_cmpl          (cmpl),
      .o_bar_free      (bar_free)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  //--------------------------------------------------------------------
  // Model: every micro-op by serial number in program order
  //--------------------------------------------------------------------

  typedef enum int {
    OP_LOAD,
    OP_STORE,
    OP_FENCE,
    OP_LR,
    OP_SC,
    OP_AMO
  } op_kind_e;

  // LR, SC and AMO take a store queue entry and commit and drain as stores.
  // LR and AMO also read, so a fence with R in its predecessor set waits for
  // them to perform, which they do only at the retire pointer.
  function automatic bit store_like(op_kind_e kind);
    return kind inside {OP_STORE, OP_LR, OP_SC, OP_AMO};
  endfunction

  function automatic bit atomic_op(op_kind_e kind);
    return kind inside {OP_LR, OP_SC, OP_AMO};
  endfunction

  function automatic bit reads_atomic(op_kind_e kind);
    return kind inside {OP_LR, OP_AMO};
  endfunction

  function automatic mem_kind_e kind_code(op_kind_e kind);
    case (kind)
      OP_LR:   return KIND_LR;
      OP_SC:   return KIND_SC;
      OP_AMO:  return KIND_AMO;
      default: return KIND_STORE;
    endcase
  endfunction

  typedef struct {
    op_kind_e kind;
    int       alloc_cycle;
    int       queue_count;   // running load or store number, for queue positions
    int       perf_cycle;    // load, LR, SC, AMO: first perform
    int       commit_cycle;  // store: retired
    int       drain_cycle;   // store: drained
    bit       pred_r;
    bit       pred_w;
    bit       succ_r;
    bit       succ_w;
    int       lq_count;      // fence: loads dispatched before it
    int       met_cycle;     // fence: first cycle it was met at the head
    int       req_cycle;     // fence: first cycle the request is expected
    int       accept_cycle;
    int       cmpl_cycle;
  } op_t;

  op_t op                                                 [int];
  int  cycle;
  int  errors;
  int  tail_serial;  // next serial
  int  retire_serial;  // oldest unretired
  int  load_count;  // loads dispatched and not flushed
  int  store_count;
  int  load_free;  // loads retired (freed from the queue)
  int  store_free;  // stores drained

  // Statistics, to show the checks were not idle
  int  fences_done;
  int  fences_flushed;
  int  reexec_done;
  int  reads_done;
  int  held_cycles;
  int  combos_seen                                        [16];

  function automatic lq_pos_t lq_pos_of(int count);
    lq_pos_t pos;
    pos.idx  = LQ_IDX_W'(count % LQ_ENTRIES);
    pos.wrap = ((count / LQ_ENTRIES) % 2) != 0;
    return pos;
  endfunction

  function automatic sq_pos_t sq_pos_of(int count);
    sq_pos_t pos;
    pos.idx  = SQ_IDX_W'(count % SQ_ENTRIES);
    pos.wrap = ((count / SQ_ENTRIES) % 2) != 0;
    return pos;
  endfunction

  function automatic bit happened(int stamp, int now);
    return stamp >= 0 && stamp < now;
  endfunction

  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // A fence's predecessor set is met in cycle t when every older load it
  // orders performed before t-1 and every older store it orders drained
  // before t-1: the counters see each event one cycle after it
  function automatic bit fence_met(int serial, int now);
    for (int s = retire_serial; s < serial; s++) begin
      if (!op.exists(s)) continue;
      if (op[serial].pred_r && (op[s].kind == OP_LOAD || reads_atomic(op[s].kind)) &&
          !happened(op[s].perf_cycle, now - 1))
        return 0;
      if (op[serial].pred_w && store_like(op[s].kind) && !happened(op[s].drain_cycle, now - 1))
        return 0;
    end
    return 1;
  endfunction

  // Older stores can also be retired but undrained, so look below the
  // retire pointer for those. A store that drained in the previous cycle has
  // already left the model, and every drained store is older than the fence.
  int drain_serial;  // oldest store not yet drained, or beyond
  int last_drain_cycle;

  function automatic bit fence_met_full(int serial, int now);
    if (op[serial].pred_w) begin
      if (last_drain_cycle >= now - 1) return 0;
      for (int s = drain_serial; s < retire_serial; s++) begin
        if (op.exists(s) && store_like(op[s].kind) && !happened(op[s].drain_cycle, now - 1))
          return 0;
      end
    end
    return fence_met(serial, now);
  endfunction

  // Oldest fence alive at the start of the cycle
  function automatic int head_fence(int now);
    for (int s = retire_serial; s < tail_serial; s++) begin
      if (op.exists(
              s
          ) && op[s].kind == OP_FENCE && happened(
              op[s].alloc_cycle, now
          ) && !happened(
              op[s].cmpl_cycle, now
          )) begin
        return s;
      end
    end
    return -1;
  endfunction

  function automatic int completed_in(int when);
    int n;
    n = 0;
    for (int s = drain_serial; s < tail_serial; s++) begin
      if (op.exists(s) && op[s].kind == OP_FENCE && op[s].cmpl_cycle == when) n++;
    end
    return n;
  endfunction

  function automatic int live_fences(int now);
    int n;
    n = 0;
    for (int s = retire_serial; s < tail_serial; s++) begin
      if (op.exists(
              s
          ) && op[s].kind == OP_FENCE && happened(
              op[s].alloc_cycle, now
          ) && !happened(
              op[s].cmpl_cycle, now
          )) begin
        n++;
      end
    end
    return n;
  endfunction

  // Registered credit: zero in the cycle after reset and after a flush
  int flush_prev_cycle;
  int reset_end_cycle;

  // A fence whose completion left in the previous cycle still holds its credit
  function automatic int expected_free(int now);
    if (flush_prev_cycle == now - 1 || now <= reset_end_cycle) return 0;
    return int'(BAR_ENTRIES) - live_fences(now) - completed_in(now - 1);
  endfunction

  //--------------------------------------------------------------------
  // Stimulus of one cycle
  //--------------------------------------------------------------------

  typedef struct {
    int       slots;
    op_kind_e kind[DISP_SLOTS];
    bit [1:0] pred[DISP_SLOTS];
    bit [1:0] succ[DISP_SLOTS];
    int       flush_serial;      // -1: none
    int       perf[LD_PIPES];    // serial of a load to perform, or -1
    int       atomic_perf;       // serial of the LR, SC or AMO to perform, or -1
    int       retire_n;
    int       drain_n;
    bit       ready;
  } plan_t;

  plan_t plan;

  function automatic plan_t empty_plan();
    plan_t p;
    p.slots = 0;
    for (int k = 0; k < DISP_SLOTS; k++) begin
      p.kind[k] = OP_LOAD;
      p.pred[k] = '0;
      p.succ[k] = '0;
    end
    p.flush_serial = -1;
    for (int q = 0; q < int'(LD_PIPES); q++) p.perf[q] = -1;
    p.atomic_perf = -1;
    p.retire_n = 0;
    p.drain_n = 0;
    p.ready = 1'b1;
    return p;
  endfunction

  // Inputs from the model's state at the start of the cycle and the plan
  int group_fences;

  task automatic drive();
    int unperf;
    int uncommitted;
    int undrained;
    int reads;
    int lq_base;
    int sq_base;
    bar_alloc = '0;
    sq_alloc = '0;
    ld_perf = '0;
    flush_valid = plan.flush_serial >= 0;
    flush_age = age_t'(plan.flush_serial >= 0 ? plan.flush_serial % 512 : 0);
    reexec_ready = plan.ready;

    unperf = 0;
    uncommitted = 0;
    undrained = 0;
    reads = 0;
    for (int s = drain_serial; s < tail_serial; s++) begin
      if (!op.exists(s)) continue;
      if (op[s].kind == OP_LOAD && s >= retire_serial && !happened(op[s].perf_cycle, cycle))
        unperf++;
      if (store_like(op[s].kind) && !happened(op[s].commit_cycle, cycle)) uncommitted++;
      if (store_like(op[s].kind) && !happened(op[s].drain_cycle, cycle)) undrained++;
      if (reads_atomic(op[s].kind) && !happened(op[s].perf_cycle, cycle)) reads++;
    end
    ld_unperf = (LQ_IDX_W + 1)'(unperf);
    st_uncommitted = (SQ_IDX_W + 1)'(uncommitted);
    st_undrained = (SQ_IDX_W + 1)'(undrained);
    rd_open = (SQ_IDX_W + 1)'(reads);
    rd_done = plan.atomic_perf >= 0 && reads_atomic(op[plan.atomic_perf].kind);
    lq_tail = lq_pos_of(load_count);
    sq_tail = sq_pos_of(store_count);

    for (int q = 0; q < int'(LD_PIPES); q++) begin
      if (plan.perf[q] >= 0) begin
        ld_perf[q].valid = 1'b1;
        ld_perf[q].pos   = lq_pos_of(op[plan.perf[q]].queue_count);
      end
    end

    // Dispatch slots: positions are the tails plus the ops ahead in the group
    lq_base = load_count;
    sq_base = store_count;
    group_fences = 0;
    for (int k = 0; k < plan.slots; k++) begin
      if (plan.kind[k] == OP_FENCE) begin
        bar_alloc[k].valid = 1'b1;
        bar_alloc[k].age = age_t'((tail_serial + k) % 512);
        bar_alloc[k].pred = rw_set_t'(plan.pred[k]);
        bar_alloc[k].succ = rw_set_t'(plan.succ[k]);
        bar_alloc[k].lq_pos = lq_pos_of(lq_base);
        bar_alloc[k].sq_pos = sq_pos_of(sq_base);
        group_fences++;
      end else if (plan.kind[k] == OP_LOAD) begin
        lq_base++;
      end else begin
        sq_alloc[k].valid = 1'b1;
        sq_alloc[k].pos = sq_pos_of(sq_base);
        sq_alloc[k].kind = kind_code(plan.kind[k]);
        sq_base++;
      end
    end

    // Commits and drains of this cycle
    st_commit_cnt = '0;
    st_drain_cnt  = '0;
  endtask

  // Retire and drain choices need the checks of this cycle, so they are
  // resolved here and given to the DUT as counts before the clock edge
  int commits_now[$];
  int drains_now [$];

  task automatic resolve_retire_and_drain();
    int n;
    commits_now.delete();
    drains_now.delete();
    if (plan.flush_serial < 0) begin
      n = 0;
      for (int s = retire_serial; s < tail_serial && n < plan.retire_n; s++) begin
        if (!op.exists(s) || !happened(op[s].alloc_cycle, cycle)) break;
        if ((op[s].kind == OP_LOAD || atomic_op(op[s].kind)) &&
            !happened(op[s].perf_cycle, cycle - 1))
          break;
        if (op[s].kind == OP_FENCE && !happened(op[s].cmpl_cycle, cycle)) break;
        if (store_like(op[s].kind)) commits_now.push_back(s);
        n++;
      end
    end
    n = 0;
    for (int s = drain_serial; s < retire_serial && n < plan.drain_n; s++) begin
      if (op.exists(
              s
          ) && store_like(op[s].kind) && happened(
              op[s].commit_cycle, cycle
          ) && op[s].drain_cycle < 0 && $urandom_range(
              0, 2
          ) != 0) begin
        drains_now.push_back(s);
        n++;
      end
    end
    st_commit_cnt = (SQ_IDX_W + 1)'(commits_now.size());
    st_drain_cnt  = (SQ_IDX_W + 1)'(drains_now.size());
  endtask

  //--------------------------------------------------------------------
  // Checks and model updates, at the falling edge
  //--------------------------------------------------------------------

  task automatic check_and_update();
    int head;
    int expect_free;
    bit kill_head;
    bit expect_cmpl;
    bit expect_req;

    // Credit
    expect_free = expected_free(cycle);
    if (int'(bar_free) != expect_free) begin
      fail($sformatf("free count %0d, expected %0d", bar_free, expect_free));
    end
    if (group_fences > int'(bar_free)) fail("testbench dispatched fences without credit");

    // The oldest fence: met, request, acceptance, completion
    head = head_fence(cycle);
    expect_cmpl = 0;
    expect_req = 0;
    kill_head = head >= 0 && plan.flush_serial >= 0 && plan.flush_serial <= head;
    if (head >= 0 && !kill_head) begin
      // Counters start in the cycle after dispatch, so the set is seen met
      // from the second cycle on
      if (op[head].met_cycle < 0 && cycle > op[head].alloc_cycle + 1 &&
          fence_met_full(head, cycle)) begin
        op[head].met_cycle = cycle;
      end
      if (op[head].met_cycle >= 0) begin
        if (!op[head].succ_r) begin
          expect_cmpl = 1;
        end else if (op[head].req_cycle < 0) begin
          op[head].req_cycle = cycle + 1;
        end else if (op[head].accept_cycle < 0) begin
          expect_req = 1;
        end else begin
          expect_cmpl = 1;
        end
      end
    end

    if (reexec.valid !== expect_req) begin
      fail($sformatf("re-execution request %0b, expected %0b", reexec.valid, expect_req));
    end else if (expect_req) begin
      if (reexec.pos !== lq_pos_of(op[head].lq_count)) fail("re-execution position");
      if (reexec_ready) begin
        op[head].accept_cycle = cycle;
        reexec_done++;
      end
    end

    if (cmpl.valid !== expect_cmpl) begin
      fail($sformatf(
           "completion %0b (age %0d), expected %0b for fence %0d",
           cmpl.valid,
           cmpl.age,
           expect_cmpl,
           head
           ));
    end else if (expect_cmpl) begin
      if (int'(cmpl.age) != head % 512 || cmpl.fault) fail("completion age");
      op[head].cmpl_cycle = cycle;
      fences_done++;
    end

    // Events of this cycle
    for (int q = 0; q < int'(LD_PIPES); q++) begin
      if (plan.perf[q] >= 0) op[plan.perf[q]].perf_cycle = cycle;
    end
    if (plan.atomic_perf >= 0) begin
      op[plan.atomic_perf].perf_cycle = cycle;
      if (reads_atomic(op[plan.atomic_perf].kind)) reads_done++;
    end
    foreach (commits_now[i]) op[commits_now[i]].commit_cycle = cycle;
    foreach (drains_now[i]) op[drains_now[i]].drain_cycle = cycle;
    if (drains_now.size() > 0) last_drain_cycle = cycle;

    // Retire pointer over whatever may leave
    if (plan.flush_serial < 0) begin
      int n;
      n = 0;
      while (retire_serial < tail_serial && n < plan.retire_n) begin
        int s;
        s = retire_serial;
        if (op.exists(s)) begin
          if (!happened(op[s].alloc_cycle, cycle)) break;
          if ((op[s].kind == OP_LOAD || atomic_op(op[s].kind)) &&
              !happened(op[s].perf_cycle, cycle - 1))
            break;
          if (op[s].kind == OP_FENCE && !happened(op[s].cmpl_cycle, cycle)) break;
          if (op[s].kind == OP_LOAD) load_free++;
        end
        retire_serial++;
        n++;
      end
    end
    while (drain_serial < retire_serial && (!op.exists(
        drain_serial
    ) || !store_like(op[drain_serial].kind) || op[drain_serial].drain_cycle >= 0)) begin
      if (op.exists(drain_serial) && store_like(op[drain_serial].kind)) store_free++;
      op.delete(drain_serial);
      drain_serial++;
    end

    // Flush: every op at or after the serial goes, the tails roll back
    if (plan.flush_serial >= 0) begin
      flush_prev_cycle = cycle;
      for (int s = plan.flush_serial; s < tail_serial; s++) begin
        if (!op.exists(s)) continue;
        if (op[s].kind == OP_LOAD) load_count--;
        if (store_like(op[s].kind)) store_count--;
        if (op[s].kind == OP_FENCE && !happened(op[s].cmpl_cycle, cycle + 1)) fences_flushed++;
        op.delete(s);
      end
      if (plan.flush_serial < tail_serial) tail_serial = plan.flush_serial;
    end

    // New ops
    for (int k = 0; k < plan.slots; k++) begin
      op_t o;
      o.kind = plan.kind[k];
      o.alloc_cycle = cycle;
      o.queue_count = (o.kind == OP_LOAD) ? load_count : store_count;
      o.perf_cycle = -1;
      o.commit_cycle = -1;
      o.drain_cycle = -1;
      o.pred_r = plan.pred[k][1];
      o.pred_w = plan.pred[k][0];
      o.succ_r = plan.succ[k][1];
      o.succ_w = plan.succ[k][0];
      o.lq_count = load_count;
      o.met_cycle = -1;
      o.req_cycle = -1;
      o.accept_cycle = -1;
      o.cmpl_cycle = -1;
      if (o.kind == OP_LOAD) load_count++;
      if (store_like(o.kind)) store_count++;
      if (o.kind == OP_FENCE) combos_seen[{plan.pred[k], plan.succ[k]}]++;
      op[tail_serial] = o;
      tail_serial++;
    end
  endtask

  // One cycle: drive after the rising edge, check at the falling edge
  task automatic tick();
    @(posedge clk);
    #1;
    drive();
    resolve_retire_and_drain();
    @(negedge clk);
    check_and_update();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    plan = empty_plan();
  endtask

  //--------------------------------------------------------------------
  // Plan helpers
  //--------------------------------------------------------------------

  function automatic int loads_live();
    return load_count - load_free;
  endfunction

  function automatic int stores_live();
    return store_count - store_free;
  endfunction

  // Add one op to this cycle's group if the queues and credits allow
  function automatic bit add_op(op_kind_e kind, bit [1:0] pred = 2'b11, bit [1:0] succ = 2'b11);
    int fences;
    int loads;
    int stores;
    if (plan.slots >= DISP_SLOTS || plan.flush_serial >= 0) return 0;
    if (flush_prev_cycle == cycle - 1 || cycle <= reset_end_cycle) return 0;
    if (tail_serial + plan.slots - retire_serial >= WINDOW) return 0;
    fences = 0;
    loads  = 0;
    stores = 0;
    for (int k = 0; k < plan.slots; k++) begin
      if (plan.kind[k] == OP_FENCE) fences++;
      if (plan.kind[k] == OP_LOAD) loads++;
      if (store_like(plan.kind[k])) stores++;
    end
    if (kind == OP_FENCE && fences + 1 > expected_free(cycle)) return 0;
    if (kind == OP_LOAD && loads_live() + loads + 1 > int'(LQ_ENTRIES)) return 0;
    if (store_like(kind) && stores_live() + stores + 1 > int'(SQ_ENTRIES)) return 0;
    plan.kind[plan.slots] = kind;
    plan.pred[plan.slots] = pred;
    plan.succ[plan.slots] = succ;
    plan.slots++;
    return 1;
  endfunction

  // Loads that may perform now, chosen at random
  task automatic random_perf(int chance);
    int candidates[$];
    for (int s = retire_serial; s < tail_serial; s++) begin
      if (op.exists(
              s
          ) && op[s].kind == OP_LOAD && op[s].perf_cycle < 0 && happened(
              op[s].alloc_cycle, cycle
          )) begin
        candidates.push_back(s);
      end
    end
    candidates.shuffle();
    for (int q = 0; q < int'(LD_PIPES) && q < candidates.size(); q++) begin
      if ($urandom_range(0, 99) < chance) plan.perf[q] = candidates[q];
    end
  endtask

  // The LR, SC or AMO at the retire pointer performs, once every older store
  // has drained and unless this cycle's flush removes it
  task automatic atomic_step(int chance);
    int s;
    s = retire_serial;
    if (!op.exists(s) || !atomic_op(op[s].kind) || op[s].perf_cycle >= 0) return;
    if (!happened(op[s].alloc_cycle, cycle)) return;
    if (plan.flush_serial >= 0 && plan.flush_serial <= s) return;
    for (int t = drain_serial; t < s; t++) begin
      if (op.exists(t) && store_like(op[t].kind) && op[t].drain_cycle < 0) return;
    end
    if ($urandom_range(0, 99) < chance) plan.atomic_perf = s;
  endtask

  task automatic random_cycle(int perf_chance, int flush_per_mille);
    plan = empty_plan();
    if (flush_per_mille > 0 && $urandom_range(
            0, 999
        ) < flush_per_mille && retire_serial < tail_serial) begin
      plan.flush_serial = $urandom_range(retire_serial, tail_serial - 1);
    end else begin
      int n;
      n = $urandom_range(0, DISP_SLOTS);
      for (int k = 0; k < n; k++) begin
        int pick;
        pick = $urandom_range(0, 19);
        if (pick < 8) void'(add_op(OP_LOAD));
        else if (pick < 14) void'(add_op(OP_STORE));
        else if (pick == 14) void'(add_op(OP_LR));
        else if (pick == 15) void'(add_op(OP_SC));
        else if (pick == 16) void'(add_op(OP_AMO));
        else void'(add_op(OP_FENCE, 2'($urandom_range(0, 3)), 2'($urandom_range(0, 3))));
      end
    end
    random_perf(perf_chance);
    atomic_step(perf_chance);
    plan.retire_n = $urandom_range(0, 4);
    plan.drain_n = $urandom_range(0, 3);
    plan.ready = $urandom_range(0, 2) != 0;
  endtask

  task automatic quiet(int n);
    for (int i = 0; i < n; i++) begin
      plan = empty_plan();
      random_perf(100);
      atomic_step(100);
      plan.retire_n = 4;
      plan.drain_n  = 4;
      tick();
    end
  endtask

  //--------------------------------------------------------------------
  // Reset
  //--------------------------------------------------------------------

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    plan  = empty_plan();
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      #1;
      drive();
      st_commit_cnt = '0;
      st_drain_cnt  = '0;
      @(negedge clk);
      if (bar_free !== '0 || cmpl.valid || reexec.valid) fail("outputs live in reset");
      cycle++;
    end
    op.delete();
    tail_serial = (tail_serial + 300) % 100000;
    retire_serial = tail_serial;
    drain_serial = tail_serial;
    load_count = 0;
    store_count = 0;
    load_free = 0;
    store_free = 0;

    // Reset rises just after this clock edge: the credit still reads zero
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    drive();
    st_commit_cnt = '0;
    st_drain_cnt  = '0;
    @(negedge clk);
    if (bar_free !== '0) fail("credit in the cycle after reset");
    if (cmpl.valid || reexec.valid) fail("outputs live in the cycle after reset");
    reset_end_cycle = cycle;
    cycle++;
  endtask

  //--------------------------------------------------------------------
  // Directed cases
  //--------------------------------------------------------------------

  // Latency of a fence dispatched into an idle unit, from dispatch to the
  // completion output of this unit
  task automatic measure(bit [1:0] pred, bit [1:0] succ, string name);
    int serial;
    quiet(8);
    plan   = empty_plan();
    serial = tail_serial;
    if (!add_op(OP_FENCE, pred, succ)) fail("measure: no credit");
    tick();
    while (op.exists(serial) && op[serial].cmpl_cycle < 0 && cycle < WATCHDOG_CYCLES) quiet(1);
    $display("LATENCY pred %s%s succ %s%s (%s): %0d cycles from dispatch to completion",
             pred[1] ? "R" : "", pred[0] ? "W" : "", succ[1] ? "R" : "", succ[0] ? "W" : "", name,
             op[serial].cmpl_cycle - op[serial].alloc_cycle);
  endtask

  // Fill the table behind an unperformed load and an undrained store, hold
  // dispatch while the credit is zero, then release it
  task automatic directed_full_table();
    int load_serial;
    int store_serial;
    int held;
    held = 0;
    quiet(8);
    plan = empty_plan();
    load_serial = tail_serial;
    void'(add_op(OP_LOAD));
    store_serial = tail_serial + 1;
    void'(add_op(OP_STORE));
    tick();
    for (int i = 0; i < int'(BAR_ENTRIES) + 3; i++) begin
      plan = empty_plan();
      if (!add_op(OP_FENCE, 2'b11, 2'b11)) held++;
      tick();
    end
    if (int'(bar_free) != 0 || live_fences(cycle) != int'(BAR_ENTRIES))
      fail("full table: not full");
    held = 0;
    for (int i = 0; i < 10; i++) begin
      plan = empty_plan();
      if (!add_op(OP_FENCE, 2'b11, 2'b11)) held++;
      tick();
    end
    if (held != 10) fail("full table: a fence was dispatched without credit");
    held_cycles += held;
    // Release: the load performs and the store retires and drains
    for (int i = 0; i < 60; i++) begin
      plan = empty_plan();
      if (op.exists(load_serial) && op[load_serial].perf_cycle < 0) plan.perf[0] = load_serial;
      plan.retire_n = 4;
      plan.drain_n  = 4;
      void'(add_op(OP_FENCE, 2'b01, 2'b10));
      tick();
    end
    if (live_fences(cycle) == int'(BAR_ENTRIES) && int'(bar_free) == 0) begin
      fail("full table: never released");
    end
    quiet(40);
  endtask

  // Every predecessor and successor set behind one unperformed load and one
  // undrained store
  task automatic directed_combinations();
    for (int c = 0; c < 16; c++) begin
      int load_serial;
      int fence_serial;
      quiet(10);
      plan = empty_plan();
      load_serial = tail_serial;
      void'(add_op(OP_LOAD));
      void'(add_op(OP_STORE));
      fence_serial = tail_serial + 2;
      if (!add_op(OP_FENCE, 2'(c >> 2), 2'(c))) fail("combination: no credit");
      void'(add_op(OP_LOAD));
      tick();
      for (int i = 0; i < 6; i++) begin
        plan = empty_plan();
        plan.ready = i != 2;
        tick();
      end
      // Nothing older is done yet, so only an empty set may have completed
      if (op.exists(fence_serial) && op[fence_serial].cmpl_cycle >= 0 && (c >> 2) != 0) begin
        fail($sformatf("combination %0d completed early", c));
      end
      plan = empty_plan();
      plan.perf[0] = load_serial;
      tick();
      quiet(30);
    end
  endtask

  // Flush at, before and after a fence; the counts of the fence that stays
  // must not see the removed ops
  task automatic directed_flush();
    int keep_serial;
    int drop_serial;
    int load_serial;
    quiet(8);
    plan = empty_plan();
    load_serial = tail_serial;
    void'(add_op(OP_LOAD));
    keep_serial = tail_serial + 1;
    void'(add_op(OP_FENCE, 2'b10, 2'b10));
    void'(add_op(OP_LOAD));
    drop_serial = tail_serial + 3;
    void'(add_op(OP_FENCE, 2'b11, 2'b11));
    tick();
    plan = empty_plan();
    void'(add_op(OP_STORE));
    void'(add_op(OP_LOAD));
    tick();
    plan = empty_plan();
    plan.flush_serial = drop_serial;
    tick();
    // The credit reads zero in the cycle after the flush
    plan = empty_plan();
    tick();
    if (op.exists(drop_serial)) fail("flush: younger fence kept");
    // New ops reuse the removed positions and must not count for the old fence
    plan = empty_plan();
    void'(add_op(OP_LOAD));
    void'(add_op(OP_FENCE, 2'b10, 2'b00));
    tick();
    plan = empty_plan();
    plan.perf[0] = load_serial;
    tick();
    quiet(20);
    if (op.exists(keep_serial) && op[keep_serial].cmpl_cycle < 0) fail("flush: older fence stuck");
  endtask

  // Re-execution handshake held for several cycles, then flushed while held
  task automatic directed_reexec();
    int fence_serial;
    quiet(8);
    plan = empty_plan();
    fence_serial = tail_serial;
    void'(add_op(OP_FENCE, 2'b00, 2'b10));
    tick();
    for (int i = 0; i < 8; i++) begin
      plan = empty_plan();
      plan.ready = 1'b0;
      tick();
    end
    if (op[fence_serial].cmpl_cycle >= 0) fail("re-execution: completed without acceptance");
    plan = empty_plan();
    tick();
    quiet(4);
    plan = empty_plan();
    fence_serial = tail_serial;
    void'(add_op(OP_FENCE, 2'b00, 2'b11));
    tick();
    for (int i = 0; i < 4; i++) begin
      plan = empty_plan();
      plan.ready = 1'b0;
      tick();
    end
    plan = empty_plan();
    plan.ready = 1'b0;
    plan.flush_serial = fence_serial;
    tick();
    quiet(6);
  endtask

  // Several fences complete oldest first, whatever order their sets are met in
  task automatic directed_order();
    int load_serial;
    quiet(8);
    plan = empty_plan();
    load_serial = tail_serial;
    void'(add_op(OP_LOAD));
    void'(add_op(OP_FENCE, 2'b10, 2'b01));
    void'(add_op(OP_FENCE, 2'b00, 2'b00));
    tick();
    plan = empty_plan();
    void'(add_op(OP_FENCE, 2'b01, 2'b10));
    tick();
    quiet(0);
    for (int i = 0; i < 5; i++) begin
      plan = empty_plan();
      tick();
    end
    plan = empty_plan();
    plan.perf[0] = load_serial;
    tick();
    quiet(10);
  endtask

  // An LR, SC or AMO at the retire pointer that does not perform for a while,
  // as on a miss, with a fence behind it dispatched in the same group or
  // later. A fence with R waits for an LR or AMO, and a fence with W for any
  // of the three to drain, but an SC alone never holds a fence with R only.
  task automatic directed_atomic_read(op_kind_e kind, bit [1:0] pred, bit same_group);
    int atomic_serial;
    int fence_serial;
    bit must_wait;
    quiet(8);
    plan = empty_plan();
    atomic_serial = tail_serial;
    if (!add_op(kind)) fail("atomic read: no store queue entry");
    if (same_group) begin
      fence_serial = tail_serial + 1;
      if (!add_op(OP_FENCE, pred, 2'b10)) fail("atomic read: no credit");
    end
    tick();
    if (!same_group) begin
      plan = empty_plan();
      fence_serial = tail_serial;
      if (!add_op(OP_FENCE, pred, 2'b10)) fail("atomic read: no credit");
      tick();
    end
    must_wait = (pred[1] && reads_atomic(kind)) || pred[0];
    for (int i = 0; i < 30; i++) begin
      plan = empty_plan();
      plan.retire_n = 4;
      plan.drain_n = 4;
      tick();
    end
    if (retire_serial != atomic_serial) fail("atomic read: op not at the retire pointer");
    if (!op.exists(fence_serial)) fail("atomic read: fence lost");
    else if (must_wait && op[fence_serial].cmpl_cycle >= 0) begin
      fail($sformatf("atomic read: fence pred %0b completed before kind %s performed", pred,
                     kind.name()));
    end else if (!must_wait && op[fence_serial].cmpl_cycle < 0) begin
      fail($sformatf("atomic read: fence pred %0b waits for kind %s", pred, kind.name()));
    end
    plan = empty_plan();
    plan.atomic_perf = atomic_serial;
    tick();
    quiet(30);
    if (op.exists(fence_serial) && op[fence_serial].cmpl_cycle < 0) begin
      fail("atomic read: fence never completed");
    end
  endtask

  // The credit comes from a register, so a reset asserted in mid-cycle
  // leaves it standing until the edge that samples the reset
  task automatic credit_registered();
    if (int'(bar_free) != int'(BAR_ENTRIES)) fail("credit not full with the table idle");
    rst_n = 1'b0;
    #1;
    if (int'(bar_free) != int'(BAR_ENTRIES)) fail("credit fell before the edge that samples reset");
    do_reset(1);
  endtask

  //--------------------------------------------------------------------
  // Test sequence
  //--------------------------------------------------------------------

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    tail_serial = 0;
    flush_prev_cycle = -10;
    last_drain_cycle = -10;
    fences_done = 0;
    fences_flushed = 0;
    reexec_done = 0;
    reads_done = 0;
    held_cycles = 0;
    foreach (combos_seen[i]) combos_seen[i] = 0;
    plan = empty_plan();
    do_reset(3);

    // A fence in the first cycle it may be dispatched
    plan = empty_plan();
    if (!add_op(OP_FENCE, 2'b11, 2'b11)) fail("no credit in the second cycle after reset");
    tick();
    quiet(6);
    credit_registered();

    measure(2'b00, 2'b00, "empty sets");
    measure(2'b00, 2'b11, "empty predecessors");
    measure(2'b11, 2'b11, "RW,RW");
    measure(2'b10, 2'b11, "R,RW");
    measure(2'b01, 2'b01, "W,W");

    directed_full_table();
    directed_combinations();
    directed_flush();
    directed_reexec();
    directed_order();
    directed_atomic_read(OP_LR, 2'b10, 1'b1);
    directed_atomic_read(OP_LR, 2'b10, 1'b0);
    directed_atomic_read(OP_AMO, 2'b11, 1'b1);
    directed_atomic_read(OP_AMO, 2'b10, 1'b0);
    directed_atomic_read(OP_SC, 2'b10, 1'b1);
    directed_atomic_read(OP_LR, 2'b01, 1'b0);
    if (reads_done < 5) fail("atomic read cases did not run");

    for (int i = 0; i < int'(RANDOM_CYCLES); i++) begin
      if (i == int'(RANDOM_CYCLES) / 2) do_reset(2);
      random_cycle(30, 8);
      tick();
    end
    quiet(200);

    $display(
        "tb_ordering: %0d cycles, %0d fences completed, %0d flushed, %0d re-executions, %0d LR and AMO reads",
        cycle, fences_done, fences_flushed, reexec_done, reads_done);
    for (int c = 0; c < 16; c++) begin
      if (combos_seen[c] == 0) fail($sformatf("set combination %0d never dispatched", c));
    end
    if (live_fences(cycle) != 0) fail("fences left at the end");
    if (fences_done < 1000 || fences_flushed < 20 || reexec_done < 200 || held_cycles < 10 ||
        reads_done < 200) begin
      fail("traffic too thin to mean anything");
    end
    if (errors != 0) $fatal(1, "tb_ordering: %0d errors", errors);
    $display("tb_ordering: PASS");
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
