// Dispatch and allocation
//
// Up to four micro-ops a cycle are given load-queue and store-queue positions
// from the two tails, in slot order, and written into the queues at the end of
// the cycle. Each load records the store-queue tail it saw and each store the
// load-queue tail, which is how the two queues order loads against stores. The
// credits are registered and read zero in reset, the cycle after it, and the
// cycle after a flush, when both tails roll back to the oldest removed entry.
// LR, SC and AMO take a store-queue entry each and count as stores here. Fences
// go to the barrier table with both tails, and RCsc acquire loads are told the
// position of the youngest RCsc release that may be undrained.
module sp_dispatch
  import sp_lsu_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = 72,
    parameter int unsigned SQ_ENTRIES = 56
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     [DISP_SLOTS-1:0] i_disp_valid,
    input disp_op_t [DISP_SLOTS-1:0] i_disp_op,

    input logic i_flush_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The queues compare ages and hand back their rollback positions.
    input age_t i_flush_age,
    // verilator lint_on UNUSEDSIGNAL

    input lq_pos_t i_lq_head,
    input sq_pos_t i_sq_head,
    input logic    i_lq_flush_hit,
    input lq_pos_t i_lq_flush_tail,
    input logic    i_sq_flush_hit,
    input sq_pos_t i_sq_flush_tail,

    output lq_alloc_t  [DISP_SLOTS-1:0] o_lq_alloc,
    output sq_alloc_t  [DISP_SLOTS-1:0] o_sq_alloc,
    output bar_alloc_t [DISP_SLOTS-1:0] o_bar_alloc,

    output logic    [LQ_IDX_W-1:0] o_lq_free,
    output logic    [  SQ_IDX_W:0] o_sq_free,
    output lq_pos_t                o_lq_tail,
    output sq_pos_t                o_sq_tail
);

  localparam int unsigned SLOT_CNT_W = $clog2(DISP_SLOTS + 1);
  localparam int unsigned LQ_CNT_W = LQ_IDX_W + 1;
  localparam int unsigned SQ_CNT_W = SQ_IDX_W + 1;

  lq_pos_t lq_tail_r;
  lq_pos_t lq_tail_nxt;
  sq_pos_t sq_tail_r;
  sq_pos_t sq_tail_nxt;
  logic [LQ_IDX_W-1:0] lq_free_r;
  logic [LQ_IDX_W-1:0] lq_free_nxt;
  logic [SQ_IDX_W:0] sq_free_r;
  logic [SQ_IDX_W:0] sq_free_nxt;

  logic [DISP_SLOTS-1:0] is_load;
  logic [DISP_SLOTS-1:0] is_store;
  logic [DISP_SLOTS-1:0] is_atomic;
  logic [DISP_SLOTS-1:0] takes_sq;
  logic [DISP_SLOTS-1:0] is_fence;
  logic [DISP_SLOTS:0][SLOT_CNT_W-1:0] loads_before;
  logic [DISP_SLOTS:0][SLOT_CNT_W-1:0] stores_before;

  // Occupied entries between a head and a tail, wrap bits included
  function automatic logic [LQ_CNT_W-1:0] lq_used(lq_pos_t tail, lq_pos_t head);
    if (tail.wrap == head.wrap) return LQ_CNT_W'(tail.idx) - LQ_CNT_W'(head.idx);
    return LQ_CNT_W'(LQ_ENTRIES) - LQ_CNT_W'(head.idx) + LQ_CNT_W'(tail.idx);
  endfunction

  function automatic logic [SQ_CNT_W-1:0] sq_used(sq_pos_t tail, sq_pos_t head);
    if (tail.wrap == head.wrap) return SQ_CNT_W'(tail.idx) - SQ_CNT_W'(head.idx);
    return SQ_CNT_W'(SQ_ENTRIES) - SQ_CNT_W'(head.idx) + SQ_CNT_W'(tail.idx);
  endfunction

  // Slot kinds and running counts
  always_comb begin
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      is_load[k]   = i_disp_valid[k] && i_disp_op[k].kind == KIND_LOAD;
      is_store[k]  = i_disp_valid[k] && i_disp_op[k].kind == KIND_STORE;
      is_atomic[k] = i_disp_valid[k] && i_disp_op[k].kind inside {KIND_LR, KIND_SC, KIND_AMO};
      takes_sq[k]  = is_store[k] || is_atomic[k];
      is_fence[k]  = i_disp_valid[k] && i_disp_op[k].kind == KIND_FENCE;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k <= DISP_SLOTS; k++) begin
      loads_before[k]  = '0;
      stores_before[k] = '0;
      for (int unsigned j = 0; j < k; j++) begin
        loads_before[k] += SLOT_CNT_W'(is_load[j]);
        stores_before[k] += SLOT_CNT_W'(takes_sq[j]);
      end
    end
  end

  // Youngest RCsc release
  //
  // An LR, SC or AMO with a release class counts here like a release store,
  // because it too performs only after every older store has drained.
  //
  // When a flush removes the recorded store while an older one may still be
  // undrained, we fall back to the youngest store that stays. That waits for
  // more stores than needed, but only after a flush.
  logic    rel_valid_r;
  logic    rel_valid_nxt;
  logic    rel_older_r;
  logic    rel_older_nxt;
  sq_pos_t rel_pos_r;
  sq_pos_t rel_pos_nxt;
  logic    [DISP_SLOTS:0] rel_valid_slot;
  sq_pos_t [DISP_SLOTS:0] rel_pos_slot;
  logic    rel_live;
  logic    rel_removed;

  assign rel_live = rel_valid_r && !sq_older(rel_pos_r, i_sq_head);
  assign rel_removed = i_flush_valid && i_sq_flush_hit && !sq_older(rel_pos_r, i_sq_flush_tail);

  logic [DISP_SLOTS-1:0] is_release_sc;

  always_comb begin
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      is_release_sc[k] = takes_sq[k] && i_disp_op[k].ord inside {ORD_REL_SC, ORD_ACQ_REL};
    end
  end

  // What a slot sees: the record, or the last RCsc release ahead of it in the group
  always_comb begin
    for (int unsigned k = 0; k <= DISP_SLOTS; k++) begin
      rel_valid_slot[k] = rel_live;
      rel_pos_slot[k]   = rel_pos_r;
      for (int unsigned j = 0; j < k; j++) begin
        if (is_release_sc[j]) begin
          rel_valid_slot[k] = 1'b1;
          rel_pos_slot[k]   = sq_add(sq_tail_r, int'(stores_before[j]), SQ_ENTRIES);
        end
      end
    end
  end

  always_comb begin
    rel_valid_nxt = rel_valid_slot[DISP_SLOTS];
    rel_pos_nxt   = rel_pos_slot[DISP_SLOTS];
    rel_older_nxt = rel_live && rel_older_r;
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      if (rel_valid_slot[k] && is_release_sc[k]) rel_older_nxt = 1'b1;
    end
    // The youngest store left is the one before the rollback tail. Adding a
    // lap less one steps back by one, and the lap flips the wrap bit back.
    if (rel_live && rel_removed) begin
      rel_valid_nxt    = rel_older_r && i_sq_flush_tail != i_sq_head;
      rel_pos_nxt      = sq_add(i_sq_flush_tail, SQ_ENTRIES - 1, SQ_ENTRIES);
      rel_pos_nxt.wrap = !rel_pos_nxt.wrap;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r <= 1'b0;
      rel_older_r <= 1'b0;
    end else begin
      rel_valid_r <= rel_valid_nxt;
      rel_older_r <= rel_older_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rel_pos_r <= rel_pos_nxt;
  end

  // Queue writes
  always_comb begin
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      o_lq_alloc[k].valid = is_load[k];
      o_lq_alloc[k].pos = lq_add(lq_tail_r, int'(loads_before[k]), LQ_ENTRIES);
      o_lq_alloc[k].info.age = i_disp_op[k].age;
      o_lq_alloc[k].info.kind = i_disp_op[k].kind;
      o_lq_alloc[k].info.size = i_disp_op[k].size;
      o_lq_alloc[k].info.sign = i_disp_op[k].sign;
      o_lq_alloc[k].info.ord = i_disp_op[k].ord;
      o_lq_alloc[k].info.rd = i_disp_op[k].rd;
      o_lq_alloc[k].info.pc_hash = pc_hash(i_disp_op[k].pc);
      o_lq_alloc[k].info.sq_pos = sq_add(sq_tail_r, int'(stores_before[k]), SQ_ENTRIES);
      o_lq_alloc[k].pc = i_disp_op[k].pc;
      o_lq_alloc[k].rel_wait    = rel_valid_slot[k] &&
          i_disp_op[k].ord inside {ORD_ACQ_SC, ORD_ACQ_REL};
      o_lq_alloc[k].rel_pos = rel_pos_slot[k];

      o_sq_alloc[k].valid = takes_sq[k];
      o_sq_alloc[k].pos = sq_add(sq_tail_r, int'(stores_before[k]), SQ_ENTRIES);
      o_sq_alloc[k].age = i_disp_op[k].age;
      o_sq_alloc[k].kind = i_disp_op[k].kind;
      o_sq_alloc[k].size = i_disp_op[k].size;
      o_sq_alloc[k].ord = i_disp_op[k].ord;
      o_sq_alloc[k].amo_op = i_disp_op[k].amo_op;
      o_sq_alloc[k].rd = i_disp_op[k].rd;
      o_sq_alloc[k].lq_pos = lq_add(lq_tail_r, int'(loads_before[k]), LQ_ENTRIES);
      o_sq_alloc[k].pc = i_disp_op[k].pc;

      o_bar_alloc[k].valid = is_fence[k];
      o_bar_alloc[k].age = i_disp_op[k].age;
      o_bar_alloc[k].pred = i_disp_op[k].pred;
      o_bar_alloc[k].succ = i_disp_op[k].succ;
      o_bar_alloc[k].lq_pos = lq_add(lq_tail_r, int'(loads_before[k]), LQ_ENTRIES);
      o_bar_alloc[k].sq_pos = sq_add(sq_tail_r, int'(stores_before[k]), SQ_ENTRIES);
    end
  end

  // Tails
  always_comb begin
    lq_tail_nxt = lq_add(lq_tail_r, int'(loads_before[DISP_SLOTS]), LQ_ENTRIES);
    sq_tail_nxt = sq_add(sq_tail_r, int'(stores_before[DISP_SLOTS]), SQ_ENTRIES);
    if (i_flush_valid) begin
      lq_tail_nxt = i_lq_flush_hit ? i_lq_flush_tail : lq_tail_r;
      sq_tail_nxt = i_sq_flush_hit ? i_sq_flush_tail : sq_tail_r;
    end
  end

  // Credits
  //
  // The heads are the queues' registered values of this cycle, so entries they
  // free now show up one cycle later. That only understates the free counts.
  always_comb begin
    lq_free_nxt = LQ_IDX_W'(LQ_CNT_W'(LQ_ENTRIES) - lq_used(lq_tail_nxt, i_lq_head));
    sq_free_nxt = SQ_CNT_W'(SQ_ENTRIES) - sq_used(sq_tail_nxt, i_sq_head);
    if (i_flush_valid) begin
      lq_free_nxt = '0;
      sq_free_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lq_tail_r <= '0;
      sq_tail_r <= '0;
      lq_free_r <= '0;
      sq_free_r <= '0;
    end else begin
      lq_tail_r <= lq_tail_nxt;
      sq_tail_r <= sq_tail_nxt;
      lq_free_r <= lq_free_nxt;
      sq_free_r <= sq_free_nxt;
    end
  end

  assign o_lq_tail = lq_tail_r;
  assign o_sq_tail = sq_tail_r;
  assign o_lq_free = lq_free_r;
  assign o_sq_free = sq_free_r;

`ifndef SYNTHESIS
  if (LQ_ENTRIES < 16 || LQ_ENTRIES > LQ_MAX) begin : g_bad_lq_entries
    $error("sp_dispatch: LQ_ENTRIES %0d is outside 16 to %0d", LQ_ENTRIES, LQ_MAX);
  end
  if (SQ_ENTRIES < 12 || SQ_ENTRIES > SQ_MAX) begin : g_bad_sq_entries
    $error("sp_dispatch: SQ_ENTRIES %0d is outside 12 to %0d", SQ_ENTRIES, SQ_MAX);
  end

  logic [DISP_SLOTS-1:0] slot_packed;
  logic [DISP_SLOTS-1:0] slot_in_order;
  logic [DISP_SLOTS-1:0] slot_kind_ok;
  logic [DISP_SLOTS-1:0] slot_class_ok;

  always_comb begin
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      slot_packed[k] = k == 0 || !i_disp_valid[k] || i_disp_valid[k-1];
      slot_in_order[k] = k == 0 || !i_disp_valid[k] ||
          age_older(i_disp_op[k-1].age, i_disp_op[k].age);
      slot_kind_ok[k] = !i_disp_valid[k] || is_load[k] || takes_sq[k] || is_fence[k];
      slot_class_ok[k] = !i_disp_valid[k] || i_disp_op[k].ord == ORD_NONE || is_atomic[k] ||
          (is_load[k] && i_disp_op[k].ord inside {ORD_ACQ_PC, ORD_ACQ_SC}) ||
          (is_store[k] && i_disp_op[k].ord inside {ORD_REL_PC, ORD_REL_SC});
    end
  end

  // Core side of the dispatch port
  a_disp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_disp_valid));

  a_slots_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &slot_packed);

  a_slots_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &slot_in_order);

  a_kind_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &slot_kind_ok);

  a_class_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &slot_class_ok);

  a_no_dispatch_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_valid |-> i_disp_valid == '0);

  a_lq_credit_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      LQ_CNT_W'(loads_before[DISP_SLOTS]) <= LQ_CNT_W'(lq_free_r));

  a_sq_credit_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      SQ_CNT_W'(stores_before[DISP_SLOTS]) <= sq_free_r);

  // Heads and tails
  a_lq_tail_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(lq_tail_r.idx) < LQ_ENTRIES);

  a_sq_tail_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sq_tail_r.idx) < SQ_ENTRIES);

  a_lq_head_behind_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(lq_used(
      lq_tail_r, i_lq_head
  )) <= LQ_ENTRIES);

  a_sq_head_behind_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sq_used(
      sq_tail_r, i_sq_head
  )) <= SQ_ENTRIES);

  a_lq_rollback_not_past_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_valid && i_lq_flush_hit |-> 32'(lq_used(
      i_lq_flush_tail, i_lq_head
  )) <= LQ_ENTRIES);

  a_sq_rollback_not_past_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_valid && i_sq_flush_hit |-> 32'(sq_used(
      i_sq_flush_tail, i_sq_head
  )) <= SQ_ENTRIES);

  // The RCsc record stays between the head and the tail
  a_release_record_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_live |-> sq_older(
      rel_pos_r, sq_tail_r
  ));

  // Credits read zero in the cycle after reset and after a flush
  a_credits_zero_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> lq_free_r == '0 && sq_free_r == '0);

  a_credits_zero_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_valid |=> lq_free_r == '0 && sq_free_r == '0);
`endif

endmodule
