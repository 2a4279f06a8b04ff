// Random and directed tests of sp_dcache against a line-level model of the cache
//
// The testbench plays the load pipes, the miss unit and the store drain.
// The model holds the lines the cache should contain, with their state and
// data, and the line images from before each drain that is not yet done (a
// load may see any of those values in the drain's bytes). The design picks victims; the model checks
// each victim (present, in the install's set, not pinned, evicted only from
// a full set, dirty data equal to the model) and then follows it. Snoops
// are checked against the model's line at the snoop's P0, and every cycle's
// mark against the snoop state changes and victims the model expects. The
// testbench also plays the atomics unit: LR, SC and AMO are checked at their
// P4 answer against the model's line at their P0 and a reference of the AMO
// arithmetic, and their ownership misses go through the same installs. The
// miss unit may refuse an ownership request (+refuse=<percent>), and the
// drain or atomic then comes back for a new lookup. Fills may come from
// prefetches: the model keeps each line's prefetched bit and expects the
// first demand hit to report it, and some loads go as prefetch probes, which
// read no bank and are refused only while the line pipe has the arrays.
// The bench also checks the order of installs and snoops at P0, the port
// rules between snoops and array writers, the warning of whole-line writes,
// and which load wins a bank when one of them is the head load.
// Testbench integers index small arrays, so their upper bits go unused
/* verilator lint_off UNUSEDSIGNAL */
module tb_dcache
  import sp_lsu_pkg::*;
