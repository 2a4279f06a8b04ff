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
    input  age_t        i_viol_age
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
    longint unsigned retire_cycle;
    int dispatches;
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

  // Fences go out only against o_bar_free. With fences off they are dropped
  // at dispatch and counted, because the barrier credit reads zero in a build
  // without the ordering unit.
  bit fences = 0;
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
  int bar_size = NONE;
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

  bit trace = 0;
  initial trace = $test$plusargs("coretrace");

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
    op.retire_cycle = 0;
    op.dispatches = 0;
    prog.push_back(op);
    return prog.size() - 1;
  endfunction

  function automatic int push_load(mem_size_e size, bit sign, longint unsigned va);
    return push_op(0, size, sign, va, 64'($urandom) << 32 | 64'($urandom));
  endfunction

  function automatic int push_store(mem_size_e size, longint unsigned va, longint unsigned data);
    return push_op(1, size, 0, va, data);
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

  function automatic mem_kind_e kind_of(int p);
    if (prog[p].fence) return KIND_FENCE;
    return prog[p].store ? KIND_STORE : KIND_LOAD;
  endfunction

  function automatic va_t pc_of(int p);
    if (prog[p].pc != NONE) return va_t'(prog[p].pc);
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
    return prog[p].store ? inst[a].sta_issued : inst[a].ld_issued;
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
    if (prog[p].ord != ORD_NONE) ord = $sformatf(" %s", prog[p].ord.name());
    return $sformatf("op %0d (%s%s %0dB va 0x%0h)", p, kind, ord, 1 << prog[p].size, prog[p].va);
  endfunction

  // Removal of one micro-op
  function automatic void remove(age_t a);
    if (!inst[a].valid) return;
    if (inst[a].fence) begin
      live_fences--;
      if (!inst[a].done) open_fences--;
    end else if (inst[a].store) begin
      sq_owner[inst[a].qidx] = NONE;
      live_stores--;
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
          if (first == NONE) first = inst[b].prog;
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

  // Events of the cycle that ended
  function automatic bit ignored_in_flush(age_t a);
    return flush_cycle == now - 1 && !age_older(a, flush_age);
  endfunction

  function automatic void take_handshakes();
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
      if (trace)
        tb_note(
            $sformatf(
            "core: store data issued, age %0d data 0x%016h", std_sel, prog[inst[std_sel].prog].data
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
      completions++;
      if (!inst[a].valid || !(inst[a].store || inst[a].fence) || !in_window(a)) begin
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
    end else if (!in_window(a) || !inst[a].valid || inst[a].store || !inst[a].ld_issued) begin
      tb_error($sformatf("violation for age %0d that names no issued live load", a));
    end else if (!pend_valid || age_older(a, pend_age)) begin
      pend_valid = 1;
      pend_age   = a;
      pend_due   = now + longint'(rand_range(0, viol_flush_delay_max));
    end
  endfunction

  function automatic void check_credits();
    if (flush_cycle == now - 1 && (i_lq_free != 0 || i_sq_free != 0 || i_bar_free != 0)) begin
      tb_error($sformatf(
               "credits %0d/%0d/%0d in the cycle after a flush", i_lq_free, i_sq_free, i_bar_free));
    end
    if (int'(i_bar_free) > bar_entries - open_fences) begin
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
      if (now < inst[a].done_cycle + (inst[a].store || inst[a].fence ? 1 : 2)) break;
      if (chance(retire_stall_percent)) break;

      if (inst[a].fence) begin
        sp_model_fence(core_id, longint'(p), now, int'(prog[p].pred), int'(prog[p].succ));
        log_axiom(p, 0, 0);
        retired_fences++;
        retire_op(a, p);
        continue;
      end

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
        sp_model_fault(core_id, longint'(p), now, int'(prog[p].store), prog[p].va,
                       int'(prog[p].size), exp_cause);
        prog[p].faulted = 1;
        trap_valid = 1;
        trap_age = a;
        traps++;
        break;
      end

      if (prog[p].store) begin
        sp_model_store(core_id, longint'(p), now, xl, prog[p].va, int'(prog[p].size), prog[p].data,
                       int'(prog[p].ord));
        log_axiom(p, exp_pa, prog[p].data);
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

  function automatic void retire_op(age_t a, int p);
    if (trace) tb_note($sformatf("core: retired age %0d %s", a, op_text(p)));
    prog[p].retired = 1;
    prog[p].issue_cycle = inst[a].store ? inst[a].sta_cycle : inst[a].ld_cycle;
    prog[p].disp_cycle = inst[a].disp_cycle;
    prog[p].done_cycle = inst[a].done_cycle;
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
    if (trap_valid) begin
      trap_valid = 0;
      apply_flush(trap_age, 1);
    end else if (pend_valid && now >= pend_due) begin
      pend_valid = 0;
      flushes_viol++;
      apply_flush(pend_age, 0);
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
      if (!pend_valid || age_older(a, pend_age)) begin
        flushes_random++;
        apply_flush(a, 0);
      end
    end
  endfunction

  // Dispatch within the credits of this cycle
  function automatic void dispatch();
    int slots, loads, stores, barriers;
    o_disp_valid = '0;
    for (int s = 0; s < DISP_SLOTS; s++) o_disp_op[s] = '0;
    if (flush_now || !run) return;
    skip_fences();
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
      end else if (prog[p].store) begin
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
      o_disp_op[s].sign = prog[p].sign;
      o_disp_op[s].ord = prog[p].ord;
      o_disp_op[s].pred = prog[p].pred;
      o_disp_op[s].succ = prog[p].succ;
      o_disp_op[s].amo_op = AMO_SWAP;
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
          ok = !inst[a].store && !inst[a].fence && !inst[a].ld_issued && inst[a].ld_at <= now && !prog[p].hold_ld &&
              (prog[p].pipe == NONE || prog[p].pipe == pipe);
          for (int q = 0; q < LD_PIPES; q++) begin
            if (ld_sel[q] == int'(a)) ok = 0;
          end
        end
        1: ok = inst[a].store && !inst[a].sta_issued && inst[a].sta_at <= now && !prog[p].hold_sta;
        default:
        ok = inst[a].store && !inst[a].std_issued && inst[a].std_at <= now && !prog[p].hold_std;
      endcase
      if (!ok) continue;
      if (oldest) return int'(a);
      count++;
      if (rand_below(count) == 0) chosen = int'(a);
    end
    return chosen;
  endfunction

  function automatic void choose_issue();
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_sel[p] == NONE && chance(issue_percent)) ld_sel[p] = pick(0, p);
    end
    if (sta_sel == NONE && chance(issue_percent)) sta_sel = pick(1, 0);
    if (std_sel == NONE && chance(issue_percent)) std_sel = pick(2, 0);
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
    o_std_data = std_sel != NONE ? prog[inst[std_sel].prog].data : '0;
    o_retire_age = ret_age;
    o_flush_valid = flush_now;
    o_flush_age = flush_now ? flush_age : '0;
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
      check_credits();
      retire();
      choose_flush();
      dispatch();
      choose_issue();
      drive();
    end
  end

endmodule
