// Core model: dispatch, operand issue, flushes and in-order retirement with the model checks
module tb_core
  import sp_lsu_pkg::*;
  import tb_pkg::*;
#(
    parameter int LD_PIPES   = 2,
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 56
) (
    input logic        i_clk,
    input logic        i_rst_status,
    input xlate_ctrl_t i_xlate,

    output logic     [DISP_SLOTS-1:0] o_disp_valid,
    output disp_op_t [DISP_SLOTS-1:0] o_disp_op,
    input  logic     [  LQ_IDX_W-1:0] i_lq_free,
    input  logic     [    SQ_IDX_W:0] i_sq_free,
    input  lq_pos_t                   i_lq_tail,
    input  sq_pos_t                   i_sq_tail,
    input  logic     [ BAR_CNT_W-1:0] i_bar_free,

    output logic   [LD_PIPES-1:0]               o_ld_valid,
    input  logic   [LD_PIPES-1:0]               i_ld_ready,
    output logic   [LD_PIPES-1:0][LQ_IDX_W-1:0] o_ld_lq_idx,
    output xdata_t [LD_PIPES-1:0]               o_ld_base,
    output logic   [LD_PIPES-1:0][        11:0] o_ld_offset,

    output logic                  o_sta_valid,
    input  logic                  i_sta_ready,
    output logic   [SQ_IDX_W-1:0] o_sta_sq_idx,
    output xdata_t                o_sta_base,
    output logic   [        11:0] o_sta_offset,

    output logic                  o_std_valid,
    input  logic                  i_std_ready,
    output logic   [SQ_IDX_W-1:0] o_std_sq_idx,
    output xdata_t                o_std_data,

    input logic   [LD_PIPES-1:0]               i_wb_valid,
    input logic   [LD_PIPES-1:0][LQ_IDX_W-1:0] i_wb_lq_idx,
    input age_t   [LD_PIPES-1:0]               i_wb_age,
    input rd_t    [LD_PIPES-1:0]               i_wb_rd,
    input xdata_t [LD_PIPES-1:0]               i_wb_data,
    input logic   [LD_PIPES-1:0]               i_wb_fault,
    input cause_e [LD_PIPES-1:0]               i_wb_cause,
    input va_t    [LD_PIPES-1:0]               i_wb_tval,

    input  cmpl_t [1:0] i_cmpl,
    output age_t        o_retire_age,
    output logic        o_flush_valid,
    output age_t        o_flush_age,
    input  logic        i_viol_valid,
    input  age_t        i_viol_age,
    input  logic        i_amo_busy
);

  localparam int AGES = 1 << AGE_W;
  localparam int NONE = -1;

  typedef struct {
    bit store;
    bit fence;
    ord_class_e ord;
    rw_set_t pred;
    rw_set_t succ;
    longint pc;
    mem_size_e size;
    bit sign;
    longint unsigned va;
    logic [11:0] offset;
    longint unsigned data;
    bit hold_ld;
    bit hold_sta;
    bit hold_std;
    bit hold_retire;
    int pipe;
    int delay_ld;
    int delay_sta;
    int delay_std;
    bit retired;
    bit faulted;
    bit skipped;
    longint unsigned value;
    longint unsigned first_disp_cycle;
    longint unsigned disp_cycle;
    longint unsigned issue_cycle;
    longint unsigned done_cycle;
    int dispatches;
    bit atomic;
    mem_kind_e atomic_kind;
    amo_op_e amo_op;
    int data_from;
    longint unsigned data_delta;
    int loop_lr;
    int attempts;
    longint unsigned ready_cycle;
    longint unsigned retire_cycle;
    int pace;
  } prog_op_t;

  typedef struct {
    bit valid;
    int prog;
    bit store;
    bit fence;
    rd_t rd;
    int qidx;
    longint unsigned disp_cycle;
    longint unsigned ld_at;
    longint unsigned sta_at;
    longint unsigned std_at;
    bit ld_issued;
    bit sta_issued;
    bit std_issued;
    longint unsigned ld_cycle;
    longint unsigned sta_cycle;
    longint unsigned std_cycle;
    bit done;
    longint unsigned done_cycle;
    bit fault;
    int cause;
    va_t tval;
    longint unsigned data;
    bit atomic;
    bit sq_released;
    longint unsigned std_value;
    longint unsigned head_cycle;
    longint unsigned ready_cycle;
  } inst_t;

  // Program and knobs
  prog_op_t prog[$];
  bit run = 0;
  int dispatch_percent = 70;
  int dispatch_width = 4;
  bit dispatch_full = 0;
  int age_gap_percent = 10;
  int issue_percent = 80;
  int issue_oldest_percent = 30;
  int delay_min = 0;
  int delay_max = 12;
  int retire_stall_percent = 20;
  int flush_per_mille = 0;
  int viol_flush_delay_max = 3;
  int core_id = 0;
  int force_flush_prog = NONE;

  // Paced loads issue in their own order, at most one every pace_cycles
  // cycles, whatever the loads around them do
  int pace_cycles = 0;
  int paced_count = 0;
  int paced_issued = 0;
  longint unsigned paced_last = 0;

  // A forced flush with a delay waits until its op has been at the retire
  // pointer with every operand accepted for that many cycles. It is refused,
  // and dropped, where the atomic busy rule forbids it.
  int force_flush_delay = NONE;
  bit force_flush_refused = 0;
  bit force_flush_missed = 0;
  longint unsigned force_flush_cycle = 0;

  // A failed SC of an increment loop re-runs its LR and SC
  int loop_attempt_limit = 1000;
  bit restart_valid = 0;
  int restart_prog = NONE;

  // Fences go out only against o_bar_free. With fences off (+nofences) they
  // are dropped at dispatch and counted.
  bit fences = 1;
  initial if ($test$plusargs("nofences")) fences = 0;
  int bar_entries = BAR_MAX;
  int bar_stall_limit = 16;

  // Checker hook: every retired op goes to the axiomatic checker in program
  // order, and loads in [shared_lo, shared_hi) are not value-checked here
  bit ax_log = 0;
  longint unsigned shared_lo = 0;
  longint unsigned shared_hi = 0;

  // Machine state
  inst_t inst[AGES];
  int lq_owner[LQ_MAX];
  int sq_owner[SQ_MAX];
  int disp_idx = 0;
  age_t next_age = '0;
  age_t ret_age = '0;
  int live_loads = 0;
  int live_stores = 0;
  int live_fences = 0;
  int open_fences = 0;
  int bar_stall = 0;
  int ld_sel[LD_PIPES];
  int sta_sel = NONE;
  int std_sel = NONE;
  bit pend_valid = 0;
  age_t pend_age;
  longint unsigned pend_due;
  bit trap_valid = 0;
  age_t trap_age;
  longint unsigned flush_cycle = '1;
  age_t flush_age;
  bit flush_now;
  bit reset_seen = 0;

  // Counts
  longint unsigned last_retire = 0;
  int retired_loads = 0;
  int retired_stores = 0;
  int traps = 0;
  int flushes_random = 0;
  int flushes_viol = 0;
  int violations = 0;
  int writebacks = 0;
  int completions = 0;
  int fence_completions = 0;
  int retired_fences = 0;
  int fences_skipped = 0;
  int unchecked_loads = 0;
  int resets = 0;
  longint unsigned first_dispatch = 0;
  int retired_atomics = 0;
  int sc_successes = 0;
  int sc_failures = 0;
  int loop_retries = 0;
  int atomic_cancels = 0;
  int flushes_refused = 0;
  longint unsigned atomic_left_cycle = 0;
  longint unsigned busy_rise_cycle = 0;
  bit busy_before = 0;

  // A store at the retire pointer whose completion is on o_cmpl retires in
  // that same cycle when this is set. The completion is then skipped when
  // the snapshot brings it a cycle later.
  bit retire_at_cmpl = 0;
  int early_age = NONE;
  longint unsigned early_cycle = 0;
  int early_retires = 0;

  // A flush that removes an op whose operand the core has not yet sent
  // presents that operand anyway in the flush cycle when this is set: the
  // load issue on pipe 0, the store address or the store data. The test sets
  // the ghost address and data apart from the op's own.
  bit issue_in_flush = 0;
  longint unsigned ghost_va_delta = 0;
  longint unsigned ghost_data_flip = 0;
  bit ghost_ld = 0;
  bit ghost_sta = 0;
  bit ghost_std = 0;
  int ghost_lq_idx;
  int ghost_sq_idx;
  int ghost_std_idx;
  longint unsigned ghost_ld_base;
  longint unsigned ghost_sta_base;
  longint unsigned ghost_std_data;
  int ghosts_taken[3] = '{0, 0, 0};
  bit [2:0] ghost_sent = '0;

  bit trace = 0;
  initial trace = $test$plusargs("coretrace");

  tb_cover u_cover (.i_clk(i_clk));

  // Snapshot of the cycle that ends
  bit [LD_PIPES-1:0] s_ld_fire;
  bit s_sta_fire;
  bit s_std_fire;
  logic [LD_PIPES-1:0] s_wb_valid;
  logic [LD_PIPES-1:0][LQ_IDX_W-1:0] s_wb_lq_idx;
  age_t [LD_PIPES-1:0] s_wb_age;
  rd_t [LD_PIPES-1:0] s_wb_rd;
  xdata_t [LD_PIPES-1:0] s_wb_data;
  logic [LD_PIPES-1:0] s_wb_fault;
  cause_e [LD_PIPES-1:0] s_wb_cause;
  va_t [LD_PIPES-1:0] s_wb_tval;
  cmpl_t [1:0] s_cmpl;
  logic s_viol_valid;
  age_t s_viol_age;
  age_t s_ret_age;
  logic s_amo_busy;

  always @(posedge i_clk) begin
    s_ld_fire <= o_ld_valid & i_ld_ready;
    s_sta_fire <= o_sta_valid && i_sta_ready;
    s_std_fire <= o_std_valid && i_std_ready;
    s_wb_valid <= i_wb_valid;
    s_wb_lq_idx <= i_wb_lq_idx;
    s_wb_age <= i_wb_age;
    s_wb_rd <= i_wb_rd;
    s_wb_data <= i_wb_data;
    s_wb_fault <= i_wb_fault;
    s_wb_cause <= i_wb_cause;
    s_wb_tval <= i_wb_tval;
    s_cmpl <= i_cmpl;
    s_viol_valid <= i_viol_valid;
    s_viol_age <= i_viol_age;
    s_ret_age <= o_retire_age;
    s_amo_busy <= i_amo_busy;
  end

  // Program building
  function automatic int push_op(bit store, mem_size_e size, bit sign, longint unsigned va,
                                 longint unsigned data);
    prog_op_t op;
    op.store = store;
    op.fence = 0;
    op.ord = ORD_NONE;
    op.pred = '0;
    op.succ = '0;
    op.pc = NONE;
    op.size = size;
    op.sign = sign;
    op.va = va;
    op.offset = 12'($urandom);
    if (chance(25)) op.offset = '0;
    op.data = data;
    op.pipe = NONE;
    op.delay_ld = NONE;
    op.delay_sta = NONE;
    op.delay_std = NONE;
    op.hold_ld = 0;
    op.hold_sta = 0;
    op.hold_std = 0;
    op.hold_retire = 0;
    op.retired = 0;
    op.faulted = 0;
    op.skipped = 0;
    op.value = 0;
    op.first_disp_cycle = 0;
    op.disp_cycle = 0;
    op.issue_cycle = 0;
    op.done_cycle = 0;
    op.dispatches = 0;
    op.atomic = 0;
    op.atomic_kind = store ? KIND_STORE : KIND_LOAD;
    op.amo_op = AMO_SWAP;
    op.data_from = NONE;
    op.data_delta = 0;
    op.loop_lr = NONE;
    op.attempts = 0;
    op.ready_cycle = 0;
    op.retire_cycle = 0;
    op.pace = NONE;
    prog.push_back(op);
    return prog.size() - 1;
  endfunction

  function automatic int push_load(mem_size_e size, bit sign, longint unsigned va);
    return push_op(0, size, sign, va, 64'($urandom) << 32 | 64'($urandom));
  endfunction

  function automatic int push_store(mem_size_e size, longint unsigned va, longint unsigned data);
    return push_op(1, size, 0, va, data);
  endfunction

  // One load of a stream: its own PC, no offset, and a place in the pace order
  function automatic int push_paced_load(mem_size_e size, longint unsigned va, longint unsigned pc);
    int p = push_load(size, 0, va);
    prog[p].pc = longint'(pc);
    prog[p].offset = '0;
    prog[p].pace = paced_count++;
    return p;
  endfunction

  function automatic int push_fence(rw_set_t pred, rw_set_t succ);
    int p = push_op(0, SIZE_B, 0, 0, 0);
    prog[p].fence = 1;
    prog[p].pred = pred;
    prog[p].succ = succ;
    return p;
  endfunction

  function automatic int push_load_ord(mem_size_e size, bit sign, longint unsigned va,
                                       ord_class_e ord);
    int p = push_load(size, sign, va);
    prog[p].ord = ord;
    return p;
  endfunction

  function automatic int push_store_ord(mem_size_e size, longint unsigned va,
                                        longint unsigned data, ord_class_e ord);
    int p = push_store(size, va, data);
    prog[p].ord = ord;
    return p;
  endfunction

  // LR, SC and AMO. An SC or AMO with data_from set sends the value that op
  // wrote back plus data_delta, once that value is known.
  function automatic int push_atomic(mem_kind_e kind, amo_op_e amo_op, mem_size_e size,
                                     longint unsigned va, longint unsigned data, ord_class_e ord);
    int p = push_op(0, size, 0, va, data);
    prog[p].atomic = 1;
    prog[p].atomic_kind = kind;
    prog[p].amo_op = amo_op;
    prog[p].ord = ord;
    return p;
  endfunction

  function automatic int push_lr(mem_size_e size, longint unsigned va);
    return push_atomic(KIND_LR, AMO_SWAP, size, va, 0, ORD_NONE);
  endfunction

  function automatic int push_sc(mem_size_e size, longint unsigned va, longint unsigned data);
    return push_atomic(KIND_SC, AMO_SWAP, size, va, data, ORD_NONE);
  endfunction

  function automatic int push_amo(amo_op_e amo_op, mem_size_e size, longint unsigned va,
                                  longint unsigned operand);
    return push_atomic(KIND_AMO, amo_op, size, va, operand, ORD_NONE);
  endfunction

  function automatic int push_sc_after(int source, mem_size_e size, longint unsigned va,
                                       longint unsigned delta);
    int p = push_sc(size, va, 0);
    prog[p].data_from = source;
    prog[p].data_delta = delta;
    return p;
  endfunction

  // LR and SC of one word, the SC storing the loaded value plus delta. The
  // pair runs again until the SC succeeds; the SC's index is returned.
  function automatic int push_inc_loop(mem_size_e size, longint unsigned va, longint unsigned delta,
                                       ord_class_e lr_ord, ord_class_e sc_ord);
    int lr = push_atomic(KIND_LR, AMO_SWAP, size, va, 0, lr_ord);
    int sc = push_sc_after(lr, size, va, delta);
    prog[sc].ord = sc_ord;
    prog[sc].loop_lr = lr;
    return sc;
  endfunction

  function automatic int max_int(int a, int b);
    return a > b ? a : b;
  endfunction

  function automatic mem_kind_e kind_of(int p);
    if (prog[p].atomic) return prog[p].atomic_kind;
    if (prog[p].fence) return KIND_FENCE;
    return prog[p].store ? KIND_STORE : KIND_LOAD;
  endfunction

  // With pc_region_shift set, the loads of one naturally aligned region of
  // that size share a PC, so that a stream written as plain loads trains the
  // prefetcher like a loop would
  int pc_region_shift = 0;

  function automatic va_t pc_of(int p);
    if (prog[p].pc != NONE) return va_t'(prog[p].pc);
    if (pc_region_shift != 0 && !prog[p].store && !prog[p].fence && !prog[p].atomic)
      return va_t'(39'h40_0000 + 39'h40 * 39'((prog[p].va >> pc_region_shift) & 64'h3f));
    return va_t'(39'h1000 + 39'(p) * 4);
  endfunction

  function automatic bit idle();
    return disp_idx >= prog.size() && ret_age == next_age && !trap_valid && !pend_valid;
  endfunction

  function automatic int find_live(int p);
    for (age_t a = ret_age; a != next_age; a++) begin
      if (inst[a].valid && inst[a].prog == p) return int'(a);
    end
    return NONE;
  endfunction

  function automatic bit op_done(int p);
    int a = find_live(p);
    return prog[p].retired || prog[p].faulted || prog[p].skipped || (a != NONE && inst[a].done);
  endfunction

  function automatic bit op_issued(int p);
    int a = find_live(p);
    if (prog[p].retired || prog[p].faulted) return 1;
    if (a == NONE) return 0;
    if (prog[p].fence) return 1;
    return prog[p].store || prog[p].atomic ? inst[a].sta_issued : inst[a].ld_issued;
  endfunction

  function automatic bit in_window(age_t a);
    return age_distance(ret_age, a) < age_distance(ret_age, next_age);
  endfunction

  function automatic longint unsigned base_of(int p);
    longint unsigned offset = longint'(signed'(prog[p].offset));
    return prog[p].va - offset;
  endfunction

  function automatic string set_text(rw_set_t set);
    string text = "";
    if (set.r) text = {text, "r"};
    if (set.w) text = {text, "w"};
    if (text == "") text = "-";
    return text;
  endfunction

  function automatic string op_text(int p);
    string kind = "load";
    string ord = "";
    if (prog[p].fence)
      return $sformatf("op %0d (fence %s,%s)", p, set_text(prog[p].pred), set_text(prog[p].succ));
    if (prog[p].store) kind = "store";
    if (prog[p].atomic) begin
      case (prog[p].atomic_kind)
        KIND_LR: kind = "lr";
        KIND_SC: kind = "sc";
        default: kind = $sformatf("amo %s", prog[p].amo_op.name());
      endcase
    end
    if (prog[p].ord != ORD_NONE) ord = $sformatf(" %s", prog[p].ord.name());
    return $sformatf("op %0d (%s%s %0dB va 0x%0h)", p, kind, ord, 1 << prog[p].size, prog[p].va);
  endfunction

  // Removal of one micro-op
  function automatic void remove(age_t a);
    if (!inst[a].valid) return;
    if (inst[a].fence) begin
      live_fences--;
      if (!inst[a].done) open_fences--;
    end else if (inst[a].store || inst[a].atomic) begin
      release_sq(a);
    end else begin
      lq_owner[inst[a].qidx] = NONE;
      live_loads--;
    end
    inst[a].valid = 0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_sel[p] == int'(a)) ld_sel[p] = NONE;
    end
    if (sta_sel == int'(a)) sta_sel = NONE;
    if (std_sel == int'(a)) std_sel = NONE;
  endfunction

  // The LSU may free an LR, SC or AMO's entry once it has written back, but
  // not before the store data the core still owes it has arrived
  function automatic void release_sq(age_t a);
    if (inst[a].sq_released) return;
    sq_owner[inst[a].qidx] = NONE;
    live_stores--;
    inst[a].sq_released = 1;
  endfunction

  function automatic void advance_retire();
    while (ret_age != next_age && !inst[ret_age].valid) ret_age++;
  endfunction

  function automatic void reset_core();
    int first = NONE;
    for (age_t a = ret_age; a != next_age; a++) begin
      if (inst[a].valid && first == NONE) first = inst[a].prog;
      remove(a);
    end
    for (int i = 0; i < AGES; i++) inst[i].valid = 0;
    for (int i = 0; i < LQ_MAX; i++) lq_owner[i] = NONE;
    for (int i = 0; i < SQ_MAX; i++) sq_owner[i] = NONE;
    for (int p = 0; p < LD_PIPES; p++) ld_sel[p] = NONE;
    sta_sel = NONE;
    std_sel = NONE;
    live_loads = 0;
    live_stores = 0;
    live_fences = 0;
    open_fences = 0;
    bar_stall = 0;
    if (first != NONE) disp_idx = first;
    ret_age = next_age;
    pend_valid = 0;
    trap_valid = 0;
    restart_valid = 0;
    sp_model_resv_cancel(core_id);
    last_retire = now;
  endfunction

  initial begin
    for (int i = 0; i < AGES; i++) inst[i].valid = 0;
    for (int i = 0; i < LQ_MAX; i++) lq_owner[i] = NONE;
    for (int i = 0; i < SQ_MAX; i++) sq_owner[i] = NONE;
    for (int p = 0; p < LD_PIPES; p++) ld_sel[p] = NONE;
  end

  // Flush by age
  function automatic void apply_flush(age_t a, bit trap);
    int first = NONE;
    if (trace) tb_note($sformatf("core: flush at age %0d%s", a, trap ? " (trap)" : ""));
    if (age_older(a, ret_age))
      tb_error($sformatf("testbench flush age %0d older than retire pointer %0d", a, ret_age));
    if (in_window(a)) begin
      for (age_t b = a; b != next_age; b++) begin
        if (inst[b].valid) begin
          if (issue_in_flush) take_ghost(b);
          if (first == NONE) first = inst[b].prog;
          if (inst[b].atomic) flush_atomic(b);
          remove(b);
        end
      end
      next_age = a;
      if (first != NONE) disp_idx = trap ? first + 1 : first;
    end
    advance_retire();
    flush_now   = 1;
    flush_cycle = now;
    flush_age   = a;
    if (pend_valid && !age_older(pend_age, a)) pend_valid = 0;
  endfunction

  function automatic void take_ghost(age_t b);
    int p = inst[b].prog;
    if (inst[b].fence || inst[b].atomic) return;
    if (!inst[b].store && !inst[b].ld_issued && !ghost_ld) begin
      ghost_ld = 1;
      ghost_lq_idx = inst[b].qidx;
      ghost_ld_base = prog[p].va + ghost_va_delta;
    end
    if (inst[b].store && !inst[b].sta_issued && !ghost_sta) begin
      ghost_sta = 1;
      ghost_sq_idx = inst[b].qidx;
      ghost_sta_base = prog[p].va + ghost_va_delta;
    end
    if (inst[b].store && !inst[b].std_issued && !ghost_std) begin
      ghost_std = 1;
      ghost_std_idx = inst[b].qidx;
      ghost_std_data = prog[p].data ^ ghost_data_flip;
    end
  endfunction

  // An SC that a flush removes at the retire pointer with its operands in is
  // cancelled, which clears the reservation. Elsewhere an LR or SC may or may
  // not have reached the reservation, so the model is told it cannot be sure.
  function automatic void flush_atomic(age_t b);
    mem_kind_e kind = prog[inst[b].prog].atomic_kind;
    bit at_head = b == ret_age && inst[b].ready_cycle != 0;
    int cause;
    longint unsigned tval, pa;
    if (inst[b].done && inst[b].fault) return;
    // A fault reaches the port only with the op's writeback, after it is at
    // the retire pointer, so a flush there can come first. Such an op makes
    // no access and leaves the reservation as it is.
    if (at_head && sp_model_expect_atomic(pack_xlate(i_xlate), prog[inst[b].prog].va,
                                          int'(prog[inst[b].prog].size), int'(kind), cause, tval,
                                          pa) != 0)
      return;
    u_cover.sample_atomic_flush(kind, at_head, 0);
    if (at_head && kind != KIND_LR) atomic_cancels++;
    if (kind == KIND_SC && at_head) sp_model_resv_cancel(core_id);
    else if (kind != KIND_AMO) sp_model_resv_unsure(core_id);
  endfunction

  function automatic bit is_sc_amo(age_t a);
    return inst[a].valid && inst[a].atomic && prog[inst[a].prog].atomic_kind != KIND_LR;
  endfunction

  // The core must not flush at or older than an SC or AMO while o_amo_busy
  // is high. Only the op at the retire pointer can be past its commit point.
  function automatic bit flush_blocked(age_t a);
    return i_amo_busy && a == ret_age && ret_age != next_age && is_sc_amo(ret_age) &&
        inst[ret_age].ready_cycle != 0;
  endfunction

  function automatic void note_head();
    age_t a = ret_age;
    if (ret_age == next_age || !inst[a].valid) return;
    if (inst[a].head_cycle == 0) inst[a].head_cycle = now;
    if (inst[a].atomic && inst[a].ready_cycle == 0 && inst[a].sta_issued &&
        (prog[inst[a].prog].atomic_kind == KIND_LR || inst[a].std_issued))
      inst[a].ready_cycle = now;
  endfunction

  // o_amo_busy: high only after an SC or AMO could have performed at the
  // retire pointer, and until the cycle after the pointer passed it; and high
  // while a performed SC or AMO waits there for retirement
  function automatic void check_amo_busy();
    age_t a = ret_age;
    bit at_head = ret_age != next_age && is_sc_amo(a);
    if (i_amo_busy && !busy_before) busy_rise_cycle = now;
    busy_before = i_amo_busy;
    if (i_amo_busy) begin
      bit could = at_head && inst[a].ready_cycle != 0 && now >= inst[a].ready_cycle + 1 &&
          !(inst[a].done && inst[a].fault);
      if (!could && !(atomic_left_cycle != 0 && now <= atomic_left_cycle + 1)) begin
        tb_error($sformatf(
                 "o_amo_busy high with no SC or AMO past its commit point (retire pointer %0d%s)",
                 ret_age,
                 at_head ? {" on ", op_text(inst[a].prog)} : ""
                 ));
      end
    end else if (at_head && inst[a].done && !inst[a].fault) begin
      tb_error($sformatf(
               "o_amo_busy low while %s (age %0d), written back in cycle %0d, waits for retirement",
               op_text(
                   inst[a].prog
               ),
               a,
               inst[a].done_cycle
               ));
    end
  endfunction

  // Events of the cycle that ended
  function automatic bit ignored_in_flush(age_t a);
    return flush_cycle == now - 1 && !age_older(a, flush_age);
  endfunction

  function automatic void take_handshakes();
    if (ghost_sent[0] && s_ld_fire[0]) ghosts_taken[0]++;
    if (ghost_sent[1] && s_sta_fire) ghosts_taken[1]++;
    if (ghost_sent[2] && s_std_fire) ghosts_taken[2]++;
    ghost_sent = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (s_ld_fire[p] && ld_sel[p] != NONE) begin
        inst[ld_sel[p]].ld_issued = 1;
        inst[ld_sel[p]].ld_cycle  = now - 1;
        if (trace)
          tb_note($sformatf(
                  "core: load issued on pipe %0d, age %0d %s",
                  p,
                  ld_sel[p],
                  op_text(
                      inst[ld_sel[p]].prog
                  )
                  ));
        if (prog[inst[ld_sel[p]].prog].pace != NONE) begin
          paced_issued = max_int(paced_issued, prog[inst[ld_sel[p]].prog].pace + 1);
          paced_last = now - 1;
        end
        ld_sel[p] = NONE;
      end
    end
    if (s_sta_fire && sta_sel != NONE) begin
      inst[sta_sel].sta_issued = 1;
      inst[sta_sel].sta_cycle  = now - 1;
      if (trace)
        tb_note($sformatf(
                "core: store address issued, age %0d %s", sta_sel, op_text(inst[sta_sel].prog)));
      sta_sel = NONE;
    end
    if (s_std_fire && std_sel != NONE) begin
      inst[std_sel].std_issued = 1;
      inst[std_sel].std_cycle  = now - 1;
      if (inst[std_sel].atomic && inst[std_sel].done) release_sq(age_t'(std_sel));
      if (trace)
        tb_note(
            $sformatf(
            "core: store data issued, age %0d data 0x%016h", std_sel, inst[std_sel].std_value
            ));
      std_sel = NONE;
    end
  endfunction

  function automatic void take_writebacks();
    for (int p = 0; p < LD_PIPES; p++) begin
      age_t a;
      int   idx;
      if (!s_wb_valid[p]) continue;
      a   = s_wb_age[p];
      idx = int'(s_wb_lq_idx[p]);
      if (trace)
        tb_note($sformatf(
                "core: writeback pipe %0d age %0d lq %0d data 0x%016h fault %0d",
                p,
                a,
                idx,
                s_wb_data[p],
                s_wb_fault[p]
                ));
      if (ignored_in_flush(a)) continue;
      writebacks++;
      if (in_window(a) && inst[a].valid && inst[a].atomic) begin
        take_atomic_writeback(p, a);
        continue;
      end
      if (idx >= LQ_ENTRIES || lq_owner[idx] == NONE) begin
        tb_error(
            $sformatf(
            "writeback on pipe %0d for LQ index %0d (age %0d) that holds no live load", p, idx, a));
      end else if (lq_owner[idx] != int'(a)) begin
        tb_error($sformatf(
                 "writeback on pipe %0d for LQ index %0d carries age %0d, the load there has age %0d",
                 p,
                 idx,
                 a,
                 lq_owner[idx]
                 ));
      end else if (!inst[a].ld_issued || inst[a].ld_cycle >= now - 1) begin
        tb_error($sformatf("writeback on pipe %0d for age %0d before the load was issued", p, a));
      end else if (inst[a].done) begin
        tb_error($sformatf("second writeback for age %0d (%s)", a, op_text(inst[a].prog)));
      end else if (s_wb_rd[p] != inst[a].rd) begin
        tb_error(
            $sformatf(
            "writeback for age %0d carries rd %0d, dispatched with %0d", a, s_wb_rd[p], inst[a].rd
            ));
      end else begin
        inst[a].done = 1;
        inst[a].done_cycle = now - 1;
        inst[a].fault = s_wb_fault[p];
        inst[a].cause = int'(s_wb_cause[p]);
        inst[a].tval = s_wb_tval[p];
        inst[a].data = s_wb_data[p];
        if (s_wb_fault[p] && s_wb_cause[p] != CAUSE_LD_PAGE && s_wb_cause[p] != CAUSE_LD_ACCESS) begin
          tb_error($sformatf("load writeback for age %0d with cause %0d", a, s_wb_cause[p]));
        end
      end
    end
  endfunction

  // An LR, SC or AMO reports once, on load pipe 0, while the retire pointer
  // is held on it
  function automatic void take_atomic_writeback(int pipe, age_t a);
    int p = inst[a].prog;
    mem_kind_e kind = prog[p].atomic_kind;
    bit fault = s_wb_fault[pipe];
    if (pipe != 0) begin
      tb_error($sformatf("writeback of %s (age %0d) on pipe %0d", op_text(p), a, pipe));
    end else if (s_wb_lq_idx[pipe] != '0) begin
      tb_error($sformatf(
               "writeback of %s (age %0d) with LQ index %0d", op_text(p), a, s_wb_lq_idx[pipe]));
    end else if (inst[a].done) begin
      tb_error($sformatf("second writeback for age %0d (%s)", a, op_text(p)));
    end else if (s_ret_age != a) begin
      tb_error($sformatf(
               "writeback of %s (age %0d) while the retire pointer was at %0d", op_text(p), a, s_ret_age
               ));
    end else if (!inst[a].sta_issued || inst[a].sta_cycle >= now - 1 ||
                 (!fault && kind != KIND_LR && (!inst[a].std_issued || inst[a].std_cycle >= now - 1))) begin
      tb_error($sformatf(
               "writeback of %s (age %0d) before its address and data were accepted", op_text(p), a));
    end else if (s_wb_rd[pipe] != inst[a].rd) begin
      tb_error($sformatf(
               "writeback for age %0d carries rd %0d, dispatched with %0d", a, s_wb_rd[pipe], inst[a].rd
               ));
    end else begin
      inst[a].done = 1;
      inst[a].done_cycle = now - 1;
      inst[a].fault = fault;
      inst[a].cause = int'(s_wb_cause[pipe]);
      inst[a].tval = s_wb_tval[pipe];
      inst[a].data = s_wb_data[pipe];
      if (fault && kind == KIND_LR && !(s_wb_cause[pipe] inside {CAUSE_LD_MISALIGNED, CAUSE_LD_ACCESS, CAUSE_LD_PAGE}))
        tb_error($sformatf("LR writeback for age %0d with cause %0d", a, s_wb_cause[pipe]));
      if (fault && kind != KIND_LR && !(s_wb_cause[pipe] inside {CAUSE_ST_MISALIGNED, CAUSE_ST_ACCESS, CAUSE_ST_PAGE}))
        tb_error($sformatf("%s writeback for age %0d with cause %0d", op_text(p), a, s_wb_cause[pipe]));
      if (!fault && kind != KIND_LR && !s_amo_busy)
        tb_error($sformatf("o_amo_busy low in the writeback cycle of %s (age %0d)", op_text(p), a));
      if (kind == KIND_LR || inst[a].std_issued) release_sq(a);
    end
  endfunction

  // A fence completes once its predecessor set is met. Completion in cycle T
  // is registered, so an older store must have been committed by cycle T-1.
  longint unsigned last_store_retire = 0;

  function automatic void take_fence_completion(age_t a, logic fault);
    int p = inst[a].prog;
    if (inst[a].done) begin
      tb_error($sformatf("second completion for age %0d (%s)", a, op_text(p)));
      return;
    end
    if (fault) tb_error($sformatf("fence age %0d completed with a fault", a));
    for (age_t b = ret_age; b != a; b++) begin
      if (!inst[b].valid || inst[b].fence) continue;
      // An older LR, SC or AMO counts as a store that drains when it performs,
      // which is only after the retire pointer has reached it. A fence whose
      // predecessor set is R alone need not wait for it, because the op
      // re-executes every younger marked load when it performs.
      if (inst[b].atomic) begin
        if (prog[p].pred.w &&
            (inst[b].head_cycle == 0 || inst[b].head_cycle >= now - 1)) begin
          tb_error($sformatf(
                   "%s completed before the older %s could perform", op_text(p), op_text(inst[b].prog)
                   ));
        end
        continue;
      end
      if (prog[p].pred.r && !inst[b].store && (!inst[b].done || inst[b].done_cycle > now - 1)) begin
        tb_error($sformatf(
                 "%s completed before the older %s had performed", op_text(p), op_text(inst[b].prog)));
      end
      if (prog[p].pred.w && inst[b].store) begin
        tb_error($sformatf(
                 "%s completed while the older %s was uncommitted", op_text(p), op_text(inst[b].prog)));
      end
    end
    if (prog[p].pred.w && last_store_retire >= now - 1 && last_store_retire != 0) begin
      tb_error($sformatf("%s completed in the cycle an older store was committed", op_text(p)));
    end
    inst[a].done = 1;
    inst[a].done_cycle = now - 1;
    open_fences--;
    fence_completions++;
  endfunction

  function automatic void take_completions();
    for (int k = 0; k < 2; k++) begin
      age_t a;
      if (!s_cmpl[k].valid) continue;
      a = s_cmpl[k].age;
      if (trace) tb_note($sformatf("core: completion age %0d fault %0d", a, s_cmpl[k].fault));
      if (ignored_in_flush(a)) continue;
      if (early_age == int'(a) && early_cycle == now - 1) continue;
      completions++;
      if (in_window(a) && inst[a].valid && inst[a].atomic) begin
        tb_error($sformatf("completion %0d for %s (age %0d)", k, op_text(inst[a].prog), a));
      end else if (!inst[a].valid || !(inst[a].store || inst[a].fence) || !in_window(a)) begin
        tb_error($sformatf("completion %0d for age %0d that names no live store or fence", k, a));
      end else if (inst[a].fence) begin
        take_fence_completion(a, s_cmpl[k].fault);
      end else if (!inst[a].sta_issued || inst[a].sta_cycle >= now - 1 ||
                   (!s_cmpl[k].fault && (!inst[a].std_issued || inst[a].std_cycle >= now - 1))) begin
        tb_error($sformatf(
                 "completion for age %0d (%s) before its address and data were accepted",
                 a,
                 op_text(
                     inst[a].prog
                 )
                 ));
      end else if (inst[a].done) begin
        tb_error($sformatf("second completion for age %0d", a));
      end else begin
        inst[a].done = 1;
        inst[a].done_cycle = now - 1;
        inst[a].fault = s_cmpl[k].fault;
        inst[a].cause = int'(s_cmpl[k].cause);
        inst[a].tval = s_cmpl[k].tval;
        if (s_cmpl[k].fault && s_cmpl[k].cause != CAUSE_ST_PAGE && s_cmpl[k].cause != CAUSE_ST_ACCESS) begin
          tb_error($sformatf("store completion for age %0d with cause %0d", a, s_cmpl[k].cause));
        end
      end
    end
  endfunction

  function automatic void take_violation();
    age_t a;
    if (!s_viol_valid) return;
    a = s_viol_age;
    if (trace) tb_note($sformatf("core: violation age %0d", a));
    if (ignored_in_flush(a)) return;
    violations++;
    if (age_older(a, s_ret_age)) begin
      tb_error($sformatf("violation for age %0d, older than the retire pointer %0d", a, s_ret_age));
    end else if (!in_window(a) || !inst[a].valid || inst[a].store || inst[a].atomic ||
                 !inst[a].ld_issued) begin
      tb_error($sformatf("violation for age %0d that names no issued live load", a));
    end else if (!pend_valid || age_older(a, pend_age)) begin
      pend_valid = 1;
      pend_age   = a;
      pend_due   = now + longint'(rand_range(0, viol_flush_delay_max));
    end
  endfunction

  // An entry may be free in the cycle its fence's completion is on o_cmpl
  function automatic int completing_fences();
    int count = 0;
    for (int k = 0; k < 2; k++) begin
      age_t a = i_cmpl[k].age;
      if (i_cmpl[k].valid && in_window(a) && inst[a].valid && inst[a].fence && !inst[a].done)
        count++;
    end
    return count;
  endfunction

  function automatic void check_credits();
    if (flush_cycle == now - 1 && (i_lq_free != 0 || i_sq_free != 0 || i_bar_free != 0)) begin
      tb_error($sformatf(
               "credits %0d/%0d/%0d in the cycle after a flush", i_lq_free, i_sq_free, i_bar_free));
    end
    if (int'(i_bar_free) > bar_entries - open_fences + completing_fences()) begin
      tb_error($sformatf(
               "o_bar_free %0d with %0d fences not yet complete in %0d entries",
               i_bar_free,
               open_fences,
               bar_entries
               ));
    end
    if (int'(i_lq_free) > LQ_ENTRIES - live_loads) begin
      tb_error($sformatf(
               "o_lq_free %0d with %0d live loads in %0d entries", i_lq_free, live_loads, LQ_ENTRIES
               ));
    end
    if (int'(i_sq_free) > SQ_ENTRIES - live_stores) begin
      tb_error($sformatf(
               "o_sq_free %0d with %0d uncommitted stores in %0d entries",
               i_sq_free,
               live_stores,
               SQ_ENTRIES
               ));
    end
  endfunction

  // Coverage of a retiring load. A byte counts as forwarded when the model's
  // youngest older writer of it retired only after the load wrote back, so it
  // was still in the store queue. Stores committed but not yet drained are
  // not seen at the ports and count as cache bytes.
  function automatic void cover_load(age_t a, int p, int xl, longint unsigned pa);
    int bytes = 1 << prog[p].size;
    int writers[$];
    bit split = (prog[p].va & 7) + longint'(bytes) > 8;
    for (int i = 0; i < bytes; i++) begin
      longint unsigned va = prog[p].va + longint'(i);
      longint w = sp_model_writer(xl, va & ~64'h7, int'(va & 7));
      int found[$];
      int q = int'(w);
      if (w < 0 || w >= longint'(p) || !prog[q].store) continue;
      if (va < prog[q].va || va >= prog[q].va + longint'(1 << prog[q].size)) continue;
      if (prog[q].retire_cycle < inst[a].done_cycle) continue;
      found = writers.find_first_index(x) with (x == int'(w));
      if (found.size() == 0) writers.push_back(int'(w));
    end
    u_cover.sample_load(prog[p].ord, pa, writers.size(), inst[a].ld_cycle, inst[a].done_cycle);
    if (split)
      u_cover.sample_split(prog[p].va, prog[p].size, xlate_on(), writers.size(), inst[a].ld_cycle);
  endfunction

  function automatic bit xlate_on();
    return i_xlate.en && i_xlate.priv != PRIV_M;
  endfunction

  function automatic longint unsigned pa_of(int p);
    int cause;
    longint unsigned tval, pa;
    if (sp_model_expect(pack_xlate(i_xlate), prog[p].va, int'(prog[p].size), int'(prog[p].store),
                        cause, tval, pa) != 0)
      return '1;
    return pa;
  endfunction

  // Stores with their address in and loads issued but not written back, on a line
  function automatic void line_pending(longint unsigned line, output bit write_queued,
                                       output bit read_parked);
    write_queued = 0;
    read_parked  = 0;
    for (age_t a = ret_age; a != next_age; a++) begin
      int p = inst[a].prog;
      if (!inst[a].valid || inst[a].fence) continue;
      if ((inst[a].store || (inst[a].atomic && prog[p].atomic_kind != KIND_LR)) &&
          inst[a].sta_issued && pa_of(p) >> 6 == line)
        write_queued = 1;
      if (!inst[a].store && !inst[a].atomic && inst[a].ld_issued && !inst[a].done &&
          pa_of(p) >> 6 == line)
        read_parked = 1;
    end
  endfunction

  function automatic void cover_snoop();
    bit write_queued, read_parked;
    if (!u_cover.snoop_seen) return;
    line_pending(u_cover.snoop_line, write_queued, read_parked);
    u_cover.sample_snoop(write_queued, read_parked);
  endfunction

  // In-order retirement, checked against the model
  function automatic void retire();
    int xl = pack_xlate(i_xlate);
    while (ret_age != next_age) begin
      age_t a = ret_age;
      int   p = inst[a].prog;
      int exp_fault, exp_cause;
      longint unsigned exp_tval, exp_pa;
      if (pend_valid && !age_older(a, pend_age)) break;
      if (prog[p].hold_retire || !inst[a].done) break;
      if (now < inst[a].done_cycle + (inst[a].store || inst[a].fence || inst[a].atomic ? 1 : 2)) break;
      if (chance(retire_stall_percent)) break;

      if (inst[a].fence) begin
        sp_model_fence(core_id, longint'(p), now, int'(prog[p].pred), int'(prog[p].succ));
        u_cover.sample_fence(prog[p].pred, prog[p].succ);
        log_axiom(p, 0, 0);
        retired_fences++;
        retire_op(a, p);
        continue;
      end

      if (prog[p].atomic)
        exp_fault = sp_model_expect_atomic(xl, prog[p].va, int'(prog[p].size),
                                           int'(prog[p].atomic_kind), exp_cause, exp_tval, exp_pa);
      else
        exp_fault = sp_model_expect(xl, prog[p].va, int'(prog[p].size), int'(prog[p].store),
                                    exp_cause, exp_tval, exp_pa);
      if (exp_fault != 0 && !inst[a].fault) begin
        tb_error($sformatf(
                 "%s: model expects fault cause %0d tval 0x%0h, LSU reported none",
                 op_text(
                     p
                 ),
                 exp_cause,
                 exp_tval
                 ));
      end else if (exp_fault == 0 && inst[a].fault) begin
        tb_error($sformatf(
                 "%s: LSU reported fault cause %0d tval 0x%0h, model expects none (pa 0x%0h)",
                 op_text(
                     p
                 ),
                 inst[a].cause,
                 inst[a].tval,
                 exp_pa
                 ));
      end else if (exp_fault != 0 && (inst[a].cause != exp_cause || inst[a].tval != va_t'(exp_tval))) begin
        tb_error($sformatf(
                 "%s: fault cause %0d tval 0x%0h, model expects cause %0d tval 0x%0h",
                 op_text(
                     p
                 ),
                 inst[a].cause,
                 inst[a].tval,
                 exp_cause,
                 va_t'(exp_tval)
                 ));
      end
      if (exp_fault != 0 || inst[a].fault) begin
        sp_model_fault(core_id, longint'(p), now,
                       int'(prog[p].store || (prog[p].atomic && prog[p].atomic_kind != KIND_LR)),
                       prog[p].va, int'(prog[p].size), exp_cause);
        prog[p].faulted = 1;
        trap_valid = 1;
        trap_age = a;
        traps++;
        break;
      end

      if (prog[p].atomic) begin
        if (!retire_atomic(a, p, xl, exp_pa)) break;
        continue;
      end

      if (prog[p].store) begin
        sp_model_store(core_id, longint'(p), now, xl, prog[p].va, int'(prog[p].size), prog[p].data,
                       int'(prog[p].ord));
        log_axiom(p, exp_pa, prog[p].data);
        u_cover.note_store(exp_pa);
        retired_stores++;
      end else begin
        longint unsigned expected = sp_model_load(
            core_id,
            longint'(p),
            now,
            xl,
            prog[p].va,
            int'(prog[p].size),
            int'(prog[p].sign),
            inst[a].data,
            int'(prog[p].ord)
        );
        log_axiom(p, exp_pa, inst[a].data);
        cover_load(a, p, xl, exp_pa);
        if (in_shared(exp_pa, prog[p].size)) begin
          unchecked_loads++;
        end else if (expected != inst[a].data) begin
          int byte_index = 0;
          while (byte_index < 7 && expected[8*byte_index+:8] == inst[a].data[8*byte_index+:8])
          byte_index++;
          tb_error($sformatf(
                   "%s (age %0d, pa 0x%0h, issued %0d, written back %0d): value 0x%016h, model 0x%016h; byte %0d last written by op %0d",
                   op_text(
                       p
                   ),
                   a,
                   exp_pa,
                   inst[a].ld_cycle,
                   inst[a].done_cycle,
                   inst[a].data,
                   expected,
                   byte_index,
                   sp_model_writer(
                       xl, prog[p].va, byte_index
                   )
                   ));
        end
        prog[p].value = inst[a].data;
        retired_loads++;
      end
      if (prog[p].store) last_store_retire = now;
      retire_op(a, p);
    end
  endfunction

  // Same-cycle retirement of a store whose completion is on the port now
  function automatic void retire_completing();
    age_t a = ret_age;
    int p, xl, exp_fault, exp_cause;
    longint unsigned exp_tval, exp_pa;
    if (!retire_at_cmpl || ret_age == next_age || !inst[a].valid || !inst[a].store || inst[a].done)
      return;
    if (pend_valid && !age_older(a, pend_age)) return;
    p = inst[a].prog;
    if (prog[p].hold_retire || !inst[a].sta_issued || !inst[a].std_issued) return;
    if (!(i_cmpl[0].valid && i_cmpl[0].age == a && !i_cmpl[0].fault) &&
        !(i_cmpl[1].valid && i_cmpl[1].age == a && !i_cmpl[1].fault))
      return;
    xl = pack_xlate(i_xlate);
    exp_fault = sp_model_expect(xl, prog[p].va, int'(prog[p].size), 1, exp_cause, exp_tval, exp_pa);
    if (exp_fault != 0) return;
    inst[a].done = 1;
    inst[a].done_cycle = now;
    sp_model_store(core_id, longint'(p), now, xl, prog[p].va, int'(prog[p].size), prog[p].data,
                   int'(prog[p].ord));
    log_axiom(p, exp_pa, prog[p].data);
    u_cover.note_store(exp_pa);
    retired_stores++;
    last_store_retire = now;
    early_age = int'(a);
    early_cycle = now;
    early_retires++;
    retire_op(a, p);
  endfunction

  // Returns zero when a failed SC of an increment loop restarts its pair
  function automatic bit retire_atomic(age_t a, int p, int xl, longint unsigned pa);
    mem_kind_e kind = prog[p].atomic_kind;
    int bytes = 1 << prog[p].size;
    longint unsigned mask = bytes == 8 ? '1 : (64'd1 << (8 * bytes)) - 1;
    longint unsigned seen = inst[a].data;
    bit shared = in_shared(pa, prog[p].size);
    bit restart = 0;
    case (kind)
      KIND_LR: begin
        longint unsigned expected = sp_model_lr(core_id, longint'(p), now, xl, prog[p].va,
                                                int'(prog[p].size), seen, int'(prog[p].ord));
        if (shared) unchecked_loads++;
        else if (expected != seen)
          tb_error($sformatf(
                   "%s (age %0d, pa 0x%0h): value 0x%016h, model 0x%016h",
                   op_text(
                       p
                   ),
                   a,
                   pa,
                   seen,
                   expected
                   ));
        log_atomic(p, pa, seen & mask, 0, 1);
      end
      KIND_SC: begin
        longint unsigned data = inst[a].std_value;
        int allowed = sp_model_sc(core_id, longint'(p), now, xl, prog[p].va, int'(prog[p].size),
                                  data, seen, int'(prog[p].ord), int'(shared));
        if (seen > 1) begin
          tb_error($sformatf("%s (age %0d): result 0x%0h, neither 0 nor 1", op_text(p), a, seen));
        end else if (seen == 0 && !allowed[0]) begin
          tb_error($sformatf(
                   "%s (age %0d, pa 0x%0h) succeeded without a reservation on its line",
                   op_text(
                       p
                   ),
                   a,
                   pa
                   ));
        end else if (seen == 1 && !allowed[1]) begin
          tb_error($sformatf(
                   "%s (age %0d, pa 0x%0h) failed after an LR to its line that nothing could have cleared",
                   op_text(
                       p
                   ),
                   a,
                   pa
                   ));
        end
        if (seen == 0) sc_successes++;
        else sc_failures++;
        prog[p].attempts++;
        log_atomic(p, pa, 0, data & mask, int'(seen == 0));
        restart = seen != 0 && prog[p].loop_lr != NONE;
      end
      default: begin
        longint unsigned stored;
        longint unsigned expected = sp_model_amo(
            core_id,
            longint'(p),
            now,
            xl,
            prog[p].va,
            int'(prog[p].size),
            int'(prog[p].amo_op),
            inst[a].std_value,
            seen,
            int'(prog[p].ord),
            int'(shared),
            stored
        );
        if (shared) unchecked_loads++;
        else if (expected != seen)
          tb_error($sformatf(
                   "%s (age %0d, pa 0x%0h, operand 0x%016h): old value 0x%016h, model 0x%016h",
                   op_text(
                       p
                   ),
                   a,
                   pa,
                   inst[a].std_value,
                   seen,
                   expected
                   ));
        log_atomic(p, pa, seen & mask, stored, 1);
      end
    endcase
    prog[p].value = seen;
    u_cover.sample_atomic(kind, prog[p].amo_op, prog[p].size, kind == KIND_SC && seen == 0, pa,
                          inst[a].done_cycle);
    retired_atomics++;
    if (kind != KIND_LR) atomic_left_cycle = now;
    retire_op(a, p);
    if (!restart) return 1;

    // The loop's branch: the pair runs again and what followed it is flushed
    prog[p].retired = 0;
    prog[prog[p].loop_lr].retired = 0;
    loop_retries++;
    if (prog[p].attempts >= loop_attempt_limit)
      tb_error($sformatf("%s failed %0d times in a row", op_text(p), prog[p].attempts));
    restart_valid = 1;
    restart_prog  = prog[p].loop_lr;
    return 0;
  endfunction

  function automatic void log_atomic(int p, longint unsigned pa, longint unsigned loaded,
                                     longint unsigned stored, int success);
    if (!ax_log) return;
`ifdef SP_AXIOM
    sp_ax_atomic(core_id, int'(prog[p].atomic_kind), int'(prog[p].ord), pa, 1 << prog[p].size,
                 loaded, stored, success);
`else
    tb_error("ax_log is set but the axiomatic checker is not built in (SP_AXIOM undefined)");
    ax_log = 0;
`endif
  endfunction

  function automatic void retire_op(age_t a, int p);
    if (trace) tb_note($sformatf("core: retired age %0d %s", a, op_text(p)));
    prog[p].retired = 1;
    prog[p].issue_cycle = inst[a].store || inst[a].atomic ? inst[a].sta_cycle : inst[a].ld_cycle;
    prog[p].disp_cycle = inst[a].disp_cycle;
    prog[p].done_cycle = inst[a].done_cycle;
    prog[p].ready_cycle = inst[a].ready_cycle;
    prog[p].retire_cycle = now;
    remove(a);
    advance_retire();
    last_retire = now;
  endfunction

  function automatic bit in_shared(longint unsigned pa, mem_size_e size);
    return shared_hi > shared_lo && pa + longint'(1 << size) > shared_lo && pa < shared_hi;
  endfunction

  // Values go to the checker zero-extended from the access size
  function automatic void log_axiom(int p, longint unsigned pa, longint unsigned value);
    int bytes = 1 << prog[p].size;
    if (!ax_log) return;
    if (prog[p].fence) begin
      pa = 0;
      bytes = 0;
      value = 0;
    end else if (bytes < 8) begin
      value &= (64'd1 << (8 * bytes)) - 1;
    end
`ifdef SP_AXIOM
    sp_ax_op(core_id, int'(kind_of(p)), int'(prog[p].ord), int'(prog[p].pred), int'(prog[p].succ),
             pa, bytes, value);
`else
    tb_error("ax_log is set but the axiomatic checker is not built in (SP_AXIOM undefined)");
    ax_log = 0;
`endif
  endfunction

  function automatic void choose_flush();
    flush_now = 0;
    ghost_ld  = 0;
    ghost_sta = 0;
    ghost_std = 0;
    if (restart_valid) begin
      restart_valid = 0;
      if (ret_age != next_age) apply_flush(ret_age, 0);
      disp_idx = restart_prog;
    end else if (trap_valid && !flush_blocked(trap_age)) begin
      trap_valid = 0;
      apply_flush(trap_age, 1);
    end else if (pend_valid && now >= pend_due && !flush_blocked(pend_age)) begin
      pend_valid = 0;
      flushes_viol++;
      apply_flush(pend_age, 0);
    end else if (force_flush_prog != NONE && force_flush_delay != NONE) begin
      force_delayed();
    end else if (force_flush_prog != NONE && find_live(force_flush_prog) != NONE) begin
      age_t a = age_t'(find_live(force_flush_prog));
      force_flush_prog = NONE;
      flushes_random++;
      apply_flush(a, 0);
    end else if (flush_per_mille != 0 && ret_age != next_age && chance_per_mille(
            flush_per_mille
        )) begin
      int   span = age_distance(ret_age, next_age);
      age_t a = ret_age + age_t'(rand_below(span));
      while (!inst[a].valid) a++;
      if (flush_blocked(a)) begin
        flushes_refused++;
        u_cover.sample_atomic_flush(kind_of(inst[a].prog), 1, 1);
      end else if (!pend_valid || age_older(a, pend_age)) begin
        flushes_random++;
        apply_flush(a, 0);
      end
    end
  endfunction

  function automatic void force_delayed();
    int live = find_live(force_flush_prog);
    age_t a;
    if (live == NONE) begin
      if (prog[force_flush_prog].retired || prog[force_flush_prog].faulted) begin
        force_flush_missed = 1;
        force_flush_prog   = NONE;
      end
      return;
    end
    a = age_t'(live);
    if (inst[a].ready_cycle == 0 || now < inst[a].ready_cycle + longint'(force_flush_delay)) return;
    force_flush_prog  = NONE;
    force_flush_cycle = now;
    if (flush_blocked(a)) begin
      force_flush_refused = 1;
      flushes_refused++;
      u_cover.sample_atomic_flush(kind_of(inst[a].prog), 1, 1);
      if (trace) tb_note($sformatf("core: flush at age %0d refused, o_amo_busy is high", a));
    end else begin
      flushes_random++;
      apply_flush(a, 0);
    end
  endfunction

  // Dispatch within the credits of this cycle
  function automatic void dispatch();
    int slots, loads, stores, barriers;
    o_disp_valid = '0;
    for (int s = 0; s < DISP_SLOTS; s++) o_disp_op[s] = '0;
    if (flush_now || !run) return;
    skip_fences();
    if (disp_idx < prog.size())
      u_cover.sample_waiting(!prog[disp_idx].store && !prog[disp_idx].atomic && !prog[disp_idx].fence,
                             prog[disp_idx].store || prog[disp_idx].atomic, prog[disp_idx].fence,
                             int'(i_lq_free), int'(i_sq_free), int'(i_bar_free));
    if (disp_idx >= prog.size() || !chance(dispatch_percent)) return;
    slots = dispatch_full ? dispatch_width : rand_range(1, dispatch_width);
    loads = 0;
    stores = 0;
    barriers = 0;
    for (int s = 0; s < slots && disp_idx < prog.size(); s++) begin
      int   p = disp_idx;
      int   qidx = 0;
      age_t a = next_age;
      if (age_distance(ret_age, a) >= 250) break;
      if (prog[p].fence) begin
        if (barriers >= int'(i_bar_free)) begin
          if (s == 0) note_bar_stall();
          break;
        end
        barriers++;
        live_fences++;
        open_fences++;
        bar_stall = 0;
      end else if (prog[p].store || prog[p].atomic) begin
        if (stores >= int'(i_sq_free)) break;
        qidx = (int'(i_sq_tail.idx) + stores) % SQ_ENTRIES;
        if (sq_owner[qidx] != NONE) begin
          tb_error($sformatf(
                   "SQ tail hands out index %0d held by live age %0d", qidx, sq_owner[qidx]));
        end
        sq_owner[qidx] = int'(a);
        stores++;
        live_stores++;
      end else begin
        if (loads >= int'(i_lq_free)) break;
        qidx = (int'(i_lq_tail.idx) + loads) % LQ_ENTRIES;
        if (lq_owner[qidx] != NONE) begin
          tb_error($sformatf(
                   "LQ tail hands out index %0d held by live age %0d", qidx, lq_owner[qidx]));
        end
        lq_owner[qidx] = int'(a);
        loads++;
        live_loads++;
      end

      inst[a] = '{default: 0};
      inst[a].valid = 1;
      inst[a].prog = p;
      inst[a].store = prog[p].store;
      inst[a].atomic = prog[p].atomic;
      inst[a].std_value = prog[p].data;
      inst[a].fence = prog[p].fence;
      inst[a].rd = rd_t'($urandom);
      inst[a].qidx = qidx;
      inst[a].disp_cycle = now;
      inst[a].ld_at = now + 1 +
          longint'(prog[p].delay_ld >= 0 ? prog[p].delay_ld : rand_range(delay_min, delay_max));
      inst[a].sta_at = now + 1 +
          longint'(prog[p].delay_sta >= 0 ? prog[p].delay_sta : rand_range(delay_min, delay_max));
      inst[a].std_at = now + 1 +
          longint'(prog[p].delay_std >= 0 ? prog[p].delay_std : rand_range(delay_min, delay_max));
      if (prog[p].dispatches == 0) prog[p].first_disp_cycle = now;
      prog[p].dispatches++;

      if (first_dispatch == 0) first_dispatch = now;
      if (trace)
        tb_note($sformatf(
                "core: dispatch slot %0d age %0d %s queue index %0d", s, a, op_text(p), qidx));
      o_disp_valid[s] = 1;
      o_disp_op[s].kind = kind_of(p);
      o_disp_op[s].size = prog[p].size;
      o_disp_op[s].sign = prog[p].atomic ? 1'b0 : prog[p].sign;
      o_disp_op[s].ord = prog[p].ord;
      o_disp_op[s].pred = prog[p].pred;
      o_disp_op[s].succ = prog[p].succ;
      o_disp_op[s].amo_op = prog[p].amo_op;
      o_disp_op[s].age = a;
      o_disp_op[s].rd = inst[a].rd;
      o_disp_op[s].pc = pc_of(p);

      next_age = a + 1;
      if (chance(age_gap_percent)) next_age += age_t'(rand_range(1, 3));
      disp_idx++;
      skip_fences();
    end
  endfunction

  // Fences while the knob is off: dropped and counted once each
  function automatic void skip_fences();
    while (!fences && disp_idx < prog.size() && prog[disp_idx].fence) begin
      if (!prog[disp_idx].skipped) fences_skipped++;
      prog[disp_idx].skipped = 1;
      disp_idx++;
    end
  endfunction

  // With no fence in flight the table is empty, so a credit that stays zero
  // past the flush and reset cycles means the fence can never go out
  function automatic void note_bar_stall();
    if (live_fences != 0) return;
    bar_stall++;
    if (bar_stall == bar_stall_limit) begin
      tb_error($sformatf(
               "no barrier credit: o_bar_free read zero for %0d cycles with no fence in flight and %s waiting",
               bar_stall_limit,
               op_text(
                   disp_idx
               )
               ));
    end
  endfunction

  // Operand issue: a presented operand stays until taken
  function automatic int pick(int kind, int pipe);
    int count = 0;
    int chosen = NONE;
    bit oldest = chance(issue_oldest_percent);
    for (age_t a = ret_age; a != next_age; a++) begin
      bit ok;
      int p;
      if (!inst[a].valid || inst[a].disp_cycle >= now) continue;
      p = inst[a].prog;
      case (kind)
        0: begin
          ok = !inst[a].store && !inst[a].fence && !inst[a].atomic && !inst[a].ld_issued &&
              inst[a].ld_at <= now && !prog[p].hold_ld &&
              (prog[p].pipe == NONE || prog[p].pipe == pipe);
          for (int q = 0; q < LD_PIPES; q++) begin
            if (ld_sel[q] == int'(a)) ok = 0;
          end
          if (prog[p].pace != NONE && (prog[p].pace > paced_issued ||
              (paced_issued != 0 && now < paced_last + longint'(pace_cycles))))
            ok = 0;
        end
        1:
        ok = (inst[a].store || inst[a].atomic) && !inst[a].sta_issued && inst[a].sta_at <= now &&
            !prog[p].hold_sta;
        default:
        ok = (inst[a].store || (inst[a].atomic && prog[p].atomic_kind != KIND_LR)) &&
            !inst[a].std_issued && inst[a].std_at <= now && !prog[p].hold_std && data_known(a);
      endcase
      if (!ok) continue;
      if (oldest) return int'(a);
      count++;
      if (rand_below(count) == 0) chosen = int'(a);
    end
    return chosen;
  endfunction

  // Store data that depends on an earlier op goes out once that op's value is
  // known. A source that faulted counts as zero.
  function automatic bit data_known(age_t a);
    longint unsigned value;
    return source_value(a, value);
  endfunction

  function automatic bit source_value(age_t a, output longint unsigned value);
    int p = inst[a].prog;
    int source = prog[p].data_from;
    int live;
    value = prog[p].data;
    if (source == NONE) return 1;
    if (prog[source].retired) begin
      value = prog[source].value + prog[p].data_delta;
      return 1;
    end
    if (prog[source].faulted) begin
      value = prog[p].data_delta;
      return 1;
    end
    live = find_live(source);
    if (live == NONE || !inst[live].done || inst[live].fault) return 0;
    value = inst[live].data + prog[p].data_delta;
    return 1;
  endfunction

  function automatic void choose_issue();
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_sel[p] == NONE && chance(issue_percent)) ld_sel[p] = pick(0, p);
    end
    if (sta_sel == NONE && chance(issue_percent)) sta_sel = pick(1, 0);
    if (std_sel == NONE && chance(issue_percent)) begin
      std_sel = pick(2, 0);
      if (std_sel != NONE) void'(source_value(age_t'(std_sel), inst[std_sel].std_value));
    end
  endfunction

  function automatic void drive();
    for (int p = 0; p < LD_PIPES; p++) begin
      o_ld_valid[p] = ld_sel[p] != NONE;
      if (ld_sel[p] != NONE) begin
        int q = inst[ld_sel[p]].prog;
        o_ld_lq_idx[p] = LQ_IDX_W'(inst[ld_sel[p]].qidx);
        o_ld_base[p]   = base_of(q);
        o_ld_offset[p] = prog[q].offset;
      end else begin
        o_ld_lq_idx[p] = '0;
        o_ld_base[p]   = '0;
        o_ld_offset[p] = '0;
      end
    end
    o_sta_valid = sta_sel != NONE;
    o_sta_sq_idx = sta_sel != NONE ? SQ_IDX_W'(inst[sta_sel].qidx) : '0;
    o_sta_base = sta_sel != NONE ? base_of(inst[sta_sel].prog) : '0;
    o_sta_offset = sta_sel != NONE ? prog[inst[sta_sel].prog].offset : '0;
    o_std_valid = std_sel != NONE;
    o_std_sq_idx = std_sel != NONE ? SQ_IDX_W'(inst[std_sel].qidx) : '0;
    o_std_data = std_sel != NONE ? inst[std_sel].std_value : '0;
    o_retire_age = ret_age;
    o_flush_valid = flush_now;
    o_flush_age = flush_now ? flush_age : '0;
    ghost_sent = '0;
    if (flush_now && ghost_ld && ld_sel[0] == NONE) begin
      o_ld_valid[0] = 1;
      o_ld_lq_idx[0] = LQ_IDX_W'(ghost_lq_idx);
      o_ld_base[0] = ghost_ld_base;
      o_ld_offset[0] = '0;
      ghost_sent[0] = 1;
    end
    if (flush_now && ghost_sta && sta_sel == NONE) begin
      o_sta_valid = 1;
      o_sta_sq_idx = SQ_IDX_W'(ghost_sq_idx);
      o_sta_base = ghost_sta_base;
      o_sta_offset = '0;
      ghost_sent[1] = 1;
    end
    if (flush_now && ghost_std && std_sel == NONE) begin
      o_std_valid = 1;
      o_std_sq_idx = SQ_IDX_W'(ghost_std_idx);
      o_std_data = ghost_std_data;
      ghost_sent[2] = 1;
    end
  endfunction

  function automatic void drive_idle();
    o_disp_valid = '0;
    for (int s = 0; s < DISP_SLOTS; s++) o_disp_op[s] = '0;
    o_ld_valid = '0;
    o_ld_lq_idx = '0;
    o_ld_base = '0;
    o_ld_offset = '0;
    o_sta_valid = 0;
    o_sta_sq_idx = '0;
    o_sta_base = '0;
    o_sta_offset = '0;
    o_std_valid = 0;
    o_std_sq_idx = '0;
    o_std_data = '0;
    o_retire_age = ret_age;
    o_flush_valid = 0;
    o_flush_age = '0;
  endfunction

  always @(negedge i_clk) begin
    if (i_rst_status) begin
      if (!reset_seen) reset_core();
      reset_seen = 1;
      flush_now  = 0;
      drive_idle();
    end else begin
      if (reset_seen && (int'(i_lq_free) != LQ_ENTRIES || int'(i_sq_free) != SQ_ENTRIES)) begin
        tb_error($sformatf(
                 "credits %0d/%0d in the first cycle after reset, queues hold %0d/%0d",
                 i_lq_free,
                 i_sq_free,
                 LQ_ENTRIES,
                 SQ_ENTRIES
                 ));
      end
      if (reset_seen) resets++;
      reset_seen = 0;
      take_handshakes();
      take_writebacks();
      take_completions();
      take_violation();
      cover_snoop();
      check_credits();
      check_amo_busy();
      retire();
      retire_completing();
      note_head();
      choose_flush();
      dispatch();
      choose_issue();
      drive();
    end
  end

endmodule

`include "tb_cover.sv"