#(
    parameter int unsigned L1_KIB   = 64,
    parameter int unsigned L1_WAYS  = 4,
    parameter int unsigned LD_PIPES = 2,
    parameter int unsigned SNOOP_ENTRIES = 4,
    parameter int unsigned FILL_BUFFERS = 16
);

  localparam int unsigned SETS = L1_KIB * 1024 / LINE_BYTES / L1_WAYS;
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned TAG_BITS = LINE_ADDR_W - SET_BITS;
  localparam int unsigned WC_IDS = 8;
  localparam int unsigned WATCHDOG = 2000;

  // Ops that P0 took in one cycle, as bits of a log entry
  localparam int TOOK_SNOOP = 1;
  localparam int TOOK_DIRTY_SNOOP = 2;
  localparam int TOOK_INSTALL = 4;
  localparam int TOOK_LINE_INSTALL = 8;
  localparam int TOOK_ATOMIC = 16;
  localparam int TOOK_WRITING_ATOMIC = 32;

  typedef enum int {
    JOB_FILL,
    JOB_GETM,
    JOB_UPGRADE
  } job_kind_e;

  typedef struct {
    mesi_e      state;
    line_data_t data;
    int         way;
    bit         pf;
  } model_line_t;

  typedef struct {
    job_kind_e    kind;
    install_req_t req;
    int           wc;
    int           pin_delay;
  } install_job_t;

  typedef struct {
    install_job_t job;
    int           set_lines;
    bit           evicted;
    line_addr_t   victim;
    int           accept_cycle;
    bit           held;
    line_addr_t   held_line;
  } install_flight_t;

  typedef enum int {
    WC_IDLE,
    WC_READY,
    WC_SENT,
    WC_WRITTEN,
    WC_OWNERSHIP
  } wc_phase_e;

  typedef struct {
    wc_phase_e     phase;
    drain_req_t    req;
    drain_result_e expected;
    int            since;
  } wc_slot_t;

  // A snoop in the line pipe and the answer the model expects at its P4
  typedef struct {
    bit         valid;
    line_addr_t line;
    bit         invalidate;
    int         answer_cycle;
    bit         hit;
    bit         dirty;
    mesi_e      new_state;
    line_data_t data;
  } snoop_flight_t;

  // An atomic in the line pipe and the answer the model expects at its P4
  typedef struct {
    bit             valid;
    atomic_req_t    req;
    int             answer_cycle;
    bit             hit;
    int             way;
    atomic_result_e expected;
    bit             writes;
    bit             kill;
    xdata_t         old_word;
    xdata_t         new_word;
  } atomic_flight_t;

  typedef struct {
    bit         valid;
    line_addr_t line;
    int         bank;
    bit         present;
    xdata_t     word;
    xdata_t     earlier[4];
    int         earlier_count;
    bit         probe;
    bit         pf;
  } load_snap_t;

  logic                        clk;
  logic                        rst_n;

  dc_ld_req_t   [LD_PIPES-1:0] ld_req;
  logic         [LD_PIPES-1:0] ld_grant;
  logic         [LD_PIPES-1:0] ld_s2_valid;
  tag_t         [LD_PIPES-1:0] ld_s2_tag;
  dc_ld_rsp_t   [LD_PIPES-1:0] ld_rsp;
  logic         [         1:0] line_wr_soon;
  logic                        head_split_wait;
  install_req_t                install;
  logic                        install_ready;
  logic                        install_no_way;
  logic                        install_done_valid;
  fb_id_t                      install_done_id;
  evict_t                      evict;
  pin_t         [  FB_MAX-1:0] pin;
  head_pin_t    [         1:0] head_pin;
  drain_req_t                  drain;
  logic                        drain_ready;
  drain_rsp_t                  drain_rsp;
  logic                        drain_done_valid;
  wc_id_t                      drain_done_id;
  snoop_req_t                  snoop;
  logic                        snoop_ready;
  snoop_rsp_t                  snoop_rsp;
  snp_hold_t                   snp_hold;
  // Read by the snoop queue, which this bench stands in for
  snp_hold_t [(SNOOP_ENTRIES > 2 ? 2 : 1)-1:0] drain_holds;
  line_mark_t                  mark;
  atomic_req_t                 atomic;
  logic                        atomic_ready;
  logic                        atomic_resv;
  logic                        atomic_kill;
  atomic_rsp_t                 atomic_rsp;
  logic         [   FB_ID_W:0] install_now;
  logic                        drain_own_ack;
  logic                        atomic_own_ack;
  bit                          drain_refuse;
  bit                          atomic_refuse;
  logic                        drain_own_refuse;
  logic                        atomic_own_refuse;

  // The model's miss unit answers an ownership request in the cycle of the
  // drain's P3 or the atomic's P4 answer, and may refuse it. A request that
  // the cache refuses itself never reaches it.
  assign drain_own_ack = drain_rsp.valid && drain_rsp.result != DRAIN_WRITTEN && !drain_refuse
      && !drain_own_refuse;
  assign atomic_own_ack = atomic_rsp.valid && !atomic_rsp.killed
      && atomic_rsp.result inside {ATOMIC_NEED_GETM, ATOMIC_NEED_UPGRADE} && !atomic_refuse
      && !atomic_own_refuse;

  sp_dcache #(
      .L1_KIB  (L1_KIB),
      .L1_WAYS (L1_WAYS),
      .LD_PIPES     (LD_PIPES),
      .SNOOP_ENTRIES(SNOOP_ENTRIES),
      .FILL_BUFFERS (FILL_BUFFERS)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_ld_req            (ld_req),
      .o_ld_grant          (ld_grant),
      .i_ld_s2_valid       (ld_s2_valid),
      .i_ld_s2_tag         (ld_s2_tag),
      .o_ld_rsp            (ld_rsp),
      .o_line_wr_soon      (line_wr_soon),
      .i_head_split_wait   (head_split_wait),
      .i_install           (install),
      .o_install_ready     (install_ready),
      .o_install_no_way    (install_no_way),
      .o_install_done_valid(install_done_valid),
      .o_install_done_id   (install_done_id),
      .o_install_now       (install_now),
      .o_evict             (evict),
      .i_pin               (pin),
      .i_head_pin          (head_pin),
      .i_drain             (drain),
      .o_drain_ready       (drain_ready),
      .o_drain_rsp         (drain_rsp),
      .o_drain_done_valid  (drain_done_valid),
      .o_drain_done_id     (drain_done_id),
      .i_drain_own_ack     (drain_own_ack),
      .o_drain_own_refuse  (drain_own_refuse),
      .i_snoop             (snoop),
      .o_snoop_ready       (snoop_ready),
      .o_snoop_rsp         (snoop_rsp),
      .i_snp_hold          (snp_hold),
      .o_drain_holds       (drain_holds),
      .i_atomic            (atomic),
      .o_atomic_ready      (atomic_ready),
      .i_atomic_resv       (atomic_resv),
      .i_atomic_kill       (atomic_kill),
      .o_atomic_rsp        (atomic_rsp),
      .i_atomic_own_ack    (atomic_own_ack),
      .o_atomic_own_refuse (atomic_own_refuse),
      .o_mark              (mark)
  );

  // Model and testbench state
  model_line_t                  cache              [line_addr_t];
  line_data_t                   memory             [line_addr_t];
  bit                           line_busy          [line_addr_t];
  int                           line_drains        [line_addr_t];
  line_data_t                   line_before        [line_addr_t] [$];
  line_addr_t                   pool               [          $];
  install_job_t                 install_queue      [          $];
  install_flight_t              install_flight     [     FB_MAX];
  bit                           fb_used            [     FB_MAX];
  bit                           install_presenting;
  int                           install_wait;
  int unsigned                  install_rotations;
  wc_slot_t                     wc                 [     WC_IDS];
  int                           wc_presenting;
  load_snap_t                   snap               [   LD_PIPES];
  int                           pin_wait           [     FB_MAX];

  // Directed cases: upgrades whose UpgradeAck is held back, an expected
  // victim, and a probe cycle in which an op must be refused
  bit                           hold_line          [line_addr_t];
  install_job_t                 held_jobs          [          $];
  bit                           victim_expected;
  line_addr_t                   victim_line;
  bit                           victim_seen;
  int                           probe_cycle;
  bit                           probe_drain;
  int unsigned                  probes_refused;
  int unsigned                  directed_cases;

  // Snoops and marks
  bit                           allow_snoops;
  bit                           snoop_presenting;
  snoop_req_t                   snoop_next;
  snoop_flight_t                snoop_flight;
  snoop_flight_t                snoop_flights   [$];
  int                           snoop_percent;
  int unsigned                  snoops_overlapped;
  line_addr_t                   mark_expect        [int];
  int unsigned                  snoops_done;
  int unsigned                  snoops_dirty;
  int unsigned                  snoops_refused;
  int unsigned                  installs_taken;
  int unsigned                  marks_seen;
  int unsigned                  snoops_clean;
  int unsigned                  snoops_missed;
  int unsigned                  snoop_data_checks;
  int unsigned                  upgrades_lost;

  // Answer slots of the snoop queue, each free from the cycle it holds. A
  // directed case may keep every slot busy.
  int                           slot_free_at       [           4];
  bit                           slots_blocked;
  int unsigned                  slot_wait_cycles;

  // Order at P0: installs taken while the offered snoop could go, and snoops
  // taken since the last install while an install with an open way was
  // offered, with their largest counts. The bench sends a waiting install to
  // the back of its queue, so the second count runs across the installs
  // that take turns in the register.
  int unsigned                  snoop_passes;
  int unsigned                  install_passes;
  int unsigned                  snoop_passes_most;
  int unsigned                  install_passes_most;
  int unsigned                  snoops_in_groups;

  // What P0 took in recent cycles, by cycle, for the port rules, the line
  // write warnings and loads beside clean snoops
  int                           p0_taken           [int];
  int unsigned                  port_rule_checks;
  int unsigned                  line_writes_warned;
  int unsigned                  loads_beside_snoops;
  int unsigned                  load_refusals      [int];
  bit                           watch_refusals;

  // Atomics and the snoop hold
  bit                           allow_atomics;
  bit                           atomic_presenting;
  atomic_req_t                  atomic_next;
  bit                           atomic_next_resv;
  bit                           atomic_next_kill;
  bit                           atomic_owning;
  atomic_flight_t               atomic_flight;
  atomic_result_e               atomic_results     [          $];
  bit                           atomic_killed_log  [          $];
  line_addr_t                   snoop_hold_line;
  int                           snoop_hold_left;
  logic            [ FB_ID_W:0] install_now_q;
  int unsigned                  atomics_done       [          3];
  int unsigned                  atomics_written;
  int unsigned                  atomics_killed;
  int unsigned                  atomics_refused;
  int unsigned                  atomic_owns;
  int unsigned                  sc_fails;
  int unsigned                  held_snoop_cycles;

  // Refused ownership requests: a random share of them, or every one while
  // a directed case keeps the miss unit out of fill buffers. The first
  // ownership answer of each drain and of the atomic after a case clears
  // its cycle is kept, with whether the request was taken.
  int                           refuse_percent;
  bit                           refuse_all;
  int unsigned                  drains_own_refused;
  int unsigned                  atomics_own_refused;
  int unsigned                  wc_refusals        [     WC_IDS];
  // Requests that the cache refused itself, because their Upgrade would have
  // pinned the last open way of the set
  int unsigned                  cache_refused_drains;
  int unsigned                  cache_refused_atomics;
  int unsigned                  wc_owns            [     WC_IDS];
  int unsigned                  atomic_refusals;
  int                           wc_answer_cycle    [     WC_IDS];
  bit                           wc_answer_taken    [     WC_IDS];
  int                           atomic_answer_cycle;
  bit                           atomic_answer_taken;
  line_addr_t                   watch_line;
  bit                           installed          [line_addr_t];
  int                           watch_presented;
  int unsigned                  refusal_cases;
  int unsigned                  refusal_longest_install;

  int unsigned                  cycle;
  int unsigned                  errors;
  int unsigned                  checks;
  int unsigned                  last_progress;
  int                           seed;

  // Traffic knobs of the current phase
  bit                           allow_fills;
  bit                           allow_drains;
  int                           load_percent;
  int                           conflict_percent;
  bit                           hot_banks;
  bit                           run;
  bit                           sweep_valid;
  line_addr_t                   sweep_line;
  logic            [BANK_W-1:0] sweep_bank;
  bit                           sweep_granted;
  int                           probe_percent;
  int                           prefetch_percent;
  int                           head_percent;
  int unsigned                  head_pairs         [           2];

  // Loads of the directed cases, one per pipe
  bit                           direct_valid       [   LD_PIPES];
  line_addr_t                   direct_line        [   LD_PIPES];
  bit                           direct_probe       [   LD_PIPES];
  bit                           direct_granted     [   LD_PIPES];
  bit                           victim_load_armed;
  bit                           victim_load_sent;
  bit                           victim_load_granted;

  // Prefetched lines and probes
  int unsigned                  pf_installs;
  int unsigned                  pf_firsts;
  int unsigned                  pf_first_pairs;
  int unsigned                  pf_evicted;
  int unsigned                  pf_snoop_lost;
  int unsigned                  pf_snoop_kept;
  int unsigned                  pf_probes;
  int unsigned                  pf_probes_lost;
  int unsigned                  pf_probe_hits;
  int unsigned                  pf_probe_misses;
  int unsigned                  pf_probe_pairs;

  // Counters
  int unsigned                  load_requests;
  int unsigned                  load_grants;
  int unsigned                  drains_accepted;
  int unsigned                  drains_written;
  int unsigned                  upgrades;
  int unsigned                  getms;
  int unsigned                  evictions;

  // Head load pins of the random phases. A line is protected once a fill
  // of it was taken while its pin stood, and may then leave only while an
  // Upgrade, a hold or an atomic may close the other ways.
  bit                           head_pin_on;
  int                           head_pin_left;
  int                           head_pin_start     [           2];
  bit                           head_protected     [           2];
  int                           hard_pin_cycle;
  int unsigned                  head_pins;
  int unsigned                  head_protected_installs;
  int unsigned                  head_yields;
  int unsigned                  dirty_evictions;
  int unsigned                  resets;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [SET_BITS-1:0] set_of(line_addr_t line);
    return line[SET_BITS-1:0];
  endfunction

  function automatic line_data_t random_line();
    /* verilator no_inline_task */
    line_data_t data;
    for (int i = 0; i < int'(LINE_W / 32); i++) begin
      data[32*i+:32] = $urandom();
    end
    return data;
  endfunction

  function automatic line_data_t memory_line(line_addr_t line);
    if (!memory.exists(line)) begin
      memory[line] = random_line();
    end
    return memory[line];
  endfunction

  function automatic line_data_t merge_line(line_data_t old_data, line_data_t new_data,
                                            line_mask_t mask);
    /* verilator no_inline_task */
    line_data_t result;
    for (int i = 0; i < int'(LINE_BYTES); i++) begin
      result[8*i+:8] = mask[i] ? new_data[8*i+:8] : old_data[8*i+:8];
    end
    return result;
  endfunction

  function automatic int lines_in_set(logic [SET_BITS-1:0] set);
    int count = 0;
    foreach (cache[line]) begin
      if (set_of(line) == set) count++;
    end
    return count;
  endfunction

  function automatic bit pinned_line(line_addr_t line);
    foreach (install_flight[f]) begin
      if (fb_used[f] && install_flight[f].job.kind == JOB_UPGRADE
          && install_flight[f].job.req.line == line) begin
        return 1'b1;
      end
    end
    foreach (install_queue[i]) begin
      if (install_queue[i].kind == JOB_UPGRADE && install_queue[i].req.line == line) begin
        return 1'b1;
      end
    end
    foreach (held_jobs[i]) begin
      if (held_jobs[i].req.line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // A random drain: one to three aligned stores in one line
  function automatic drain_req_t random_drain(line_addr_t line, int id);
    /* verilator no_inline_task */
    drain_req_t req;
    int stores = $urandom_range(1, 3);
    req = '0;
    req.valid = 1'b1;
    req.wc_id = wc_id_t'(id);
    req.line = line;
    req.data = random_line();
    for (int s = 0; s < stores; s++) begin
      int size = $urandom_range(0, 3);
      int bytes = 1 << size;
      int offset = $urandom_range(0, LINE_BYTES / bytes - 1) * bytes;
      for (int i = 0; i < bytes; i++) req.mask[offset+i] = 1'b1;
    end
    return req;
  endfunction

  function automatic int free_fb();
    for (int f = 0; f < int'(FB_MAX); f++) begin
      if (!fb_used[f]) return f;
    end
    return -1;
  endfunction

  function automatic logic [63:0] unsigned_part(longint value, mem_size_e size);
    logic [63:0] bits = value;
    return (size == SIZE_D) ? bits : {32'h0, bits[31:0]};
  endfunction

  // The word an LR, SC or AMO leaves, from the RISC-V definitions
  function automatic xdata_t atomic_reference(atomic_req_t req, xdata_t old_word);
    bit high = req.size == SIZE_W && req.mask[4];
    longint a;
    longint b;
    longint r;
    xdata_t result = old_word;
    if (req.size == SIZE_D) begin
      a = longint'(old_word);
      b = longint'(req.data);
    end else begin
      a = longint'(signed'(high ? old_word[63:32] : old_word[31:0]));
      b = longint'(signed'(high ? req.data[63:32] : req.data[31:0]));
    end
    case (req.amo_op)
      AMO_ADD:  r = a + b;
      AMO_XOR:  r = a ^ b;
      AMO_AND:  r = a & b;
      AMO_OR:   r = a | b;
      AMO_MIN:  r = (a < b) ? a : b;
      AMO_MAX:  r = (a > b) ? a : b;
      AMO_MINU: r = (unsigned_part(a, req.size) < unsigned_part(b, req.size)) ? a : b;
      AMO_MAXU: r = (unsigned_part(a, req.size) > unsigned_part(b, req.size)) ? a : b;
      default:  r = b;
    endcase
    if (req.kind == KIND_SC) r = b;
    if (req.kind == KIND_LR) return old_word;
    if (req.size == SIZE_D) result = 64'(r);
    else if (high) result[63:32] = 32'(r);
    else result[31:0] = 32'(r);
    return result;
  endfunction

  function automatic atomic_req_t make_atomic(line_addr_t line, mem_kind_e kind, amo_op_e op,
                                              mem_size_e size, int bank, bit high, xdata_t data);
    atomic_req_t req;
    req           = '0;
    req.valid     = 1'b1;
    req.kind      = kind;
    req.amo_op    = op;
    req.size      = size;
    req.word_addr = {line, BANK_W'(bank)};
    req.mask      = (size == SIZE_D) ? 8'hff : high ? 8'hf0 : 8'h0f;
    req.data      = data;
    return req;
  endfunction

  function automatic atomic_req_t random_atomic(line_addr_t line);
    /* verilator no_inline_task */
    int pick = $urandom_range(0, 9);
    mem_kind_e kind = (pick < 3) ? KIND_LR : (pick < 6) ? KIND_SC : KIND_AMO;
    xdata_t data = {$urandom(), $urandom()};
    // Edge operands now and then, for the compares
    if ($urandom_range(0, 3) == 0) data = {2{32'h8000_0000}};
    if ($urandom_range(0, 5) == 0) data = '1;
    return make_atomic(
        line,
        kind,
        amo_op_e'($urandom_range(
            0, 8
        )),
        ($urandom_range(
            0, 1
        ) != 0) ? SIZE_D : SIZE_W,
        $urandom_range(
            0, BANKS - 1
        ),
        $urandom_range(
            0, 1
        ) != 0,
        data
    );
  endfunction

  // An ownership job for the fill of a drain (wc from 0) or of the atomic
  // (wc -2), with the data the L2 would send
  function automatic install_job_t own_job(line_addr_t line, bit upgrade, way_t way, int id);
    install_job_t job;
    job.req          = '0;
    job.req.valid    = 1'b1;
    job.req.line     = line;
    job.req.state    = MESI_M;
    job.req.has_data = 1'b1;
    job.req.data     = memory_line(line);
    job.wc           = id;
    job.pin_delay    = 0;
    if (upgrade) begin
      job.kind         = JOB_UPGRADE;
      job.req.upgrade  = 1'b1;
      job.req.way      = way;
      job.req.has_data = $urandom_range(0, 1) != 0;
      job.req.data     = cache[line].data;
      job.pin_delay    = $urandom_range(0, 4);
    end else begin
      job.kind = JOB_GETM;
    end
    return job;
  endfunction

  function automatic void start_atomic(atomic_req_t req, bit resv, bit kill);
    line_addr_t line = req.word_addr[WORD_ADDR_W-1:BANK_W];
    line_busy[line]   = 1'b1;
    atomic_presenting = 1'b1;
    atomic_next       = req;
    atomic_next_resv  = resv;
    atomic_next_kill  = kill;
  endfunction

  // A snoop whose line is under the atomic hold or a drain hold
  function automatic bit snoop_is_held(line_addr_t line);
    if (snp_hold.valid && snp_hold.line == line) return 1'b1;
    foreach (drain_holds[k]) begin
      if (drain_holds[k].valid && drain_holds[k].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void start_snoop(line_addr_t line, bit invalidate);
    snoop_presenting      = 1'b1;
    snoop_next            = '0;
    snoop_next.queued     = 1'b1;
    snoop_next.line       = line;
    snoop_next.invalidate = invalidate;
    snoop_passes          = 0;
  endfunction

  // The snoop queue offers its snoop as queued, and as valid too once an
  // answer slot is free
  function automatic void offer_snoop();
    bit slot = 1'b0;
    snoop = '0;
    if (!snoop_presenting) return;
    foreach (slot_free_at[k]) if (slot_free_at[k] <= int'(cycle)) slot = 1'b1;
    snoop       = snoop_next;
    snoop.valid = slot && !slots_blocked;
  endfunction

  // A slot frees when the answer has left, a few cycles after P4 as the
  // acknowledge channel allows
  function automatic void take_slot(int answer_cycle);
    foreach (slot_free_at[k]) begin
      if (slot_free_at[k] <= int'(cycle)) begin
        slot_free_at[k] = answer_cycle + 1 + $urandom_range(0, 8);
        return;
      end
    end
    fail("snoop taken without a free answer slot");
  endfunction

  function automatic void took(int what);
    if (p0_taken.exists(int'(cycle))) p0_taken[int'(cycle)] |= what;
    else p0_taken[int'(cycle)] = what;
  endfunction

  function automatic bit took_at(int when, int what);
    return p0_taken.exists(when) && (p0_taken[when] & what) != 0;
  endfunction

  //--------------------------------------------------------------------
  // Requests for this cycle
  //--------------------------------------------------------------------

  function automatic void drive_head_pin();
    if (!head_pin_on) begin
      head_pin = '0;
      head_protected = '{default: 0};
      return;
    end
    if (head_pin_left > 0) begin
      head_pin_left--;
      return;
    end
    head_pin = '0;
    head_protected = '{default: 0};
    head_pin_left = $urandom_range(20, 200);
    if (pool.size() == 0 || $urandom_range(0, 3) == 0) return;
    head_pin[0].valid = 1'b1;
    head_pin[0].line = pool[$urandom_range(0, pool.size()-1)];
    head_pin_start[0] = int'(cycle);
    head_pins++;
    // A second line lies in another set, as that of a load across lines does
    if ($urandom_range(0, 2) == 0) begin
      line_addr_t line = pool[$urandom_range(0, pool.size()-1)];
      if (set_of(line) != set_of(head_pin[0].line)) begin
        head_pin[1].valid = 1'b1;
        head_pin[1].line = line;
        head_pin_start[1] = int'(cycle);
      end
    end
  endfunction

  // Anything that may close a way besides the head pin
  function automatic bit hard_pins_now();
    if (held_jobs.size() != 0 || hold_line.size() != 0 || snp_hold.valid) return 1'b1;
    if (atomic_presenting || atomic_flight.valid || atomic_owning) return 1'b1;
    foreach (drain_holds[k]) if (drain_holds[k].valid) return 1'b1;
    foreach (install_queue[i]) if (install_queue[i].kind == JOB_UPGRADE) return 1'b1;
    foreach (install_flight[f]) begin
      if (fb_used[f] && (install_flight[f].job.kind == JOB_UPGRADE || install_flight[f].held)) begin
        return 1'b1;
      end
    end
    foreach (wc[id]) if (wc[id].phase == WC_OWNERSHIP) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void drive();
    // Loads
    line_addr_t first_line;
    int first_bank;
    drive_head_pin();
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      ld_req[p] = '0;
      if (pool.size() != 0 && $urandom_range(0, 99) < load_percent) begin
        line_addr_t line = pool[$urandom_range(0, pool.size()-1)];
        int bank = $urandom_range(0, BANKS - 1);
        if (hot_banks) begin
          bank = p;
        end else if (p == 0) begin
          first_line = line;
          first_bank = bank;
        end else if (ld_req[0].valid) begin
          // Same bank only at the chosen conflict rate
          if ($urandom_range(0, 99) < conflict_percent) begin
            bank = first_bank;
            if (line == first_line && pool.size() > 1) begin
              while (line == first_line) line = pool[$urandom_range(0, pool.size()-1)];
            end
          end else begin
            while (bank == first_bank) bank = $urandom_range(0, BANKS - 1);
          end
        end
        ld_req[p].valid   = 1'b1;
        ld_req[p].set     = set_t'(set_of(line));
        ld_req[p].bank    = BANK_W'(bank);
        ld_req[p].va_word = (VA_W - 3)'({line, BANK_W'(bank)});
        ld_req[p].probe   = $urandom_range(0, 99) < probe_percent;
      end
    end

    if (sweep_valid) begin
      ld_req[0].valid   = 1'b1;
      ld_req[0].set     = set_t'(set_of(sweep_line));
      ld_req[0].bank    = BANK_W'(sweep_bank);
      ld_req[0].va_word = (VA_W - 3)'({sweep_line, BANK_W'(sweep_bank)});
    end

    // Each pipe reads its own bank, so that directed loads never conflict
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      if (direct_valid[p]) begin
        ld_req[p]         = '0;
        ld_req[p].valid   = 1'b1;
        ld_req[p].set     = set_t'(set_of(direct_line[p]));
        ld_req[p].bank    = BANK_W'(p);
        ld_req[p].va_word = (VA_W - 3)'({direct_line[p], BANK_W'(p)});
        ld_req[p].probe   = direct_probe[p];
      end
    end

    // A demand load on pipe 0 to the victim in the cycle it is presented,
    // which is the install's P3, so that its stage 2 meets the state write
    victim_load_sent = 1'b0;
    if (victim_load_armed && evict.valid) begin
      ld_req[0]         = '0;
      ld_req[0].valid   = 1'b1;
      ld_req[0].set     = set_t'(set_of(evict.line));
      ld_req[0].va_word = (VA_W - 3)'({evict.line, BANK_W'(0)});
      victim_load_armed = 1'b0;
      victim_load_sent  = 1'b1;
    end

    // The load queue's oldest load, on either pipe now and then, and now and
    // then a split head that waits for two cycles without a line write
    if ($urandom_range(0, 99) < head_percent) begin
      int p = $urandom_range(0, LD_PIPES - 1);
      if (ld_req[p].valid && !ld_req[p].probe) ld_req[p].head = 1'b1;
    end
    head_split_wait = $urandom_range(0, 99) < 3;

    // Loads in stage 2
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      ld_s2_valid[p] = snap[p].valid;
      ld_s2_tag[p]   = tag_t'(snap[p].line >> SET_BITS);
    end

    // Upgrade pins appear a few cycles after the drain heard NEED_UPGRADE
    for (int f = 0; f < int'(FB_MAX); f++) begin
      if (pin_wait[f] > 0) pin_wait[f]--;
    end

    // Miss unit: start a fill now and then
    if (allow_fills && install_queue.size() < 2 && $urandom_range(0, 99) < 20) begin
      line_addr_t line = pool[$urandom_range(0, pool.size()-1)];
      if (!cache.exists(line) && !line_busy.exists(line)) begin
        install_job_t job;
        job.kind         = JOB_FILL;
        job.req          = '0;
        job.req.valid    = 1'b1;
        job.req.line     = line;
        job.req.state    = ($urandom_range(0, 1) != 0) ? MESI_E : MESI_S;
        job.req.prefetch = $urandom_range(0, 99) < prefetch_percent;
        job.req.has_data = 1'b1;
        job.req.data     = memory_line(line);
        job.wc           = -1;
        job.pin_delay    = 0;
        line_busy[line]  = 1'b1;
        install_queue.push_back(job);
      end
    end

    if (!install_presenting && install_queue.size() != 0) begin
      int f = free_fb();
      if (f >= 0) begin
        install_job_t job = install_queue[0];
        if (job.kind != JOB_UPGRADE || job.pin_delay == 0) begin
          install_presenting = 1'b1;
          if (job.req.line == watch_line && watch_presented == -1) watch_presented = int'(cycle);
          install_queue[0].req.fb_id = fb_id_t'(f);
          fb_used[f] = 1'b1;
          install_flight[f].job = install_queue[0];
          install_flight[f].evicted = 1'b0;
          install_flight[f].accept_cycle = -1;
          if (job.kind == JOB_UPGRADE) begin
            pin_wait[f] = 0;
          end
        end else begin
          install_queue[0].pin_delay--;
        end
      end
    end
    install = install_presenting ? install_queue[0].req : '0;

    // Upgrade pins of accepted and waiting upgrades
    pin = '0;
    for (int f = 0; f < int'(FB_MAX); f++) begin
      if (fb_used[f] && install_flight[f].job.kind == JOB_UPGRADE) begin
        pin[f].valid = 1'b1;
        pin[f].set   = set_t'(set_of(install_flight[f].job.req.line));
        pin[f].way   = install_flight[f].job.req.way;
      end
    end

    // Store drain: new work into idle entries, then present one entry
    if (allow_drains) begin
      for (int id = 0; id < int'(WC_IDS); id++) begin
        if (wc[id].phase == WC_IDLE && pool.size() != 0) begin
          line_addr_t line = pool[$urandom_range(0, pool.size()-1)];
          // A second drain of a line may follow one that will be written
          if (!line_busy.exists(line) && (!line_drains.exists(line) || line_drains[line] < 2)) begin
            wc[id].phase = WC_READY;
            wc[id].req = random_drain(line, id);
            line_busy[line] = 1'b1;
            if (line_drains.exists(line)) line_drains[line]++;
            else line_drains[line] = 1;
          end
        end
      end
    end
    if (wc_presenting < 0) begin
      int start = $urandom_range(0, WC_IDS - 1);
      for (int k = 0; k < int'(WC_IDS); k++) begin
        int id = (start + k) % WC_IDS;
        if (wc_presenting < 0 && wc[id].phase == WC_READY) wc_presenting = id;
      end
    end
    drain = (wc_presenting >= 0) ? wc[wc_presenting].req : '0;

    // L2 snoops, back to back as far as the answer slots allow, never for a
    // line with a fill or an ownership request of its own on the way, nor
    // for a line already snooped. A few picks keep a full stream going.
    if (allow_snoops && !snoop_presenting && pool.size() != 0
        && $urandom_range(
            0, 99
        ) < snoop_percent) begin
      for (int k = 0; k < 4 && !snoop_presenting; k++) begin
        line_addr_t line = pool[$urandom_range(0, pool.size()-1)];
        if (!line_busy.exists(line) && !pinned_line(line) && !snooped_line(line)) begin
          start_snoop(line, $urandom_range(0, 1) != 0);
        end
      end
    end
    offer_snoop();

    // Atomics unit: one op at a time. The reservation holds still from P0
    // to P4, and the kill counts only in P4, so both toggle at other times.
    if (allow_atomics && !atomic_presenting && !atomic_flight.valid && !atomic_owning
        && pool.size() != 0 && $urandom_range(
            0, 99
        ) < 4) begin
      line_addr_t line = pool[$urandom_range(0, pool.size()-1)];
      if (!line_busy.exists(line) && !pinned_line(line)) begin
        start_atomic(random_atomic(line), $urandom_range(0, 3) != 0, $urandom_range(0, 15) == 0);
      end
    end
    atomic = atomic_presenting ? atomic_next : '0;
    atomic_resv = atomic_flight.valid ? atomic_next_resv : 1'($urandom_range(0, 1));
    if (atomic_flight.valid && int'(cycle) == atomic_flight.answer_cycle) begin
      atomic_kill = atomic_flight.kill;
    end else begin
      atomic_kill = 1'($urandom_range(0, 1));
    end

    // Ownership answers of this cycle
    drain_refuse  = refuse_all || $urandom_range(0, 99) < refuse_percent;
    atomic_refuse = refuse_all || $urandom_range(0, 99) < refuse_percent;

    // Snoop hold
    snp_hold = '0;
    if (snoop_hold_left > 0) begin
      snp_hold.valid = 1'b1;
      snp_hold.line  = snoop_hold_line;
      snoop_hold_left--;
    end
  endfunction

  //--------------------------------------------------------------------
  // Outcomes of this cycle, in the order the cache makes them visible
  //--------------------------------------------------------------------

  function automatic bit snooped_line(line_addr_t line);
    foreach (snoop_flights[i]) if (snoop_flights[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  // The model's line as a snoop finds it at P0. Nothing can change it
  // before P4, because P0 keeps every other op of that line out meanwhile.
  function automatic void snoop_accepted(snoop_req_t req);
    snoop_flight.valid        = 1'b1;
    snoop_flight.line         = req.line;
    snoop_flight.invalidate   = req.invalidate;
    snoop_flight.answer_cycle = int'(cycle) + 4;
    snoop_flight.hit          = cache.exists(req.line);
    snoop_flight.dirty        = snoop_flight.hit && cache[req.line].state == MESI_M;
    snoop_flight.data         = snoop_flight.hit ? cache[req.line].data : '0;
    snoop_flight.new_state    = req.invalidate ? MESI_I : MESI_S;
    if (snoop_flight.hit && snoop_flight.new_state != cache[req.line].state) begin
      mark_expect[int'(cycle)+4] = req.line;
    end
    if (snoop_flights.size() != 0) snoops_overlapped++;
    snoop_flights.push_back(snoop_flight);
    // An Upgrade held back or still waiting to install for a line that a
    // SnpUnique takes gets Data in M. A snoop offered before the drain or
    // atomic asked for the Upgrade can enter after it, because installs go
    // first at P0.
    if (req.invalidate) begin
      foreach (held_jobs[i]) begin
        if (held_jobs[i].req.line == req.line) begin
          held_jobs[i].req.has_data = 1'b1;
          held_jobs[i].req.data     = memory_line(req.line);
          if (snoop_flight.hit) held_jobs[i].req.data = cache[req.line].data;
        end
      end
      foreach (install_queue[i]) begin
        if (install_queue[i].kind == JOB_UPGRADE && install_queue[i].req.line == req.line) begin
          install_queue[i].req.has_data = 1'b1;
          install_queue[i].req.data     = memory_line(req.line);
          if (snoop_flight.hit) install_queue[i].req.data = cache[req.line].data;
          upgrades_lost++;
        end
      end
    end
  endfunction

  function automatic void observe_snoop();
    // Mark of this cycle
    if (mark_expect.exists(int'(cycle))) begin
      if (!mark.valid || mark.line != mark_expect[int'(cycle)]) begin
        fail($sformatf(
             "mark %0b line %0h, expected line %0h", mark.valid, mark.line, mark_expect[int'(cycle)]
             ));
      end
      mark_expect.delete(int'(cycle));
      marks_seen++;
      checks++;
    end else if (mark.valid) begin
      fail($sformatf("mark of line %0h the model does not expect", mark.line));
    end

    // Snoop answer in P4, and the new state from the next cycle on. The
    // oldest snoop in the pipe answers first.
    if (snoop_rsp.valid) begin
      snoop_flight_t flight;
      if (snoop_flights.size() != 0) flight = snoop_flights.pop_front();
      else flight.valid = 1'b0;
      if (!flight.valid || int'(cycle) != flight.answer_cycle) begin
        fail($sformatf(
             "snoop answer in cycle %0d, expected in %0d",
             cycle,
             flight.valid ? flight.answer_cycle : -1
             ));
      end else begin
        line_addr_t line = flight.line;
        checks++;
        if (snoop_rsp.hit != flight.hit || snoop_rsp.dirty != flight.dirty) begin
          fail($sformatf(
               "snoop %0h: hit %0b dirty %0b, model %0b %0b",
               line,
               snoop_rsp.hit,
               snoop_rsp.dirty,
               flight.hit,
               flight.dirty
               ));
        end else if (snoop_rsp.dirty) begin
          // The line read in P3 is the one the model holds
          snoop_data_checks++;
          if (snoop_rsp.data != flight.data) begin
            fail($sformatf("snoop %0h: data differs from the model", line));
          end
        end
        if (!flight.hit) snoops_missed++;
        else if (!flight.dirty) snoops_clean++;
        if (flight.dirty) begin
          memory[line] = flight.data;
          snoops_dirty++;
        end
        if (flight.hit && cache.exists(line) && cache[line].pf) begin
          if (flight.invalidate) pf_snoop_lost++;
          else pf_snoop_kept++;
        end
        if (flight.hit) begin
          if (flight.invalidate) cache.delete(line);
          else cache[line].state = MESI_S;
        end
        snoops_done++;
        last_progress = cycle;
      end
      if (snoop_flights.size() == 0) snoop_flight.valid = 1'b0;
    end else if (snoop_flights.size() != 0 && int'(cycle) >= snoop_flights[0].answer_cycle) begin
      fail($sformatf("snoop %0h not answered in its P4", snoop_flights[0].line));
      void'(snoop_flights.pop_front());
      if (snoop_flights.size() == 0) snoop_flight.valid = 1'b0;
    end
  endfunction

  // The model's line as the atomic finds it at P0, which nothing else can
  // change before its P4
  function automatic void atomic_accepted();
    atomic_req_t req = atomic_next;
    line_addr_t line = req.word_addr[WORD_ADDR_W-1:BANK_W];
    int bank = int'(req.word_addr[BANK_W-1:0]);
    bit owned;
    atomic_flight.valid        = 1'b1;
    atomic_flight.req          = req;
    atomic_flight.answer_cycle = int'(cycle) + 4;
    atomic_flight.hit          = cache.exists(line);
    atomic_flight.way          = atomic_flight.hit ? cache[line].way : -1;
    atomic_flight.kill         = atomic_next_kill;
    owned                      = atomic_flight.hit && cache[line].state inside {MESI_E, MESI_M};
    if (req.kind == KIND_SC) begin
      atomic_flight.expected = (owned && atomic_next_resv) ? ATOMIC_DONE : ATOMIC_SC_FAIL;
    end else if (!atomic_flight.hit) begin
      atomic_flight.expected = ATOMIC_NEED_GETM;
    end else if (!owned) begin
      atomic_flight.expected = ATOMIC_NEED_UPGRADE;
    end else begin
      atomic_flight.expected = ATOMIC_DONE;
    end
    atomic_flight.writes   = atomic_flight.expected == ATOMIC_DONE && req.kind != KIND_LR;
    atomic_flight.old_word = atomic_flight.hit ? cache[line].data[bank*XLEN+:XLEN] : '0;
    atomic_flight.new_word = atomic_reference(req, atomic_flight.old_word);
  endfunction

  function automatic void observe_atomic();
    atomic_flight_t flight = atomic_flight;
    line_addr_t line = flight.req.word_addr[WORD_ADDR_W-1:BANK_W];
    int bank = int'(flight.req.word_addr[BANK_W-1:0]);

    // The registered install done follows the install's P4 by one cycle
    if (install_now_q[FB_ID_W] != install_done_valid
        || (install_done_valid && install_now_q[FB_ID_W-1:0] != install_done_id)) begin
      fail($sformatf(
           "install now %0h a cycle before install done %0b %0d",
           install_now_q,
           install_done_valid,
           install_done_id
           ));
    end
    install_now_q = install_now;

    if (!atomic_rsp.valid) begin
      if (flight.valid && int'(cycle) >= flight.answer_cycle) begin
        fail($sformatf("atomic on line %0h not answered in its P4", line));
        atomic_flight.valid = 1'b0;
      end
      return;
    end
    if (!flight.valid || int'(cycle) != flight.answer_cycle) begin
      fail("atomic answer without an atomic in P4");
      return;
    end
    checks++;
    atomic_flight.valid = 1'b0;
    atomic_results.push_back(atomic_rsp.result);
    atomic_killed_log.push_back(atomic_rsp.killed);
    if (atomic_rsp.killed || atomic_own_ack
        || !(flight.expected inside {ATOMIC_NEED_GETM, ATOMIC_NEED_UPGRADE})) begin
      last_progress = cycle;
    end
    if (atomic_rsp.result != flight.expected || atomic_rsp.killed != flight.kill) begin
      fail($sformatf(
           "%s line %0h: %s killed %0b, model %s killed %0b",
           flight.req.kind.name(),
           line,
           atomic_rsp.result.name(),
           atomic_rsp.killed,
           flight.expected.name(),
           flight.kill
           ));
    end
    if (flight.hit && atomic_rsp.old_data != flight.old_word) begin
      fail($sformatf(
           "%s line %0h bank %0d: old word %0h, model %0h",
           flight.req.kind.name(),
           line,
           bank,
           atomic_rsp.old_data,
           flight.old_word
           ));
    end
    if (flight.hit && cache.exists(line)) begin
      if (flight.way >= 0 && int'(atomic_rsp.way) != flight.way) begin
        fail($sformatf(
             "atomic line %0h in way %0d, loads saw way %0d", line, atomic_rsp.way, flight.way));
      end else begin
        cache[line].way = int'(atomic_rsp.way);
      end
    end

    if (flight.kill) begin
      atomics_killed++;
      line_busy.delete(line);
      if (snoop_hold_line == line) snoop_hold_left = 0;
      return;
    end
    if (flight.writes) begin
      line_before[line].push_back(cache[line].data);
      cache[line].data[bank*XLEN+:XLEN] = flight.new_word;
      cache[line].state = MESI_M;
      atomics_written++;
    end
    if (flight.expected inside {ATOMIC_NEED_GETM, ATOMIC_NEED_UPGRADE}
        && atomic_answer_cycle < 0) begin
      atomic_answer_cycle = int'(cycle);
      atomic_answer_taken = atomic_own_ack;
    end
    case (flight.expected)
      ATOMIC_NEED_GETM, ATOMIC_NEED_UPGRADE: if (!atomic_own_ack) begin
        // The atomics unit sends the op again
        atomics_own_refused++;
        if (atomic_own_refuse && !atomic_rsp.killed) cache_refused_atomics++;
        atomic_refusals++;
        atomic_presenting = 1'b1;
        if (snoop_hold_line == line) snoop_hold_left = 0;
      end else begin
        install_job_t job;
        job = own_job(line, flight.expected == ATOMIC_NEED_UPGRADE, atomic_rsp.way, -2);
        if (flight.expected == ATOMIC_NEED_UPGRADE && hold_line.exists(line)) begin
          held_jobs.push_back(job);
        end else begin
          install_queue.push_back(job);
        end
        atomic_owning = 1'b1;
        atomic_owns++;
        if (snoop_hold_line == line) snoop_hold_left = 0;
      end
      ATOMIC_SC_FAIL: begin
        sc_fails++;
        line_busy.delete(line);
        if (snoop_hold_line == line) snoop_hold_left = 0;
      end
      default: begin
        atomics_done[int'(flight.req.kind)-int'(KIND_LR)]++;
        line_busy.delete(line);
        if (snoop_hold_line == line) snoop_hold_left = 0;
        // An LR opens a hold window on its line
        if (flight.req.kind == KIND_LR && allow_atomics) begin
          snoop_hold_line = line;
          snoop_hold_left = $urandom_range(0, 40);
        end
      end
    endcase
  endfunction

  // A demand hit reports the prefetched bit if no earlier demand hit took
  // it, the lower pipe first, and a probe never does
  function automatic void check_prefetched(int p);
    line_addr_t line = snap[p].line;
    bit expected = 1'b0;
    if (snap[p].probe) begin
      if (snap[p].present) pf_probe_hits++;
      else pf_probe_misses++;
    end else if (snap[p].present && snap[p].pf) begin
      expected = !cache.exists(line) || cache[line].pf;
    end
    if (ld_rsp[p].pf_first != expected) begin
      fail($sformatf(
           "pipe %0d line %0h%s: first use %0b, model %0b",
           p,
           line,
           snap[p].probe ? " (probe)" : "",
           ld_rsp[p].pf_first,
           expected
           ));
    end
    if (expected) begin
      pf_firsts++;
      if (cache.exists(line)) cache[line].pf = 1'b0;
    end
    if (p != 0 && snap[0].valid && !snap[0].probe && !snap[p].probe && snap[0].line == line
        && snap[0].pf && snap[p].pf) begin
      pf_first_pairs++;
    end
    checks++;
  endfunction

  // A probe waits for the line pipe alone and never keeps a load of the
  // other pipe from its bank
  function automatic void check_probe_grants();
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      if (ld_req[p].valid && ld_req[p].probe) begin
        pf_probes++;
        if (ld_grant[p] == dut.line_busy) begin
          fail($sformatf("probe on pipe %0d: grant %0b, line pipe busy %0b", p, ld_grant[p],
                         dut.line_busy));
        end
        if (!ld_grant[p]) pf_probes_lost++;
        checks++;
      end
    end
    if (LD_PIPES > 1) begin
      for (int p = 0; p < 2; p++) begin
        int other = 1 - p;
        if (ld_req[p].valid && !ld_req[p].probe && ld_req[other].valid && ld_req[other].probe)
        begin
          bit expected = !dut.line_busy && !dut.bq_forced[ld_req[p].bank];
          if (ld_grant[p] != expected) begin
            fail($sformatf("load on pipe %0d beside a probe: grant %0b, expected %0b", p,
                           ld_grant[p], expected));
          end
          pf_probe_pairs++;
          checks++;
        end
      end
    end
  endfunction

  // Whether the load on pipe p loses its bank to a load of the other pipe:
  // the head load wins a clash, and pipe 0 when pipe 1 has no head
  function automatic bit loses_clash(int p);
    int other = 1 - p;
    if (LD_PIPES < 2) return 1'b0;
    if (!ld_req[p].valid || !ld_req[other].valid || ld_req[p].probe || ld_req[other].probe) begin
      return 1'b0;
    end
    if (ld_req[p].bank != ld_req[other].bank) return 1'b0;
    if (ld_req[p].va_word == ld_req[other].va_word && ld_req[p].set == ld_req[other].set) begin
      return 1'b0;
    end
    return (p == 0) ? ld_req[other].head : !ld_req[p].head;
  endfunction

  function automatic void check_bank_clash();
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      int other = 1 - p;
      if (loses_clash(p)) begin
        bit expected = !dut.line_busy && !dut.bq_forced[ld_req[other].bank];
        checks++;
        head_pairs[other]++;
        if (ld_grant[p]) begin
          fail($sformatf("pipe %0d (head %0b) granted bank %0d against pipe %0d (head %0b)", p,
                         ld_req[p].head, ld_req[p].bank, other, ld_req[other].head));
        end
        if (ld_grant[other] != expected) begin
          fail($sformatf("pipe %0d won bank %0d: grant %0b, expected %0b", other,
                         ld_req[other].bank, ld_grant[other], expected));
        end
      end
    end
  endfunction

  // A snoop that misses or finds its line clean takes no bank. In a cycle
  // whose line pipe holds such snoops and no other op that can take the
  // banks, a load loses its bank only to a bank queue that must go or to the
  // other pipe, and a probe never.
  function automatic void check_loads_beside_snoops();
    int t = int'(cycle);
    bit beside = 1'b0;
    for (int k = 0; k <= 5; k++) begin
      if (took_at(t - k, TOOK_INSTALL | TOOK_ATOMIC | TOOK_DIRTY_SNOOP)) return;
    end
    for (int k = 1; k <= 4; k++) if (took_at(t - k, TOOK_SNOOP)) beside = 1'b1;
    if (!beside) return;
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      if (ld_req[p].valid) begin
        bit expected = ld_req[p].probe || (!dut.bq_forced[ld_req[p].bank] && !loses_clash(p));
        loads_beside_snoops++;
        checks++;
        if (ld_grant[p] != expected) begin
          fail($sformatf("pipe %0d bank %0d beside a clean or missing snoop: grant %0b, expected %0b",
                         p, ld_req[p].bank, ld_grant[p], expected));
        end
      end
    end
  endfunction

  // The warning of whole-line writes: bit 0 for a write in the next cycle,
  // bit 1 for one that may come in the cycle after. A line write is that of
  // an install with data or of a written atomic in P4, and an atomic in P2
  // warns whether or not it will write. The kill comes only in P4, so an
  // atomic that will be killed still warns in P3.
  function automatic void check_line_write_warning();
    int t = int'(cycle);
    logic [1:0] expected;
    expected[0] = took_at(t - 3, TOOK_LINE_INSTALL | TOOK_WRITING_ATOMIC);
    expected[1] = took_at(t - 2, TOOK_LINE_INSTALL | TOOK_ATOMIC);
    checks++;
    if (line_wr_soon != expected) begin
      fail($sformatf("line write warning %b, expected %b", line_wr_soon, expected));
    end
    if (took_at(t - 4, TOOK_LINE_INSTALL)
        || (took_at(t - 4, TOOK_WRITING_ATOMIC) && !atomic_kill)) begin
      line_writes_warned++;
    end
    p0_taken.delete(t - 8);
  endfunction

  function automatic void observe();
    bit snoop_waiting;
    bit install_open;
    if (hard_pins_now()) hard_pin_cycle = int'(cycle);
    observe_snoop();
    observe_atomic();
    check_line_write_warning();
    // Install done: the line, and the loss of its victim, are visible to
    // loads whose stage 1 is in this cycle or later
    if (install_done_valid) begin
      int f = int'(install_done_id);
      if (!fb_used[f]) begin
        fail($sformatf("install done for idle fill buffer %0d", f));
      end else begin
        install_flight_t flight = install_flight[f];
        line_addr_t line = flight.job.req.line;
        for (int h = 0; h < 2; h++) begin
          if (flight.job.kind != JOB_UPGRADE && head_pin[h].valid && head_pin[h].line == line
              && flight.accept_cycle > head_pin_start[h]) begin
            head_protected[h] = 1'b1;
            head_protected_installs++;
          end
        end
        if (flight.job.kind == JOB_UPGRADE) begin
          if (!cache.exists(line) && flight.job.req.has_data) begin
            cache[line].state = MESI_M;
            cache[line].data  = flight.job.req.data;
            cache[line].way   = -1;
            cache[line].pf    = 1'b0;
          end else if (!cache.exists(line)) fail("upgrade done for a line the model lost");
          else begin
            cache[line].state = MESI_M;
            if (flight.job.req.has_data) cache[line].data = flight.job.req.data;
          end
          upgrades++;
        end else begin
          if (flight.evicted) begin
            if (flight.set_lines < int'(L1_WAYS)) begin
              fail($sformatf(
                   "eviction from set %0h with %0d of %0d ways used",
                   set_of(
                       line
                   ),
                   flight.set_lines,
                   L1_WAYS
                   ));
            end
            if (cache.exists(flight.victim)) begin
              if (cache[flight.victim].state == MESI_M) begin
                memory[flight.victim] = cache[flight.victim].data;
              end
              if (cache[flight.victim].pf) pf_evicted++;
              cache.delete(flight.victim);
            end
          end else if (flight.set_lines >= int'(L1_WAYS)) begin
            fail($sformatf("install into full set %0h without a victim", set_of(line)));
          end
          cache[line].state = flight.job.req.state;
          cache[line].data  = flight.job.req.data;
          cache[line].way   = -1;
          cache[line].pf    = flight.job.req.prefetch;
          if (flight.job.req.prefetch) pf_installs++;
          line_before.delete(line);
          if (flight.job.kind == JOB_GETM) getms++;
        end
        fb_used[f] = 1'b0;
        installed[line] = 1'b1;
        if (flight.job.wc >= 0) begin
          wc[flight.job.wc].phase = WC_READY;
        end else if (flight.job.wc == -2) begin
          // The atomics unit sends the op again
          atomic_owning     = 1'b0;
          atomic_presenting = 1'b1;
          atomic_next_kill  = $urandom_range(0, 15) == 0;
        end else begin
          line_busy.delete(line);
        end
        last_progress = cycle;
      end
    end

    // The atomics unit holds snoops to its line from the cycle after the
    // install it waited for until the op has gone through again
    if (install_now[FB_ID_W] && fb_used[int'(install_now[FB_ID_W-1:0])]
        && install_flight[int'(install_now[FB_ID_W-1:0])].job.wc == -2) begin
      snoop_hold_line = install_flight[int'(install_now[FB_ID_W-1:0])].job.req.line;
      snoop_hold_left = 1 << 20;
    end

    // Drain done
    if (drain_done_valid) begin
      int id = int'(drain_done_id);
      if (wc[id].phase != WC_WRITTEN) begin
        fail($sformatf("drain done for entry %0d in phase %0d", id, wc[id].phase));
      end else begin
        line_addr_t line = wc[id].req.line;
        line_drains[line]--;
        if (line_drains[line] == 0) begin
          line_drains.delete(line);
          line_before.delete(line);
        end
        wc[id].phase = WC_IDLE;
        drains_written++;
        last_progress = cycle;
      end
    end

    // Drain response
    if (drain_rsp.valid) begin
      int id = int'(drain_rsp.wc_id);
      if (wc[id].phase != WC_SENT) begin
        fail($sformatf("drain response for entry %0d in phase %0d", id, wc[id].phase));
      end else if (drain_rsp.result != wc[id].expected) begin
        fail($sformatf(
             "drain %0d line %0h: result %s, expected %s",
             id,
             wc[id].req.line,
             drain_rsp.result.name(),
             wc[id].expected.name()
             ));
      end else begin
        line_addr_t line = wc[id].req.line;
        if (drain_rsp.result == DRAIN_NEED_UPGRADE) begin
          if (cache[line].way >= 0 && way_t'(cache[line].way) != drain_rsp.way) begin
            fail($sformatf(
                 "line %0h reported in way %0d, loads saw way %0d",
                 line,
                 drain_rsp.way,
                 cache[line].way
                 ));
          end
        end
        if (drain_rsp.result != DRAIN_WRITTEN && wc_answer_cycle[id] < 0) begin
          wc_answer_cycle[id] = int'(cycle);
          wc_answer_taken[id] = drain_own_ack;
        end
        // A refused request is no progress, so that a drain that is refused
        // for good trips the watchdog
        if (drain_rsp.result == DRAIN_WRITTEN) begin
          cache[line].state = MESI_M;
          wc[id].phase = WC_WRITTEN;
          last_progress = cycle;
        end else if (!drain_own_ack) begin
          drains_own_refused++;
          wc_refusals[id]++;
          wc[id].phase = WC_READY;
          if (drain_own_refuse) cache_refused_drains++;
        end else begin
          install_job_t job;
          wc_owns[id]++;
          job = own_job(line, drain_rsp.result == DRAIN_NEED_UPGRADE, drain_rsp.way, id);
          if (job.kind == JOB_UPGRADE && hold_line.exists(line)) held_jobs.push_back(job);
          else install_queue.push_back(job);
          wc[id].phase = WC_OWNERSHIP;
          last_progress = cycle;
        end
      end
    end

    // Victim
    if (evict.valid) begin
      int found = -1;
      for (int f = 0; f < int'(FB_MAX); f++) begin
        if (fb_used[f] && install_flight[f].job.kind != JOB_UPGRADE && set_of(
                install_flight[f].job.req.line
            ) == set_of(
                evict.line
            ) && !install_flight[f].evicted && install_flight[f].accept_cycle >= 0) begin
          found = f;
        end
      end
      evictions++;
      if (evict.dirty) dirty_evictions++;
      if (found < 0) begin
        fail($sformatf("victim %0h matches no install in flight", evict.line));
      end else if (!cache.exists(evict.line)) begin
        fail($sformatf("victim %0h is not in the model", evict.line));
      end else begin
        install_flight[found].evicted = 1'b1;
        install_flight[found].victim  = evict.line;
        mark_expect[int'(cycle)+1]    = evict.line;
        // No install with a dirty victim enters beside a snoop in P2
        if (evict.dirty) begin
          port_rule_checks++;
          if (took_at(install_flight[found].accept_cycle - 2, TOOK_SNOOP)) begin
            fail($sformatf("install with dirty victim %0h taken with a snoop in P2", evict.line));
          end
        end
        if (victim_expected && !victim_seen && set_of(evict.line) == set_of(victim_line)) begin
          if (evict.line != victim_line) begin
            fail($sformatf("victim %0h, but only %0h may leave its set", evict.line, victim_line));
          end
          victim_seen = 1'b1;
        end
        if (pinned_line(evict.line)) fail($sformatf("pinned line %0h evicted", evict.line));
        for (int h = 0; h < 2; h++) begin
          if (head_pin[h].valid && head_protected[h] && head_pin[h].line == evict.line) begin
            head_yields++;
            if (int'(cycle) - hard_pin_cycle > 16) begin
              fail($sformatf("head line %0h evicted with no other pin about", evict.line));
            end
          end
        end
        if (install_flight[found].held && install_flight[found].held_line == evict.line) begin
          fail($sformatf("line %0h under the snoop hold evicted", evict.line));
        end
        if (evict.dirty != (cache[evict.line].state == MESI_M)) begin
          fail($sformatf(
               "victim %0h dirty %0b in state %s",
               evict.line,
               evict.dirty,
               cache[evict.line].state.name()
               ));
        end
        if (evict.dirty && evict.data != cache[evict.line].data) begin
          fail($sformatf("victim %0h data differs from the model", evict.line));
        end
        checks++;
      end
    end

    // Loads in stage 2
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      if (snap[p].valid) begin
        checks++;
        if (ld_rsp[p].hit != snap[p].present) begin
          fail($sformatf(
               "pipe %0d line %0h: hit %0b, model %0b",
               p,
               snap[p].line,
               ld_rsp[p].hit,
               snap[p].present
               ));
        end else if (ld_rsp[p].hit && !snap[p].probe) begin
          for (int i = 0; i < int'(WORD_BYTES); i++) begin
            logic [7:0] got = ld_rsp[p].data[8*i+:8];
            logic [7:0] now = snap[p].word[8*i+:8];
            bit ok = got == now;
            for (int k = 0; k < snap[p].earlier_count; k++) begin
              if (got == snap[p].earlier[k][8*i+:8]) ok = 1'b1;
            end
            if (!ok) begin
              fail($sformatf(
                   "pipe %0d line %0h bank %0d byte %0d: %02h, model %02h (%0d earlier)",
                   p,
                   snap[p].line,
                   snap[p].bank,
                   i,
                   got,
                   now,
                   snap[p].earlier_count
                   ));
            end
          end
        end
        if (ld_rsp[p].hit == snap[p].present && ld_rsp[p].hit) begin
          if (ld_rsp[p].state == MESI_I) fail("hit in state I");
          if (cache.exists(snap[p].line)) begin
            if (cache[snap[p].line].way < 0) cache[snap[p].line].way = int'(ld_rsp[p].way);
            else if (cache[snap[p].line].way != int'(ld_rsp[p].way)) begin
              fail($sformatf(
                   "line %0h hit in way %0d, earlier in way %0d",
                   snap[p].line,
                   ld_rsp[p].way,
                   cache[snap[p].line].way
                   ));
            end
          end
        end
        if (ld_rsp[p].hit == snap[p].present) check_prefetched(p);
      end
    end

    // Loads granted in stage 1
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      snap[p].valid = 1'b0;
      if (ld_req[p].valid) load_requests++;
      if (ld_req[p].valid && ld_grant[p]) begin
        if (p == 0 && sweep_valid) sweep_granted = 1'b1;
        if (direct_valid[p]) direct_granted[p] = 1'b1;
        if (p == 0 && victim_load_sent) victim_load_granted = 1'b1;
      end
      if (ld_req[p].valid && ld_grant[p]) begin
        line_addr_t line = line_addr_t'(ld_req[p].va_word >> BANK_W);
        int bank = int'(ld_req[p].bank);
        load_grants++;
        snap[p].valid   = 1'b1;
        snap[p].line    = line;
        snap[p].bank    = bank;
        snap[p].present = cache.exists(line);
        snap[p].probe   = ld_req[p].probe;
        snap[p].pf      = snap[p].present && cache[line].pf;
        if (snap[p].present) begin
          snap[p].word = cache[line].data[bank*XLEN+:XLEN];
          snap[p].earlier_count = 0;
          if (line_before.exists(line)) begin
            foreach (line_before[line][k]) begin
              snap[p].earlier[snap[p].earlier_count] = line_before[line][k][bank*XLEN+:XLEN];
              snap[p].earlier_count++;
            end
          end
        end
      end
    end

    check_probe_grants();
    check_bank_clash();
    check_loads_beside_snoops();
    if (watch_refusals) begin
      for (int p = 0; p < int'(LD_PIPES); p++) begin
        if (ld_req[p].valid && !ld_grant[p]) begin
          if (load_refusals.exists(int'(cycle))) load_refusals[int'(cycle)]++;
          else load_refusals[int'(cycle)] = 1;
        end
      end
    end

    // Order at P0, as offered in this cycle
    if (snoop_presenting && snoop_is_held(snoop_next.line)) snoop_passes = 0;
    snoop_waiting = snoop_presenting && snoop.valid && !snoop_is_held(snoop_next.line);
    install_open  = install_presenting && install.valid && !install_no_way;

    // Probe: the op presented in this cycle must be refused
    if (probe_cycle == int'(cycle)) begin
      if (probe_drain ? !drain.valid : !install.valid) begin
        fail("probe op was not presented in its cycle");
      end else if (probe_drain ? drain_ready : install_ready) begin
        fail($sformatf("%s accepted with an install in P3", probe_drain ? "drain" : "install"));
      end else begin
        probes_refused++;
      end
    end

    // Install accepted
    if (install_presenting && install_ready) begin
      install_job_t job = install_queue.pop_front();
      int f = int'(job.req.fb_id);
      install_flight[f].job          = job;
      install_flight[f].set_lines    = lines_in_set(set_of(job.req.line));
      install_flight[f].evicted      = 1'b0;
      install_flight[f].accept_cycle = int'(cycle);
      install_flight[f].held         = snp_hold.valid;
      install_flight[f].held_line    = snp_hold.line;
      install_presenting             = 1'b0;
      installs_taken++;
      install_passes = 0;
      took(job.req.has_data ? TOOK_INSTALL | TOOK_LINE_INSTALL : TOOK_INSTALL);
      if (snoop_waiting) begin
        snoop_passes++;
        if (snoop_passes > snoop_passes_most) snoop_passes_most = snoop_passes;
        if (snoop_passes == FILL_BUFFERS + 1) begin
          fail($sformatf("snoop %0h passed by more than %0d installs", snoop_next.line,
                         FILL_BUFFERS));
        end
      end
      if (install_no_way) begin
        fail($sformatf("install of line %0h taken without an open way", job.req.line));
      end
      if (job.kind != JOB_UPGRADE && cache.exists(job.req.line)) begin
        fail($sformatf("install of line %0h that is present", job.req.line));
      end
      install_wait = 0;
    end else if (install_presenting) begin
      install_flight[int'(install.fb_id)].accept_cycle = -1;
      install_wait++;
      // An install that waits, say on pins, goes to the back so that the
      // installs behind it (the upgrades that release pins) can pass. The
      // next one takes over its fill buffer, and valid stays high.
      if (install_wait >= 4 && install_queue.size() > 1) begin
        install_job_t job = install_queue.pop_front();
        int f = int'(install.fb_id);
        install_queue.push_back(job);
        install_queue[0].req.fb_id = fb_id_t'(f);
        install_queue[0].pin_delay = 0;
        install_flight[f].job = install_queue[0];
        install_flight[f].evicted = 1'b0;
        install_flight[f].accept_cycle = -1;
        install_wait = 0;
        install_rotations++;
      end
    end

    // Drain accepted: the model decides the result from the line's state,
    // which nothing can change before the drain's tag compare
    if (wc_presenting >= 0 && drain_ready) begin
      int id = wc_presenting;
      line_addr_t line = wc[id].req.line;
      drains_accepted++;
      if (!cache.exists(line)) begin
        wc[id].expected = DRAIN_NEED_GETM;
      end else if (cache[line].state == MESI_S) begin
        wc[id].expected = DRAIN_NEED_UPGRADE;
      end else begin
        wc[id].expected = DRAIN_WRITTEN;
        line_before[line].push_back(cache[line].data);
        cache[line].data = merge_line(cache[line].data, wc[id].req.data, wc[id].req.mask);
        line_busy.delete(line);
      end
      wc[id].phase  = WC_SENT;
      wc[id].since  = int'(cycle);
      wc_presenting = -1;
    end

    // Snoop accepted, never to the held line, nor beside an op in P1 that
    // writes the arrays in P4
    if (snoop_presenting && snoop.valid && snoop_ready) begin
      if (snp_hold.valid && snp_hold.line == snoop_next.line) begin
        fail($sformatf("snoop to held line %0h entered the line pipe", snoop_next.line));
      end
      snoop_accepted(snoop_next);
      snoop_presenting = 1'b0;
      took(snoop_flight.dirty ? TOOK_SNOOP | TOOK_DIRTY_SNOOP : TOOK_SNOOP);
      take_slot(snoop_flight.answer_cycle);
      port_rule_checks++;
      if (took_at(int'(cycle) - 1, TOOK_LINE_INSTALL | TOOK_ATOMIC)) begin
        fail($sformatf("snoop %0h taken with a line install or an atomic in P1", snoop_next.line));
      end
      if (install_open) begin
        install_passes++;
        snoops_in_groups++;
        if (install_passes > install_passes_most) install_passes_most = install_passes;
        if (install_passes == SNOOP_ENTRIES + 1) begin
          fail($sformatf("more than %0d snoops taken since the last install beside install %0h",
                         SNOOP_ENTRIES, install.line));
        end
      end
    end else if (snoop_presenting && snoop.valid) begin
      snoops_refused++;
      if (snp_hold.valid && snp_hold.line == snoop_next.line) held_snoop_cycles++;
    end else if (snoop_presenting) begin
      slot_wait_cycles++;
    end

    // Atomic accepted, never beside a snoop in P2
    if (atomic_presenting && atomic_ready) begin
      atomic_accepted();
      atomic_presenting = 1'b0;
      took(atomic_flight.writes ? TOOK_ATOMIC | TOOK_WRITING_ATOMIC : TOOK_ATOMIC);
      port_rule_checks++;
      if (took_at(int'(cycle) - 2, TOOK_SNOOP)) begin
        fail($sformatf("atomic on line %0h taken with a snoop in P2",
                       atomic_flight.req.word_addr[WORD_ADDR_W-1:BANK_W]));
      end
    end else if (atomic_presenting) begin
      atomics_refused++;
    end
  endfunction

  // Outcomes are taken at the clock edge that ends the cycle, and requests
  // for the next cycle go out at the falling edge
  always @(posedge clk) begin
    if (run) observe();
  end

  always @(negedge clk) begin
    if (run) drive();
  end

  function automatic bit idle();
    if (install_queue.size() != 0 || install_presenting || held_jobs.size() != 0) return 1'b0;
    foreach (fb_used[f]) if (fb_used[f]) return 1'b0;
    foreach (wc[id]) if (wc[id].phase != WC_IDLE) return 1'b0;
    if (snoop_presenting || snoop_flights.size() != 0) return 1'b0;
    if (atomic_presenting || atomic_flight.valid || atomic_owning) return 1'b0;
    return 1'b1;
  endfunction

  // What is outstanding, for a hang report
  function automatic void show_outstanding();
    if (install_queue.size() != 0) begin
      $display("  install queue head: kind %0d line %0h set %0h way %0d presented %0b ready %0b",
               install_queue[0].kind, install_queue[0].req.line, set_of(install_queue[0].req.line),
               install_queue[0].req.way, install_presenting, install_ready);
    end
    foreach (fb_used[f]) begin
      if (fb_used[f]) begin
        $display("  fill buffer %0d: kind %0d line %0h set %0h", f, install_flight[f].job.kind,
                 install_flight[f].job.req.line, set_of(install_flight[f].job.req.line));
      end
    end
    foreach (wc[id]) begin
      if (wc[id].phase != WC_IDLE) begin
        $display("  drain %0d: phase %0d line %0h set %0h", id, wc[id].phase, wc[id].req.line,
                 set_of(wc[id].req.line));
      end
    end
  endfunction

  task automatic run_phase(string name, int unsigned cycles);
    int unsigned start = cycle;
    last_progress = cycle;
    while (cycle - start < cycles) begin
      @(posedge clk);
      #2;
      if (cycle - last_progress > WATCHDOG && !idle()) begin
        fail($sformatf("%s: no progress for %0d cycles", name, WATCHDOG));
        show_outstanding();
        return;
      end
    end
  endtask

  task automatic quiesce(string name);
    allow_fills   = 1'b0;
    allow_drains  = 1'b0;
    allow_snoops  = 1'b0;
    allow_atomics = 1'b0;
    last_progress = cycle;
    while (!idle()) begin
      @(posedge clk);
      #2;
      if (cycle - last_progress > WATCHDOG) begin
        fail($sformatf("%s: no progress for %0d cycles while draining", name, WATCHDOG));
        show_outstanding();
        return;
      end
    end
    repeat (4) @(posedge clk);
    #2;
  endtask

  // Read every word of every line the model holds, on pipe 0
  task automatic sweep();
    line_addr_t lines[$];
    int saved = load_percent;
    foreach (cache[line]) lines.push_back(line);
    load_percent = 0;
    foreach (lines[i]) begin
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        int tries = 0;
        sweep_line = lines[i];
        sweep_bank = BANK_W'(bank);
        sweep_valid = 1'b1;
        sweep_granted = 1'b0;
        do begin
          @(posedge clk);
          #2;
          tries++;
        end while (!sweep_granted && tries < 100);
        if (tries >= 100) fail("sweep load never granted");
      end
    end
    sweep_valid = 1'b0;
    repeat (2) @(posedge clk);
    #2;
    load_percent = saved;
  endtask

  // Reset in mid-traffic: the cache forgets everything, dirty lines too
  task automatic reset_now();
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    run   = 1'b0;
    cache.delete();
    line_busy.delete();
    line_drains.delete();
    line_before.delete();
    install_queue.delete();
    held_jobs.delete();
    hold_line.delete();
    install_presenting = 1'b0;
    install_wait = 0;
    wc_presenting = -1;
    foreach (wc[id]) wc[id].phase = WC_IDLE;
    foreach (snap[p]) snap[p].valid = 1'b0;
    foreach (fb_used[f]) fb_used[f] = 1'b0;
    foreach (direct_valid[p]) direct_valid[p] = 1'b0;
    victim_load_armed = 1'b0;
    victim_load_sent = 1'b0;
    ld_req = '0;
    ld_s2_valid = '0;
    install = '0;
    drain = '0;
    pin = '0;
    snoop = '0;
    snoop_presenting = 1'b0;
    snoop_flight.valid = 1'b0;
    snoop_flights.delete();
    mark_expect.delete();
    p0_taken.delete();
    foreach (slot_free_at[k]) slot_free_at[k] = 0;
    slots_blocked = 1'b0;
    snoop_passes = 0;
    install_passes = 0;
    atomic = '0;
    atomic_presenting = 1'b0;
    atomic_owning = 1'b0;
    atomic_flight.valid = 1'b0;
    snoop_hold_left = 0;
    snp_hold = '0;
    install_now_q = '0;
    // Loads go in from the first cycle after reset
    repeat (2) @(posedge clk);
    #2;
    rst_n = 1'b1;
    run   = 1'b1;
    resets++;
  endtask


  //--------------------------------------------------------------------
  // Directed cases from the line-pipe model check
  //--------------------------------------------------------------------

  // An empty set, searched from a random start
  function automatic logic [SET_BITS-1:0] empty_set(logic [SET_BITS-1:0] avoid);
    int start = $urandom_range(0, SETS - 1);
    for (int k = 0; k < int'(SETS); k++) begin
      logic [SET_BITS-1:0] set = SET_BITS'((start + k) % SETS);
      if (set != avoid && lines_in_set(set) == 0) return set;
    end
    fail("no empty set for a directed case");
    return '0;
  endfunction

  function automatic bit known_line(line_addr_t line);
    return cache.exists(line) || line_busy.exists(line) || memory.exists(line);
  endfunction

  function automatic bit settled(line_addr_t line);
    return cache.exists(line) && !line_busy.exists(line);
  endfunction

  function automatic line_addr_t new_line(logic [SET_BITS-1:0] set);
    line_addr_t line;
    forever begin
      line = {TAG_BITS'($urandom_range(0, 4095)), set};
      line[LINE_ADDR_W-1] = 1'b0;
      if (!known_line(line)) return line;
    end
  endfunction

  // One byte of the first bank word, so the write waits on loads to bank 0
  function automatic drain_req_t bank0_drain(line_addr_t line, int id);
    drain_req_t req;
    req       = '0;
    req.valid = 1'b1;
    req.wc_id = wc_id_t'(id);
    req.line  = line;
    req.data  = random_line();
    req.mask  = line_mask_t'(2);
    return req;
  endfunction

  function automatic void push_fill(line_addr_t line, mesi_e state, bit prefetch = 1'b0);
    install_job_t job;
    job.kind         = JOB_FILL;
    job.req          = '0;
    job.req.valid    = 1'b1;
    job.req.line     = line;
    job.req.state    = state;
    job.req.prefetch = prefetch;
    job.req.has_data = 1'b1;
    job.req.data     = memory_line(line);
    job.wc           = -1;
    job.pin_delay    = 0;
    line_busy[line]  = 1'b1;
    install_queue.push_back(job);
  endfunction

  task automatic fill_line(string name, line_addr_t line, mesi_e state, bit prefetch = 1'b0);
    int unsigned start = cycle;
    push_fill(line, state, prefetch);
    forever begin
      if (settled(line)) break;
      @(posedge clk);
      #2;
      if (cycle - start > WATCHDOG) begin
        fail($sformatf("%s: fill of %0h never installed", name, line));
        show_outstanding();
        return;
      end
    end
  endtask

  function automatic void start_drain(int id, drain_req_t req);
    if (wc[id].phase != WC_IDLE) fail($sformatf("directed drain on busy entry %0d", id));
    wc[id].phase        = WC_READY;
    wc[id].req          = req;
    line_busy[req.line] = 1'b1;
    if (line_drains.exists(req.line)) line_drains[req.line]++;
    else line_drains[req.line] = 1;
  endfunction

  task automatic wait_phase(string name, int id, wc_phase_e phase);
    int unsigned start = cycle;
    while (wc[id].phase != phase) begin
      @(posedge clk);
      #2;
      if (cycle - start > WATCHDOG) begin
        fail($sformatf("%s: drain %0d never reached phase %s", name, id, phase.name()));
        show_outstanding();
        return;
      end
    end
  endtask

  task automatic wait_idle(string name);
    int unsigned start = cycle;
    while (!idle()) begin
      @(posedge clk);
      #2;
      if (cycle - start > WATCHDOG) begin
        fail($sformatf("%s: no progress for %0d cycles", name, WATCHDOG));
        show_outstanding();
        return;
      end
    end
  endtask

  // Pin every line of the list: each one's drain is answered NEED_UPGRADE
  // and its UpgradeAck is held back
  task automatic pin_lines(string name, line_addr_t lines[$], int first_id);
    foreach (lines[i]) begin
      hold_line[lines[i]] = 1'b1;
      start_drain(first_id + i, random_drain(lines[i], first_id + i));
    end
    foreach (lines[i]) wait_phase(name, first_id + i, WC_OWNERSHIP);
  endtask

  function automatic void release_line(line_addr_t line);
    hold_line.delete(line);
    for (int i = held_jobs.size() - 1; i >= 0; i--) begin
      if (held_jobs[i].req.line == line) begin
        install_queue.push_back(held_jobs[i]);
        held_jobs.delete(i);
      end
    end
  endfunction

  function automatic void expect_victim(line_addr_t line);
    victim_expected = 1'b1;
    victim_line     = line;
    victim_seen     = 1'b0;
  endfunction

  task automatic check_victim(string name);
    wait_idle(name);
    if (!victim_seen) fail($sformatf("%s: line %0h was never evicted", name, victim_line));
    victim_expected = 1'b0;
  endtask

  task automatic directed_begin(string name);
    allow_fills   = 1'b0;
    allow_drains  = 1'b0;
    allow_snoops  = 1'b0;
    allow_atomics = 1'b0;
    snoop_hold_left = 0;
    hot_banks    = 1'b0;
    load_percent = 0;
    quiesce(name);
    directed_cases++;
    $display("  directed: %s from cycle %0d", name, cycle);
  endtask

  task automatic directed_end(string name);
    load_percent = 0;
    hot_banks    = 1'b0;
    quiesce(name);
    sweep();
  endtask

  // A dirty victim read of a line whose drained word still waits in the
  // bank write queue (the snoop case of the model, with a victim read)
  task automatic case_victim_behind_queued_write();
    string name = "victim behind queued write";
    logic [SET_BITS-1:0] set;
    line_addr_t target;
    line_addr_t incoming;
    line_addr_t others[$];
    int unsigned presented;
    directed_begin(name);
    set = empty_set('0);
    target = new_line(set);
    fill_line(name, target, MESI_E);
    for (int w = 1; w < int'(L1_WAYS); w++) begin
      others.push_back(new_line(set));
      fill_line(name, others[$], MESI_S);
    end
    pin_lines(name, others, 1);

    // Loads take bank 0 every cycle from here on
    pool.delete();
    pool.push_back(target);
    foreach (others[i]) pool.push_back(others[i]);
    hot_banks    = 1'b1;
    load_percent = 100;
    repeat (4) @(posedge clk);
    #2;

    // The install comes to P0 in the cycle after the drain's P4, before
    // anything has pushed the queue
    start_drain(0, bank0_drain(target, 0));
    wait_phase(name, 0, WC_WRITTEN);
    @(posedge clk);
    #2;
    incoming = new_line(set);
    expect_victim(target);
    push_fill(incoming, MESI_E);
    presented = cycle;
    while (install_presenting || install_queue.size() != 0) begin
      @(posedge clk);
      #2;
      if (cycle - presented > WATCHDOG) break;
    end
    // The refused install pushes the queue ahead of the loads, so it goes
    // in well before the queue's own wait limit would have forced it
    if (cycle - presented > 12) begin
      fail($sformatf("%s: install waited %0d cycles", name, cycle - presented));
    end
    foreach (others[i]) release_line(others[i]);
    check_victim(name);
    directed_end(name);
  endtask

  // An install into a set whose ways but one hold lines with Upgrades in
  // flight takes the one open line and never the line of an Upgrade, which
  // then goes in and has its store written. The cache never lets the
  // Upgrades pin the last way, so the install does not wait for them.
  task automatic case_evict_during_upgrade();
    string name = "evict during upgrade";
    logic [SET_BITS-1:0] set;
    line_addr_t shared;
    line_addr_t spare;
    line_addr_t incoming;
    line_addr_t others[$];
    line_addr_t target[$];
    int unsigned start;
    directed_begin(name);
    set = empty_set('0);
    shared = new_line(set);
    fill_line(name, shared, MESI_S);
    spare = new_line(set);
    fill_line(name, spare, MESI_S);
    for (int w = 2; w < int'(L1_WAYS); w++) begin
      others.push_back(new_line(set));
      fill_line(name, others[$], MESI_S);
    end
    pin_lines(name, others, 2);
    target.push_back(shared);
    pin_lines(name, target, 0);

    pool.delete();
    pool.push_back(shared);
    load_percent = 50;

    // The install must take the open line at once
    expect_victim(spare);
    incoming = new_line(set);
    push_fill(incoming, MESI_E);
    start = cycle;
    while (!settled(incoming)) begin
      @(posedge clk);
      #2;
      if (cycle - start > INSTALL_BOUND) begin
        fail($sformatf("%s: install not done within %0d cycles", name, INSTALL_BOUND));
        break;
      end
    end
    if (!victim_seen) fail($sformatf("%s: install did not take the open line %0h", name, spare));
    victim_expected = 1'b0;
    if (!cache.exists(shared)) fail($sformatf("%s: line %0h of the Upgrade was evicted", name, shared));

    // UpgradeAck for the shared line: upgrade, then the store
    release_line(shared);
    wait_phase(name, 0, WC_IDLE);
    if (!cache.exists(shared) || cache[shared].state != MESI_M) begin
      fail($sformatf("%s: line %0h not in M after its store", name, shared));
    end
    foreach (others[i]) release_line(others[i]);
    wait_idle(name);
    directed_end(name);
  endtask

  // Every way but one of a set is pinned by taken Upgrades, and a drain or an
  // atomic to the shared line in the last way needs an Upgrade too. The cache
  // must refuse that request itself, so the miss unit never sees it. In round
  // 0 a pin then ends and the request must be taken, after which an install
  // into the set takes the line whose pin ended. In round 1 an install comes
  // while the request is being refused, and must take the shared line.
  task automatic case_last_way_refused(bit atomic_op);
    string name = atomic_op ? "atomic refused for the last way" : "drain refused for the last way";
    int saved = refuse_percent;
    for (int round = 0; round < 2; round++) begin
      logic [SET_BITS-1:0] set;
      line_addr_t target;
      line_addr_t incoming;
      line_addr_t others[$];
      int unsigned start;
      int unsigned refused0;
      int unsigned owns0;
      bit taken;
      directed_begin($sformatf("%s, round %0d", name, round));
      refuse_percent = 0;
      set = empty_set('0);
      target = new_line(set);
      fill_line(name, target, MESI_S);
      for (int w = 1; w < int'(L1_WAYS); w++) begin
        others.push_back(new_line(set));
        fill_line(name, others[$], MESI_S);
      end
      pin_lines(name, others, 1);
      // A taken Upgrade of the op keeps its pin until the end
      hold_line[target] = 1'b1;

      // The op is refused by the cache, again and again
      refused0 = atomic_op ? cache_refused_atomics : cache_refused_drains;
      owns0 = atomic_op ? atomic_owns : wc_owns[0];
      if (atomic_op) begin
        present_atomic(make_atomic(target, KIND_AMO, AMO_ADD, SIZE_D, 1, 1'b0, 64'h5), 1'b1,
                       1'b0);
      end else begin
        start_drain(0, random_drain(target, 0));
      end
      start = cycle;
      while ((atomic_op ? cache_refused_atomics : cache_refused_drains) < refused0 + 4) begin
        step_cycle();
        if (cycle - start > WATCHDOG) begin
          fail($sformatf("%s: the cache did not refuse the request", name));
          break;
        end
      end
      checks++;
      if ((atomic_op ? atomic_owns : wc_owns[0]) != owns0) begin
        fail($sformatf("%s: the miss unit took a request for the last open way", name));
      end

      if (round == 0) begin
        // A pin ends, and the request must be taken
        release_line(others[0]);
        start = cycle;
        taken = 1'b0;
        while (!taken) begin
          step_cycle();
          taken = (atomic_op ? atomic_owns : wc_owns[0]) != owns0;
          if (cycle - start > WATCHDOG) begin
            fail($sformatf("%s: request not taken after a pin ended", name));
            break;
          end
        end
        wait_phase(name, 1, WC_IDLE);
        expect_victim(others[0]);
      end else begin
        expect_victim(target);
      end

      // An install into the set finds the open way
      incoming = new_line(set);
      push_fill(incoming, MESI_E);
      start = cycle;
      while (!settled(incoming)) begin
        step_cycle();
        if (cycle - start > INSTALL_BOUND) begin
          fail($sformatf("%s, round %0d: install not done within %0d cycles", name, round,
                         INSTALL_BOUND));
          show_outstanding();
          break;
        end
      end
      if (cycle - start > refusal_longest_install) refusal_longest_install = cycle - start;
      checks++;
      if (!victim_seen) fail($sformatf("%s: install did not take line %0h", name, victim_line));
      victim_expected = 1'b0;

      // Then everything finishes
      release_line(target);
      foreach (others[i]) release_line(others[i]);
      wait_idle(name);
      directed_end(name);
    end
    refuse_percent = saved;
  endtask

  // Two installs into a set with one free way, and a drain of the first
  // line right behind it; in the second round the drain goes first
  task automatic case_install_same_way();
    string name = "install same way";
    for (int round = 0; round < 2; round++) begin
      logic [SET_BITS-1:0] set;
      line_addr_t first;
      line_addr_t second;
      line_addr_t others[$];
      directed_begin(name);
      set = empty_set('0);
      for (int w = 1; w < int'(L1_WAYS); w++) begin
        others.push_back(new_line(set));
        fill_line(name, others[$], MESI_S);
      end
      pin_lines(name, others, 1);
      pool.delete();
      foreach (others[i]) pool.push_back(others[i]);
      first  = new_line(set);
      second = new_line(set);
      pool.push_back(first);
      hot_banks    = 1'b1;
      load_percent = 100;
      expect_victim(first);

      push_fill(first, MESI_E);
      while (install_queue.size() != 0 || install_presenting) begin
        @(posedge clk);
        #2;
      end
      start_drain(0, bank0_drain(first, 0));
      if (round == 0) begin
        push_fill(second, MESI_S);
      end else begin
        wait_phase(name, 0, WC_SENT);
        push_fill(second, MESI_S);
      end
      forever begin
        if (victim_seen && settled(second)) break;
        @(posedge clk);
        #2;
        if (cycle - last_progress > WATCHDOG) begin
          fail($sformatf("%s: second install never went in", name));
          break;
        end
      end
      foreach (others[i]) release_line(others[i]);
      check_victim(name);
      directed_end(name);
    end
  endtask

  // Ops presented at P0 in the cycle an install is in P3: a drain of the
  // same set, a drain of another set, and an install with a dirty victim
  task automatic case_tag_port();
    string name = "tag port";
    for (int round = 0; round < 3; round++) begin
      logic [SET_BITS-1:0] set;
      logic [SET_BITS-1:0] other_set;
      line_addr_t incoming;
      line_addr_t resident;
      line_addr_t others[$];
      int accepted;
      directed_begin(name);
      set = empty_set('0);
      other_set = empty_set(set);
      resident = new_line(round == 0 ? set : other_set);
      fill_line(name, resident, MESI_E);
      if (round == 2) begin
        // A full set of dirty lines, so the probe install reads a victim
        for (int w = 1; w < int'(L1_WAYS); w++) begin
          others.push_back(new_line(other_set));
          fill_line(name, others[$], MESI_E);
        end
        others.push_back(resident);
        foreach (others[i]) start_drain(i, random_drain(others[i], i));
        foreach (others[i]) wait_phase(name, i, WC_IDLE);
      end
      pool.delete();
      pool.push_back(resident);
      load_percent = 30;

      incoming = new_line(set);
      push_fill(incoming, MESI_E);
      accepted = -1;
      while (accepted < 0) begin
        @(posedge clk);
        #2;
        if (install_queue.size() == 0 && !install_presenting) begin
          foreach (install_flight[f]) begin
            if (fb_used[f] && install_flight[f].job.req.line == incoming) begin
              accepted = install_flight[f].accept_cycle;
            end
          end
          if (accepted < 0) begin
            fail($sformatf("%s: install done before the probe", name));
            break;
          end
        end
      end
      while (int'(cycle) < accepted + 3) begin
        @(posedge clk);
        #2;
      end
      if (int'(cycle) != accepted + 3) fail($sformatf("%s: probe cycle missed", name));
      probe_drain = round != 2;
      probe_cycle = accepted + 3;
      if (round != 2) begin
        start_drain(0, bank0_drain(resident, 0));
      end else begin
        push_fill(new_line(other_set), MESI_E);
      end
      wait_idle(name);
      probe_cycle = -1;
      directed_end(name);
    end
  endtask

  // Partial drains fill the bank-0 write queue while loads hold bank 0, and
  // an install with a dirty victim comes in on top. In even rounds the
  // queued words belong to other sets, so the victim's whole-line read meets
  // a full queue; in odd rounds they belong to the install's own set.
  task automatic case_write_queue_full();
    string name = "write queue full";
    logic [SET_BITS-1:0] set;
    logic [SET_BITS-1:0] busy_sets[$];
    line_addr_t lines[$];
    line_addr_t side_lines[$];
    directed_begin(name);
    set = empty_set('0);
    for (int w = 0; w < int'(L1_WAYS); w++) begin
      lines.push_back(new_line(set));
      fill_line(name, lines[$], MESI_E);
    end
    busy_sets.push_back(set);
    for (int k = 0; k < 3; k++) begin
      logic [SET_BITS-1:0] side = set;
      while (side inside {busy_sets}) side = empty_set(set);
      busy_sets.push_back(side);
      for (int i = 0; i < 2; i++) begin
        side_lines.push_back(new_line(side));
        fill_line(name, side_lines[$], MESI_E);
      end
    end
    pool.delete();
    foreach (side_lines[i]) pool.push_back(side_lines[i]);
    hot_banks    = 1'b1;
    load_percent = 100;

    for (int round = 0; round < 4; round++) begin
      line_addr_t  queued[$];
      int unsigned start;
      // Every line of the set dirty, with nothing left in the queues
      foreach (lines[i]) start_drain(i, random_drain(lines[i], i));
      foreach (lines[i]) wait_phase(name, i, WC_IDLE);
      queued = (round % 2 == 0) ? side_lines : lines;
      start  = drains_accepted;
      foreach (queued[i]) start_drain(i, bank0_drain(queued[i], i));
      while (drains_accepted - start < ((queued.size() < 4) ? queued.size() : 4)) begin
        @(posedge clk);
        #2;
      end
      push_fill(new_line(set), MESI_E);
      wait_idle(name);
      lines.delete();
      foreach (cache[line]) if (set_of(line) == set) lines.push_back(line);
    end
    directed_end(name);
  endtask

  //--------------------------------------------------------------------
  // Directed snoop cases
  //--------------------------------------------------------------------

  task automatic present_snoop(line_addr_t line, bit invalidate);
    @(negedge clk);
    start_snoop(line, invalidate);
    offer_snoop();
  endtask

  task automatic wait_snoop(string name);
    int unsigned start = cycle;
    while (snoop_presenting || snoop_flight.valid) begin
      @(posedge clk);
      #2;
      if (cycle - start > WATCHDOG) begin
        fail($sformatf("%s: snoop never answered", name));
        return;
      end
    end
  endtask

  // Both snoops on a line in M, E, S and I
  task automatic case_snoop_states();
    string name = "snoop states";
    directed_begin(name);
    for (int round = 0; round < 8; round++) begin
      logic [SET_BITS-1:0] set = empty_set('0);
      line_addr_t line = new_line(set);
      bit invalidate = round % 2 != 0;
      int state = round / 2;
      if (state != 3) fill_line(name, line, state == 2 ? MESI_S : MESI_E);
      if (state == 0) begin
        start_drain(0, random_drain(line, 0));
        wait_phase(name, 0, WC_IDLE);
        if (cache[line].state != MESI_M) fail($sformatf("%s: line not in M", name));
      end
      present_snoop(line, invalidate);
      wait_snoop(name);
      if (state != 3 && (invalidate ? cache.exists(line) : cache[line].state != MESI_S)) begin
        fail($sformatf("%s: round %0d left the model line in the wrong state", name, round));
      end
    end
    directed_end(name);
  endtask

  // A snoop behind a drain of its line whose partial word is parked (round
  // 0) or whose merged word waits in the write queue (round 1), with loads
  // on that bank every cycle
  task automatic case_snoop_behind_queued_write();
    string name = "snoop behind queued write";
    for (int round = 0; round < 2; round++) begin
      logic [SET_BITS-1:0] set;
      line_addr_t target;
      line_addr_t others[$];
      int unsigned refused;
      directed_begin(name);
      set = empty_set('0);
      target = new_line(set);
      fill_line(name, target, MESI_E);
      others.push_back(new_line(empty_set(set)));
      fill_line(name, others[$], MESI_E);
      pool.delete();
      pool.push_back(target);
      pool.push_back(others[0]);
      hot_banks    = 1'b1;
      load_percent = 100;
      repeat (4) @(posedge clk);
      #2;
      start_drain(0, bank0_drain(target, 0));
      wait_phase(name, 0, round == 0 ? WC_SENT : WC_WRITTEN);
      if (round == 1) begin
        @(posedge clk);
        #2;
      end
      refused = snoops_refused;
      present_snoop(target, 1'b0);
      wait_snoop(name);
      if (snoops_refused == refused)
        fail($sformatf("%s: round %0d snoop never refused", name, round));
      if (snoop_flight.dirty != 1'b1) fail($sformatf("%s: drained line not dirty", name));
      directed_end(name);
    end
  endtask

  // A snoop meets an install whose only victim is the snooped dirty line:
  // in round 0 the install goes first and the snoop finds the line gone, in
  // round 1 the snoop goes first and the install takes the invalid way
  task automatic case_snoop_meets_install();
    string name = "snoop meets install";
    for (int round = 0; round < 2; round++) begin
      logic [SET_BITS-1:0] set;
      line_addr_t target;
      line_addr_t incoming;
      line_addr_t others[$];
      directed_begin(name);
      set = empty_set('0);
      target = new_line(set);
      fill_line(name, target, MESI_E);
      start_drain(0, random_drain(target, 0));
      wait_phase(name, 0, WC_IDLE);
      for (int w = 1; w < int'(L1_WAYS); w++) begin
        others.push_back(new_line(set));
        fill_line(name, others[$], MESI_S);
      end
      pin_lines(name, others, 1);
      incoming = new_line(set);
      if (round == 0) begin
        expect_victim(target);
        push_fill(incoming, MESI_E);
        while (install_presenting || install_queue.size() != 0) begin
          @(posedge clk);
          #2;
        end
        present_snoop(target, 1'b1);
        wait_snoop(name);
        if (snoop_flight.hit) fail($sformatf("%s: snoop found the evicted line", name));
      end else begin
        present_snoop(target, 1'b1);
        while (!snoop_flight.valid) begin
          @(posedge clk);
          #2;
        end
        push_fill(incoming, MESI_E);
        wait_snoop(name);
        if (!snoop_flight.dirty) fail($sformatf("%s: snoop missed the dirty line", name));
      end
      foreach (others[i]) release_line(others[i]);
      wait_idle(name);
      if (round == 0) check_victim(name);
      if (!cache.exists(incoming)) fail($sformatf("%s: install did not go in", name));
      directed_end(name);
    end
  endtask

  // Take every line of a set back with SnpUnique, so that the cases after
  // this one still find empty sets
  task automatic clear_set(string name, logic [SET_BITS-1:0] set);
    line_addr_t lines[$];
    foreach (cache[line]) if (set_of(line) == set) lines.push_back(line);
    foreach (lines[i]) begin
      present_snoop(lines[i], 1'b1);
      wait_snoop(name);
    end
  endtask

  // Fills of one set come back to back while a snoop to another line of that
  // set waits. Installs go first until F of them have passed the snoop, so
  // it must enter after one to F installs, and the installs must still be
  // coming when it does.
  task automatic case_snoop_among_fills();
    string name = "snoop among fills";
    logic [SET_BITS-1:0] set;
    line_addr_t target;
    int unsigned taken_before;
    int unsigned start;
    directed_begin(name);
    set = empty_set('0);
    for (int k = 0; k < int'(FILL_BUFFERS) + 3 * int'(L1_WAYS); k++) begin
      push_fill(new_line(set), MESI_E);
    end
    start = cycle;
    while (installs_taken == 0 && cycle - start < WATCHDOG) step_cycle();
    target = new_line(set);
    taken_before = installs_taken;
    present_snoop(target, 1'b1);
    start = cycle;
    while (snoop_presenting && cycle - start < WATCHDOG) step_cycle();
    checks++;
    if (snoop_presenting) begin
      fail($sformatf("%s: snoop still waiting after %0d cycles", name, WATCHDOG));
    end else if (installs_taken - taken_before > FILL_BUFFERS) begin
      fail($sformatf("%s: %0d installs of the set passed the snoop, bound %0d", name,
                     installs_taken - taken_before, FILL_BUFFERS));
    end else if (installs_taken == taken_before) begin
      fail($sformatf("%s: the snoop went ahead of the installs", name));
    end else if (install_queue.size() == 0 && !install_presenting) begin
      fail($sformatf("%s: the fills ran out before the snoop went", name));
    end
    $display("    snoop entered after %0d installs", installs_taken - taken_before);
    wait_snoop(name);
    wait_idle(name);
    clear_set(name, set);
    directed_end(name);
  endtask

  // As above, but the snoop has no answer slot while more than F fills of
  // its set go in. Those installs count towards its phase, so once the slot
  // frees, no install may be taken before the snoop enters.
  task automatic case_snoop_waits_for_slot();
    string name = "snoop waits for a slot";
    logic [SET_BITS-1:0] set;
    int unsigned taken_before;
    int unsigned start;
    directed_begin(name);
    set = empty_set('0);
    for (int k = 0; k < 2 * int'(FILL_BUFFERS) + 3 * int'(L1_WAYS); k++) begin
      push_fill(new_line(set), MESI_E);
    end
    start = cycle;
    while (installs_taken == 0 && cycle - start < WATCHDOG) step_cycle();
    slots_blocked = 1'b1;
    taken_before = installs_taken;
    present_snoop(new_line(set), 1'b0);
    start = cycle;
    while (installs_taken - taken_before <= FILL_BUFFERS && cycle - start < WATCHDOG) step_cycle();
    checks++;
    if (install_queue.size() == 0 && !install_presenting) begin
      fail($sformatf("%s: the fills ran out before the slot was freed", name));
    end
    if (!snoop_presenting) fail($sformatf("%s: snoop entered without a slot", name));
    slots_blocked = 1'b0;
    start = cycle;
    while (snoop_presenting && cycle - start < WATCHDOG) step_cycle();
    checks++;
    if (snoop_passes != 0) begin
      fail($sformatf("%s: %0d installs taken after %0d had passed the queued snoop", name,
                     snoop_passes, installs_taken - taken_before - snoop_passes));
    end
    if (cycle - start > 8) begin
      fail($sformatf("%s: snoop entered %0d cycles after its slot freed", name, cycle - start));
    end
    wait_snoop(name);
    wait_idle(name);
    clear_set(name, set);
    directed_end(name);
  endtask

  // Fills of one set back to back against snoops of absent lines in other
  // sets, offered whenever the queue has a slot. Every cycle checks that an
  // install waits for one group of at most Q snoops and a snoop for at most
  // F installs, and here both streams must move and groups must form.
  task automatic case_snoops_against_installs();
    string name = "snoops against installs";
    logic [SET_BITS-1:0] set;
    logic [SET_BITS-1:0] other_set;
    line_addr_t lines[$];
    int unsigned snoops0;
    int unsigned grouped0;
    int unsigned start;
    directed_begin(name);
    set = empty_set('0);
    other_set = empty_set(set);
    for (int k = 0; k < 3 * int'(FILL_BUFFERS); k++) begin
      lines.push_back(new_line(set));
      push_fill(lines[$], MESI_S);
    end
    pool.delete();
    for (int k = 0; k < 2 * int'(SNOOP_ENTRIES) + 4; k++) pool.push_back(new_line(other_set));
    snoops0 = snoops_done;
    grouped0 = snoops_in_groups;
    snoop_percent = 100;
    allow_snoops = 1'b1;
    start = cycle;
    while ((install_queue.size() != 0 || install_presenting) && cycle - start < WATCHDOG) begin
      step_cycle();
    end
    allow_snoops = 1'b0;
    checks++;
    if (install_queue.size() != 0 || install_presenting) begin
      fail($sformatf("%s: fills still waiting after %0d cycles", name, WATCHDOG));
    end
    if (snoops_in_groups == grouped0) fail($sformatf("%s: no snoop went ahead of an install", name));
    if (snoops_done - snoops0 < SNOOP_ENTRIES) begin
      fail($sformatf("%s: only %0d snoops beside %0d fills", name, snoops_done - snoops0,
                     lines.size()));
    end
    $display("    %0d fills and %0d snoops in %0d cycles", lines.size(), snoops_done - snoops0,
             cycle - start);
    wait_idle(name);
    snoop_percent = 5;
    clear_set(name, set);
    directed_end(name);
  endtask

  // Loads on every pipe in every cycle beside snoops of a line in E, in S,
  // absent and in M. Only the snoop of the line in M takes the banks, for its
  // whole-line read in P3, so the loads are refused in that cycle alone.
  task automatic case_snoop_beside_loads();
    string name = "snoop beside loads";
    line_addr_t lines[5];
    bit invalidate[5] = '{1'b0, 1'b1, 1'b1, 1'b0, 1'b1};
    int states[5] = '{1, 2, 3, 0, 0};
    logic [SET_BITS-1:0] set = '0;
    directed_begin(name);
    foreach (lines[i]) begin
      set = empty_set(set);
      lines[i] = new_line(set);
      make_state(name, lines[i], states[i]);
    end
    foreach (lines[i]) begin
      if (states[i] == 0 && (!cache.exists(lines[i]) || cache[lines[i]].state != MESI_M)) begin
        fail($sformatf("%s: line %0h not in M", name, lines[i]));
      end
    end
    pool.delete();
    foreach (lines[i]) pool.push_back(lines[i]);
    hot_banks    = 1'b1;
    load_percent = 100;
    repeat (4) step_cycle();
    foreach (lines[i]) begin
      int p0;
      load_refusals.delete();
      watch_refusals = 1'b1;
      present_snoop(lines[i], invalidate[i]);
      wait_snoop(name);
      repeat (2) step_cycle();
      watch_refusals = 1'b0;
      p0 = snoop_flight.answer_cycle - 4;
      checks++;
      if (snoop_flight.dirty) begin
        if (!load_refusals.exists(p0 + 3) || load_refusals[p0+3] != int'(LD_PIPES)) begin
          fail($sformatf("%s: loads beside the dirty line's read in P3 not refused", name));
        end
        load_refusals.delete(p0 + 3);
      end
      foreach (load_refusals[c]) begin
        fail($sformatf("%s: %0d loads refused in cycle %0d of a snoop %s in P0 at %0d", name,
                       load_refusals[c], c, snoop_flight.dirty ? "dirty" :
                       snoop_flight.hit ? "clean" : "missing", p0));
      end
    end
    foreach (lines[i]) clear_set(name, set_of(lines[i]));
    directed_end(name);
  endtask

  // A snoop to a line under the atomic hold waits outside the pipe while a
  // drain of that very line goes past it; it enters once the hold ends
  task automatic case_snoop_hold();
    string name = "snoop hold";
    logic [SET_BITS-1:0] set;
    line_addr_t target;
    int unsigned start;
    directed_begin(name);
    set = empty_set('0);
    target = new_line(set);
    fill_line(name, target, MESI_E);
    snoop_hold_line = target;
    snoop_hold_left = 1 << 20;
    present_snoop(target, 1'b1);
    start_drain(0, random_drain(target, 0));
    wait_phase(name, 0, WC_IDLE);
    start = cycle;
    while (cycle - start < 20) begin
      @(posedge clk);
      #2;
      if (snoop_flight.valid || !snoop_presenting) fail($sformatf("%s: held snoop entered", name));
    end
    snoop_hold_left = 0;
    wait_snoop(name);
    if (!snoop_flight.dirty) fail($sformatf("%s: snoop missed the drained data", name));
    directed_end(name);
  endtask

  // A SnpUnique takes a shared line whose Upgrade is in flight; the Upgrade
  // is then answered with Data in M and the store drains into it
  task automatic case_upgrade_lost_copy();
    string name = "upgrade after losing the copy";
    logic [SET_BITS-1:0] set;
    line_addr_t target;
    line_addr_t lines[$];
    directed_begin(name);
    set = empty_set('0);
    target = new_line(set);
    fill_line(name, target, MESI_S);
    lines.push_back(target);
    pin_lines(name, lines, 0);
    present_snoop(target, 1'b1);
    wait_snoop(name);
    if (cache.exists(target)) fail($sformatf("%s: line still held", name));
    release_line(target);
    wait_phase(name, 0, WC_IDLE);
    if (!cache.exists(target) || cache[target].state != MESI_M) begin
      fail($sformatf("%s: line not in M after its store", name));
    end
    directed_end(name);
  endtask

  //--------------------------------------------------------------------
  // Directed atomic cases
  //--------------------------------------------------------------------

  task automatic wait_atomic(string name);
    int unsigned start = cycle;
    while (atomic_presenting || atomic_flight.valid || atomic_owning) begin
      @(posedge clk);
      #2;
      if (cycle - start > WATCHDOG) begin
        fail($sformatf("%s: atomic never finished", name));
        show_outstanding();
        return;
      end
    end
  endtask

  // Present an atomic at the next falling edge, as the drive does
  task automatic present_atomic(atomic_req_t req, bit resv, bit kill);
    @(negedge clk);
    atomic_results.delete();
    atomic_killed_log.delete();
    start_atomic(req, resv, kill);
    atomic = atomic_next;
  endtask

  task automatic run_atomic(string name, atomic_req_t req, bit resv, bit kill);
    present_atomic(req, resv, kill);
    wait_atomic(name);
  endtask

  // Make a fresh line in the given state: 0 M, 1 E, 2 S, 3 absent
  task automatic make_state(string name, line_addr_t line, int state);
    if (state == 3) return;
    fill_line(name, line, state == 2 ? MESI_S : MESI_E);
    if (state == 0) begin
      start_drain(0, random_drain(line, 0));
      wait_phase(name, 0, WC_IDLE);
    end
  endtask

  // Every op on a line in M, E, S and I: the first answer is the table's,
  // and LR and AMO then fetch ownership and go through
  task automatic case_atomic_states();
    string name = "atomic states";
    string states[4] = '{"M", "E", "S", "I"};
    atomic_result_e table_result[4][4] = '{
        '{ATOMIC_DONE, ATOMIC_DONE, ATOMIC_SC_FAIL, ATOMIC_DONE},
        '{ATOMIC_DONE, ATOMIC_DONE, ATOMIC_SC_FAIL, ATOMIC_DONE},
        '{ATOMIC_NEED_UPGRADE, ATOMIC_SC_FAIL, ATOMIC_SC_FAIL, ATOMIC_NEED_UPGRADE},
        '{ATOMIC_NEED_GETM, ATOMIC_SC_FAIL, ATOMIC_SC_FAIL, ATOMIC_NEED_GETM}
    };
    directed_begin(name);
    for (int state = 0; state < 4; state++) begin
      for (int op = 0; op < 4; op++) begin
        line_addr_t line = new_line(empty_set('0));
        mem_kind_e kind = (op == 0) ? KIND_LR : (op == 3) ? KIND_AMO : KIND_SC;
        bit high = op % 2 != 0;
        atomic_req_t req;
        make_state(name, line, state);
        req = make_atomic(
            line,
            kind,
            AMO_ADD,
            (state % 2 == 0) ? SIZE_D : SIZE_W,
            $urandom_range(
                0, BANKS - 1
            ),
            high,
            {
              $urandom(), $urandom()
            }
        );
        run_atomic(name, req, op != 2, 1'b0);
        checks++;
        if (atomic_results.size() == 0 || atomic_results[0] != table_result[state][op]) begin
          fail($sformatf(
               "%s: %s on a line in %s answered %s first, expected %s",
               name,
               kind.name(),
               states[state],
               (atomic_results.size() != 0) ? atomic_results[0].name() : "nothing",
               table_result[state][op].name()
               ));
        end
        if (atomic_results.size() != 0 && atomic_results[$] == ATOMIC_DONE && kind != KIND_LR
            && (!cache.exists(
                line
            ) || cache[line].state != MESI_M)) begin
          fail($sformatf("%s: %s left its line out of M", name, kind.name()));
        end
        if (state == 1 && kind == KIND_LR && cache[line].state != MESI_E) begin
          fail($sformatf("%s: LR changed the state of a line in E", name));
        end
      end
    end
    directed_end(name);
  endtask

  // A kill in the P4 cycle writes nothing: the AMO's word stays, and the
  // SC's line stays clean in E, which a SnpShared then shows
  task automatic case_atomic_kill();
    string name = "atomic kill";
    line_addr_t line;
    xdata_t kept;
    int bank = $urandom_range(0, BANKS - 1);
    directed_begin(name);
    line = new_line(empty_set('0));
    make_state(name, line, 0);
    kept = cache[line].data[bank*XLEN+:XLEN];
    run_atomic(name, make_atomic(line, KIND_AMO, AMO_SWAP, SIZE_D, bank, 1'b0, ~kept), 1'b1, 1'b1);
    checks++;
    if (atomic_killed_log.size() != 1 || !atomic_killed_log[0])
      fail($sformatf("%s: not killed", name));
    if (cache[line].data[bank*XLEN+:XLEN] != kept) fail($sformatf("%s: model word changed", name));
    line = new_line(empty_set('0));
    make_state(name, line, 1);
    run_atomic(name, make_atomic(line, KIND_SC, AMO_SWAP, SIZE_W, bank, 1'b1, '1), 1'b1, 1'b1);
    present_snoop(line, 1'b0);
    wait_snoop(name);
    checks++;
    if (snoop_flight.dirty) fail($sformatf("%s: killed SC made its line dirty", name));
    directed_end(name);
  endtask

  // An AMO on a word whose drain waits parked (round 0) or in the write
  // queue (round 1) while loads hold the bank: P0 refuses it until the queue
  // has written, and the AMO reads the drained bytes
  task automatic case_atomic_behind_drain();
    string name = "atomic behind queued write";
    for (int round = 0; round < 2; round++) begin
      line_addr_t  target;
      line_addr_t  other;
      int unsigned refused;
      directed_begin(name);
      target = new_line(empty_set('0));
      make_state(name, target, 1);
      other = new_line(empty_set(set_of(target)));
      fill_line(name, other, MESI_E);
      pool.delete();
      pool.push_back(target);
      pool.push_back(other);
      hot_banks    = 1'b1;
      load_percent = 100;
      repeat (4) @(posedge clk);
      #2;
      start_drain(0, bank0_drain(target, 0));
      wait_phase(name, 0, round == 0 ? WC_SENT : WC_WRITTEN);
      if (round == 1) begin
        @(posedge clk);
        #2;
      end
      refused = atomics_refused;
      run_atomic(name, make_atomic(target, KIND_AMO, AMO_ADD, SIZE_D, 0, 1'b0, 64'h1), 1'b1, 1'b0);
      checks++;
      if (atomics_refused == refused) fail($sformatf("%s: round %0d never refused", name, round));
      directed_end(name);
    end
  endtask

  // Round 0: a SnpUnique and an AMO of one dirty line at P0 together; the
  // snoop goes first and the AMO misses. Round 1: an AMO right behind an
  // install into its set waits for the install to leave the pipe.
  task automatic case_atomic_meets_snoop_install();
    string name = "atomic meets snoop and install";
    line_addr_t target;
    int unsigned refused;
    directed_begin(name);
    target = new_line(empty_set('0));
    make_state(name, target, 0);
    @(negedge clk);
    atomic_results.delete();
    atomic_killed_log.delete();
    start_atomic(make_atomic(target, KIND_AMO, AMO_OR, SIZE_W, 3, 1'b0, 64'hff), 1'b1, 1'b0);
    atomic = atomic_next;
    start_snoop(target, 1'b1);
    offer_snoop();
    wait_snoop(name);
    wait_atomic(name);
    checks++;
    if (!snoop_flight.dirty) fail($sformatf("%s: snoop did not find the dirty line", name));
    if (atomic_results.size() == 0 || atomic_results[0] != ATOMIC_NEED_GETM) begin
      fail($sformatf("%s: AMO did not miss after the snoop", name));
    end
    directed_end(name);

    directed_begin(name);
    target = new_line(empty_set('0));
    make_state(name, target, 1);
    push_fill(new_line(set_of(target)), MESI_E);
    while (install_presenting || install_queue.size() != 0) begin
      @(posedge clk);
      #2;
    end
    refused = atomics_refused;
    run_atomic(name, make_atomic(target, KIND_AMO, AMO_MAXU, SIZE_D, 5, 1'b0, '1), 1'b1, 1'b0);
    checks++;
    if (atomics_refused == refused) fail($sformatf("%s: AMO entered beside the install", name));
    if (atomic_results.size() != 1 || atomic_results[0] != ATOMIC_DONE) begin
      fail($sformatf("%s: AMO behind the install did not go through", name));
    end
    directed_end(name);
  endtask

  // LR, then a SnpUnique to the line waits under the hold while the SC goes
  // through; the snoop then carries the SC's data
  task automatic case_atomic_held_snoop();
    string name = "held snoop and SC";
    line_addr_t target;
    int unsigned start;
    directed_begin(name);
    target = new_line(empty_set('0));
    make_state(name, target, 1);
    run_atomic(name, make_atomic(target, KIND_LR, AMO_ADD, SIZE_D, 2, 1'b0, '0), 1'b1, 1'b0);
    snoop_hold_line = target;
    snoop_hold_left = 1 << 20;
    present_snoop(target, 1'b1);
    start = cycle;
    while (cycle - start < 10) begin
      @(posedge clk);
      #2;
    end
    run_atomic(name, make_atomic(target, KIND_SC, AMO_ADD, SIZE_D, 2, 1'b0, 64'h5a5a), 1'b1, 1'b0);
    checks++;
    if (atomic_results.size() != 1 || atomic_results[0] != ATOMIC_DONE) begin
      fail($sformatf("%s: SC under the hold did not succeed", name));
    end
    if (!snoop_presenting || snoop_flight.valid) fail($sformatf("%s: held snoop entered", name));
    snoop_hold_left = 0;
    wait_snoop(name);
    if (!snoop_flight.dirty) fail($sformatf("%s: snoop missed the SC's data", name));
    directed_end(name);
  endtask

  task automatic wait_victim(string name, int unsigned limit);
    int unsigned start = cycle;
    while (!victim_seen) begin
      @(posedge clk);
      #2;
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: expected victim %0h not evicted within %0d cycles", name, victim_line, limit));
        show_outstanding();
        return;
      end
    end
  endtask

  // A full set with the held line (after its LR) and one open shared line:
  // the install takes the open line while the hold lasts. With that line
  // pinned too, the install waits until the hold ends and then takes the
  // held line.
  task automatic case_held_not_evicted();
    string name = "held line not evicted";
    logic [SET_BITS-1:0] set;
    line_addr_t held;
    line_addr_t open_line;
    line_addr_t incoming;
    line_addr_t others[$];
    line_addr_t open_list[$];
    int unsigned start;
    directed_begin(name);
    set  = empty_set('0);
    held = new_line(set);
    make_state(name, held, 1);
    open_line = new_line(set);
    fill_line(name, open_line, MESI_S);
    for (int w = 2; w < int'(L1_WAYS); w++) begin
      others.push_back(new_line(set));
      fill_line(name, others[$], MESI_S);
    end
    pin_lines(name, others, 1);
    run_atomic(name, make_atomic(held, KIND_LR, AMO_ADD, SIZE_W, 1, 1'b1, '0), 1'b1, 1'b0);
    snoop_hold_line = held;
    snoop_hold_left = 1 << 20;
    expect_victim(open_line);
    incoming = new_line(set);
    push_fill(incoming, MESI_S);
    wait_victim(name, 100);
    victim_expected = 1'b0;
    start = cycle;
    while (!settled(
        incoming
    ) && cycle - start < WATCHDOG) begin
      @(posedge clk);
      #2;
    end

    // Every way closed: the install waits for the hold to end
    if (!settled(incoming)) fail($sformatf("%s: install never went in", name));
    foreach (cache[line]) begin
      if (set_of(line) == set && line != held && !pinned_line(line)) open_list.push_back(line);
    end
    pin_lines(name, open_list, WC_IDS - 1);
    expect_victim(held);
    push_fill(new_line(set), MESI_E);
    start = cycle;
    while (cycle - start < 40) begin
      @(posedge clk);
      #2;
      if (install_queue.size() == 0 && !install_presenting) begin
        fail($sformatf("%s: install accepted with every way pinned or held", name));
        break;
      end

      // The miss unit must learn that no way is open, so that it offers another fill
      if (install_presenting && cycle - start >= 8 && !install_no_way) begin
        fail($sformatf("%s: install refused without the no-way indication", name));
        break;
      end
    end
    snoop_hold_left = 0;
    wait_victim(name, WATCHDOG);
    foreach (others[i]) release_line(others[i]);
    foreach (open_list[i]) release_line(open_list[i]);
    check_victim(name);
    directed_end(name);
  endtask

  //--------------------------------------------------------------------
  // Directed cases of refused ownership requests
  //--------------------------------------------------------------------

  // Longest wait of an install whose fill has its data, from the line-pipe
  // terms of D_fill (the acknowledge term left out)
  localparam int INSTALL_BOUND =
      5 * (FILL_BUFFERS + SNOOP_ENTRIES + 2) + 5 * (FILL_BUFFERS + SNOOP_ENTRIES - 1) + 9;

  task automatic step_cycle();
    @(posedge clk);
    #2;
  endtask

  // Every way of a set holds a shared line. In round 0 a drain of each line
  // (an atomic on the first line in the atomic variant) has its ownership
  // request refused, and keeps retrying, while two fills of the set wait to
  // install. In round 1 only the first line has a refused request and the
  // others have their Upgrades in flight, so the first fill must take the
  // first line. The miss unit refuses every request until both fills are in.
  task automatic case_refused_beside_fills(bit atomic_op);
    string name = atomic_op ? "atomic refused beside fills" : "drain refused beside fills";
    int saved = refuse_percent;
    for (int round = 0; round < 2; round++) begin
      logic [SET_BITS-1:0] set;
      line_addr_t lines[$];
      line_addr_t pinned[$];
      line_addr_t incoming[2];
      int first_drain;
      int unsigned start;
      bit all_refused;
      directed_begin($sformatf("%s, round %0d", name, round));
      refuse_percent = 0;
      set = empty_set('0);
      for (int w = 0; w < int'(L1_WAYS); w++) begin
        lines.push_back(new_line(set));
        fill_line(name, lines[$], MESI_S);
      end
      if (round == 1) begin
        for (int w = 1; w < int'(L1_WAYS); w++) pinned.push_back(lines[w]);
        pin_lines(name, pinned, 1);
      end

      // Requests that the miss unit refuses
      refuse_all = 1'b1;
      atomic_refusals = 0;
      foreach (wc_refusals[id]) wc_refusals[id] = 0;
      first_drain = atomic_op ? 1 : 0;
      if (atomic_op) begin
        present_atomic(make_atomic(lines[0], KIND_AMO, AMO_ADD, SIZE_D, 0, 1'b0, 64'h1), 1'b1,
                       1'b0);
      end
      for (int w = first_drain; w < ((round == 0) ? int'(L1_WAYS) : 1); w++) begin
        start_drain(w, random_drain(lines[w], w));
      end
      start = cycle;
      do begin
        step_cycle();
        all_refused = !atomic_op || atomic_refusals != 0;
        for (int w = first_drain; w < ((round == 0) ? int'(L1_WAYS) : 1); w++) begin
          if (wc_refusals[w] == 0) all_refused = 1'b0;
        end
      end while (!all_refused && cycle - start <= WATCHDOG);
      if (!all_refused) fail($sformatf("%s: a request was never answered and refused", name));

      // Both fills go in while the requests keep coming back refused
      if (round == 1) expect_victim(lines[0]);
      incoming[0] = new_line(set);
      push_fill(incoming[0], MESI_E);
      incoming[1] = new_line(set);
      push_fill(incoming[1], MESI_S);
      installed.delete();
      start = cycle;
      while (!installed.exists(incoming[0]) || !installed.exists(incoming[1])) begin
        step_cycle();
        if (cycle - start > INSTALL_BOUND) begin
          fail($sformatf("%s, round %0d: fills not installed within %0d cycles", name, round,
                         INSTALL_BOUND));
          show_outstanding();
          break;
        end
      end
      if (cycle - start > refusal_longest_install) refusal_longest_install = cycle - start;
      checks++;
      if (round == 1 && !victim_seen) begin
        fail($sformatf("%s: line %0h of the refused request was not the victim", name, lines[0]));
      end

      // Then the miss unit takes the requests again
      refuse_all = 1'b0;
      foreach (pinned[i]) release_line(pinned[i]);
      if (round == 1) check_victim(name);
      wait_idle(name);
      refusal_cases++;
      directed_end(name);
    end
    refuse_percent = saved;
  endtask

  // The ownership answer of a drain or an atomic comes in the cycle an
  // install into its set is presented, or one cycle either side. The set
  // holds the op's shared line, an open shared line, and from four ways up
  // shared lines whose Upgrades are in flight. A taken request pins the op's
  // way, so the install must take the open line. A refused one pins nothing,
  // and with the open line's Upgrade in flight too, the install must take
  // the op's line.
  task automatic case_answer_beside_install();
    string name = "ownership answer beside an install";
    int saved = refuse_percent;
    for (int round = 0; round < 12; round++) begin
      bit atomic_op = round / 6 != 0;
      bit taken = (round / 3) % 2 == 0;
      int offset = round % 3 - 1;
      logic [SET_BITS-1:0] set;
      line_addr_t target;
      line_addr_t open_line;
      line_addr_t incoming;
      line_addr_t others[$];
      line_addr_t open_list[$];
      string op_name = atomic_op ? "atomic" : "drain";
      string answer_name = taken ? "taken" : "refused";
      int answer;
      int unsigned start;
      directed_begin($sformatf("%s, %s %s, install at %0d", name, op_name, answer_name, offset));
      refuse_percent = 0;
      set = empty_set('0);
      target = new_line(set);
      fill_line(name, target, MESI_S);
      open_line = new_line(set);
      fill_line(name, open_line, MESI_S);
      for (int w = 2; w < int'(L1_WAYS); w++) begin
        others.push_back(new_line(set));
        fill_line(name, others[$], MESI_S);
      end
      pin_lines(name, others, 2);
      if (taken) begin
        hold_line[target] = 1'b1;
        expect_victim(open_line);
      end else begin
        open_list.push_back(open_line);
        pin_lines(name, open_list, 1);
        expect_victim(target);
      end
      refuse_all = !taken;
      wc_answer_cycle[0] = -1;
      atomic_answer_cycle = -1;

      // The op, and the cycle of its answer: P3 for a drain, P4 for an atomic
      if (atomic_op) begin
        present_atomic(make_atomic(target, KIND_AMO, AMO_XOR, SIZE_W, 3, 1'b1, 64'hff), 1'b1,
                       1'b0);
        start = cycle;
        while (!atomic_flight.valid && cycle - start <= WATCHDOG) step_cycle();
        answer = atomic_flight.answer_cycle;
      end else begin
        start_drain(0, random_drain(target, 0));
        wait_phase(name, 0, WC_SENT);
        answer = wc[0].since + 3;
      end
      while (int'(cycle) < answer + offset) step_cycle();
      incoming = new_line(set);
      watch_line = incoming;
      watch_presented = -1;
      push_fill(incoming, MESI_E);
      installed.delete();
      start = cycle;
      while (!installed.exists(incoming)) begin
        step_cycle();
        if (cycle - start > INSTALL_BOUND) begin
          fail($sformatf("%s: install not done within %0d cycles", name, INSTALL_BOUND));
          show_outstanding();
          break;
        end
      end

      if (cycle - start > refusal_longest_install) refusal_longest_install = cycle - start;

      // The timing the round was meant to have
      checks++;
      if (watch_presented != answer + offset) begin
        fail($sformatf("%s: install presented in cycle %0d, answer in %0d, offset %0d", name,
                       watch_presented, answer, offset));
      end
      if ((atomic_op ? atomic_answer_cycle : wc_answer_cycle[0]) != answer) begin
        fail($sformatf("%s: ownership answer in cycle %0d, expected in %0d", name,
                       atomic_op ? atomic_answer_cycle : wc_answer_cycle[0], answer));
      end
      if ((atomic_op ? atomic_answer_taken : wc_answer_taken[0]) != taken) begin
        fail($sformatf("%s: request taken %0b, meant %0b", name, !taken, taken));
      end
      if (!victim_seen) begin
        fail($sformatf("%s: install did not take line %0h", name, victim_line));
      end
      watch_presented = -2;

      refuse_all = 1'b0;
      release_line(target);
      foreach (open_list[i]) release_line(open_list[i]);
      foreach (others[i]) release_line(others[i]);
      check_victim(name);
      refusal_cases++;
      directed_end(name);
    end
    refuse_percent = saved;
  endtask

  // Directed prefetched-bit case
  //--------------------------------------------------------------------

  // Loads on the pipes that use_pipe names, all to one line, each on the bank
  // of its pipe number. They go again until all are granted in one cycle.
  task automatic direct_loads(string name, logic [LD_PIPES-1:0] use_pipe, line_addr_t line,
                              bit probe);
    int tries = 0;
    bit done;
    do begin
      for (int p = 0; p < int'(LD_PIPES); p++) begin
        direct_valid[p]   = use_pipe[p];
        direct_line[p]    = line;
        direct_probe[p]   = probe;
        direct_granted[p] = 1'b0;
      end
      step_cycle();
      done = 1'b1;
      for (int p = 0; p < int'(LD_PIPES); p++) begin
        if (use_pipe[p] && !direct_granted[p]) done = 1'b0;
      end
      tries++;
    end while (!done && tries < 100);
    foreach (direct_valid[p]) direct_valid[p] = 1'b0;
    if (!done) fail($sformatf("%s: directed loads never granted", name));
  endtask

  task automatic expect_first_uses(string name, string step, int unsigned expected);
    step_cycle();
    step_cycle();
    checks++;
    if (pf_firsts != expected) begin
      fail($sformatf("%s: %s gave %0d first uses in all, expected %0d", name, step, pf_firsts,
                     expected));
    end
  endtask

  // Prefetched lines in sets of their own: probes and a SnpShared leave the
  // bit, two demand hits in one cycle or in back-to-back cycles use it once,
  // and a SnpUnique takes it with the line, so the line filled again by a
  // demand miss has none. Last, a demand hit on a prefetched victim in the
  // cycle of the state write of the prefetched line that replaces it uses
  // the victim's bit and leaves the new line's.
  task automatic case_prefetched_bit();
    string name = "prefetched bit";
    logic [LD_PIPES-1:0] all_pipes = '1;
    line_addr_t shared_line;
    line_addr_t stream_line;
    line_addr_t unique_line;
    line_addr_t incoming;
    logic [SET_BITS-1:0] full_set;
    int unsigned base;
    directed_begin(name);
    shared_line = new_line(empty_set('0));
    fill_line(name, shared_line, MESI_E, 1'b1);
    stream_line = new_line(empty_set(set_of(shared_line)));
    fill_line(name, stream_line, MESI_S, 1'b1);
    unique_line = new_line(empty_set(set_of(stream_line)));
    fill_line(name, unique_line, MESI_E, 1'b1);
    base = pf_firsts;

    direct_loads(name, all_pipes, shared_line, 1'b1);
    expect_first_uses(name, "probes", base);
    present_snoop(shared_line, 1'b0);
    wait_snoop(name);
    if (!cache[shared_line].pf) fail($sformatf("%s: SnpShared took the model's bit", name));
    direct_loads(name, all_pipes, shared_line, 1'b0);
    expect_first_uses(name, "hits in one cycle", base + 1);

    direct_loads(name, 1, stream_line, 1'b0);
    direct_loads(name, 1, stream_line, 1'b0);
    expect_first_uses(name, "back-to-back hits", base + 2);

    present_snoop(unique_line, 1'b1);
    wait_snoop(name);
    fill_line(name, unique_line, MESI_E);
    direct_loads(name, all_pipes, unique_line, 1'b0);
    expect_first_uses(name, "hits after SnpUnique", base + 2);

    full_set = empty_set(set_of(unique_line));
    for (int w = 0; w < int'(L1_WAYS); w++) fill_line(name, new_line(full_set), MESI_E, 1'b1);
    incoming = new_line(full_set);
    victim_load_granted = 1'b0;
    victim_load_armed = 1'b1;
    fill_line(name, incoming, MESI_E, 1'b1);
    victim_load_armed = 1'b0;
    if (!victim_load_granted) fail($sformatf("%s: load to the victim not granted", name));
    expect_first_uses(name, "hit on the victim", base + 3);
    direct_loads(name, 1, incoming, 1'b0);
    expect_first_uses(name, "hit on the line that replaced it", base + 4);
    directed_end(name);
  endtask

  string phase_names[5] = '{"conflict", "hot banks", "reset", "spread", "throughput"};

  task automatic make_pool(int sets_used, int tags_per_set);
    pool.delete();
    for (int s = 0; s < sets_used; s++) begin
      logic [SET_BITS-1:0] set = SET_BITS'($urandom_range(0, SETS - 1));
      for (int t = 0; t < tags_per_set; t++) begin
        line_addr_t line;
        line = {TAG_BITS'($urandom_range(0, 4095)), set};
        line[LINE_ADDR_W-1] = 1'b0;
        pool.push_back(line);
      end
    end
  endtask

  initial begin
    int unsigned cycles;
    int unsigned measure_cycles;
    int unsigned t0;
    int unsigned grants0;
    int unsigned requests0;
    int unsigned drains0;
    real load_rate;
    real drain_rate;
    real offered;
    int unsigned random_drains_refused;
    int unsigned random_atomics_refused;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("measure=%d", measure_cycles)) measure_cycles = 10000;
    void'($urandom(seed));

    cycle = 0;
    resets = 0;
    errors = 0;
    checks = 0;
    wc_presenting = -1;
    install_presenting = 1'b0;
    install_wait = 0;
    install_rotations = 0;
    foreach (wc[id]) wc[id].phase = WC_IDLE;
    foreach (snap[p]) snap[p].valid = 1'b0;
    foreach (fb_used[f]) fb_used[f] = 1'b0;
    foreach (pin_wait[f]) pin_wait[f] = 0;
    foreach (direct_valid[p]) direct_valid[p] = 1'b0;
    victim_load_armed = 1'b0;
    victim_load_sent = 1'b0;
    victim_load_granted = 1'b0;
    probe_percent = 0;
    prefetch_percent = 40;
    pf_installs = 0;
    pf_firsts = 0;
    pf_first_pairs = 0;
    pf_evicted = 0;
    pf_snoop_lost = 0;
    pf_snoop_kept = 0;
    pf_probes = 0;
    pf_probes_lost = 0;
    pf_probe_hits = 0;
    pf_probe_misses = 0;
    pf_probe_pairs = 0;
    ld_req = '0;
    ld_s2_valid = '0;
    ld_s2_tag = '0;
    install = '0;
    drain = '0;
    pin = '0;
    head_pin = '0;
    head_pin_on = 1'b0;
    head_pin_left = 0;
    hard_pin_cycle = 0;
    head_pins = 0;
    head_protected_installs = 0;
    head_yields = 0;
    allow_fills = 1'b0;
    allow_drains = 1'b0;
    load_percent = 0;
    conflict_percent = 10;
    hot_banks = 1'b0;
    victim_expected = 1'b0;
    victim_seen = 1'b0;
    probe_cycle = -1;
    probe_drain = 1'b0;
    probes_refused = 0;
    directed_cases = 0;
    allow_snoops = 1'b0;
    snoop_presenting = 1'b0;
    snoop_flight.valid = 1'b0;
    snoop_flights.delete();
    snoop_percent = 5;
    snoops_overlapped = 0;
    snoop = '0;
    snp_hold = '0;
    atomic = '0;
    atomic_resv = 1'b0;
    atomic_kill = 1'b0;
    allow_atomics = 1'b0;
    atomic_presenting = 1'b0;
    atomic_owning = 1'b0;
    atomic_flight.valid = 1'b0;
    snoop_hold_line = '0;
    snoop_hold_left = 0;
    install_now_q = '0;
    foreach (atomics_done[k]) atomics_done[k] = 0;
    atomics_written = 0;
    atomics_killed = 0;
    atomics_refused = 0;
    atomic_owns = 0;
    sc_fails = 0;
    held_snoop_cycles = 0;
    if (!$value$plusargs("refuse=%d", refuse_percent)) refuse_percent = 0;
    refuse_all = 1'b0;
    drain_refuse = 1'b0;
    atomic_refuse = 1'b0;
    drains_own_refused = 0;
    atomics_own_refused = 0;
    atomic_refusals = 0;
    foreach (wc_refusals[id]) wc_refusals[id] = 0;
    foreach (wc_answer_cycle[id]) wc_answer_cycle[id] = -1;
    atomic_answer_cycle = -1;
    watch_line = '0;
    watch_presented = -2;
    refusal_cases = 0;
    refusal_longest_install = 0;
    cache_refused_drains = 0;
    cache_refused_atomics = 0;
    foreach (wc_owns[id]) wc_owns[id] = 0;
    snoops_done = 0;
    snoops_dirty = 0;
    snoops_refused = 0;
    installs_taken = 0;
    marks_seen = 0;
    snoops_clean = 0;
    snoops_missed = 0;
    snoop_data_checks = 0;
    upgrades_lost = 0;
    foreach (slot_free_at[k]) slot_free_at[k] = 0;
    slots_blocked = 1'b0;
    slot_wait_cycles = 0;
    snoop_passes = 0;
    install_passes = 0;
    snoop_passes_most = 0;
    install_passes_most = 0;
    snoops_in_groups = 0;
    port_rule_checks = 0;
    line_writes_warned = 0;
    loads_beside_snoops = 0;
    watch_refusals = 1'b0;
    head_percent = 30;
    head_pairs = '{default: 0};

    sweep_valid = 1'b0;
    run = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;
    run   = 1'b1;

    // Phases, in order:
    //   conflict    few sets, more lines than ways: fills, victims, upgrades, GetM
    //   hot banks   loads hold banks 0 and 1 every cycle, so writes there wait
    //               in the bank queues until they are full, old, or in the way
    //   reset       reset at a random point of busy traffic, then the same again
    //   spread      many sets, mostly hits once warm
    //   throughput  every pool line present and writable, two loads and one
    //               drain offered every cycle, 10% same-bank pairs
    // Each phase ends with the traffic drained and every held word read back.
    // The phases share one loop so that the simulator builds each step once.
    for (int phase = 0; phase < 5; phase++) begin
      string name;
      int unsigned length;
      name = phase_names[phase];
      length = (phase == 2) ? cycles / 4 : cycles / 2;
      allow_fills  = phase != 4;
      allow_drains = 1'b1;
      allow_snoops = phase != 4;
      // The spread phase offers snoops back to back
      snoop_percent = (phase == 3) ? 40 : 5;
      allow_atomics = phase != 4;
      hot_banks    = phase == 1;
      load_percent = (phase == 0) ? 60 : (phase == 3) ? 70 : (phase == 2) ? 80 : 100;
      // The throughput phase measures demand loads alone
      probe_percent = (phase == 4) ? 0 : 20;
      if (phase == 4) begin
        pool.delete();
        foreach (cache[line]) if (cache[line].state != MESI_S) pool.push_back(line);
        length = measure_cycles;
      end else if (phase == 3) begin
        make_pool(64, 2);
      end else begin
        make_pool(4, 3 * L1_WAYS);
      end
      if (phase == 2) begin
        run_phase("before reset", 200 + $urandom_range(0, 300));
        reset_now();
      end
      t0 = cycle;
      grants0 = load_grants;
      requests0 = load_requests;
      drains0 = drains_accepted;
      head_pin_on = phase != 4;
      run_phase(name, length);
      head_pin_on = 1'b0;
      load_rate  = real'(load_grants - grants0) / real'(cycle - t0);
      drain_rate = real'(drains_accepted - drains0) / real'(cycle - t0);
      offered    = real'(load_requests - requests0) / real'(cycle - t0);
      quiesce(name);
      hot_banks = 1'b0;
      sweep();
    end

    random_drains_refused  = drains_own_refused;
    random_atomics_refused = atomics_own_refused;

    // Directed cases, each in fresh sets of the warm cache
    case_victim_behind_queued_write();
    case_evict_during_upgrade();
    case_install_same_way();
    case_tag_port();
    case_write_queue_full();
    case_snoop_states();
    case_snoop_behind_queued_write();
    case_snoop_meets_install();
    case_snoop_among_fills();
    case_snoop_waits_for_slot();
    case_snoops_against_installs();
    case_snoop_beside_loads();
    case_snoop_hold();
    case_upgrade_lost_copy();
    case_atomic_states();
    case_atomic_kill();
    case_atomic_behind_drain();
    case_atomic_meets_snoop_install();
    case_atomic_held_snoop();
    case_held_not_evicted();
    case_refused_beside_fills(1'b0);
    case_refused_beside_fills(1'b1);
    case_answer_beside_install();
    case_last_way_refused(1'b0);
    case_last_way_refused(1'b1);
    case_prefetched_bit();

    $display("tb_dcache: %0d KiB %0d ways %0d load pipes, seed %0d", L1_KIB, L1_WAYS, LD_PIPES,
             seed);
    $display("  checks %0d, drains written %0d, upgrades %0d, GetM installs %0d", checks,
             drains_written, upgrades, getms);
    $display("  evictions %0d (dirty %0d), resets in traffic %0d, installs sent back %0d",
             evictions, dirty_evictions, resets, install_rotations);
    $display("  throughput over %0d cycles: loads %0.3f of %0d a cycle, drains %0.3f a cycle",
             measure_cycles, load_rate, LD_PIPES, drain_rate);
    $display("  pool of %0d lines, %0.2f loads offered a cycle", pool.size(), offered);
    $display("  directed runs %0d, probe ops refused %0d", directed_cases, probes_refused);
    $display("  snoops %0d (dirty %0d, refused cycles %0d, behind another snoop %0d), marks %0d",
             snoops_done, snoops_dirty, snoops_refused, snoops_overlapped, marks_seen);
    $display("  snoop answers clean %0d, missed %0d, dirty data compared %0d, slot waits %0d cycles",
             snoops_clean, snoops_missed, snoop_data_checks, slot_wait_cycles);
    $display("  waiting Upgrades whose line a SnpUnique took %0d", upgrades_lost);
    $display("  most installs past a snoop %0d (bound %0d), most snoops past an install %0d (bound %0d)",
             snoop_passes_most, FILL_BUFFERS, install_passes_most, SNOOP_ENTRIES);
    $display("  snoops ahead of an install %0d, port rules checked %0d, line writes warned %0d",
             snoops_in_groups, port_rule_checks, line_writes_warned);
    $display("  loads beside clean or missing snoops %0d, bank clashes won by pipe 0 %0d, pipe 1 %0d",
             loads_beside_snoops, head_pairs[0], head_pairs[1]);
    $display("  atomics done LR %0d SC %0d AMO %0d, written %0d, SC failed %0d, killed %0d",
             atomics_done[0], atomics_done[1], atomics_done[2], atomics_written, sc_fails,
             atomics_killed);
    $display("  atomic ownership fetches %0d, refused cycles %0d, held snoop cycles %0d",
             atomic_owns, atomics_refused, held_snoop_cycles);
    $display("  ownership requests refused at random (%0d%%): drains %0d, atomics %0d",
             refuse_percent, random_drains_refused, random_atomics_refused);
    $display("  refused in all: drains %0d, atomics %0d, directed refusal runs %0d",
             drains_own_refused, atomics_own_refused, refusal_cases);
    $display("  refused by the cache for the last open way: drains %0d, atomics %0d",
             cache_refused_drains, cache_refused_atomics);
    $display("  installs beside refused or taken requests done within %0d cycles, bound %0d",
             refusal_longest_install, INSTALL_BOUND);
    $display("  head pins %0d, fills kept by them %0d, of those evicted beside other pins %0d",
             head_pins, head_protected_installs, head_yields);
    $display("  prefetched installs %0d, first uses %0d (%0d beside a hit of the other pipe)",
             pf_installs, pf_firsts, pf_first_pairs);
    $display("  prefetched lines evicted %0d, invalidated %0d, kept by SnpShared %0d", pf_evicted,
             pf_snoop_lost, pf_snoop_kept);
    $display("  prefetch probes %0d (hits %0d, misses %0d, tag port lost %0d, beside a load %0d)",
             pf_probes, pf_probe_hits, pf_probe_misses, pf_probes_lost, pf_probe_pairs);
    if (checks < 1000 || drains_written == 0 || evictions == 0 || upgrades == 0 || getms == 0
        || resets == 0 || directed_cases != 48 || probes_refused != 3 || snoops_done < 50
        || snoops_overlapped < 10 || snoops_dirty == 0 || marks_seen == 0 || atomics_done[0] < 20 || atomics_done[1] < 20
        || atomics_done[2] < 20 || sc_fails == 0 || atomics_killed == 0 || atomic_owns == 0
        || held_snoop_cycles == 0 || refusal_cases != 16 || head_protected_installs == 0
        || pf_installs == 0 || pf_firsts == 0 || pf_evicted == 0 || pf_snoop_lost == 0
        || pf_snoop_kept == 0 || pf_probe_hits == 0 || pf_probe_misses == 0
        || pf_probes_lost == 0 || (LD_PIPES > 1 && (pf_first_pairs == 0 || pf_probe_pairs == 0))
        || (refuse_percent > 0 && (random_drains_refused == 0 || random_atomics_refused == 0))
        || snoops_clean == 0 || snoops_missed == 0 || snoop_data_checks == 0
        || slot_wait_cycles == 0 || snoop_passes_most == 0 || snoops_in_groups == 0
        || port_rule_checks == 0 || line_writes_warned == 0 || loads_beside_snoops == 0
        || (LD_PIPES > 1 && (head_pairs[0] == 0 || head_pairs[1] == 0))) begin
      fail("the run missed a main case");
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
