// Memory dependence predictor (store sets)
//
// A hash of each dispatched op's PC reads the store-set table (SSIT), four read
// ports in flops, one per slot. Training borrows the ports of the last two slots
// for one cycle after each violation. A store with a valid set writes its store-queue
// position into the last-fetched-store table (LFST) entry of that set, and a
// load with a valid set depends on the store named there, or on an older store
// of its set in the same dispatch group. Violations put the load and the store
// into one set, and every SSIT entry is dropped each CLEAR_PERIOD cycles. LR,
// SC and AMO are neither loads nor stores for the predictor.
module sp_mdp
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SQ_ENTRIES   = 56,
    parameter int unsigned SSIT_ENTRIES = 1024,
    parameter int unsigned LFST_ENTRIES = 128,
    parameter int unsigned CLEAR_PERIOD = 65536
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      [DISP_SLOTS-1:0] i_disp_valid,
    input disp_op_t  [DISP_SLOTS-1:0] i_disp_op,
    input sq_alloc_t [DISP_SLOTS-1:0] i_sq_alloc,

    input logic    i_flush_valid,
    input logic    i_sq_flush_hit,
    input sq_pos_t i_sq_flush_tail,

    input logic                i_sta_done_valid,
    input logic [SQ_IDX_W-1:0] i_sta_done_idx,

    input mdp_train_t i_train,

    output mdp_dep_t [DISP_SLOTS-1:0] o_dep
);

  localparam int unsigned INDEX_W = $clog2(SSIT_ENTRIES);
  localparam int unsigned STORE_SET_W = $clog2(LFST_ENTRIES);
  localparam int unsigned CLEAR_W = $clog2(CLEAR_PERIOD);
  localparam int unsigned ENTRY_W = $clog2(SQ_ENTRIES);

  typedef logic [INDEX_W-1:0] ssit_index_t;
  typedef logic [STORE_SET_W-1:0] store_set_t;

  // Fold the PC above bit 0 into a table index. Bit 0 is always zero for
  // 2-byte aligned instructions.
  function automatic ssit_index_t pc_index(va_t pc);
    ssit_index_t index;
    index = '0;
    for (int unsigned b = 1; b < VA_W; b++) begin
      index[(b-1)%INDEX_W] ^= pc[b];
    end
    return index;
  endfunction

  //--------------------------------------------------------------------
  // Tables
  //--------------------------------------------------------------------

  logic        [SSIT_ENTRIES-1:0] ssit_valid_r;
  logic        [SSIT_ENTRIES-1:0] ssit_valid_nxt;
  store_set_t  [SSIT_ENTRIES-1:0] ssit_set_r;
  store_set_t  [SSIT_ENTRIES-1:0] ssit_set_nxt;

  logic        [LFST_ENTRIES-1:0] lfst_valid_r;
  logic        [LFST_ENTRIES-1:0] lfst_valid_nxt;
  sq_pos_t     [LFST_ENTRIES-1:0] lfst_pos_r;
  sq_pos_t     [LFST_ENTRIES-1:0] lfst_pos_nxt;

  // SSIT index of the store in each store-queue entry, for training, and
  // whether the entry holds a plain store rather than an LR, SC or AMO
  ssit_index_t [  SQ_ENTRIES-1:0] store_index_r;
  ssit_index_t [  SQ_ENTRIES-1:0] store_index_nxt;
  logic        [  SQ_ENTRIES-1:0] store_plain_r;
  logic        [  SQ_ENTRIES-1:0] store_plain_nxt;

  // Violation waiting for its table reads
  logic                           train_valid_r;
  logic                           train_valid_nxt;
  ssit_index_t                    train_load_index_r;
  ssit_index_t                    train_load_index_nxt;
  ssit_index_t                    train_store_index_r;
  ssit_index_t                    train_store_index_nxt;

  //--------------------------------------------------------------------
  // Lookup
  //--------------------------------------------------------------------

  // Training reads the load's entry through the last slot's port and the
  // store's through the one before it. An op dispatched into either slot in
  // that cycle goes without a prediction, so a load does not wait and a store
  // is not recorded in the LFST. That costs at most a later violation, and it
  // never hits the violating load itself, because the core flushes that load
  // no earlier than the cycle of the report and dispatches nothing in the
  // flush cycle or the one after it.
  localparam int unsigned LOAD_PORT = DISP_SLOTS - 1;
  localparam int unsigned STORE_PORT = DISP_SLOTS - 2;

  logic        [DISP_SLOTS-1:0] is_load;
  logic        [DISP_SLOTS-1:0] is_store;
  ssit_index_t [DISP_SLOTS-1:0] slot_index;
  ssit_index_t [DISP_SLOTS-1:0] port_index;
  logic        [DISP_SLOTS-1:0] port_taken;
  logic        [DISP_SLOTS-1:0] port_valid;
  store_set_t  [DISP_SLOTS-1:0] port_set;
  logic        [DISP_SLOTS-1:0] slot_in_set;
  store_set_t  [DISP_SLOTS-1:0] slot_set;
  logic        [DISP_SLOTS-1:0] store_in_set;

  always_comb begin
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      is_load[k] = i_disp_valid[k] && i_disp_op[k].kind == KIND_LOAD;
      is_store[k] = i_sq_alloc[k].valid && i_sq_alloc[k].kind == KIND_STORE;
      slot_index[k] = pc_index(i_disp_op[k].pc);

      port_taken[k] = train_valid_r && (k == LOAD_PORT || k == STORE_PORT);
      port_index[k] = slot_index[k];
      if (train_valid_r && k == LOAD_PORT) port_index[k] = train_load_index_r;
      if (train_valid_r && k == STORE_PORT) port_index[k] = train_store_index_r;
      port_valid[k] = ssit_valid_r[port_index[k]];
      port_set[k] = ssit_set_r[port_index[k]];

      slot_in_set[k] = port_valid[k] && !port_taken[k];
      slot_set[k] = port_set[k];
      store_in_set[k] = is_store[k] && slot_in_set[k];
    end
  end

  // Last store of the load's set: an older slot of this group, else the LFST
  logic [DISP_SLOTS-1:0] group_hit;
  sq_pos_t [DISP_SLOTS-1:0] group_pos;

  always_comb begin
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      group_hit[k] = 1'b0;
      group_pos[k] = '0;
      for (int unsigned j = 0; j < k; j++) begin
        if (store_in_set[j] && slot_set[j] == slot_set[k]) begin
          group_hit[k] = 1'b1;
          group_pos[k] = i_sq_alloc[j].pos;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      o_dep[k].valid = is_load[k] && slot_in_set[k] && (group_hit[k] || lfst_valid_r[slot_set[k]]);
      o_dep[k].pos   = group_hit[k] ? group_pos[k] : lfst_pos_r[slot_set[k]];
    end
  end

  //--------------------------------------------------------------------
  // LFST update
  //--------------------------------------------------------------------

  // A store-queue flush drops the entries of removed stores one cycle late.
  // We register the rollback tail first, because the queue's flush search
  // leaves no time for 128 position compares. Nothing is dispatched in the
  // cycle after a flush, so no lookup sees the entries it drops.
  logic    flush_hit_r;
  logic    flush_hit_nxt;
  sq_pos_t flush_tail_r;
  sq_pos_t flush_tail_nxt;

  assign flush_hit_nxt  = i_flush_valid && i_sq_flush_hit;
  assign flush_tail_nxt = i_sq_flush_tail;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_hit_r <= 1'b0;
    end else begin
      flush_hit_r <= flush_hit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    flush_tail_r <= flush_tail_nxt;
  end

  // An entry is dropped when its store resolves its address or is flushed. The
  // index compare is exact because a valid entry always names a store that is
  // still in the queue without its address, and no two entries name one store.
  // Dispatch writes come last, so a new store of the set replaces an entry that
  // resolves in the same cycle.
  always_comb begin
    for (int unsigned s = 0; s < LFST_ENTRIES; s++) begin
      lfst_valid_nxt[s] = lfst_valid_r[s];
      lfst_pos_nxt[s]   = lfst_pos_r[s];

      if (i_sta_done_valid && lfst_pos_r[s].idx == i_sta_done_idx) begin
        lfst_valid_nxt[s] = 1'b0;
      end
      if (flush_hit_r && !sq_older(lfst_pos_r[s], flush_tail_r)) begin
        lfst_valid_nxt[s] = 1'b0;
      end

      for (int unsigned j = 0; j < DISP_SLOTS; j++) begin
        if (store_in_set[j] && slot_set[j] == STORE_SET_W'(s)) begin
          lfst_valid_nxt[s] = 1'b1;
          lfst_pos_nxt[s]   = i_sq_alloc[j].pos;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfst_valid_r <= '0;
    end else begin
      lfst_valid_r <= lfst_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    lfst_pos_r <= lfst_pos_nxt;
  end

  // Store PCs by queue entry
  always_comb begin
    store_index_nxt = store_index_r;
    store_plain_nxt = store_plain_r;

    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      if (is_store[k]) begin
        store_index_nxt[i_sq_alloc[k].pos.idx[ENTRY_W-1:0]] = slot_index[k];
      end
      if (i_sq_alloc[k].valid) begin
        store_plain_nxt[i_sq_alloc[k].pos.idx[ENTRY_W-1:0]] = is_store[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    store_index_r <= store_index_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_plain_r <= '0;
    end else begin
      store_plain_r <= store_plain_nxt;
    end
  end

  //--------------------------------------------------------------------
  // Periodic clearing
  //--------------------------------------------------------------------

  logic [CLEAR_W-1:0] clear_count_r;
  logic [CLEAR_W-1:0] clear_count_nxt;
  logic               clear_now;

  assign clear_now = clear_count_r == CLEAR_W'(CLEAR_PERIOD - 1);

  always_comb begin
    clear_count_nxt = clear_count_r;

    if (clear_now) begin
      clear_count_nxt = '0;
    end else begin
      clear_count_nxt = clear_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_count_r <= '0;
    end else begin
      clear_count_r <= clear_count_nxt;
    end
  end

  //--------------------------------------------------------------------
  // Training
  //--------------------------------------------------------------------

  // The violation is taken into a register and applied one cycle later, so the
  // table reads behind it start from a flop. The store's PC is read at once,
  // while the violation still names a live store-queue entry. The waiting
  // violation holds table indices only, so a flush leaves it alone, and it
  // trains even when its own flush comes in that cycle.
  // The bound keeps the read inside the table for a queue size that is not a
  // power of two
  logic        train_in_range;
  logic        train_plain;
  ssit_index_t train_store_index;

  assign train_in_range = 32'(i_train.store_idx) < SQ_ENTRIES;
  assign train_plain = train_in_range && store_plain_r[i_train.store_idx[ENTRY_W-1:0]];
  assign train_store_index = train_in_range ? store_index_r[i_train.store_idx[ENTRY_W-1:0]] : '0;

  // A violation found by an LR, SC or AMO trains nothing, because the
  // predictor never makes a load wait for one
  always_comb begin
    train_valid_nxt       = i_train.valid && train_plain;
    train_load_index_nxt  = train_load_index_r;
    train_store_index_nxt = train_store_index_r;

    if (i_train.valid) begin
      train_load_index_nxt  = pc_index(i_train.load_pc);
      train_store_index_nxt = train_store_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      train_valid_r <= 1'b0;
    end else begin
      train_valid_r <= train_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    train_load_index_r  <= train_load_index_nxt;
    train_store_index_r <= train_store_index_nxt;
  end

  logic       load_in_set;
  logic       store_has_set;
  store_set_t load_set;
  store_set_t store_set;
  store_set_t train_set;
  store_set_t next_set_r;
  store_set_t next_set_nxt;
  logic       new_set;

  // A training in the clearing cycle finds the table already empty
  assign load_in_set = port_valid[LOAD_PORT] && !clear_now;
  assign store_has_set = port_valid[STORE_PORT] && !clear_now;
  assign load_set = port_set[LOAD_PORT];
  assign store_set = port_set[STORE_PORT];

  // Store-set merge: a fresh set for two strays, else the one set there is,
  // else the smaller id
  always_comb begin
    new_set = 1'b0;
    if (load_in_set && store_has_set) begin
      train_set = load_set < store_set ? load_set : store_set;
    end else if (load_in_set) begin
      train_set = load_set;
    end else if (store_has_set) begin
      train_set = store_set;
    end else begin
      train_set = next_set_r;
      new_set   = train_valid_r;
    end
  end

  always_comb begin
    next_set_nxt = next_set_r;

    if (new_set) begin
      next_set_nxt = next_set_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_set_r <= '0;
    end else begin
      next_set_r <= next_set_nxt;
    end
  end

  //--------------------------------------------------------------------
  // SSIT update
  //--------------------------------------------------------------------

  // A training write in the clearing cycle survives the clear
  always_comb begin
    ssit_valid_nxt = clear_now ? '0 : ssit_valid_r;
    if (train_valid_r) begin
      ssit_valid_nxt[train_load_index_r]  = 1'b1;
      ssit_valid_nxt[train_store_index_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ssit_valid_r <= '0;
    end else begin
      ssit_valid_r <= ssit_valid_nxt;
    end
  end

  always_comb begin
    ssit_set_nxt = ssit_set_r;

    if (train_valid_r) begin
      ssit_set_nxt[train_load_index_r]  = train_set;
      ssit_set_nxt[train_store_index_r] = train_set;
    end
  end

  always_ff @(posedge i_clk) begin
    ssit_set_r <= ssit_set_nxt;
  end

`ifndef SYNTHESIS
  if (SSIT_ENTRIES < 2 || SSIT_ENTRIES != 2 ** INDEX_W) begin : g_bad_ssit_entries
    $error("sp_mdp: SSIT_ENTRIES %0d is not a power of two", SSIT_ENTRIES);
  end
  if (LFST_ENTRIES < 2 || LFST_ENTRIES != 2 ** STORE_SET_W) begin : g_bad_lfst_entries
    $error("sp_mdp: LFST_ENTRIES %0d is not a power of two", LFST_ENTRIES);
  end
  if (CLEAR_PERIOD < 2) begin : g_bad_clear_period
    $error("sp_mdp: CLEAR_PERIOD %0d is below 2", CLEAR_PERIOD);
  end
  if (SQ_ENTRIES < 12 || SQ_ENTRIES > SQ_MAX) begin : g_bad_sq_entries
    $error("sp_mdp: SQ_ENTRIES %0d is outside 12 to %0d", SQ_ENTRIES, SQ_MAX);
  end

  // Store-queue entries named by valid LFST entries, and any named twice
  logic [SQ_MAX-1:0] lfst_named;
  logic              lfst_named_twice;
  logic [SQ_MAX-1:0] sq_in_range;

  always_comb begin
    lfst_named = '0;
    lfst_named_twice = 1'b0;
    for (int unsigned s = 0; s < LFST_ENTRIES; s++) begin
      if (lfst_valid_r[s]) begin
        lfst_named_twice |= lfst_named[lfst_pos_r[s].idx];
        lfst_named[lfst_pos_r[s].idx] = 1'b1;
      end
    end
  end

  assign sq_in_range = (SQ_MAX)'((65)'(1) << SQ_ENTRIES) - 1'b1;

  // Entries left at or younger than the last flush's rollback tail, once
  // the flush has been applied
  logic    flush_seen_r;
  logic    flush_seen_nxt;
  sq_pos_t flush_tail_seen_r;
  sq_pos_t flush_tail_seen_nxt;
  logic    lfst_left_behind;

  assign flush_seen_nxt      = i_rst_n && flush_hit_r;
  assign flush_tail_seen_nxt = flush_tail_r;

  always_ff @(posedge i_clk) begin
    flush_seen_r      <= flush_seen_nxt;
    flush_tail_seen_r <= flush_tail_seen_nxt;
  end

  always_comb begin
    lfst_left_behind = 1'b0;
    for (int unsigned s = 0; s < LFST_ENTRIES; s++) begin
      lfst_left_behind |= lfst_valid_r[s] && !sq_older(lfst_pos_r[s], flush_tail_seen_r);
    end
  end

  logic [DISP_SLOTS-1:0] dep_valid;

  always_comb begin
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      dep_valid[k] = o_dep[k].valid;
    end
  end

  // Inputs
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_disp_valid, i_flush_valid, i_sta_done_valid, i_train.valid}
  ));

  a_no_store_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_valid |-> is_store == '0);

  a_no_dispatch_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_hit_r |-> i_disp_valid == '0);

  a_sta_done_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sta_done_valid |-> 32'(i_sta_done_idx) < SQ_ENTRIES);

  a_train_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_train.valid |-> 32'(i_train.store_idx) < SQ_ENTRIES);

  // Tables
  a_lfst_one_entry_per_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lfst_named_twice);

  a_lfst_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lfst_named & ~sq_in_range) == '0);

  a_flush_drops_younger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_seen_r |-> !lfst_left_behind);

  // Outputs
  a_dep_only_for_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dep_valid & ~is_load) == '0);

  a_dep_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(dep_valid));
`endif

endmodule
