// Store-address pipe, one half of a store per stage.
//
// Stage 0 adds and splits, stage 1 translates, stage 2 writes the physical
// word address and byte mask into the store queue, and stage 3 sends the half
// to the load queue's violation search. A half that misses the TLB parks in
// one of four slots, one per walk that can be in flight, and the core goes on
// issuing behind it. A parked half comes back through stage 0 once its walk
// slot frees, ahead of the next core issue. A half that found no walk slot
// waits in turn, and the TLB keeps freed slots for the waiting halves, so each
// gets one within a bounded number of walks. LR, SC and AMO take the same path
// without a split, and LR looks up load permissions and reports load faults.
module sp_sta_pipe
  import sp_lsu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Core issue
    input  logic                  i_issue_valid,
    output logic                  o_issue_ready,
    input  logic   [SQ_IDX_W-1:0] i_issue_sq_idx,
    input  xdata_t                i_issue_base,
    input  logic   [        11:0] i_issue_offset,

    // Store queue read
    output logic      [SQ_IDX_W-1:0] o_sq_rd_idx,
    input  mem_size_e                i_sq_rd_size,
    input  mem_kind_e                i_sq_rd_kind,
    input  age_t                     i_sq_rd_age,
    input  sq_pos_t                  i_sq_head,

    // Flush and translation control
    input logic        i_flush_valid,
    input age_t        i_flush_age,
    // The TLB uses the rest of the translation control
    /* verilator lint_off UNUSEDSIGNAL */
    input xlate_ctrl_t i_xlate,
    /* verilator lint_on UNUSEDSIGNAL */

    // Translation
    output tlb_req_t                 o_tlb_req,
    input  tlb_rsp_t                 i_tlb_rsp,
    input  logic     [PTW_SLOTS-1:0] i_tlb_miss_busy,

    // Free walk slots kept for halves waiting for one, by the load ports and
    // by this pipe's lookup
    output logic [PTW_ID_W:0] o_walk_keep_load,
    output logic [PTW_ID_W:0] o_walk_keep_store,

    // Store queue and load queue
    output sq_addr_t                    o_sq_addr,
    output viol_search_t                o_viol_search,
    output logic                        o_done_valid,
    output logic         [SQ_IDX_W-1:0] o_done_idx
);

  localparam int unsigned PARK_SLOTS = PTW_SLOTS;
  localparam int unsigned PARK_W = $clog2(PARK_SLOTS);
  localparam int unsigned COUNT_W = PTW_ID_W + 1;

  typedef logic [PARK_W-1:0] park_id_t;

  // One half of a store as it moves down the pipe. A half 0 keeps the second
  // word and its mask, so that it can split again when it comes back from a
  // parking slot.
  typedef struct packed {
    sq_pos_t         pos;
    age_t            age;
    mem_kind_e       kind;
    mem_size_e       size;
    xdata_t          addr;
    logic [XLEN-4:0] next_word;
    logic            split;
    logic            half;
    byte_mask_t      mask;
    byte_mask_t      mask1;
    logic            parked;
    park_id_t        slot;
  } op_t;

  // Result of stage 1
  typedef struct packed {
    logic       fault;
    cause_e     cause;
    logic       last;
    word_addr_t word_addr;
  } xlate_t;

  // What stage 2 keeps of a half
  typedef struct packed {
    sq_pos_t    pos;
    age_t       age;
    va_t        va;
    logic       split;
    logic       half;
    byte_mask_t mask;
    xlate_t     xlate;
  } write_t;

  // What stage 3 keeps of a half
  typedef struct packed {
    sq_pos_t    pos;
    age_t       age;
    byte_mask_t mask;
    logic       fault;
    logic       last;
    word_addr_t word_addr;
  } search_t;

  function automatic logic flushed(logic flush_valid, age_t flush_age, age_t age);
    return flush_valid && !age_older(age, flush_age);
  endfunction

  logic xlate_on;

  assign xlate_on = i_xlate.en && (i_xlate.priv != PRIV_M);

  //--------------------------------------------------------------------
  // Stage 0
  //--------------------------------------------------------------------

  logic                        ready_r;
  logic                        ready_nxt;
  logic                        half1_valid_r;
  logic                        half1_valid_nxt;
  op_t                         half1_r;
  op_t                         half1_nxt;

  logic       [PARK_SLOTS-1:0] park_valid_r;
  logic       [PARK_SLOTS-1:0] park_valid_nxt;
  logic       [PARK_SLOTS-1:0] park_awake;
  logic       [PARK_SLOTS-1:0] park_awake_nxt;
  park_id_t                    park_pick;

  logic                        s0_half1;
  logic                        s0_retry;
  logic                        s0_core;
  logic                        s0_valid;
  logic                        s0_kill;
  logic                        s0_drop;
  logic                        s0_unparked;
  op_t                         s0_op;
  op_t                         core_op;

  xdata_t                      core_addr;
  logic       [      XLEN-4:0] core_next_word;
  logic                        core_split;
  byte_mask_t                  core_mask0;
  byte_mask_t                  core_mask1;
  logic                        core_wrap;

  sp_agen u_agen (
      .i_base     (i_issue_base),
      .i_offset   (i_issue_offset),
      .i_size     (i_sq_rd_size),
      .o_addr     (core_addr),
      .o_next_word(core_next_word),
      .o_split    (core_split),
      .o_mask0    (core_mask0),
      .o_mask1    (core_mask1)
  );

  // The wrap bit of the queue position comes from the head, because every
  // store that can be issued lies between the head and the tail.
  assign core_wrap = (i_issue_sq_idx >= i_sq_head.idx) ? i_sq_head.wrap : !i_sq_head.wrap;

  // Core op. A misaligned atomic faults whole in stage 1.
  always_comb begin
    core_op.pos       = '{wrap: core_wrap, idx: i_issue_sq_idx};
    core_op.age       = i_sq_rd_age;
    core_op.kind      = i_sq_rd_kind;
    core_op.size      = i_sq_rd_size;
    core_op.addr      = core_addr;
    core_op.next_word = core_next_word;
    core_op.split     = core_split && i_sq_rd_kind == KIND_STORE;
    core_op.half      = 1'b0;
    core_op.mask      = core_mask0;
    core_op.mask1     = core_mask1;
    core_op.parked    = 1'b0;
    core_op.slot      = '0;
  end

  // Source select: second half, then the core when it issues, then a parked
  // half. The core may only issue when ready was raised the cycle before.
  assign s0_half1 = half1_valid_r;
  assign s0_core = i_issue_valid && ready_r;
  assign s0_retry = !half1_valid_r && !s0_core && |park_awake;
  assign s0_valid = s0_half1 || s0_retry || s0_core;

  assign o_issue_ready = ready_r;
  assign o_sq_rd_idx = i_issue_sq_idx;

  op_t park_op_r[PARK_SLOTS];

  always_comb begin
    if (s0_half1) begin
      s0_op = half1_r;
    end else if (s0_retry) begin
      s0_op        = park_op_r[park_pick];
      s0_op.parked = 1'b1;
      s0_op.slot   = park_pick;
    end else begin
      s0_op = core_op;
    end
  end

  assign s0_kill = flushed(i_flush_valid, i_flush_age, s0_op.age);
  assign s0_unparked = s0_valid && !s0_op.parked;
  assign half1_valid_nxt = s0_valid && !s0_kill && s0_op.split && !s0_op.half;

  // The second half needs no adder of its own
  always_comb begin
    half1_nxt      = s0_op;
    half1_nxt.addr = {s0_op.next_word, 3'b000};
    half1_nxt.half = 1'b1;
    half1_nxt.mask = s0_op.mask1;
  end

  //--------------------------------------------------------------------
  // Stage 1
  //--------------------------------------------------------------------

  logic         s1_valid_r;
  op_t          s1_r;
  logic         s1_kill;
  logic         s1_range_ok;
  logic   [2:0] s1_align_mask;
  logic         s1_misaligned;
  logic         s1_load_perm;
  logic         s1_wait;
  logic         s1_park;
  logic         s1_release;
  xlate_t       s1_xlate;

  assign s1_kill = flushed(i_flush_valid, i_flush_age, s1_r.age);

  // Address range: canonical with translation, 40 bits without
  assign s1_range_ok = xlate_on ? (&s1_r.addr[XLEN-1:VA_W-1] || ~|s1_r.addr[XLEN-1:VA_W-1])
                                : ~|s1_r.addr[XLEN-1:PA_W];

  // LR, SC and AMO must be naturally aligned
  assign s1_align_mask = 3'(size_bytes(s1_r.size) - 4'd1);
  assign s1_misaligned = s1_r.kind != KIND_STORE && |(s1_r.addr[2:0] & s1_align_mask);
  assign s1_load_perm = s1_r.kind == KIND_LR;

  assign o_tlb_req.valid = s1_valid_r && !s1_kill && s1_range_ok && !s1_misaligned;
  assign o_tlb_req.va = s1_r.addr[VA_W-1:0];
  assign o_tlb_req.store = !s1_load_perm;
  assign o_tlb_req.probe = 1'b0;

  always_comb begin
    s1_xlate.fault = s1_misaligned || !s1_range_ok || i_tlb_rsp.fault;
    if (s1_misaligned) begin
      s1_xlate.cause = s1_load_perm ? CAUSE_LD_MISALIGNED : CAUSE_ST_MISALIGNED;
    end else if (!s1_range_ok) begin
      if (s1_load_perm) begin
        s1_xlate.cause = xlate_on ? CAUSE_LD_PAGE : CAUSE_LD_ACCESS;
      end else begin
        s1_xlate.cause = xlate_on ? CAUSE_ST_PAGE : CAUSE_ST_ACCESS;
      end
    end else begin
      s1_xlate.cause = i_tlb_rsp.cause;
    end
    s1_xlate.last = !s1_r.split || s1_r.half || s1_xlate.fault;
    s1_xlate.word_addr = xlate_on ? {i_tlb_rsp.ppn, s1_r.addr[PAGE_OFF_W-1:3]}
                                  : s1_r.addr[PA_W-1:3];
  end

  // Anything short of a hit or a fault parks the half. A parked half that
  // gets through frees its slot with its last half.
  assign s1_wait = !s1_xlate.fault && !(i_tlb_rsp.hit && !i_tlb_rsp.miss && !i_tlb_rsp.miss_full);
  assign s1_park = s1_valid_r && !s1_kill && s1_wait;
  assign s1_release = s1_valid_r && !s1_kill && !s1_wait && s1_r.parked && s1_xlate.last;

  // A faulting or parked half 0 takes its half 1 out of stage 0. A parked
  // store later comes back whole.
  assign s0_drop = s0_half1 && s1_valid_r && !s1_r.half && (s1_wait || s1_xlate.fault);

  //--------------------------------------------------------------------
  // Parking slots
  //--------------------------------------------------------------------

  logic     [PARK_SLOTS-1:0]                 park_flight_r;
  logic     [PARK_SLOTS-1:0]                 park_flight_nxt;
  logic     [PARK_SLOTS-1:0]                 park_woken_r;
  logic     [PARK_SLOTS-1:0]                 park_woken_nxt;
  logic     [PARK_SLOTS-1:0]                 park_any_r;
  ptw_id_t  [PARK_SLOTS-1:0]                 park_walk_r;
  logic     [PARK_SLOTS-1:0]                 park_walk_done;
  logic     [PARK_SLOTS-1:0]                 park_flushed;
  logic     [PARK_SLOTS-1:0]                 park_free;
  logic                                      park_new;
  park_id_t                                  park_new_slot;
  park_id_t                                  park_slot;
  logic                                      room_one;
  logic                                      room_two;

  //--------------------------------------------------------------------
  // Halves waiting for a walk slot
  //--------------------------------------------------------------------

  // A half that found no walk slot waits behind the halves that were waiting
  // before it. ahead_r[i][j] is set when the half in slot j began to wait
  // before the one in slot i.
  logic     [PARK_SLOTS-1:0]                 waiting;
  logic     [PARK_SLOTS-1:0][PARK_SLOTS-1:0] ahead_r;
  logic     [PARK_SLOTS-1:0][PARK_SLOTS-1:0] ahead_nxt;
  logic     [PARK_SLOTS-1:0][   COUNT_W-1:0] wait_rank;
  logic     [   COUNT_W-1:0]                 wait_count;
  logic     [   COUNT_W-1:0]                 walk_free;
  logic                                      wait_new;
  logic                                      s1_waiting;

  assign waiting = park_valid_r & park_any_r;

  always_comb begin
    wait_count = '0;
    walk_free  = '0;
    for (int i = 0; i < PARK_SLOTS; i++) begin
      wait_count = wait_count + COUNT_W'(waiting[i]);
      walk_free = walk_free + COUNT_W'(!i_tlb_miss_busy[i]);
      wait_rank[i] = '0;
      for (int j = 0; j < PARK_SLOTS; j++) begin
        wait_rank[i] = wait_rank[i] + COUNT_W'(waiting[j] && ahead_r[i][j]);
      end
    end
  end

  // The k-th waiting half may take a slot once k are free, every other
  // lookup only while more are free than halves wait
  assign s1_waiting = s1_valid_r && s1_r.parked && waiting[s1_r.slot];
  assign o_walk_keep_load = wait_count;
  assign o_walk_keep_store = s1_waiting ? wait_rank[s1_r.slot] : wait_count;

  // A half joins the end of the line when it first finds no slot, and keeps
  // its place when it finds none again
  assign wait_new = s1_park && (!i_tlb_rsp.miss || i_tlb_rsp.miss_full) && !waiting[park_slot];

  always_comb begin
    ahead_nxt = ahead_r;
    if (wait_new) begin
      for (int j = 0; j < PARK_SLOTS; j++) begin
        ahead_nxt[park_slot][j] = waiting[j];
        ahead_nxt[j][park_slot] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= '0;
    end else begin
      ahead_r <= ahead_nxt;
    end
  end

  // A waiting half wakes once enough slots are free for the halves ahead of
  // it and itself, any other for its own walk to end
  always_comb begin
    for (int i = 0; i < PARK_SLOTS; i++) begin
      park_walk_done[i] = park_any_r[i] ? walk_free > wait_rank[i] :
          !i_tlb_miss_busy[park_walk_r[i]];
      park_flushed[i] = flushed(i_flush_valid, i_flush_age, park_op_r[i].age);
      park_awake[i] = park_valid_r[i] && !park_flight_r[i] &&
          (park_woken_r[i] || park_walk_done[i]);
    end
  end

  // Lowest awake slot goes first, a waiting half ahead of the others. An awake
  // waiting half always gets its walk slot, so it comes back only once.
  always_comb begin
    park_pick = '0;
    for (int i = PARK_SLOTS - 1; i >= 0; i--) begin
      if (park_awake[i]) park_pick = park_id_t'(i);
    end
    for (int i = PARK_SLOTS - 1; i >= 0; i--) begin
      if (park_awake[i] && waiting[i]) park_pick = park_id_t'(i);
    end
  end

  // A new half takes the lowest free slot, a returning one its own
  always_comb begin
    park_new_slot = '0;
    for (int i = PARK_SLOTS - 1; i >= 0; i--) begin
      if (!park_valid_r[i]) park_new_slot = park_id_t'(i);
    end
  end

  assign park_new  = s1_park && !s1_r.parked;
  assign park_slot = s1_r.parked ? s1_r.slot : park_new_slot;

  always_comb begin
    for (int i = 0; i < PARK_SLOTS; i++) begin
      park_valid_nxt[i] = park_valid_r[i] && !park_flushed[i] &&
          !(s1_release && s1_r.slot == park_id_t'(i));
      park_flight_nxt[i] = park_flight_r[i] || (s0_retry && park_pick == park_id_t'(i));
      park_woken_nxt[i] = park_woken_r[i] || (park_valid_r[i] && park_walk_done[i]);
      if (!park_valid_nxt[i]) begin
        park_flight_nxt[i] = 1'b0;
        park_woken_nxt[i]  = 1'b0;
      end
    end
    if (s1_park) begin
      park_valid_nxt[park_slot]  = 1'b1;
      park_flight_nxt[park_slot] = 1'b0;
      park_woken_nxt[park_slot]  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_park) begin
      park_op_r[park_slot]   <= s1_r;
      park_any_r[park_slot]  <= !i_tlb_rsp.miss || i_tlb_rsp.miss_full;
      park_walk_r[park_slot] <= i_tlb_rsp.miss_id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r  <= '0;
      park_flight_r <= '0;
      park_woken_r  <= '0;
    end else begin
      park_valid_r  <= park_valid_nxt;
      park_flight_r <= park_flight_nxt;
      park_woken_r  <= park_woken_nxt;
    end
  end

  // Free slots after this cycle, as none, at least one, or at least two
  always_comb begin
    park_free = ~park_valid_nxt;
    room_one  = |park_free;
    room_two  = |(park_free & (park_free - 1'b1));
  end

  // Issue ready. A core op may park in the cycle after next, and so may the
  // op now in stage 0 if it holds no slot, so both need room. A parked half
  // that will be awake takes the next free cycle of stage 0.
  assign park_awake_nxt = park_valid_nxt & ~park_flight_nxt & park_woken_nxt;
  assign ready_nxt = !half1_valid_nxt && !(|park_awake_nxt) && (s0_unparked ? room_two : room_one);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r       <= 1'b0;
      half1_valid_r <= 1'b0;
    end else begin
      ready_r       <= ready_nxt;
      half1_valid_r <= half1_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (half1_valid_nxt) begin
      half1_r <= half1_nxt;
    end
  end

  //--------------------------------------------------------------------
  // Stage 2
  //--------------------------------------------------------------------

  logic   s2_valid_r;
  write_t s2_r;
  logic   s2_kill;

  assign s2_kill = flushed(i_flush_valid, i_flush_age, s2_r.age);

  // Store-queue write
  assign o_sq_addr.valid = s2_valid_r && !s2_kill;
  assign o_sq_addr.sq_idx = s2_r.pos.idx;
  assign o_sq_addr.half = s2_r.half;
  assign o_sq_addr.split = s2_r.split;
  assign o_sq_addr.word_addr = s2_r.xlate.word_addr;
  assign o_sq_addr.mask = s2_r.mask;
  assign o_sq_addr.fault = s2_r.xlate.fault;
  assign o_sq_addr.cause = s2_r.xlate.cause;
  assign o_sq_addr.va = s2_r.va;

  //--------------------------------------------------------------------
  // Stage 3
  //--------------------------------------------------------------------

  logic    s3_valid_r;
  search_t s3_r;
  logic    s3_kill;

  assign s3_kill = flushed(i_flush_valid, i_flush_age, s3_r.age);

  // Violation search, the cycle after the store queue took the address
  assign o_viol_search.valid = s3_valid_r && !s3_kill && !s3_r.fault;
  assign o_viol_search.sq_pos = s3_r.pos;
  assign o_viol_search.word_addr = s3_r.word_addr;
  assign o_viol_search.mask = s3_r.mask;
  assign o_viol_search.last = s3_r.last;

  assign o_done_valid = s3_valid_r && !s3_kill && s3_r.last;
  assign o_done_idx = s3_r.pos.idx;

  //--------------------------------------------------------------------
  // Stage registers
  //--------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid && !s0_kill && !s0_drop;
      s2_valid_r <= s1_valid_r && !s1_kill && !s1_wait;
      s3_valid_r <= s2_valid_r && !s2_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r <= s0_op;
    s2_r <= '{
        pos: s1_r.pos,
        age: s1_r.age,
        va: s1_r.addr[VA_W-1:0],
        split: s1_r.split,
        half: s1_r.half,
        mask: s1_r.mask,
        xlate: s1_xlate
    };
    s3_r <= '{
        pos: s2_r.pos,
        age: s2_r.age,
        mask: s2_r.mask,
        fault: s2_r.xlate.fault,
        last: s2_r.xlate.last,
        word_addr: s2_r.xlate.word_addr
    };
  end

  //--------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------

`ifndef SYNTHESIS
  // A new parked half always finds a free slot
  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      park_new |-> !park_valid_r[park_new_slot]);

  // The core never issues into a taken stage 0 or without room to park
  a_issue_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r |-> !half1_valid_r && park_valid_r != '1);

  // A slot is freed once: by its last half or by a flush, never both
  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_release |-> park_valid_r[s1_r.slot] && !park_flushed[s1_r.slot]);

  // A half in flight from a slot owns that slot
  a_flight_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && !s1_kill && s1_r.parked |->
      park_valid_r[s1_r.slot] && park_flight_r[s1_r.slot]);

  a_flight_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (park_flight_r & ~park_valid_r) == '0);

  // No two slots hold one store
  for (genvar i = 0; i < PARK_SLOTS; i++) begin : g_slot_check
    for (genvar j = i + 1; j < PARK_SLOTS; j++) begin : g_pair
      a_one_slot_per_store :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          park_valid_r[i] && park_valid_r[j] |-> park_op_r[i].pos != park_op_r[j].pos);
    end

    // A parked half comes back only after its walk slot was seen free
    a_no_early_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s0_retry && park_pick == park_id_t'(i) |->
        park_woken_r[i] || park_walk_done[i]);

    // A store that parks anew holds no other slot
    a_no_second_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        park_new && park_valid_r[i] && !park_flushed[i] |-> park_op_r[i].pos != s1_r.pos);

    a_parked_after_miss :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s1_park && park_slot == park_id_t'(i) |=> park_valid_r[i] && !park_flight_r[i]);
  end

  // Waiting halves are in one order, and the first k of them find a slot once
  // k are free
  for (genvar i = 0; i < PARK_SLOTS; i++) begin : g_wait_check
    for (genvar j = i + 1; j < PARK_SLOTS; j++) begin : g_pair
      a_wait_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          waiting[i] && waiting[j] |-> ahead_r[i][j] != ahead_r[j][i]);
    end
  end

  a_waiting_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_waiting && !s1_kill && o_tlb_req.valid && walk_free > wait_rank[s1_r.slot] |->
      !i_tlb_rsp.miss_full);

  // Half 1 follows its own half 0
  a_half1_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      half1_valid_r |-> (s1_valid_r && !s1_r.half && s1_r.pos == half1_r.pos));

  // Only plain stores split
  a_atomic_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r && s1_r.kind != KIND_STORE
      |-> !s1_r.split);

  // Every search follows a store-queue write of its half
  a_search_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_viol_search.valid |-> $past(
      o_sq_addr.valid && !s2_r.xlate.fault
  ));
`endif

endmodule
