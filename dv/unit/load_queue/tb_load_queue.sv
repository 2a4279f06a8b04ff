// Load queue unit testbench against its own model of loads by serial number

// Testbench helpers take whole integers and structs and use part of them
// verilator lint_off UNUSEDSIGNAL
module tb_load_queue;
  import sp_lsu_pkg::*;

  parameter int unsigned LQ_ENTRIES = 72;
  parameter int unsigned LD_PIPES = 2;
  parameter int unsigned RANDOM_CYCLES = 20000;

  localparam int unsigned SQ_ENTRIES = 56;
  localparam int unsigned LINES = 4;
  localparam longint LINE_BASE = 64'h4_0000;
  localparam int WATCHDOG_CYCLES = 3000;

  //--------------------------------------------------------------------
  // DUT
  //--------------------------------------------------------------------

  logic clk;
  logic rst_n;
  lq_alloc_t [DISP_SLOTS-1:0] alloc;
  mdp_dep_t [DISP_SLOTS-1:0] alloc_dep;
  logic flush_valid;
  age_t flush_age;
  age_t retire_age;
  lq_pos_t head;
  logic flush_hit;
  lq_pos_t flush_tail;
  logic [LD_PIPES-1:0][LQ_IDX_W-1:0] rd_idx;
  lq_static_t [LD_PIPES-1:0] rd_info;
  wait_e [LD_PIPES-1:0] rd_hold;
  lq_replay_t [LD_PIPES-1:0] replay;
  logic [LD_PIPES-1:0] replay_nxt_valid;
  logic [LD_PIPES-1:0] replay_take;
  logic [LD_PIPES-1:0] issue_valid;
  logic [LD_PIPES-1:0][LQ_IDX_W-1:0] issue_idx;
  lq_exec_t [LD_PIPES-1:0] exec;
  lq_report_t [LD_PIPES-1:0] report;
  lq_wb_t [LD_PIPES-1:0] wb;
  line_mark_t mark;
  viol_search_t viol_search;
  reexec_req_t reexec;
  logic reexec_ready;
  logic viol_valid;
  age_t viol_age;
  mdp_train_t mdp_train;
  ld_perf_t [LD_PIPES-1:0] ld_perf;
  logic [LQ_IDX_W:0] unperf_cnt;
  sq_pos_t sq_head;
  logic [PTW_SLOTS-1:0] tlb_miss_busy;
  logic [FB_MAX-1:0] fb_busy;
  logic fb_full;
  logic fb_spare;
  logic head_fb_wait;
  logic head_walk_wait;
  logic head_no_walk;
  logic [SQ_MAX-1:0] sq_data_valid;
  logic [SQ_MAX-1:0] sq_addr_valid;
  head_pin_t [1:0] head_pin;

  sp_load_queue #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .LD_PIPES  (LD_PIPES)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_alloc           (alloc),
      .i_alloc_dep       (alloc_dep),
      .i_flush_valid     (flush_valid),
      .i_flush_age       (flush_age),
      .i_retire_age      (retire_age),
      .o_head            (head),
      .o_flush_hit       (flush_hit),
      .o_flush_tail      (flush_tail),
      .i_rd_idx          (rd_idx),
      .o_rd_info         (rd_info),
      .o_rd_hold         (rd_hold),
      .o_replay          (replay),
      .o_replay_nxt_valid(replay_nxt_valid),
      .i_replay_take     (replay_take),
      .i_issue_valid     (issue_valid),
      .i_issue_idx       (issue_idx),
      .i_exec            (exec),
      .i_report          (report),
      .i_wb              (wb),
      .i_mark            (mark),
      .i_viol_search     (viol_search),
      .i_reexec          (reexec),
      .o_reexec_ready    (reexec_ready),
      .o_viol_valid      (viol_valid),
      .o_viol_age        (viol_age),
      .o_mdp_train       (mdp_train),
      .o_ld_perf         (ld_perf),
      .o_unperf_cnt      (unperf_cnt),
      .i_sq_head         (sq_head),
      .i_tlb_miss_busy   (tlb_miss_busy),
      .i_fb_busy         (fb_busy),
      .i_fb_full         (fb_full),
      .i_sq_data_valid   (sq_data_valid),
      .i_sq_addr_valid   (sq_addr_valid),
      .i_fb_spare        (fb_spare),
      .i_head_no_walk    (head_no_walk),
      .o_head_pin        (head_pin),
      .o_head_fb_wait    (head_fb_wait),
      .o_head_walk_wait  (head_walk_wait)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  //--------------------------------------------------------------------
  // Model
  //--------------------------------------------------------------------

  // One load. Cycle stamps are -1 until the event happens. Flags that the
  // queue registers (executed, marked, done) change in the model after the
  // cycle's expectations are formed, so a search in cycle T sees exactly the
  // events of cycles before T plus the ones the rules say count in T.
  typedef struct {
    int         age;
    lq_pos_t    pos;
    sq_pos_t    sq_pos;
    va_t        pc;
    ord_class_e ord;
    bit         split;
    longint     word[2];
    bit [7:0]   mask[2];
    int         alloc_cycle;
    bit         issued;
    bit         in_pipe;
    bit         sleeping;
    wait_e      reason;
    bit         executed[2];
    bit [7:0]   exec_mask[2];
    bit         src_cache;
    sq_pos_t    src_oldest;
    bit         done;
    bit         fault;
    bit         marked;
    int         wb_cycle;
    bit         retired;
    bit         dep_wait;
    sq_pos_t    dep_pos;
    bit         rel_wait;
    sq_pos_t    rel_pos;
    bit         atomic_wait;
    sq_pos_t    atomic_pos;
    int         replay_cycle;
  } load_t;

  load_t ld[int];
  int lq_list[$];
  int cycle;
  int errors;
  int next_serial;
  int next_age;
  lq_pos_t tail_pos;
  bit checker_on;

  // Store queue levels, modelled as a ring of abstract stores
  sq_pos_t sq_head_m;
  sq_pos_t sq_tail_m;
  bit [SQ_MAX-1:0] st_addr_known;

  // Stats
  int viol_reports;
  int viol_same_line;
  int viol_acquire;
  int viol_reexec;
  int viol_store;
  int marks_sent;
  int holds_seen;
  int performed_loads;
  int reexec_sent;
  int atomic_sleeps;
  int atomic_report_wakes;
  int pin_cycles;
  int pin_second_cycles;
  int pin_dropped;
  int line_crossings;
  int page_crossings;
  int second_line_hits;

  // Expectations for the registered outputs of the next cycle
  bit exp_viol_valid;
  int exp_viol_age;
  int exp_viol_serial;
  bit exp_train_valid;
  va_t exp_train_pc;
  int exp_train_idx;

  // Core side: violations waiting for their flush
  int pending_flush_serial;
  int pending_flush_delay;

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "tb_load_queue: too many errors");
  endtask

  function automatic line_addr_t line_of(longint word);
    return line_addr_t'(word >> 3);
  endfunction

  function automatic bit acquire_class(ord_class_e ord);
    return ord == ORD_ACQ_PC || ord == ORD_ACQ_SC || ord == ORD_ACQ_REL;
  endfunction

  // The model's own position compares, written from the interface rules
  function automatic bit sq_before(sq_pos_t a, sq_pos_t b);
    if (a.wrap == b.wrap) return a.idx < b.idx;
    return a.idx >= b.idx;
  endfunction

  function automatic sq_pos_t sq_next(sq_pos_t p, int n);
    int idx;
    sq_pos_t r;
    idx = int'(p.idx) + n;
    r.wrap = p.wrap ^ (idx >= int'(SQ_ENTRIES));
    r.idx = SQ_IDX_W'(idx % int'(SQ_ENTRIES));
    return r;
  endfunction

  function automatic lq_pos_t lq_next(lq_pos_t p, int n);
    int idx;
    lq_pos_t r;
    idx = int'(p.idx) + n;
    r.wrap = p.wrap ^ (idx >= int'(LQ_ENTRIES));
    r.idx = LQ_IDX_W'(idx % int'(LQ_ENTRIES));
    return r;
  endfunction

  function automatic int sq_count(sq_pos_t from, sq_pos_t to);
    int d;
    d = int'(to.idx) - int'(from.idx);
    if (from.wrap != to.wrap) d += int'(SQ_ENTRIES);
    return d;
  endfunction

  // An age is at or younger than the flush age when it is not older
  function automatic bit age_before(int a, int b);
    age_t x;
    age_t y;
    x = age_t'(a);
    y = age_t'(b);
    if (x[AGE_W-1] == y[AGE_W-1]) return x[AGE_W-2:0] < y[AGE_W-2:0];
    return x[AGE_W-2:0] > y[AGE_W-2:0];
  endfunction

  function automatic int serial_of_age(int age);
    foreach (lq_list[n]) if (ld[lq_list[n]].age == age) return lq_list[n];
    return -1;
  endfunction

  //--------------------------------------------------------------------
  // Pipe model: each op takes stage 0 in its issue cycle, writes the
  // queue at stage 2 and reports at stage 4, like the load pipe
  //--------------------------------------------------------------------

  typedef struct {
    int          serial;
    int          s0_cycle;
    wait_e       hold;
    ld_outcome_e outcome;
    bit          src_cache;
    sq_pos_t     src_oldest;
    bit          late_wb;
    bit          marked;
    bit          atomic;
    sq_pos_t     atomic_pos;
    wait_e       full_reason;
  } op_t;

  op_t pipe_ops[LD_PIPES][$];
  int want_issue;
  int half1_busy[LD_PIPES];

  function automatic int report_cycle(op_t op);
    return op.s0_cycle + (ld[op.serial].split ? 5 : 4);
  endfunction

  //--------------------------------------------------------------------
  // Input drive
  //--------------------------------------------------------------------

  task automatic clear_inputs();
    alloc = '0;
    alloc_dep = '0;
    flush_valid = 1'b0;
    flush_age = '0;
    rd_idx = '0;
    replay_take = '0;
    issue_valid = '0;
    issue_idx = '0;
    exec = '0;
    report = '0;
    wb = '0;
    mark = '0;
    viol_search = '0;
    reexec = '0;
  endtask

  function automatic int retire_age_now();
    foreach (lq_list[n]) if (!ld[lq_list[n]].retired) return ld[lq_list[n]].age;
    return next_age;
  endfunction

  //--------------------------------------------------------------------
  // Expected searches for this cycle's inputs
  //--------------------------------------------------------------------

  // Per-cycle event lists, filled by the drivers
  int flush_serial;  // oldest load removed by this cycle's flush, -1 none
  int exec_serial[LD_PIPES];
  int exec_half[LD_PIPES];
  int report_serial[LD_PIPES];
  op_t report_op[LD_PIPES];
  int wb_serial[LD_PIPES];
  bit mark_on;
  line_addr_t mark_line;
  bit search_on;
  sq_pos_t search_pos;
  longint search_word;
  bit [7:0] search_mask;
  bit reexec_on;
  int reexec_from;  // serial: loads at this serial or younger

  function automatic bit killed_now(int s);
    return flush_serial >= 0 && s >= flush_serial && !ld[s].retired;
  endfunction

  function automatic bit live_now(int s);
    return ld[s].alloc_cycle < cycle && !ld[s].retired && !killed_now(s);
  endfunction

  function automatic int reporting_pipe(int s);
    for (int p = 0; p < int'(LD_PIPES); p++) if (report_serial[p] == s) return p;
    return -1;
  endfunction

  function automatic bit performed_now(int s);
    int p;
    p = reporting_pipe(s);
    return live_now(
        s
    ) && ld[s].executed[0] && (ld[s].done || (p >= 0 && report_op[p].outcome == OUT_DONE));
  endfunction

  function automatic bit mark_hit_now(int s);
    bit hit;
    hit = 0;
    for (int h = 0; h < 2; h++) begin
      hit |= ld[s].executed[h] && line_of(ld[s].word[h]) == mark_line;
    end
    return mark_on && hit && ld[s].done && live_now(s);
  endfunction

  function automatic bit marked_now(int s);
    int p;
    p = reporting_pipe(s);
    return ld[s].marked || mark_hit_now(
        s
    ) || (p >= 0 && report_op[p].outcome == OUT_DONE && report_op[p].marked);
  endfunction

  // An executed half of load s on a line of either half of writeback x
  function automatic bit shares_line(int s, int x);
    bit hit;
    hit = 0;
    for (int h = 0; h < 2; h++) begin
      for (int k = 0; k < (ld[x].split ? 2 : 1); k++) begin
        hit |= ld[s].executed[h] && line_of(ld[s].word[h]) == line_of(ld[x].word[k]);
      end
    end
    return hit;
  endfunction

  task automatic form_expectations();
    int oldest;
    int oldest_store;
    string why;
    oldest = -1;
    oldest_store = -1;
    foreach (lq_list[n]) begin
      int s;
      bit hit;
      s = lq_list[n];
      if (!live_now(s)) continue;
      hit = 0;

      // Store-address search
      if (search_on) begin
        bit overlap;
        bit younger;
        bit stale;
        overlap = 0;
        for (int h = 0; h < 2; h++) begin
          overlap |= ld[s].executed[h] && ld[s].word[h] == search_word &&
              (ld[s].exec_mask[h] & search_mask) != 0;
        end
        younger = sq_before(search_pos, ld[s].sq_pos);
        stale   = ld[s].src_cache || sq_before(ld[s].src_oldest, search_pos);
        if (overlap && younger && stale) begin
          hit = 1;
          if (oldest_store < 0) oldest_store = s;
        end
      end

      // Perform searches
      if (performed_now(s) && marked_now(s)) begin
        for (int p = 0; p < int'(LD_PIPES); p++) begin
          int x;
          x = wb_serial[p];
          if (x < 0 || wb[p].fault || s <= x) continue;
          if (acquire_class(ld[x].ord)) begin
            hit = 1;
            if (oldest < 0 || s < oldest) why = "acquire";
          end else if (shares_line(s, x)) begin
            hit = 1;
            if (oldest < 0 || s < oldest) why = "same line";
            if (line_of(ld[s].word[0]) != line_of(ld[x].word[ld[x].split?1 : 0]))
              second_line_hits++;
          end
        end
        if (reexec_on && s >= reexec_from) begin
          hit = 1;
          if (oldest < 0 || s < oldest) why = "re-execution";
        end
      end

      if (hit && oldest < 0) begin
        oldest = s;
        if (oldest_store == s) why = "store";
      end
    end

    exp_viol_valid = oldest >= 0;
    exp_viol_serial = oldest;
    exp_viol_age = oldest >= 0 ? ld[oldest].age : 0;
    exp_train_valid = oldest_store >= 0;
    exp_train_pc = oldest_store >= 0 ? ld[oldest_store].pc : '0;
    exp_train_idx = int'(search_pos.idx);
    if (oldest >= 0) begin
      viol_reports++;
      case (why)
        "acquire": viol_acquire++;
        "same line": viol_same_line++;
        "re-execution": viol_reexec++;
        default: viol_store++;
      endcase
    end
  endtask

  //--------------------------------------------------------------------
  // Model update after the cycle
  //--------------------------------------------------------------------

  task automatic dep_levels();
    foreach (lq_list[n]) begin
      int s;
      s = lq_list[n];
      if (ld[s].alloc_cycle >= cycle) continue;
      if (ld[s].dep_wait && (sq_addr_valid[ld[s].dep_pos.idx] || sq_before(ld[s].dep_pos, sq_head)))
        ld[s].dep_wait = 0;
      if (ld[s].rel_wait && sq_before(ld[s].rel_pos, sq_head)) ld[s].rel_wait = 0;
      if (ld[s].atomic_wait && sq_before(ld[s].atomic_pos, sq_head)) ld[s].atomic_wait = 0;
    end
  endtask

  task automatic update_model();
    // Marks on performed loads, then this cycle's reports and writes
    foreach (lq_list[n]) begin
      int s;
      s = lq_list[n];
      if (mark_hit_now(s)) ld[s].marked = 1;
    end
    dep_levels();
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      int s;
      s = report_serial[p];
      if (s < 0) continue;
      ld[s].in_pipe = 0;
      ld[s].src_oldest = report_op[p].src_oldest;
      case (report_op[p].outcome)
        OUT_DONE: begin
          ld[s].done = 1;
          ld[s].src_cache = report_op[p].src_cache;
          ld[s].marked = report_op[p].marked;
        end
        OUT_SLEEP: begin
          ld[s].sleeping = 1;
          ld[s].reason   = report[p].reason;
          // The atomic's entry may already be gone in the cycle of the report
          if (report[p].reason == WAIT_ATOMIC) begin
            ld[s].atomic_pos  = report_op[p].atomic_pos;
            ld[s].atomic_wait = !sq_before(report_op[p].atomic_pos, sq_head);
            atomic_sleeps++;
            if (!ld[s].atomic_wait) atomic_report_wakes++;
          end
          ld[s].executed[0] = 0;
          ld[s].executed[1] = 0;
          ld[s].marked = 0;
        end
        default: begin
          ld[s].done = 1;
          ld[s].fault = 1;
          ld[s].executed[0] = 0;
          ld[s].executed[1] = 0;
          ld[s].marked = 0;
        end
      endcase
    end
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      if (exec_serial[p] >= 0) begin
        ld[exec_serial[p]].executed[exec_half[p]] = 1;
        ld[exec_serial[p]].exec_mask[exec_half[p]] = exec[p].mask;
        ld[exec_serial[p]].src_cache = 1;
      end
      if (wb_serial[p] >= 0 && !killed_now(wb_serial[p])) begin
        ld[wb_serial[p]].wb_cycle = cycle;
        performed_loads++;
      end
    end

    // Retire pointer of this cycle
    foreach (lq_list[n]) begin
      if (age_before(ld[lq_list[n]].age, int'(retire_age))) ld[lq_list[n]].retired = 1;
    end

    // Flush
    if (flush_serial >= 0) begin
      int first;
      first = -1;
      while (lq_list.size() > 0 && lq_list[$] >= flush_serial && !ld[lq_list[$]].retired) begin
        first = lq_list[$];
        void'(lq_list.pop_back());
      end
      if (first >= 0) begin
        tail_pos = ld[first].pos;
        next_age = ld[first].age;
      end
      for (int p = 0; p < int'(LD_PIPES); p++) begin
        op_t keep[$];
        foreach (pipe_ops[p][n])
        if (pipe_ops[p][n].serial < flush_serial) keep.push_back(pipe_ops[p][n]);
        pipe_ops[p] = keep;
        if (half1_busy[p] >= flush_serial) half1_busy[p] = -1;
      end
      if (pending_flush_serial >= flush_serial) pending_flush_serial = -1;
    end
  endtask

  //--------------------------------------------------------------------
  // Checks of the outputs in the current cycle
  //--------------------------------------------------------------------

  bit exp_viol_valid_r;
  int exp_viol_age_r;
  int exp_viol_serial_r;
  bit exp_train_valid_r;
  va_t exp_train_pc_r;
  int exp_train_idx_r;
  int exp_unperf;

  // Head pin of the next cycle: the oldest load that is not done, per half
  // that has a physical address on record
  bit exp_pin_valid[2];
  line_addr_t exp_pin_line[2];
  bit exp_pin_valid_r[2];
  line_addr_t exp_pin_line_r[2];

  // A directed test's own expectation for the next cycle: -2 none, -1 no
  // violation, else the load that must be reported
  int explicit_serial;
  string explicit_tag;

  task automatic check_registered();
    if (!checker_on) return;
    if (viol_valid !== exp_viol_valid_r) begin
      fail($sformatf(
           "violation valid %0b, expected %0b (load %0d)",
           viol_valid,
           exp_viol_valid_r,
           exp_viol_serial_r
           ));
    end else if (viol_valid && int'(viol_age) != exp_viol_age_r) begin
      fail($sformatf(
           "violation age %0d, expected %0d (load %0d)", viol_age, exp_viol_age_r, exp_viol_serial_r
           ));
    end
    if (mdp_train.valid !== exp_train_valid_r) begin
      fail($sformatf("training valid %0b, expected %0b", mdp_train.valid, exp_train_valid_r));
    end else if (mdp_train.valid &&
                 (mdp_train.load_pc != exp_train_pc_r ||
                  int'(mdp_train.store_idx) != exp_train_idx_r)) begin
      fail($sformatf(
           "training pc %h store %0d, expected %h %0d",
           mdp_train.load_pc,
           mdp_train.store_idx,
           exp_train_pc_r,
           exp_train_idx_r
           ));
    end
    if (int'(unperf_cnt) != exp_unperf) begin
      fail($sformatf("unperformed count %0d, expected %0d", unperf_cnt, exp_unperf));
    end
    if (reexec_ready !== 1'b1) fail("re-execution ready low outside reset");
    for (int h = 0; h < 2; h++) begin
      if (head_pin[h].valid !== exp_pin_valid_r[h]) begin
        fail($sformatf("head pin %0d valid %0b, expected %0b", h, head_pin[h].valid,
                       exp_pin_valid_r[h]));
      end else if (head_pin[h].valid && head_pin[h].line != exp_pin_line_r[h]) begin
        fail($sformatf("head pin %0d line %h, expected %h", h, head_pin[h].line,
                       exp_pin_line_r[h]));
      end
    end
    if (head_pin[0].valid) pin_cycles++;
    if (head_pin[1].valid) pin_second_cycles++;
    if (explicit_serial == -1 && viol_valid) begin
      fail($sformatf("%s: violation at age %0d, expected none", explicit_tag, viol_age));
    end else if (explicit_serial >= 0 && !(viol_valid && int'(viol_age) == ld[explicit_serial].age)) begin
      fail($sformatf("%s: expected a violation at load %0d", explicit_tag, explicit_serial));
    end
    explicit_serial = -2;
  endtask

  function automatic int count_unperformed();
    int c;
    c = 0;
    foreach (lq_list[n]) if (ld[lq_list[n]].wb_cycle < 0) c++;
    return c;
  endfunction

  // The head the queue reports frees retired loads in order
  task automatic follow_head();
    while (lq_list.size() > 0 && ld[lq_list[0]].pos != head) begin
      if (!ld[lq_list[0]].retired) fail($sformatf("load %0d freed before it retired", lq_list[0]));
      ld.delete(lq_list[0]);
      void'(lq_list.pop_front());
    end
    if (lq_list.size() == 0 && head != tail_pos) begin
      fail($sformatf(
           "head %0d:%0d with an empty queue, tail %0d:%0d",
           head.wrap,
           head.idx,
           tail_pos.wrap,
           tail_pos.idx
           ));
    end
  endtask

  //--------------------------------------------------------------------
  // One cycle
  //--------------------------------------------------------------------

  // Knobs of the random traffic
  int p_alloc;
  int p_mark;
  int p_search;
  int p_reexec;
  int p_flush;
  int p_acquire;
  int p_split;
  int p_dep;
  int p_rel;
  int p_sleep;
  bit directed;

  function automatic longint pick_word();
    return (LINE_BASE >> 3) + longint'($urandom_range(LINES * 8 - 1));
  endfunction

  // First word of a line other than that of the given word, and other than
  // the next line. The choice draws no random number, so the random traffic
  // is the same as without it.
  function automatic longint other_line_word(longint word);
    longint line;
    int step;
    step = 2 + page_crossings % (int'(LINES) - 2);
    line = (word / 8 - (LINE_BASE >> 6) + longint'(step)) % longint'(LINES);
    return (LINE_BASE >> 3) + line * 8;
  endfunction

  task automatic new_load(int slot);
    load_t l;
    int s;
    int offset;
    s = next_serial++;
    l.issued = 0;
    l.in_pipe = 0;
    l.sleeping = 0;
    l.executed[0] = 0;
    l.executed[1] = 0;
    l.src_cache = 0;
    l.src_oldest = '0;
    l.done = 0;
    l.fault = 0;
    l.marked = 0;
    l.retired = 0;
    l.dep_wait = 0;
    l.dep_pos = '0;
    l.rel_wait = 0;
    l.rel_pos = '0;
    l.atomic_wait = 0;
    l.atomic_pos = '0;
    l.replay_cycle = -1;
    l.age = next_age;
    next_age = (next_age + 1 + $urandom_range(1)) % 512;
    l.pos = tail_pos;
    tail_pos = lq_next(tail_pos, 1);
    l.sq_pos = sq_tail_m;
    l.pc = va_t'({$urandom(), $urandom()});
    l.ord = $urandom_range(99) < p_acquire ?
        ord_class_e'($urandom_range(2) == 0 ?
                     ORD_ACQ_PC : ($urandom_range(1) == 0 ? ORD_ACQ_SC : ORD_ACQ_REL)) : ORD_NONE;
    l.split = $urandom_range(99) < p_split;
    l.word[0] = pick_word();
    l.word[1] = l.word[0] + 1;
    if (l.split && l.word[0] % 8 == 7) begin
      line_crossings++;
      if (line_crossings % 2 == 0) begin
        l.word[1] = other_line_word(l.word[0]);
        page_crossings++;
      end
    end
    offset = $urandom_range(7);
    l.mask[0] = l.split ? 8'hff << (offset | 1) : 8'h01 << offset;
    l.mask[1] = l.split ? 8'h01 : 8'h00;
    l.alloc_cycle = cycle;
    l.wb_cycle = -1;
    l.reason = WAIT_NONE;

    // Predicted store and RCsc release among the older stores
    if (sq_count(sq_head_m, sq_tail_m) > 0 && $urandom_range(99) < p_dep) begin
      l.dep_pos  = sq_next(sq_head_m, $urandom_range(sq_count(sq_head_m, sq_tail_m) - 1));
      l.dep_wait = 1;
    end
    if (sq_count(sq_head_m, sq_tail_m) > 0 && $urandom_range(99) < p_rel) begin
      l.rel_pos  = sq_next(sq_head_m, $urandom_range(sq_count(sq_head_m, sq_tail_m) - 1));
      l.rel_wait = 1;
    end

    ld[s] = l;
    lq_list.push_back(s);
    alloc[slot].valid = 1'b1;
    alloc[slot].pos = l.pos;
    alloc[slot].info.age = age_t'(l.age);
    alloc[slot].info.kind = KIND_LOAD;
    alloc[slot].info.size = l.split ? SIZE_D : SIZE_B;
    alloc[slot].info.ord = l.ord;
    alloc[slot].info.rd = rd_t'(s);
    alloc[slot].info.sq_pos = l.sq_pos;
    alloc[slot].pc = l.pc;
    alloc[slot].rel_wait = l.rel_wait;
    alloc[slot].rel_pos = l.rel_pos;
    alloc_dep[slot].valid = l.dep_wait;
    alloc_dep[slot].pos = l.dep_pos;
  endtask

  // Expected hold for a load the core issues now
  function automatic wait_e hold_of(int s);
    if (ld[s].rel_wait) return WAIT_RELEASE;
    if (ld[s].dep_wait) return WAIT_ST_ADDR;
    return WAIT_NONE;
  endfunction

  task automatic start_op(int p, int s, wait_e hold);
    op_t op;
    int  r;
    op.serial = s;
    op.s0_cycle = cycle;
    op.hold = hold;
    r = $urandom_range(99);
    if (hold != WAIT_NONE) begin
      op.outcome = OUT_SLEEP;
      holds_seen++;
    end else if (directed) op.outcome = OUT_DONE;
    else if (r < p_sleep) op.outcome = OUT_SLEEP;
    else if (r < p_sleep + 2) op.outcome = OUT_FAULT;
    else op.outcome = OUT_DONE;
    op.src_cache = $urandom_range(3) != 0;
    op.src_oldest = sq_count(sq_head_m, ld[s].sq_pos) > 0 ?
        sq_next(sq_head_m, $urandom_range(sq_count(sq_head_m, ld[s].sq_pos) - 1)) : sq_head_m;
    op.late_wb = directed ? 1'b0 : 1'($urandom_range(1));
    op.marked = 0;

    // A sleep behind an older LR, SC or AMO, one that the head may pass
    // before the report
    op.atomic = 0;
    op.atomic_pos = '0;
    op.full_reason = WAIT_NONE;
    if (force_full != WAIT_NONE && hold == WAIT_NONE) begin
      op.outcome = OUT_SLEEP;
      op.full_reason = force_full;
    end else if (force_atomic && hold == WAIT_NONE) begin
      op.outcome = OUT_SLEEP;
      op.atomic = 1;
      op.atomic_pos = force_atomic_pos;
      force_atomic = 0;
    end else if (op.outcome == OUT_SLEEP && hold == WAIT_NONE && $urandom_range(
            1
        ) == 0 && sq_count(
            sq_head_m, ld[s].sq_pos
        ) > 0) begin
      op.atomic = 1;
      op.atomic_pos = sq_next(
          sq_head_m,
          $urandom_range(
              sq_count(sq_head_m, ld[s].sq_pos) > 2 ? 2 : sq_count(sq_head_m, ld[s].sq_pos) - 1)
      );
    end
    ld[s].in_pipe  = 1;
    ld[s].sleeping = 0;
    ld[s].issued   = 1;
    pipe_ops[p].push_back(op);
    if (ld[s].split) half1_busy[p] = s;
  endtask

  // Stage 0 of every pipe: a replay candidate first, else maybe a core issue
  task automatic drive_issue(bit allow_issue);
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      int pick[$];
      if (half1_busy[p] >= 0) begin
        half1_busy[p] = -1;
        continue;
      end
      if (replay[p].valid) begin
        int s;
        s = -1;
        foreach (lq_list[n]) if (ld[lq_list[n]].pos.idx == replay[p].lq_idx) s = lq_list[n];
        // A candidate that this cycle's flush removes is taken and dropped
        if (s >= 0 && killed_now(s)) begin
          replay_take[p] = 1'b1;
          continue;
        end
        if (s < 0 || !ld[s].sleeping || ld[s].in_pipe || !live_now(s)) begin
          fail($sformatf("replay candidate %0d is not a sleeping load", replay[p].lq_idx));
          continue;
        end
        if (ld[s].rel_wait || ld[s].dep_wait) fail($sformatf("load %0d replayed while held", s));
        if (ld[s].atomic_wait) fail($sformatf("load %0d replayed before its atomic left", s));
        ld[s].replay_cycle = cycle;
        if (replay[p].info.age != age_t'(ld[s].age)) fail("replay candidate carries the wrong age");
        replay_take[p] = 1'b1;
        start_op(p, s, WAIT_NONE);
        continue;
      end
      if (!allow_issue) continue;
      if (want_issue >= 0) begin
        if (p == 0 && !ld[want_issue].issued) begin
          issue_valid[p] = 1'b1;
          issue_idx[p] = ld[want_issue].pos.idx;
          rd_idx[p] = ld[want_issue].pos.idx;
          start_op(p, want_issue, hold_of(want_issue));
          want_issue = -1;
        end
        continue;
      end
      if (directed) continue;
      foreach (lq_list[n]) begin
        int s;
        s = lq_list[n];
        if (!ld[s].issued && ld[s].alloc_cycle < cycle && live_now(
                s
            ) && !(p > 0 && issue_valid[0] && issue_idx[0] == ld[s].pos.idx))
          pick.push_back(s);
      end
      if (pick.size() == 0 || $urandom_range(3) == 0) continue;
      begin
        int s;
        s = pick[$urandom_range(pick.size()>3?3 : pick.size()-1)];
        issue_valid[p] = 1'b1;
        issue_idx[p] = ld[s].pos.idx;
        rd_idx[p] = ld[s].pos.idx;
        start_op(p, s, hold_of(s));
      end
    end
  endtask

  // Stage 2 writes, stage 4 reports and the writeback port
  task automatic drive_pipes();
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      foreach (pipe_ops[p][n]) begin
        op_t op;
        int  s;
        int  rc;
        op = pipe_ops[p][n];
        s  = op.serial;
        rc = report_cycle(op);
        if (killed_now(s)) continue;
        if (cycle == op.s0_cycle + 2 || (ld[s].split && cycle == op.s0_cycle + 3)) begin
          int h;
          h = cycle == op.s0_cycle + 2 ? 0 : 1;
          exec[p].valid = 1'b1;
          exec[p].lq_idx = ld[s].pos.idx;
          exec[p].half = h[0];
          exec[p].split = ld[s].split;
          exec[p].va = ld_addr_t'(ld[s].word[0] << 3);
          exec[p].word_addr = word_addr_t'(ld[s].word[h]);
          exec[p].mask = op.hold == WAIT_NONE ? ld[s].mask[h] : '0;
          exec_serial[p] = s;
          exec_half[p] = h;
        end

        // Marks reach the load from its stage 2 on, through the report
        for (int h = 0; h < 2; h++) begin
          if (mark_on && cycle >= op.s0_cycle + 2 + h && cycle <= rc && (h == 0 || ld[s].split) &&
              line_of(
                  ld[s].word[h]
              ) == mark_line)
            pipe_ops[p][n].marked = 1;
        end
        op = pipe_ops[p][n];

        if (cycle == rc) begin
          report[p].valid = 1'b1;
          report[p].lq_idx = ld[s].pos.idx;
          report[p].outcome = op.outcome;
          report[p].reason = op.outcome != OUT_SLEEP ? WAIT_NONE :
              op.hold != WAIT_NONE ? op.hold : op.atomic ? WAIT_ATOMIC : op.full_reason;
          report[p].wait_id = op.outcome == OUT_SLEEP && op.hold == WAIT_NONE && op.atomic ?
              op.atomic_pos.idx : '0;
          report[p].src_cache = op.src_cache;
          report[p].src_oldest = op.src_oldest;
          report[p].marked = op.marked;
          report_serial[p] = s;
          report_op[p] = op;
        end
      end
    end
  endtask

  // Writeback ports carry loads that reported in this or the last cycle,
  // one a cycle per pipe, earlier reports first
  typedef struct {
    int serial;
    int cycle;
    ld_outcome_e outcome;
  } wb_op_t;

  wb_op_t wb_ops[LD_PIPES][$];

  task automatic put_wb(int p, int s, ld_outcome_e outcome);
    wb[p].valid = 1'b1;
    wb[p].fault = outcome == OUT_FAULT;
    wb[p].lq_idx = ld[s].pos.idx;
    wb[p].age = age_t'(ld[s].age);
    wb[p].line = line_of(ld[s].word[ld[s].split?1 : 0]);
    wb[p].split = ld[s].split;
    wb[p].acquire = acquire_class(ld[s].ord);
    wb[p].first_line = line_of(ld[s].word[0]);
    wb_serial[p] = s;
  endtask

  task automatic drive_wb();
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      wb_op_t keep[$];
      foreach (wb_ops[p][n]) begin
        wb_op_t w;
        w = wb_ops[p][n];
        if (w.cycle <= cycle && wb_serial[p] < 0) put_wb(p, w.serial, w.outcome);
        else begin
          if (w.cycle <= cycle) w.cycle = cycle + 1;
          keep.push_back(w);
        end
      end
      wb_ops[p] = keep;
    end
  endtask

  // Reports of this cycle schedule their writeback and leave the pipe
  task automatic retire_reports();
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      op_t keep[$];
      foreach (pipe_ops[p][n]) begin
        op_t op;
        op = pipe_ops[p][n];
        if (cycle < report_cycle(op)) begin
          keep.push_back(op);
        end else if (report_serial[p] == op.serial && op.outcome != OUT_SLEEP) begin
          if (!op.late_wb && wb_serial[p] < 0) begin
            put_wb(p, op.serial, op.outcome);
          end else begin
            wb_op_t w;
            w.serial  = op.serial;
            w.cycle   = cycle + 1;
            w.outcome = op.outcome;
            wb_ops[p].push_back(w);
          end
        end
      end
      pipe_ops[p] = keep;
    end
  endtask

  //--------------------------------------------------------------------
  // Store queue levels
  //--------------------------------------------------------------------

  // The head never passes the store tail of an unretired load, because
  // younger stores cannot drain before that load retires.
  task automatic drive_store_levels();
    sq_pos_t limit;
    limit = sq_tail_m;
    foreach (lq_list[n]) begin
      if (!ld[lq_list[n]].retired) begin
        limit = ld[lq_list[n]].sq_pos;
        break;
      end
    end
    if ($urandom_range(3) == 0 && sq_count(sq_head_m, sq_tail_m) < int'(SQ_ENTRIES) - 1) begin
      st_addr_known[sq_tail_m.idx] = 1'b0;
      sq_tail_m = sq_next(sq_tail_m, 1);
    end
    if ($urandom_range(3) == 0 && sq_count(sq_head_m, sq_tail_m) > 0) begin
      sq_pos_t st;
      st = sq_next(sq_head_m, $urandom_range(sq_count(sq_head_m, sq_tail_m) - 1));
      st_addr_known[st.idx] = 1'b1;
    end
    if (head_hold) begin
      if (cycle == head_step_cycle) sq_head_m = sq_next(sq_head_m, 1);
    end else if ($urandom_range(
            2
        ) == 0 && sq_count(
            sq_head_m, limit
        ) > 0 && st_addr_known[sq_head_m.idx]) begin
      sq_head_m = sq_next(sq_head_m, 1);
    end
    sq_head = sq_head_m;
    for (int i = 0; i < int'(SQ_MAX); i++) begin
      sq_pos_t at;
      at.idx = SQ_IDX_W'(i);
      at.wrap = i >= int'(sq_head_m.idx) ? sq_head_m.wrap : !sq_head_m.wrap;
      sq_addr_valid[i] = i >= int'(SQ_ENTRIES) ||
          sq_count(sq_head_m, at) >= sq_count(sq_head_m, sq_tail_m) || st_addr_known[i];
    end
  endtask

  //--------------------------------------------------------------------
  // One cycle
  //--------------------------------------------------------------------

  // Directed tests force these for the next cycle
  bit force_atomic;
  wait_e force_full;
  sq_pos_t force_atomic_pos;
  bit head_hold;
  int head_step_cycle;
  int force_mark;
  task automatic form_pin_expectation();
    for (int h = 0; h < 2; h++) begin
      exp_pin_valid[h] = 0;
      exp_pin_line[h]  = '0;
      if (lq_list.size() > 0) begin
        int s;
        s = lq_list[0];
        exp_pin_valid[h] = !ld[s].done && !killed_now(s) && ld[s].exec_mask[h] != 0;
        exp_pin_line[h]  = line_of(ld[s].word[h]);
        if (!ld[s].done && ld[s].exec_mask[h] == 0 && ld[s].executed[h]) pin_dropped++;
      end
      exp_pin_valid_r[h] = exp_pin_valid[h];
      exp_pin_line_r[h]  = exp_pin_line[h];
    end
  endtask

  line_addr_t force_mark_line;
  int force_reexec;
  int force_flush;
  int group_lines[$];
  ord_class_e group_ords[$];
  int group_seconds[$];

  task automatic start_cycle();
    @(posedge clk);
    #1;
    cycle++;
    follow_head();
    check_registered();
    clear_inputs();
    flush_serial = -1;
    mark_on = 0;
    search_on = 0;
    reexec_on = 0;
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      exec_serial[p] = -1;
      report_serial[p] = -1;
      wb_serial[p] = -1;
    end
  endtask

  task automatic finish_cycle();
    // Comb outputs
    #1;
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      if (issue_valid[p]) begin
        int s;
        wait_e want;
        s = -1;
        foreach (lq_list[n]) if (ld[lq_list[n]].pos.idx == issue_idx[p]) s = lq_list[n];
        want = hold_of(s);
        if (rd_hold[p] !== want)
          fail($sformatf("hold %s for load %0d, expected %s", rd_hold[p].name(), s, want.name()));
        if (rd_info[p].age != age_t'(ld[s].age)) fail($sformatf("read port age for load %0d", s));
      end
      if (wb_serial[p] >= 0) begin
        bit want_valid;
        want_valid = !killed_now(wb_serial[p]);
        if (ld_perf[p].valid !== want_valid) begin
          fail($sformatf(
               "perform event %0b for load %0d, expected %0b",
               ld_perf[p].valid,
               wb_serial[p],
               want_valid
               ));
        end else if (want_valid && ld_perf[p].pos != ld[wb_serial[p]].pos) begin
          fail($sformatf("perform event position for load %0d", wb_serial[p]));
        end
      end else if (ld_perf[p].valid !== 1'b0) begin
        fail("perform event without a writeback");
      end
    end
    if (flush_valid) begin
      bit want_hit;
      want_hit = 0;
      foreach (lq_list[n]) want_hit |= killed_now(lq_list[n]);
      if (flush_hit !== want_hit) fail("flush hit");
      if (want_hit && flush_tail != ld[flush_serial].pos) fail("flush tail");
    end

    form_expectations();
    form_pin_expectation();
    exp_viol_valid_r = exp_viol_valid;
    exp_viol_age_r = exp_viol_age;
    exp_viol_serial_r = exp_viol_serial;
    exp_train_valid_r = exp_train_valid;
    exp_train_pc_r = exp_train_pc;
    exp_train_idx_r = exp_train_idx;
    update_model();
    exp_unperf = count_unperformed();
  endtask

  task automatic random_cycle(bit allow_new);
    int first_unretired;
    start_cycle();

    // The core answers a violation with a flush at its age
    if (checker_on && viol_valid) begin
      int s;
      s = serial_of_age(int'(viol_age));
      if (s >= 0 && !ld[s].retired && (pending_flush_serial < 0 || s < pending_flush_serial)) begin
        pending_flush_serial = s;
        pending_flush_delay  = $urandom_range(2);
      end
    end

    // Flush: a violation's, a faulted load at retirement, or a random one
    first_unretired = -1;
    foreach (lq_list[n]) begin
      if (!ld[lq_list[n]].retired) begin
        first_unretired = lq_list[n];
        break;
      end
    end
    if (pending_flush_serial >= 0) begin
      if (pending_flush_delay == 0) flush_serial = pending_flush_serial;
      else pending_flush_delay--;
    end
    if (flush_serial < 0 && first_unretired >= 0 && ld[first_unretired].fault &&
        ld[first_unretired].wb_cycle >= 0 && ld[first_unretired].wb_cycle <= cycle - 2) begin
      flush_serial = first_unretired;
    end
    if (flush_serial < 0 && first_unretired >= 0 && ($urandom_range(
            999
        ) < p_flush || force_flush >= 0)) begin
      int unretired[$];
      foreach (lq_list[n]) if (!ld[lq_list[n]].retired) unretired.push_back(lq_list[n]);
      flush_serial = force_flush >= 0 ? force_flush : unretired[$urandom_range(unretired.size()-1)];
    end
    force_flush = -1;
    if (flush_serial >= 0) begin
      flush_valid = 1'b1;
      flush_age   = age_t'(ld[flush_serial].age);
    end

    drive_pipes();
    drive_wb();
    retire_reports();
    drive_issue(allow_new || lq_list.size() > 0);

    // Dispatch, never in a flush cycle
    if (!flush_valid && group_lines.size() > 0) begin
      for (int k = 0; k < int'(DISP_SLOTS) && group_lines.size() > 0; k++) begin
        int s;
        s = next_serial;
        new_load(k);
        ld[s].ord = group_ords[0];
        ld[s].split = 0;
        ld[s].word[0] = (LINE_BASE >> 3) + longint'(group_lines[0] * 8) + longint'(s) % 64'd8;
        ld[s].mask[0] = 8'h01;
        ld[s].mask[1] = 8'h00;
        if (group_seconds.size() > 0) begin
          int second;
          second = group_seconds.pop_front();
          if (second >= 0) begin
            ld[s].split = 1;
            ld[s].mask[0] = 8'h80;
            ld[s].mask[1] = 8'h01;
            ld[s].word[0] = (LINE_BASE >> 3) + longint'(group_lines[0] * 8) +
                (second == group_lines[0] ? 3 : 7);
            ld[s].word[1] = second == group_lines[0] ? ld[s].word[0] + 1 :
                (LINE_BASE >> 3) + longint'(second * 8);
          end
        end
        ld[s].dep_wait = 0;
        ld[s].rel_wait = 0;
        alloc[k].info.ord = group_ords[0];
        alloc[k].info.size = ld[s].split ? SIZE_D : SIZE_B;
        alloc[k].rel_wait = 1'b0;
        alloc_dep[k].valid = 1'b0;
        void'(group_lines.pop_front());
        void'(group_ords.pop_front());
      end
    end else if (!flush_valid && allow_new && $urandom_range(99) < p_alloc) begin
      int n;
      int in_use;
      in_use = lq_list.size();
      n = $urandom_range(DISP_SLOTS);
      if (n > int'(LQ_ENTRIES) - in_use) n = int'(LQ_ENTRIES) - in_use;
      for (int k = 0; k < n; k++) new_load(k);
    end

    // Marks, store searches and re-execution requests
    if (force_mark > 0 || $urandom_range(99) < p_mark) begin
      mark_on = 1;
      mark_line = force_mark > 0 ? force_mark_line : line_addr_t'((LINE_BASE >> 6) + longint'($urandom_range(
          LINES - 1)));
      mark.valid = 1'b1;
      mark.line = mark_line;
      marks_sent++;
    end
    force_mark = 0;
    if ($urandom_range(99) < p_search && sq_count(sq_head_m, sq_tail_m) > 0) begin
      search_on = 1;
      search_pos = sq_next(sq_head_m, $urandom_range(sq_count(sq_head_m, sq_tail_m) - 1));
      search_word = pick_word();
      search_mask = 8'h01 << $urandom_range(7);
      viol_search.valid = 1'b1;
      viol_search.sq_pos = search_pos;
      viol_search.word_addr = word_addr_t'(search_word);
      viol_search.mask = search_mask;
      viol_search.last = 1'b1;
    end
    if (reexec_ready && (force_reexec >= 0 || $urandom_range(99) < p_reexec)) begin
      int unretired[$];
      foreach (lq_list[n])
      if (!ld[lq_list[n]].retired && !killed_now(lq_list[n])) unretired.push_back(lq_list[n]);
      reexec_on = 1;
      reexec.valid = 1'b1;
      if (force_reexec >= 0) begin
        reexec_from = force_reexec;
        reexec.pos  = ld[force_reexec].pos;
      end else if (unretired.size() == 0 || $urandom_range(7) == 0) begin
        reexec_from = next_serial;
        reexec.pos  = tail_pos;
      end else begin
        reexec_from = unretired[$urandom_range(unretired.size()-1)];
        reexec.pos  = ld[reexec_from].pos;
      end
      reexec_sent++;
    end
    force_reexec = -1;

    // Retire: performed loads from the second cycle after their writeback,
    // never past a violation that waits for its flush, never in a flush cycle
    begin
      int stop;
      int n_retire;
      stop = -1;
      n_retire = 0;
      foreach (lq_list[n]) begin
        int s;
        s = lq_list[n];
        if (ld[s].retired) continue;
        if (flush_valid || ld[s].wb_cycle < 0 || ld[s].wb_cycle > cycle - 2 || ld[s].fault ||
            (pending_flush_serial >= 0 && s >= pending_flush_serial) || n_retire >= 3 ||
            $urandom_range(
                7
            ) == 0) begin
          stop = s;
          break;
        end
        n_retire++;
      end
      retire_age = age_t'(stop >= 0 ? ld[stop].age : next_age);
    end

    drive_store_levels();
    finish_cycle();

    // Every load performs in bounded time
    foreach (lq_list[n]) begin
      if (ld[lq_list[n]].wb_cycle < 0 && cycle - ld[lq_list[n]].alloc_cycle > WATCHDOG_CYCLES) begin
        fail($sformatf("load %0d has not performed after %0d cycles", lq_list[n], WATCHDOG_CYCLES));
        $fatal(1, "tb_load_queue: hang");
      end
    end
  endtask

  //--------------------------------------------------------------------
  // Directed cases
  //--------------------------------------------------------------------

  task automatic set_knobs(bit quiet);
    directed = quiet;
    p_alloc = quiet ? 0 : 60;
    p_mark = quiet ? 0 : 6;
    p_search = quiet ? 0 : 8;
    p_reexec = quiet ? 0 : 2;
    p_flush = quiet ? 0 : 4;
    p_acquire = quiet ? 0 : 12;
    p_split = quiet ? 0 : 10;
    p_dep = quiet ? 0 : 10;
    p_rel = quiet ? 0 : 5;
    p_sleep = quiet ? 0 : 10;
  endtask

  task automatic quiet_cycles(int n);
    repeat (n) random_cycle(0);
  endtask

  // Issue a load and run until the cycle of its writeback has been driven
  task automatic perform(int s);
    if (!ld.exists(s)) begin
      fail($sformatf("directed load %0d is gone", s));
      return;
    end
    want_issue = s;
    for (int i = 0; i < 20 && ld[s].wb_cycle < 0; i++) random_cycle(0);
    if (ld[s].wb_cycle < 0) fail($sformatf("directed load %0d never wrote back", s));
  endtask

  task automatic send_mark(int line);
    force_mark = 1;
    force_mark_line = line_addr_t'((LINE_BASE >> 6) + longint'(line));
    random_cycle(0);
  endtask

  task automatic dispatch_group(input int lines[$], input ord_class_e ords[$], output int first);
    first = next_serial;
    group_lines = lines;
    group_ords = ords;
    while (group_lines.size() > 0) random_cycle(0);
  endtask

  // Younger marked loads to the line re-execute when an older load to that
  // line performs. Unmarked loads, loads to another line and older loads do
  // not.
  task automatic directed_same_line();
    int a;
    dispatch_group('{0, 0, 1, 0, 2}, '{ORD_NONE, ORD_NONE, ORD_NONE, ORD_NONE, ORD_NONE}, a);
    // a+1, a+2 (other line), a+3 perform first, then line 0 is marked
    perform(a + 1);
    perform(a + 2);
    perform(a + 3);
    quiet_cycles(2);
    send_mark(0);
    quiet_cycles(1);
    // A younger load to another line performs: nothing to report
    perform(a + 4);
    explicit_serial = -1;
    explicit_tag = "younger load on another line";
    quiet_cycles(2);
    // The oldest load performs on line 0: a+1 is the oldest marked younger one
    perform(a);
    explicit_serial = a + 1;
    explicit_tag = "same line";
    quiet_cycles(6);
    drain_all();
  endtask

  // Split loads compare the lines of their halves. Each group below holds
  // marked younger loads on lines the writeback does not touch, which the
  // search must pass over. A second line of -1 is a plain load, the line
  // itself a split load within it, and another line the next half of a
  // crossing load (an unrelated one, as when the load crosses a page).
  task automatic split_case(input int lines[$], input int seconds[$], input int marks[$],
                            input int want, input string tag);
    int a;
    ord_class_e ords[$];
    foreach (lines[n]) ords.push_back(ORD_NONE);
    group_seconds = seconds;
    dispatch_group(lines, ords, a);
    for (int n = 1; n < lines.size(); n++) perform(a + n);
    quiet_cycles(2);
    foreach (marks[n]) send_mark(marks[n]);
    quiet_cycles(1);
    perform(a);
    explicit_serial = want < 0 ? -1 : a + want;
    explicit_tag = tag;
    quiet_cycles(6);
    drain_all();
  endtask

  task automatic directed_split_lines();
    split_case('{0, 2, 2, 1}, '{1, -1, 2, -1}, '{1, 2}, 3, "second line of a crossing writeback");
    split_case('{2, 1, 2}, '{3, -1, -1}, '{1, 2}, 2, "first line of a crossing writeback");
    split_case('{1, 2, 0}, '{-1, 2, 1}, '{1, 2}, 2, "second half of a crossing load");
    split_case('{0, 2, 3}, '{-1, -1, 0}, '{2, 3}, 2, "crossing load marked through its other half");
    split_case('{0, 2, 2}, '{1, 2, 3}, '{2, 3}, -1, "split loads on lines of no writeback half");
  endtask

  // A crossing load sleeps at the head behind an atomic for 40 cycles, so the
  // head pin holds both of its lines, once on the next line and once on an
  // unrelated one
  task automatic directed_split_head();
    int seconds[2] = '{1, 3};
    head_hold = 1;
    for (int k = 0; k < 2; k++) begin
      int a;
      while (sq_count(sq_head_m, sq_tail_m) < 2) random_cycle(0);
      group_seconds = '{seconds[k]};
      dispatch_group('{0}, '{ORD_NONE}, a);
      force_atomic = 1;
      force_atomic_pos = sq_head_m;
      want_issue = a;
      random_cycle(0);
      head_step_cycle = cycle + 5 + 40;
      for (int i = 0; i < 60 && ld[a].replay_cycle < 0; i++) random_cycle(0);
      if (ld[a].replay_cycle < 0) fail("crossing load at the head never replayed");
      drain_all();
    end
    head_hold = 0;
  endtask

  // An older marked load is left alone when a younger load to its line
  // performs
  task automatic directed_older_marked();
    int a;
    dispatch_group('{0, 0}, '{ORD_NONE, ORD_NONE}, a);
    perform(a);
    quiet_cycles(1);
    send_mark(0);
    perform(a + 1);
    explicit_serial = -1;
    explicit_tag = "older marked load";
    quiet_cycles(3);
    drain_all();
  endtask

  // An acquire re-executes younger marked loads on any line. A plain load
  // on a third line does not.
  task automatic directed_acquire();
    int a;
    dispatch_group('{3, 0, 1, 3, 0, 1},
                   '{ORD_NONE, ORD_NONE, ORD_NONE, ORD_ACQ_SC, ORD_NONE, ORD_NONE}, a);
    perform(a + 1);
    perform(a + 2);
    perform(a + 4);
    perform(a + 5);
    quiet_cycles(1);
    send_mark(0);
    send_mark(1);
    perform(a);
    explicit_serial = -1;
    explicit_tag = "plain load on an unmarked line";
    quiet_cycles(1);
    perform(a + 3);
    explicit_serial = a + 4;
    explicit_tag = "acquire";
    quiet_cycles(6);
    drain_all();
  endtask

  // The ordering unit asks for re-execution from a queue position. The
  // oldest load stays unperformed, so the others cannot retire meanwhile.
  task automatic directed_reexec();
    int a;
    dispatch_group('{3, 0, 1, 2}, '{ORD_NONE, ORD_NONE, ORD_NONE, ORD_NONE}, a);
    perform(a + 1);
    perform(a + 2);
    perform(a + 3);
    quiet_cycles(1);
    send_mark(1);
    force_reexec = a + 3;
    random_cycle(0);
    explicit_serial = -1;
    explicit_tag = "re-execution behind the marked load";
    force_reexec = a + 1;
    random_cycle(0);
    explicit_serial = a + 2;
    explicit_tag = "re-execution";
    quiet_cycles(6);
    perform(a);
    drain_all();
  endtask

  // A load sleeps behind an atomic at the store queue head and replays two
  // cycles after the later of its report and the head passing the atomic:
  // the head passes it before the report, in the report's cycle, one cycle
  // later or several cycles later.
  task automatic directed_atomic_wait();
    int delays[4] = '{-2, 0, 1, 5};
    head_hold = 1;
    for (int k = 0; k < 4; k++) begin
      int a;
      int rc;
      int want;
      while (sq_count(sq_head_m, sq_tail_m) < 2) random_cycle(0);
      dispatch_group('{0}, '{ORD_NONE}, a);
      force_atomic = 1;
      force_atomic_pos = sq_head_m;
      want_issue = a;
      random_cycle(0);
      rc = cycle + 4;
      head_step_cycle = rc + delays[k];
      for (int i = 0; i < 16 && ld[a].replay_cycle < 0; i++) random_cycle(0);
      want = (head_step_cycle > rc ? head_step_cycle : rc) + 2;
      if (ld[a].replay_cycle != want) begin
        fail($sformatf(
             "atomic wait, head step %0d cycles after the report: replay in cycle %0d, expected %0d",
             delays[k],
             ld[a].replay_cycle,
             want
             ));
      end
      drain_all();
    end
    head_hold = 0;
  endtask

  // While the head load waits for a fill buffer or a walk slot, a younger
  // load that waits for one too sleeps on while only one is free, until the
  // head has replayed and reported. With two free both wake.
  task automatic set_free(bit walk, int free);
    if (walk) begin
      tlb_miss_busy = PTW_SLOTS'({PTW_SLOTS{1'b1}} << free);
    end else begin
      fb_full  = free == 0;
      fb_spare = free >= 2;
    end
  endtask

  task automatic directed_head_reserve(bit walk, bit two_free);
    int a;
    int b;
    string what;
    what = $sformatf("%s, %0d free", walk ? "walk slot" : "fill buffer", two_free ? 2 : 1);
    set_free(walk, 0);
    dispatch_group('{0, 1}, '{ORD_NONE, ORD_NONE}, a);
    b = a + 1;
    force_full = walk ? WAIT_TLB_FULL : WAIT_FB_FULL;
    want_issue = a;
    random_cycle(0);
    want_issue = b;
    random_cycle(0);
    for (int i = 0; i < 10 && (ld[a].in_pipe || ld[b].in_pipe); i++) random_cycle(0);
    force_full = WAIT_NONE;
    random_cycle(0);
    if (!ld[a].sleeping || !ld[b].sleeping) fail($sformatf("%s: loads not asleep", what));
    if (head_walk_wait !== walk || head_fb_wait !== !walk) begin
      fail($sformatf("%s: head waits for a buffer %b, for a walk slot %b", what, head_fb_wait,
                     head_walk_wait));
    end

    set_free(walk, two_free ? 2 : 1);
    for (int i = 0; i < 30 && (ld[a].wb_cycle < 0 || ld[b].replay_cycle < 0); i++) begin
      random_cycle(0);
    end
    if (ld[a].replay_cycle < 0 || ld[b].replay_cycle < 0) begin
      fail($sformatf("%s: head replay in cycle %0d, younger load's in %0d", what,
                     ld[a].replay_cycle, ld[b].replay_cycle));
    end else if (two_free && ld[b].replay_cycle >= ld[a].replay_cycle + 4) begin
      fail($sformatf("%s: younger load replayed in cycle %0d, after the head's report in %0d",
                     what, ld[b].replay_cycle, ld[a].replay_cycle + 4));
    end else if (!two_free && ld[b].replay_cycle <= ld[a].replay_cycle + 4) begin
      fail($sformatf("%s: younger load replayed in cycle %0d, before the head's report in %0d",
                     what, ld[b].replay_cycle, ld[a].replay_cycle + 4));
    end
    set_free(walk, PTW_SLOTS);
    drain_all();
    if (head_walk_wait !== 1'b0 || head_fb_wait !== 1'b0) begin
      fail($sformatf("%s: head wait left on", what));
    end
  endtask

  // A walk slot refused to the head in stage 1 raises the walk flag before
  // the report, and the report of a plain finish drops it
  task automatic directed_walk_refusal();
    int a;
    bit seen;
    dispatch_group('{0}, '{ORD_NONE}, a);
    want_issue = a;
    random_cycle(0);
    random_cycle(0);
    head_no_walk = 1'b1;
    random_cycle(0);
    head_no_walk = 1'b0;
    seen = 0;
    for (int i = 0; i < 3; i++) begin
      random_cycle(0);
      seen |= head_walk_wait === 1'b1;
    end
    if (!seen) fail("walk slot refused to the head: no walk flag before the report");
    drain_all();
    if (head_walk_wait !== 1'b0) fail("walk flag left on after the head's report");
  endtask

  task automatic drain_all();
    for (int i = 0; i < 400 && lq_list.size() > 0; i++) random_cycle(0);
    if (lq_list.size() > 0) fail("directed loads never left the queue");
  endtask

  //--------------------------------------------------------------------
  // Reset
  //--------------------------------------------------------------------

  task automatic reset_model();
    ld.delete();
    lq_list.delete();
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      pipe_ops[p].delete();
      wb_ops[p].delete();
      half1_busy[p] = -1;
    end
    tail_pos = '0;
    pending_flush_serial = -1;
    pending_flush_delay = 0;
    exp_viol_valid_r = 0;
    exp_train_valid_r = 0;
    exp_unperf = 0;
    for (int h = 0; h < 2; h++) exp_pin_valid_r[h] = 0;
    explicit_serial = -2;
    want_issue = -1;
    force_mark = 0;
    force_reexec = -1;
    force_flush = -1;
    force_atomic = 0;
    force_full = WAIT_NONE;
    head_hold = 0;
    head_step_cycle = -1;
  endtask

  task automatic do_reset();
    @(posedge clk);
    #1;
    clear_inputs();
    checker_on = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_model();
    retire_age = age_t'(next_age);
    #1;
    if (reexec_ready !== 1'b0) fail("re-execution ready in the first cycle after reset");
    if (viol_valid !== 1'b0 || unperf_cnt != 0 || replay[0].valid !== 1'b0)
      fail("outputs after reset");
    checker_on = 1;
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
    next_serial = 0;
    next_age = 0;
    sq_head_m = '0;
    sq_tail_m = '0;
    st_addr_known = '0;
    viol_reports = 0;
    viol_same_line = 0;
    viol_acquire = 0;
    viol_reexec = 0;
    viol_store = 0;
    marks_sent = 0;
    holds_seen = 0;
    performed_loads = 0;
    reexec_sent = 0;
    atomic_sleeps = 0;
    atomic_report_wakes = 0;
    pin_cycles = 0;
    pin_second_cycles = 0;
    pin_dropped = 0;
    line_crossings = 0;
    page_crossings = 0;
    second_line_hits = 0;
    checker_on = 0;
    clear_inputs();
    sq_head = '0;
    sq_addr_valid = '1;
    sq_data_valid = '1;
    tlb_miss_busy = '0;
    fb_busy = '0;
    fb_full = 1'b0;
    fb_spare = 1'b1;
    head_no_walk = 1'b0;
    retire_age = '0;
    rst_n = 1'b0;
    reset_model();
    repeat (3) @(posedge clk);
    do_reset();
    // The second cycle after reset: ready is up
    set_knobs(1);
    random_cycle(0);

    directed_same_line();
    directed_older_marked();
    directed_acquire();
    directed_reexec();
    directed_atomic_wait();
    for (int k = 0; k < 4; k++) directed_head_reserve(k[0], k[1]);
    directed_walk_refusal();

    set_knobs(0);
    for (int i = 0; i < int'(RANDOM_CYCLES); i++) begin
      if (i == int'(RANDOM_CYCLES) / 2) begin
        do_reset();
      end
      random_cycle(1);
    end

    // Quiesce
    set_knobs(0);
    p_flush = 0;
    for (int i = 0; i < 4000 && lq_list.size() > 0; i++) random_cycle(0);
    if (lq_list.size() > 0) fail($sformatf("%0d loads never left the queue", lq_list.size()));

    // Split loads last, so that the random traffic draws as it did before
    set_knobs(1);
    directed_split_lines();
    directed_split_head();

    $display(
        "tb_load_queue: %0d cycles, %0d loads performed, %0d marks, %0d holds, %0d re-execution requests",
        cycle, performed_loads, marks_sent, holds_seen, reexec_sent);
    $display(
        "tb_load_queue: %0d violations: %0d store, %0d same line, %0d acquire, %0d re-execution",
        viol_reports, viol_store, viol_same_line, viol_acquire, viol_reexec);
    $display("tb_load_queue: %0d sleeps behind an atomic, %0d of them woken at the report",
             atomic_sleeps, atomic_report_wakes);
    $display("tb_load_queue: head pin on %0d cycles, second line on %0d, off while held %0d",
             pin_cycles, pin_second_cycles, pin_dropped);
    $display("tb_load_queue: %0d crossing loads with half 1 on an unrelated line, %0d same-line hits through a second line",
             page_crossings, second_line_hits);
    if (performed_loads < 2000 || viol_same_line < 10 || viol_acquire < 10 || viol_reexec < 10 ||
        viol_store < 10 || holds_seen < 50 || atomic_sleeps < 50 || atomic_report_wakes < 5 ||
        pin_cycles < 1000 || pin_second_cycles < 50 || second_line_hits < 5) begin
      fail("random traffic too thin to mean anything");
    end
    if (errors != 0) $fatal(1, "tb_load_queue: %0d errors", errors);
    $display("tb_load_queue: PASS");
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
