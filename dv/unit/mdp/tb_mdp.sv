// Dependence predictor unit testbench against its own model of store sets

// Testbench helpers take whole integers and structs and use part of them
// verilator lint_off UNUSEDSIGNAL
module tb_mdp;
  import sp_lsu_pkg::*;

  parameter int unsigned SQ_ENTRIES = 56;
  parameter int unsigned CLEAR_PERIOD = 65536;
  parameter int unsigned RANDOM_CYCLES = 20000;

  // Predictor sizes from the specification
  localparam int INDEX_BITS = 10;
  localparam longint SSIT_SIZE = 1024;
  localparam int SETS = 128;

  // Slots whose lookups a training takes in the cycle after the violation
  localparam int LOAD_PORT = DISP_SLOTS - 1;
  localparam int STORE_PORT = DISP_SLOTS - 2;

  //--------------------------------------------------------------------
  // DUT
  //--------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic [DISP_SLOTS-1:0] disp_valid;
  disp_op_t [DISP_SLOTS-1:0] disp_op;
  sq_alloc_t [DISP_SLOTS-1:0] sq_alloc;
  logic flush_valid;
  logic sq_flush_hit;
  sq_pos_t sq_flush_tail;
  logic sta_done_valid;
  logic [SQ_IDX_W-1:0] sta_done_idx;
  mdp_train_t train;
  mdp_dep_t [DISP_SLOTS-1:0] dep;

  sp_mdp #(
      .SQ_ENTRIES  (SQ_ENTRIES),
      .CLEAR_PERIOD(CLEAR_PERIOD)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_disp_valid    (disp_valid),
      .i_disp_op       (disp_op),
      .i_sq_alloc      (sq_alloc),
      .i_flush_valid   (flush_valid),
      .i_sq_flush_hit  (sq_flush_hit),
      .i_sq_flush_tail (sq_flush_tail),
      .i_sta_done_valid(sta_done_valid),
      .i_sta_done_idx  (sta_done_idx),
      .i_train         (train),
      .o_dep           (dep)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  //--------------------------------------------------------------------
  // Store queue as the testbench runs it: live stores by serial number
  //--------------------------------------------------------------------

  typedef struct {
    int      serial;
    sq_pos_t pos;
    longint  pc;
    bit      resolved;
  } store_t;

  store_t  live        [$];
  sq_pos_t sq_tail;
  int      next_serial;

  function automatic sq_pos_t pos_step(sq_pos_t p);
    sq_pos_t r;
    r = p;
    if (int'(p.idx) == int'(SQ_ENTRIES) - 1) begin
      r.idx  = '0;
      r.wrap = ~p.wrap;
    end else begin
      r.idx = p.idx + 1'b1;
    end
    return r;
  endfunction

  function automatic int find_live(int serial);
    foreach (live[i]) if (live[i].serial == serial) return i;
    return -1;
  endfunction

  //--------------------------------------------------------------------
  // Model: store sets, with LFST entries naming stores by serial number
  //--------------------------------------------------------------------

  bit      ssit_valid         [SSIT_SIZE];
  int      ssit_set           [SSIT_SIZE];
  bit      lfst_valid         [     SETS];
  int      lfst_serial        [     SETS];
  sq_pos_t lfst_pos           [     SETS];
  longint  store_pc           [   SQ_MAX];
  bit      store_plain        [   SQ_MAX];
  int      new_set;
  int      cycles_since_reset;
  bit      train_pending;
  longint  train_load_pc;
  longint  train_store_pc;

  // XOR of the PC's 10-bit groups, starting at bit 1
  function automatic int model_index(longint pc);
    longint rest;
    int index;
    rest  = (pc & 64'h7f_ffff_ffff) >> 1;
    index = 0;
    while (rest != 0) begin
      index ^= int'(rest & (SSIT_SIZE - 1));
      rest = rest >> INDEX_BITS;
    end
    return index;
  endfunction

  function automatic void model_reset();
    foreach (ssit_valid[i]) ssit_valid[i] = 0;
    foreach (lfst_valid[i]) lfst_valid[i] = 0;
    new_set = 0;
    cycles_since_reset = 0;
    train_pending = 0;
  endfunction

  // Expected dependences of this cycle's group: slots in program order, each
  // store updating the table that later slots read
  mdp_dep_t [DISP_SLOTS-1:0] expect_dep;

  function automatic bit port_taken(int slot);
    return train_pending && (slot == LOAD_PORT || slot == STORE_PORT);
  endfunction

  function automatic void model_lookup();
    bit      valid_now[SETS];
    sq_pos_t pos_now  [SETS];
    foreach (lfst_valid[s]) begin
      valid_now[s] = lfst_valid[s];
      pos_now[s]   = lfst_pos[s];
    end
    for (int k = 0; k < DISP_SLOTS; k++) begin
      int index;
      expect_dep[k] = '0;
      if (!disp_valid[k] || port_taken(k)) continue;
      index = model_index(longint'(disp_op[k].pc));
      if (!ssit_valid[index]) continue;
      if (disp_op[k].kind == KIND_LOAD) begin
        expect_dep[k].valid = valid_now[ssit_set[index]];
        expect_dep[k].pos   = pos_now[ssit_set[index]];
      end else if (disp_op[k].kind == KIND_STORE) begin
        valid_now[ssit_set[index]] = 1;
        pos_now[ssit_set[index]]   = sq_alloc[k].pos;
      end
    end
  endfunction

  // State after the clock edge
  function automatic void model_step(int done_serial, int flush_serial);
    bit     train_now;
    longint load_pc_now;
    longint store_pc_now;

    // A violation names the store by its queue entry as it is now, and one
    // that names an LR, SC or AMO trains nothing
    train_now    = train.valid && store_plain[train.store_idx];
    load_pc_now  = longint'(train.load_pc);
    store_pc_now = store_pc[train.store_idx];

    // LFST: resolved and flushed stores leave it, then this group's stores
    foreach (lfst_valid[s]) begin
      if (!lfst_valid[s]) continue;
      if (sta_done_valid && lfst_serial[s] == done_serial) lfst_valid[s] = 0;
      if (flush_valid && sq_flush_hit && lfst_serial[s] >= flush_serial) lfst_valid[s] = 0;
    end
    for (int k = 0; k < DISP_SLOTS; k++) begin
      int index;
      if (sq_alloc[k].valid) store_plain[sq_alloc[k].pos.idx] = disp_op[k].kind == KIND_STORE;
      if (!disp_valid[k] || disp_op[k].kind != KIND_STORE) continue;
      store_pc[sq_alloc[k].pos.idx] = longint'(disp_op[k].pc);
      if (port_taken(k)) continue;
      index = model_index(longint'(disp_op[k].pc));
      if (!ssit_valid[index]) continue;
      lfst_valid[ssit_set[index]]  = 1;
      lfst_serial[ssit_set[index]] = next_serial + store_rank(k);
      lfst_pos[ssit_set[index]]    = sq_alloc[k].pos;
    end

    // Periodic clearing, then a training taken in the cycle before
    if (cycles_since_reset % CLEAR_PERIOD == CLEAR_PERIOD - 1) begin
      foreach (ssit_valid[i]) ssit_valid[i] = 0;
    end
    if (train_pending) model_train(train_load_pc, train_store_pc);

    train_pending  = train_now;
    train_load_pc  = load_pc_now;
    train_store_pc = store_pc_now;
    cycles_since_reset++;
  endfunction

  function automatic void model_train(longint load_pc, longint st_pc);
    int load_index;
    int store_index;
    int set_id;
    load_index  = model_index(load_pc);
    store_index = model_index(st_pc);
    if (ssit_valid[load_index] && ssit_valid[store_index]) begin
      set_id = ssit_set[load_index] < ssit_set[store_index] ? ssit_set[load_index]
                                                            : ssit_set[store_index];
    end else if (ssit_valid[load_index]) begin
      set_id = ssit_set[load_index];
    end else if (ssit_valid[store_index]) begin
      set_id = ssit_set[store_index];
    end else begin
      set_id  = new_set;
      new_set = (new_set + 1) % SETS;
    end
    ssit_valid[load_index]  = 1;
    ssit_valid[store_index] = 1;
    ssit_set[load_index]    = set_id;
    ssit_set[store_index]   = set_id;
  endfunction

  // Serial numbers count every store-queue entry, atomics included
  function automatic int store_rank(int slot);
    int n;
    n = 0;
    for (int j = 0; j < slot; j++) begin
      if (sq_alloc[j].valid) n++;
    end
    return n;
  endfunction

  //--------------------------------------------------------------------
  // One cycle: inputs are driven before the call
  //--------------------------------------------------------------------

  int errors;
  int cycle;
  int trains_sent;
  int flushes_sent;
  int deps_seen;
  int group_deps_seen;
  int checks;

  task automatic step(int done_serial = -1, int flush_serial = -1);
    #1;
    if (rst_n) begin
      model_lookup();
      for (int k = 0; k < DISP_SLOTS; k++) begin
        checks++;
        if (dep[k].valid !== expect_dep[k].valid ||
            (expect_dep[k].valid && dep[k].pos !== expect_dep[k].pos)) begin
          $display("ERROR cycle %0d slot %0d: dep %0b/%0d:%0d, model %0b/%0d:%0d", cycle, k,
                   dep[k].valid, dep[k].pos.wrap, dep[k].pos.idx, expect_dep[k].valid,
                   expect_dep[k].pos.wrap, expect_dep[k].pos.idx);
          errors++;
          if (errors > 20) $fatal(1, "too many errors");
        end
        if (expect_dep[k].valid) begin
          deps_seen++;
          if (group_source(k)) group_deps_seen++;
        end
      end
      model_step(done_serial, flush_serial);
    end else begin
      model_reset();
    end
    @(posedge clk);
    cycle++;
    @(negedge clk);
  endtask

  // The slot's expected store was dispatched earlier in the same group
  function automatic bit group_source(int slot);
    for (int j = 0; j < slot; j++) begin
      if (sq_alloc[j].valid && sq_alloc[j].pos == expect_dep[slot].pos) return 1;
    end
    return 0;
  endfunction

  task automatic idle_inputs();
    disp_valid = '0;
    disp_op = '0;
    sq_alloc = '0;
    flush_valid = 1'b0;
    sq_flush_hit = 1'b0;
    sq_flush_tail = '0;
    sta_done_valid = 1'b0;
    sta_done_idx = '0;
    train = '0;
  endtask

  //--------------------------------------------------------------------
  // Drivers
  //--------------------------------------------------------------------

  // Kind and PC of one slot: 'L' load, 'S' store, 'R' LR, 'C' SC, 'A' AMO
  typedef struct {
    byte    kind;
    longint pc;
  } slot_t;

  // The testbench's queue takes the group's stores after the edge
  function automatic void take_group();
    for (int k = 0; k < DISP_SLOTS; k++) begin
      if (sq_alloc[k].valid) begin
        live.push_back('{serial: next_serial, pos: sq_tail, pc: longint'(disp_op[k].pc),
                       resolved: 0});
        next_serial++;
        sq_tail = pos_step(sq_tail);
      end
    end
  endfunction

  // Dispatch one group and check it; the stores are numbered in slot order
  task automatic group(slot_t slots[$], output mdp_dep_t [DISP_SLOTS-1:0] seen);
    sq_pos_t tail;
    idle_inputs();
    tail = sq_tail;
    foreach (slots[k]) begin
      void'(put_group_slot(k, slots[k], tail));
      if (slots[k].kind != "L") tail = pos_step(tail);
    end
    #1;
    seen = dep;
    step();
    take_group();
  endtask

  function automatic mem_kind_e slot_kind(byte kind);
    case (kind)
      "S":     return KIND_STORE;
      "R":     return KIND_LR;
      "C":     return KIND_SC;
      "A":     return KIND_AMO;
      default: return KIND_LOAD;
    endcase
  endfunction

  byte atomic_kinds[3] = '{"R", "C", "A"};

  // Every kind but a load takes a store-queue entry
  function automatic int put_group_slot(int k, slot_t slot, sq_pos_t pos);
    disp_valid[k]   = 1'b1;
    disp_op[k].kind = slot_kind(slot.kind);
    disp_op[k].size = SIZE_D;
    disp_op[k].age  = age_t'(cycle * 4 + k);
    disp_op[k].pc   = va_t'(slot.pc);
    if (slot.kind != "L") begin
      sq_alloc[k].valid = 1'b1;
      sq_alloc[k].pos = pos;
      sq_alloc[k].kind = slot_kind(slot.kind);
      sq_alloc[k].pc = va_t'(slot.pc);
    end
    return 0;
  endfunction

  // A group with a violation beside it, the violation naming a live store
  task automatic group_train(slot_t slots[$], longint load_pc, int serial,
                             output mdp_dep_t [DISP_SLOTS-1:0] seen);
    sq_pos_t tail;
    idle_inputs();
    tail = sq_tail;
    foreach (slots[k]) begin
      void'(put_group_slot(k, slots[k], tail));
      if (slots[k].kind != "L") tail = pos_step(tail);
    end
    put_train(load_pc, serial);
    #1;
    seen = dep;
    step();
    take_group();
  endtask

  function automatic void put_train(longint load_pc, int serial);
    int i;
    i = find_live(serial);
    if (i < 0) $fatal(1, "train: store %0d is not live", serial);
    train.valid = 1'b1;
    train.load_pc = va_t'(load_pc);
    train.store_idx = live[i].pos.idx;
    trains_sent++;
  endfunction

  task automatic idle(int n = 1);
    repeat (n) begin
      idle_inputs();
      step();
    end
  endtask

  task automatic do_train(longint load_pc, int serial);
    int i;
    i = find_live(serial);
    if (i < 0) $fatal(1, "train: store %0d is not live", serial);
    idle_inputs();
    train.valid = 1'b1;
    train.load_pc = va_t'(load_pc);
    train.store_idx = live[i].pos.idx;
    trains_sent++;
    step();
    idle(2);
  endtask

  task automatic resolve(int serial);
    int i;
    i = find_live(serial);
    if (i < 0 || live[i].resolved) $fatal(1, "resolve: store %0d is not waiting", serial);
    idle_inputs();
    sta_done_valid = 1'b1;
    sta_done_idx = live[i].pos.idx;
    live[i].resolved = 1;
    step(serial, -1);
  endtask

  // Remove the store with this serial and every younger one
  task automatic flush_from(int serial);
    int i;
    i = find_live(serial);
    if (i < 0) $fatal(1, "flush: store %0d is not live", serial);
    idle_inputs();
    flush_valid   = 1'b1;
    sq_flush_hit  = 1'b1;
    sq_flush_tail = live[i].pos;
    flushes_sent++;
    step(-1, serial);
    sq_tail = live[i].pos;
    while (live.size() > i) void'(live.pop_back());
    idle(1);
  endtask

  // Stores leave the queue from the head once resolved
  task automatic drain_all();
    foreach (live[i]) if (!live[i].resolved) resolve(live[i].serial);
    live.delete();
  endtask

  task automatic do_reset(int n);
    idle_inputs();
    rst_n = 1'b0;
    repeat (n) step();
    rst_n = 1'b1;
    live.delete();
    sq_tail = '0;
  endtask

  //--------------------------------------------------------------------
  // Directed checks: each expected value follows from the scenario
  //--------------------------------------------------------------------

  function automatic void expect_slot(string tag, mdp_dep_t [DISP_SLOTS-1:0] seen, int slot,
                                      bit valid, sq_pos_t pos = '0);
    if (seen[slot].valid !== valid || (valid && seen[slot].pos !== pos)) begin
      $display("ERROR %s: slot %0d dep %0b/%0d:%0d, expected %0b/%0d:%0d", tag, slot,
               seen[slot].valid, seen[slot].pos.wrap, seen[slot].pos.idx, valid, pos.wrap, pos.idx);
      errors++;
    end
  endfunction

  function automatic sq_pos_t pos_of(int serial);
    int i;
    i = find_live(serial);
    if (i < 0) $fatal(1, "store %0d is not live", serial);
    return live[i].pos;
  endfunction

  // PCs of distinct table entries
  localparam longint PC_LOAD_A = 64'h40_1000;
  localparam longint PC_LOAD_C = 64'h40_2230;
  localparam longint PC_STORE_B = 64'h40_1108;
  localparam longint PC_STORE_D = 64'h40_3346;
  localparam longint PC_STORE_E = 64'h40_0452;

  function automatic void check_pcs_distinct();
    int index[7];
    index = '{
        model_index(PC_LOAD_A),
        model_index(PC_LOAD_C),
        model_index(PC_LOAD_A + 64'h20_0000),
        model_index(PC_LOAD_C + 64'h20_0000),
        model_index(PC_STORE_B),
        model_index(PC_STORE_D),
        model_index(PC_STORE_E)
    };
    foreach (index[i])
    foreach (index[j]) begin
      if (i < j && index[i] == index[j]) $fatal(1, "directed PCs share a table entry");
    end
  endfunction

  mdp_dep_t [DISP_SLOTS-1:0] seen;
  int first;

  // Training, then prediction, and the three merge rules
  task automatic test_train();
    group('{'{"S", PC_STORE_B}, '{"L", PC_LOAD_A}}, seen);
    expect_slot("untrained", seen, 1, 0);
    first = next_serial - 1;
    do_train(PC_LOAD_A, first);
    drain_all();

    // Both new: A and B form a set
    group('{'{"S", PC_STORE_B}}, seen);
    first = next_serial - 1;
    group('{'{"L", PC_LOAD_A}, '{"L", PC_LOAD_C}}, seen);
    expect_slot("trained A on B", seen, 0, 1, pos_of(first));
    expect_slot("untrained C", seen, 1, 0);

    // Load has a set, store joins: D into A's set
    group('{'{"S", PC_STORE_D}}, seen);
    do_train(PC_LOAD_A, next_serial - 1);
    drain_all();
    group('{'{"S", PC_STORE_D}, '{"L", PC_LOAD_A}}, seen);
    expect_slot("D joined A", seen, 1, 1, pos_of(next_serial - 1));
    drain_all();

    // Store has a set, load joins: C into B's set
    group('{'{"S", PC_STORE_B}}, seen);
    do_train(PC_LOAD_C, next_serial - 1);
    group('{'{"L", PC_LOAD_C}}, seen);
    expect_slot("C joined B", seen, 0, 1, pos_of(next_serial - 1));
    drain_all();

    // Both have sets: E gets a set of its own with a new load PC, then a
    // train of A with E moves E to the smaller id, the A set's
    group('{'{"S", PC_STORE_E}}, seen);
    do_train(PC_LOAD_A + 64'h20_0000, next_serial - 1);
    do_train(PC_LOAD_A, next_serial - 1);
    drain_all();
    group('{'{"S", PC_STORE_E}, '{"L", PC_LOAD_A}, '{"L", PC_LOAD_A + 64'h20_0000}}, seen);
    expect_slot("E moved to A's set", seen, 1, 1, pos_of(next_serial - 1));
    expect_slot("E left its own set", seen, 2, 0);
    drain_all();
  endtask

  // Two sets, neither of them the first: a train between them gives both ops
  // the smaller id, so the store leaves the younger set
  task automatic test_merge();
    group('{'{"S", PC_STORE_B}}, seen);
    do_train(PC_LOAD_A, next_serial - 1);
    drain_all();
    group('{'{"S", PC_STORE_D}}, seen);
    do_train(PC_LOAD_C, next_serial - 1);
    drain_all();
    group('{'{"S", PC_STORE_E}}, seen);
    do_train(PC_LOAD_A + 64'h20_0000, next_serial - 1);
    drain_all();

    group('{'{"S", PC_STORE_E}}, seen);
    do_train(PC_LOAD_C, next_serial - 1);
    drain_all();
    group('{'{"S", PC_STORE_E}, '{"L", PC_LOAD_A + 64'h20_0000}, '{"L", PC_LOAD_C}}, seen);
    expect_slot("E left the third set", seen, 1, 0);
    expect_slot("E joined C's set", seen, 2, 1, pos_of(next_serial - 1));
    drain_all();
  endtask

  // Two stores of one set in one group: the later one wins for later slots
  task automatic test_group();
    group('{'{"S", PC_STORE_B}}, seen);
    do_train(PC_LOAD_A, next_serial - 1);
    group('{'{"S", PC_STORE_D}}, seen);
    do_train(PC_LOAD_A, next_serial - 1);
    drain_all();

    group('{'{"S", PC_STORE_B}, '{"S", PC_STORE_D}, '{"L", PC_LOAD_A}, '{"L", PC_LOAD_A}}, seen);
    expect_slot("after two stores", seen, 2, 1, pos_of(next_serial - 1));
    expect_slot("after two stores", seen, 3, 1, pos_of(next_serial - 1));
    group('{'{"S", PC_STORE_B}, '{"L", PC_LOAD_A}, '{"S", PC_STORE_D}, '{"L", PC_LOAD_A}}, seen);
    expect_slot("between stores", seen, 1, 1, pos_of(next_serial - 2));
    expect_slot("after second store", seen, 3, 1, pos_of(next_serial - 1));
    group('{'{"L", PC_LOAD_A}, '{"S", PC_STORE_B}, '{"L", PC_LOAD_A}}, seen);
    expect_slot("before the group's store", seen, 0, 1, pos_of(next_serial - 2));
    expect_slot("after the group's store", seen, 2, 1, pos_of(next_serial - 1));
    group('{'{"L", PC_LOAD_A}}, seen);
    expect_slot("next cycle", seen, 0, 1, pos_of(next_serial - 1));
    drain_all();
  endtask

  // The LFST entry goes when its own store resolves, not an older one of the set
  task automatic test_resolve();
    int older;
    int younger;
    group('{'{"S", PC_STORE_B}}, seen);
    do_train(PC_LOAD_A, next_serial - 1);
    group('{'{"S", PC_STORE_D}}, seen);
    do_train(PC_LOAD_A, next_serial - 1);
    drain_all();

    group('{'{"S", PC_STORE_B}, '{"S", PC_STORE_D}}, seen);
    older   = next_serial - 2;
    younger = next_serial - 1;
    resolve(older);
    group('{'{"L", PC_LOAD_A}}, seen);
    expect_slot("older store resolved", seen, 0, 1, pos_of(younger));
    resolve(younger);
    group('{'{"L", PC_LOAD_A}}, seen);
    expect_slot("last store resolved", seen, 0, 0);

    // A resolve in the cycle a newer store of the set dispatches
    group('{'{"S", PC_STORE_B}}, seen);
    older = next_serial - 1;
    idle_inputs();
    void'(put_group_slot(0, '{"S", PC_STORE_D}, sq_tail));
    sta_done_valid = 1'b1;
    sta_done_idx = pos_of(older).idx;
    live[find_live(older)].resolved = 1;
    step(older, -1);
    take_group();
    group('{'{"L", PC_LOAD_A}}, seen);
    expect_slot("new store beside a resolve", seen, 0, 1, pos_of(next_serial - 1));
    drain_all();
  endtask

  // A flush removes the entry of a flushed store and keeps older ones
  task automatic test_flush();
    int kept;
    int removed;
    group('{'{"S", PC_STORE_B}}, seen);
    do_train(PC_LOAD_A, next_serial - 1);
    group('{'{"S", PC_STORE_D}}, seen);
    do_train(PC_LOAD_C, next_serial - 1);
    drain_all();

    // A load waits on its predicted store, then both are flushed
    group('{'{"S", PC_STORE_B}, '{"L", PC_LOAD_A}}, seen);
    removed = next_serial - 1;
    expect_slot("waiting load", seen, 1, 1, pos_of(removed));
    flush_from(removed);
    group('{'{"L", PC_LOAD_A}}, seen);
    expect_slot("after the flush", seen, 0, 0);

    // The store comes back at the same position
    group('{'{"S", PC_STORE_B}, '{"L", PC_LOAD_A}}, seen);
    expect_slot("store dispatched again", seen, 1, 1, pos_of(next_serial - 1));

    // Flush younger than one set's store and older than the other's
    kept = next_serial - 1;
    group('{'{"S", PC_STORE_E}, '{"S", PC_STORE_D}}, seen);
    removed = next_serial - 2;
    flush_from(removed);
    group('{'{"L", PC_LOAD_A}, '{"L", PC_LOAD_C}}, seen);
    expect_slot("older store kept", seen, 0, 1, pos_of(kept));
    expect_slot("younger store removed", seen, 1, 0);

    // A flush that removes no store leaves the table alone
    idle_inputs();
    flush_valid   = 1'b1;
    sq_flush_hit  = 1'b0;
    sq_flush_tail = pos_of(kept);
    step();
    idle(1);
    group('{'{"L", PC_LOAD_A}}, seen);
    expect_slot("flush without stores", seen, 0, 1, pos_of(kept));
    drain_all();
  endtask

  // LR, SC and AMO neither wait on a store nor stand in for one, even with
  // the PC of a trained load or store, and a violation they report trains
  // nothing
  task automatic test_atomic();
    group('{'{"S", PC_STORE_B}}, seen);
    do_train(PC_LOAD_A, next_serial - 1);
    drain_all();

    group('{'{"S", PC_STORE_B}, '{"R", PC_LOAD_A}, '{"L", PC_LOAD_A}}, seen);
    first = next_serial - 2;
    expect_slot("LR with a load's PC", seen, 1, 0);
    expect_slot("load beside the LR", seen, 2, 1, pos_of(first));
    foreach (atomic_kinds[i]) begin
      group('{'{atomic_kinds[i], PC_STORE_B}, '{"L", PC_LOAD_A}}, seen);
      expect_slot("load behind an atomic with a store's PC", seen, 1, 1, pos_of(first));
      group('{'{"L", PC_LOAD_A}}, seen);
      expect_slot("next cycle", seen, 0, 1, pos_of(first));
    end
    drain_all();

    // Every queue entry last held store B, so a training through an atomic's
    // entry that was not dropped would put load C into B's set
    repeat (SQ_ENTRIES) begin
      group('{'{"S", PC_STORE_B}}, seen);
      drain_all();
    end
    foreach (atomic_kinds[i]) begin
      group('{'{atomic_kinds[i], PC_STORE_D}}, seen);
      do_train(PC_LOAD_C, next_serial - 1);
      group('{'{"S", PC_STORE_D}, '{"S", PC_STORE_B}, '{"L", PC_LOAD_C}}, seen);
      expect_slot("violation of an atomic", seen, 2, 0);
      drain_all();
    end
  endtask

  // Training borrows the lookups of the last two slots for one cycle
  task automatic test_train_ports();
    int store_b;
    int store_e;
    group('{'{"S", PC_STORE_B}}, seen);
    do_train(PC_LOAD_A, next_serial - 1);
    drain_all();

    // A violation beside a four-wide group, and a four-wide group in the
    // training cycle: slots 0 and 1 look up as usual, the load in slot 2
    // gets no prediction and the store in slot 3 is not recorded
    group('{'{"S", PC_STORE_E}}, seen);
    store_e = next_serial - 1;
    group_train('{'{"S", PC_STORE_B}, '{"L", PC_LOAD_A}, '{"L", PC_LOAD_A}, '{"L", PC_LOAD_C}},
                PC_LOAD_C, store_e, seen);
    expect_slot("beside a violation", seen, 1, 1, pos_of(next_serial - 1));
    expect_slot("beside a violation", seen, 2, 1, pos_of(next_serial - 1));
    expect_slot("beside a violation, untrained", seen, 3, 0);
    group('{'{"S", PC_STORE_B}, '{"L", PC_LOAD_A}, '{"L", PC_LOAD_A}, '{"S", PC_STORE_B}}, seen);
    store_b = next_serial - 2;
    expect_slot("training cycle, slot 1", seen, 1, 1, pos_of(store_b));
    expect_slot("training cycle, slot 2 taken", seen, 2, 0);
    group('{'{"L", PC_LOAD_A}, '{"L", PC_LOAD_C}}, seen);
    expect_slot("store of slot 3 not recorded", seen, 0, 1, pos_of(store_b));
    expect_slot("new set without a store yet", seen, 1, 0);
    group('{'{"S", PC_STORE_E}, '{"L", PC_LOAD_C}}, seen);
    expect_slot("trained beside a group", seen, 1, 1, pos_of(next_serial - 1));
    drain_all();

    // Two violations back to back, the second joining the set that the
    // first makes, so the second reads what the first wrote
    group('{'{"S", PC_STORE_D}}, seen);
    idle_inputs();
    put_train(PC_LOAD_A + 64'h20_0000, next_serial - 1);
    step();
    idle_inputs();
    put_train(PC_LOAD_C + 64'h20_0000, next_serial - 1);
    step();
    idle(2);
    drain_all();
    group('{'{"S", PC_STORE_D}, '{"L", PC_LOAD_A + 64'h20_0000}, '{"L", PC_LOAD_C + 64'h20_0000}},
          seen);
    expect_slot("first of two violations", seen, 1, 1, pos_of(next_serial - 1));
    expect_slot("second of two violations", seen, 2, 1, pos_of(next_serial - 1));
    drain_all();

    // A flush in the training cycle, removing the violation's own store,
    // leaves the training in place
    group('{'{"S", PC_STORE_D}}, seen);
    group('{'{"S", PC_STORE_E}}, seen);
    store_e = next_serial - 1;
    idle_inputs();
    put_train(PC_LOAD_C, next_serial - 2);
    step();
    flush_from(store_e - 1);
    group('{'{"S", PC_STORE_D}, '{"L", PC_LOAD_C}}, seen);
    expect_slot("trained across a flush", seen, 1, 1, pos_of(next_serial - 1));
    drain_all();
  endtask

  //--------------------------------------------------------------------
  // Random traffic
  //--------------------------------------------------------------------

  longint load_pcs [8];
  longint store_pcs[8];

  function automatic longint random_pc();
    return {$urandom_range(0, 127), $urandom} & 64'h7f_ffff_fffe;
  endfunction

  // The core dispatches nothing in a flush cycle or in the cycle after it
  bit flushed_last;
  int flush_one_in = 50;
  bit flush_youngest;

  task automatic random_cycle(bit allow_flush);
    bit dispatch_ok;
    int done_serial;
    int flush_serial;
    int flush_at;
    int stores;
    idle_inputs();
    done_serial  = -1;
    flush_serial = -1;
    flush_at     = -1;

    if (allow_flush && live.size() > 0 && $urandom_range(0, flush_one_in - 1) == 0) begin
      flush_at = $urandom_range(0, live.size() - 1);
      if (flush_youngest && $urandom_range(0, 1) == 0) flush_at = live.size() - 1;
      flush_serial = live[flush_at].serial;
      flush_valid = 1'b1;
      sq_flush_hit = 1'b1;
      sq_flush_tail = live[flush_at].pos;
      flushes_sent++;
    end else if ($urandom_range(0, 99) == 0) begin
      flush_valid   = 1'b1;
      sq_flush_tail = sq_tail;
    end

    // Address resolve of a store that stays
    if ($urandom_range(0, 2) == 0) begin
      int pick;
      pick = $urandom_range(0, 7);
      foreach (live[i]) begin
        if (flush_at >= 0 && i >= flush_at) break;
        if (!live[i].resolved && pick-- <= 0) begin
          sta_done_valid = 1'b1;
          sta_done_idx = live[i].pos.idx;
          live[i].resolved = 1;
          done_serial = live[i].serial;
          break;
        end
      end
    end

    // Violation of a live store, never in a flush cycle
    if (!flush_valid && live.size() > 0 && $urandom_range(0, 9) == 0) begin
      int i;
      i = $urandom_range(0, live.size() - 1);
      train.valid = 1'b1;
      train.load_pc =
          va_t'($urandom_range(0, 15) == 0 ? random_pc() : load_pcs[$urandom_range(0, 7)]);
      train.store_idx = live[i].pos.idx;
      trains_sent++;
    end

    // Dispatch group, packed from slot 0, within the queue's room
    dispatch_ok  = !flush_valid && !flushed_last;
    flushed_last = flush_valid;
    if (dispatch_ok) begin
      stores = 0;
      for (int k = 0; k < DISP_SLOTS; k++) begin
        int roll;
        roll = $urandom_range(0, 9);
        if (roll < 2) break;
        if (roll < 6 || live.size() + stores >= int'(SQ_ENTRIES)) begin
          void'(put_group_slot(
              k,
              '{"L", $urandom_range(0, 15) == 0 ? random_pc() : load_pcs[$urandom_range(0, 7)]},
              sq_tail
          ));
        end else begin
          sq_pos_t pos;
          byte     kind;
          pos = sq_tail;
          repeat (stores) pos = pos_step(pos);
          kind = "S";
          if (roll == 9) kind = atomic_kinds[$urandom_range(0, 2)];
          void'(put_group_slot(
              k,
              '{kind, $urandom_range(0, 15) == 0 ? random_pc() : store_pcs[$urandom_range(0, 7)]},
              pos
          ));
          stores++;
        end
      end
    end

    step(done_serial, flush_serial);

    if (flush_at >= 0) begin
      sq_tail = live[flush_at].pos;
      while (live.size() > flush_at) void'(live.pop_back());
    end
    take_group();

    // Resolved stores leave from the head
    repeat (2) begin
      if (live.size() > 0 && live[0].resolved && $urandom_range(0, 1) == 0) begin
        void'(live.pop_front());
      end
    end
  endtask

  task automatic random_run(int n, bit allow_flush);
    foreach (load_pcs[i]) load_pcs[i] = random_pc();
    foreach (store_pcs[i]) store_pcs[i] = random_pc();
    repeat (n) random_cycle(allow_flush);
  endtask

  // A prediction that the periodic clear removes, at the exact cycle
  task automatic test_clear();
    int lookups;
    random_run(3 * CLEAR_PERIOD + 50, 1);
    drain_all();
    // Train near the end of a period and look up across the boundary
    while (cycles_since_reset % CLEAR_PERIOD != CLEAR_PERIOD - 20) idle(1);
    group('{'{"S", PC_STORE_B}}, seen);
    do_train(PC_LOAD_A, next_serial - 1);
    group('{'{"S", PC_STORE_B}}, seen);
    lookups = 0;
    while (cycles_since_reset % CLEAR_PERIOD != 0) begin
      group('{'{"L", PC_LOAD_A}}, seen);
      expect_slot("before the clear", seen, 0, 1, pos_of(next_serial - 1));
      lookups++;
    end
    group('{'{"L", PC_LOAD_A}}, seen);
    expect_slot("after the clear", seen, 0, 0);
    if (lookups == 0) $fatal(1, "clear: no lookup before the boundary");
    random_run(CLEAR_PERIOD, 1);
  endtask

  // Reset in mid-traffic, and a group in the first cycle after it
  task automatic test_reset();
    group('{'{"S", PC_STORE_B}}, seen);
    do_train(PC_LOAD_A, next_serial - 1);
    random_run(2000, 1);
    group('{'{"S", PC_STORE_B}, '{"L", PC_LOAD_A}}, seen);
    expect_slot("before reset", seen, 1, 1, pos_of(next_serial - 1));
    // Reset with a training and a group on the inputs
    idle_inputs();
    train.valid = 1'b1;
    train.load_pc = va_t'(PC_LOAD_C);
    train.store_idx = pos_of(next_serial - 1).idx;
    void'(put_group_slot(0, '{"S", PC_STORE_B}, sq_tail));
    rst_n = 1'b0;
    step();
    do_reset(2);
    group('{'{"S", PC_STORE_B}, '{"L", PC_LOAD_A}, '{"L", PC_LOAD_C}}, seen);
    expect_slot("first cycle after reset", seen, 1, 0);
    expect_slot("training lost in reset", seen, 2, 0);
    idle(3);
    group('{'{"L", PC_LOAD_C}}, seen);
    expect_slot("training lost in reset", seen, 0, 0);
    random_run(2000, 1);
  endtask

  // A trained store dispatched one cycle before a flush that removes it, or
  // an older store with it, and then a load of its set beside an untrained
  // store that takes the freed queue position. The load must not wait on
  // that store, which is younger than the load.
  task automatic test_flush_reuse();
    int older;
    int trained;
    sq_pos_t freed;
    group('{'{"S", PC_STORE_B}}, seen);
    do_train(PC_LOAD_A, next_serial - 1);
    drain_all();

    // The flush names the trained store itself
    group('{'{"S", PC_STORE_B}}, seen);
    trained = next_serial - 1;
    freed = pos_of(trained);
    flush_from(trained);
    group('{'{"L", PC_LOAD_A}, '{"S", PC_STORE_E}}, seen);
    if (pos_of(next_serial - 1) !== freed) $fatal(1, "flush_reuse: the queue position was not reused");
    expect_slot("load beside the store at the freed position", seen, 0, 0);
    group('{'{"L", PC_LOAD_A}}, seen);
    expect_slot("load after the store at the freed position", seen, 0, 0);
    drain_all();

    // The flush names an older untrained store, dispatched in the cycle before
    group('{'{"S", PC_STORE_E}}, seen);
    older = next_serial - 1;
    group('{'{"S", PC_STORE_B}}, seen);
    trained = next_serial - 1;
    freed = pos_of(trained);
    flush_from(older);
    group('{'{"S", PC_STORE_E}}, seen);
    group('{'{"L", PC_LOAD_A}, '{"S", PC_STORE_E}}, seen);
    if (pos_of(next_serial - 1) !== freed) $fatal(1, "flush_reuse: the queue position was not reused");
    expect_slot("load beside the store at the freed position, older flush", seen, 0, 0);
    group('{'{"L", PC_LOAD_A}}, seen);
    expect_slot("load after the store at the freed position, older flush", seen, 0, 0);

    // The trained store again, so that the set still predicts
    group('{'{"S", PC_STORE_B}, '{"L", PC_LOAD_A}}, seen);
    expect_slot("trained store dispatched again", seen, 1, 1, pos_of(next_serial - 1));
    drain_all();
  endtask

  // Random traffic with a trained table and a flush in about every other
  // cycle, half of them naming the youngest store
  task automatic test_flush_storm();
    group('{'{"S", PC_STORE_B}}, seen);
    do_train(PC_LOAD_A, next_serial - 1);
    drain_all();
    flush_one_in = 2;
    flush_youngest = 1;
    random_run(RANDOM_CYCLES, 1);
    if (flushes_sent < int'(RANDOM_CYCLES) / 8)
      $fatal(1, "flush_storm: only %0d flushes in %0d cycles", flushes_sent, RANDOM_CYCLES);
  endtask

  //--------------------------------------------------------------------
  // Main
  //--------------------------------------------------------------------

  string test_name;
  int seed;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    next_serial = 0;
    sq_tail = '0;
    check_pcs_distinct();

    rst_n = 1'b0;
    idle_inputs();
    @(negedge clk);
    repeat (3) step();
    rst_n = 1'b1;

    case (test_name)
      "train": test_train();
      "group": test_group();
      "merge": test_merge();
      "resolve": test_resolve();
      "flush": test_flush();
      "clear": test_clear();
      "reset": test_reset();
      "atomic": test_atomic();
      "train_ports": test_train_ports();
      "random": random_run(RANDOM_CYCLES, 1);
      "flush_reuse": test_flush_reuse();
      "flush_storm": test_flush_storm();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    idle(2);

    $display("tb_mdp %s: %0d checks, %0d predicted, %0d from the group, %0d trains, %0d flushes",
             test_name, checks, deps_seen, group_deps_seen, trains_sent, flushes_sent);
    if (deps_seen == 0) $fatal(1, "tb_mdp: no dependence was predicted");
    if (test_name inside {"random", "flush_storm"} && (group_deps_seen == 0 || flushes_sent == 0 || trains_sent == 0))
      $fatal(1, "tb_mdp: random traffic missed the group, flush or training cases");
    if (errors != 0) $fatal(1, "tb_mdp: %0d errors", errors);
    $display("PASS %s", test_name);
    $finish;
  end

  initial begin
    #(64'd100 * (64'(RANDOM_CYCLES) + 64'(8 * CLEAR_PERIOD) + 64'd100000));
    $fatal(1, "watchdog");
  end

endmodule
