// Ordering unit: the barrier table of dispatched fences
//
// Each fence takes a table entry in age order and keeps four counters, older
// loads not yet performed, older LR and AMO ops not yet performed, older stores
// not yet committed and older stores not yet drained, started from the queues'
// totals at dispatch and counted down by the perform, commit and drain events
// that follow. The oldest entry completes once its predecessor set is met.
// With R in its successor set it first asks the load queue to re-execute
// marked younger loads and completes in the cycle after the request is taken.
// The queue totals and events reach the counters through registers, so a
// counter runs one cycle behind its events and a new entry's counters start in
// the cycle after its dispatch.
module sp_ordering
  import sp_lsu_pkg::*;
#(
    parameter int unsigned BAR_ENTRIES = 4,
    parameter int unsigned LQ_ENTRIES  = 72,
    parameter int unsigned SQ_ENTRIES  = 56,
    parameter int unsigned LD_PIPES    = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch
    input bar_alloc_t [DISP_SLOTS-1:0] i_bar_alloc,
    input sq_alloc_t  [DISP_SLOTS-1:0] i_sq_alloc,
    input lq_pos_t                     i_lq_tail,
    input sq_pos_t                     i_sq_tail,

    // Flush
    input logic i_flush_valid,
    input age_t i_flush_age,

    // Load events
    input logic     [  LQ_IDX_W:0] i_ld_unperf,
    input ld_perf_t [LD_PIPES-1:0] i_ld_perf,

    // Store events
    input logic [SQ_IDX_W:0] i_st_uncommitted,
    input logic [SQ_IDX_W:0] i_st_undrained,
    input logic [SQ_IDX_W:0] i_st_commit_cnt,
    input logic [SQ_IDX_W:0] i_st_drain_cnt,

    // LR and AMO reads, which count as loads
    input logic [SQ_IDX_W:0] i_rd_open,
    input logic              i_rd_done,

    // Re-execution
    output reexec_req_t o_reexec,
    input  logic        i_reexec_ready,

    // Completion, taken in the cycle it is valid
    output cmpl_t o_cmpl,

    // Credit
    output logic [BAR_CNT_W-1:0] o_bar_free
);

  localparam int unsigned ENTRY_W = (BAR_ENTRIES > 1) ? $clog2(BAR_ENTRIES) : 1;
  localparam int unsigned SLOT_CNT_W = $clog2(DISP_SLOTS + 1);
  localparam int unsigned LD_CNT_W = LQ_IDX_W + 1;
  localparam int unsigned ST_CNT_W = SQ_IDX_W + 1;
  localparam int unsigned PERF_CNT_W = $clog2(LD_PIPES + 1);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [BAR_ENTRIES-1:0] bar_vec_t;

  typedef enum logic [1:0] {
    BAR_WAIT   = 2'd0,
    BAR_REEXEC = 2'd1,
    BAR_DONE   = 2'd2
  } bar_state_e;

  typedef struct packed {
    age_t    age;
    rw_set_t pred;
    rw_set_t succ;
    lq_pos_t lq_pos;
  } bar_info_t;

  typedef struct packed {
    logic [LD_CNT_W-1:0] loads;
    logic [ST_CNT_W-1:0] reads;
    logic [ST_CNT_W-1:0] uncommitted;
    logic [ST_CNT_W-1:0] undrained;
  } bar_cnt_t;

  // Index n entries after a given one
  function automatic entry_t step(entry_t entry, int unsigned n);
    int unsigned sum;
    sum = int'(entry) + n;
    if (sum >= BAR_ENTRIES) sum = sum - BAR_ENTRIES;
    return ENTRY_W'(sum);
  endfunction

  // Entries of a queue from one position up to a later one, at most one lap
  function automatic logic [LD_CNT_W-1:0] lq_span(lq_pos_t from, lq_pos_t upto);
    if (from.wrap == upto.wrap) return LD_CNT_W'(upto.idx) - LD_CNT_W'(from.idx);
    return LD_CNT_W'(LQ_ENTRIES) - LD_CNT_W'(from.idx) + LD_CNT_W'(upto.idx);
  endfunction

  function automatic logic [ST_CNT_W-1:0] sq_span(sq_pos_t from, sq_pos_t upto);
    if (from.wrap == upto.wrap) return ST_CNT_W'(upto.idx) - ST_CNT_W'(from.idx);
    return ST_CNT_W'(SQ_ENTRIES) - ST_CNT_W'(from.idx) + ST_CNT_W'(upto.idx);
  endfunction

  logic       [BAR_ENTRIES-1:0]                 valid_r;
  logic       [BAR_ENTRIES-1:0]                 valid_nxt;
  bar_state_e [BAR_ENTRIES-1:0]                 state_r;
  bar_state_e [BAR_ENTRIES-1:0]                 state_nxt;
  bar_info_t  [BAR_ENTRIES-1:0]                 info_r;
  bar_info_t  [BAR_ENTRIES-1:0]                 info_nxt;
  bar_cnt_t   [BAR_ENTRIES-1:0]                 cnt_r;
  bar_cnt_t   [BAR_ENTRIES-1:0]                 cnt_nxt;

  entry_t                                       head_r;
  entry_t                                       head_nxt;
  entry_t                                       tail_r;
  entry_t                                       tail_nxt;
  logic       [  BAR_CNT_W-1:0]                 used_r;
  logic       [  BAR_CNT_W-1:0]                 used_nxt;
  logic       [  BAR_CNT_W-1:0]                 free_r;
  logic       [  BAR_CNT_W-1:0]                 free_nxt;

  logic                                         req_valid_r;
  logic                                         req_valid_nxt;

  // Entries dispatched in the previous cycle, whose counters start now
  bar_vec_t                                     start_r;
  bar_vec_t                                     start_nxt;

  //--------------------------------------------------------------------
  // Dispatch slots
  //--------------------------------------------------------------------

  logic       [ DISP_SLOTS-1:0]                 is_fence;
  logic       [   DISP_SLOTS:0][SLOT_CNT_W-1:0] fences_before;
  logic       [ DISP_SLOTS-1:0]                 is_read;
  logic       [ DISP_SLOTS-1:0][SLOT_CNT_W-1:0] reads_before;
  bar_cnt_t   [BAR_ENTRIES-1:0]                 start_cnt;
  logic       [BAR_ENTRIES-1:0][PERF_CNT_W-1:0] perf_older;
  entry_t     [ DISP_SLOTS-1:0]                 alloc_entry;
  bar_vec_t                                     alloc_hit;

  always_comb begin
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      is_fence[k] = i_bar_alloc[k].valid;
      is_read[k]  = i_sq_alloc[k].valid && i_sq_alloc[k].kind inside {KIND_LR, KIND_AMO};
    end
  end

  // LR and AMO ops ahead of each slot in its group
  always_comb begin
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      reads_before[k] = '0;
      for (int unsigned j = 0; j < k; j++) begin
        reads_before[k] += SLOT_CNT_W'(is_read[j]);
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k <= DISP_SLOTS; k++) begin
      fences_before[k] = '0;
      for (int unsigned j = 0; j < k; j++) begin
        fences_before[k] += SLOT_CNT_W'(is_fence[j]);
      end
    end
  end

  always_comb begin
    alloc_hit = '0;
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      alloc_entry[k] = step(tail_r, int'(fences_before[k]));
      if (is_fence[k]) alloc_hit[alloc_entry[k]] = 1'b1;
    end
  end

  // Events and queue totals of the previous cycle. We take them through
  // registers and count one cycle late, because the dispatch slots and the
  // store queue's event counts arrive too late for the counter adders.
  logic [LD_PIPES-1:0] perf_valid_r;
  logic [LD_PIPES-1:0] perf_valid_nxt;
  lq_pos_t [LD_PIPES-1:0] perf_pos_r;
  lq_pos_t [LD_PIPES-1:0] perf_pos_nxt;
  logic flush_r;
  logic flush_nxt;
  logic rd_done_r;
  logic rd_done_nxt;
  logic [LD_CNT_W-1:0] disp_loads_r;
  logic [LD_CNT_W-1:0] disp_loads_nxt;
  logic [ST_CNT_W-1:0] disp_reads_r;
  logic [ST_CNT_W-1:0] disp_reads_nxt;
  logic [ST_CNT_W-1:0] disp_uncommitted_r;
  logic [ST_CNT_W-1:0] disp_uncommitted_nxt;
  logic [ST_CNT_W-1:0] disp_undrained_r;
  logic [ST_CNT_W-1:0] disp_undrained_nxt;
  lq_pos_t disp_lq_tail_r;
  lq_pos_t disp_lq_tail_nxt;
  sq_pos_t disp_sq_tail_r;
  sq_pos_t disp_sq_tail_nxt;

  always_comb begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      perf_valid_nxt[p] = i_ld_perf[p].valid;
      perf_pos_nxt[p]   = i_ld_perf[p].pos;
    end
  end

  assign flush_nxt            = i_flush_valid;
  assign rd_done_nxt          = i_rd_done;
  assign disp_loads_nxt       = i_ld_unperf;
  assign disp_reads_nxt       = i_rd_open;
  assign disp_uncommitted_nxt = i_st_uncommitted;
  assign disp_undrained_nxt   = i_st_undrained;
  assign disp_lq_tail_nxt     = i_lq_tail;
  assign disp_sq_tail_nxt     = i_sq_tail;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perf_valid_r <= '0;
      flush_r      <= 1'b0;
      rd_done_r    <= 1'b0;
    end else begin
      perf_valid_r <= perf_valid_nxt;
      flush_r      <= flush_nxt;
      rd_done_r    <= rd_done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    perf_pos_r         <= perf_pos_nxt;
    disp_loads_r       <= disp_loads_nxt;
    disp_reads_r       <= disp_reads_nxt;
    disp_uncommitted_r <= disp_uncommitted_nxt;
    disp_undrained_r   <= disp_undrained_nxt;
    disp_lq_tail_r     <= disp_lq_tail_nxt;
    disp_sq_tail_r     <= disp_sq_tail_nxt;
  end

  // Commits and drains of the previous cycle, from the change of the store
  // totals and of the store tail. We derive them rather than register the
  // queue's own counts, which come from a population count over the whole
  // queue late in the cycle. A cycle allocates or removes stores, never
  // both, because nothing is dispatched in a flush cycle.
  logic [ST_CNT_W-1:0] st_alloc_prev;
  logic [ST_CNT_W-1:0] st_kill_prev;
  logic [ST_CNT_W-1:0] commit_prev;
  logic [ST_CNT_W-1:0] drain_prev;

  assign st_alloc_prev = flush_r ? '0 : sq_span(disp_sq_tail_r, i_sq_tail);
  assign st_kill_prev = flush_r ? sq_span(i_sq_tail, disp_sq_tail_r) : '0;
  assign commit_prev = disp_uncommitted_r + st_alloc_prev - st_kill_prev - i_st_uncommitted;
  assign drain_prev = disp_undrained_r + st_alloc_prev - st_kill_prev - i_st_undrained;

  // Performs of loads older than each entry. A load that performed in the
  // dispatch cycle of an entry was dispatched before it, so it is older.
  always_comb begin
    for (int unsigned e = 0; e < BAR_ENTRIES; e++) begin
      perf_older[e] = '0;
      for (int unsigned p = 0; p < LD_PIPES; p++) begin
        perf_older[e] = perf_older[e] +
            PERF_CNT_W'(perf_valid_r[p] && lq_older(perf_pos_r[p], info_r[e].lq_pos));
      end
    end
  end

  // Store-queue position of each fence and the LR and AMO ops ahead of it in
  // its group, for its starting counts
  sq_pos_t [BAR_ENTRIES-1:0] sq_pos_r;
  sq_pos_t [BAR_ENTRIES-1:0] sq_pos_nxt;
  logic [BAR_ENTRIES-1:0][SLOT_CNT_W-1:0] reads_ahead_r;
  logic [BAR_ENTRIES-1:0][SLOT_CNT_W-1:0] reads_ahead_nxt;

  always_comb begin
    sq_pos_nxt      = sq_pos_r;
    reads_ahead_nxt = reads_ahead_r;

    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      if (is_fence[k]) begin
        sq_pos_nxt[alloc_entry[k]]      = i_bar_alloc[k].sq_pos;
        reads_ahead_nxt[alloc_entry[k]] = reads_before[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sq_pos_r      <= sq_pos_nxt;
    reads_ahead_r <= reads_ahead_nxt;
  end

  // Starting counts: the queue totals at the start of the dispatch cycle and
  // the loads and stores ahead of the fence in its own group
  always_comb begin
    for (int unsigned e = 0; e < BAR_ENTRIES; e++) begin
      start_cnt[e].loads = disp_loads_r + lq_span(disp_lq_tail_r, info_r[e].lq_pos);
      start_cnt[e].reads = disp_reads_r + ST_CNT_W'(reads_ahead_r[e]);
      start_cnt[e].uncommitted = disp_uncommitted_r + sq_span(disp_sq_tail_r, sq_pos_r[e]);
      start_cnt[e].undrained = disp_undrained_r + sq_span(disp_sq_tail_r, sq_pos_r[e]);
    end
  end

  //--------------------------------------------------------------------
  // Flush and head progress
  //--------------------------------------------------------------------

  bar_vec_t kill;
  logic [BAR_CNT_W-1:0] keep_count;

  always_comb begin
    keep_count = '0;
    for (int unsigned e = 0; e < BAR_ENTRIES; e++) begin
      kill[e] = i_flush_valid && valid_r[e] && !age_older(info_r[e].age, i_flush_age);
      keep_count = keep_count + BAR_CNT_W'(valid_r[e] && !kill[e]);
    end
  end

  bar_info_t head_info;
  bar_cnt_t head_cnt;
  logic head_live;
  logic head_met;
  logic cmpl_now;
  logic reexec_take;

  assign head_info = info_r[head_r];
  assign head_cnt = cnt_r[head_r];
  assign head_live = valid_r[head_r] && !kill[head_r];

  // Predecessor set met: R waits for older loads, LR and AMO, W for older
  // stores to drain
  assign head_met = !start_r[head_r] &&
      (!head_info.pred.r || (head_cnt.loads == '0 && head_cnt.reads == '0)) &&
      (!head_info.pred.w || (head_cnt.uncommitted == '0 && head_cnt.undrained == '0));

  assign reexec_take = o_reexec.valid && i_reexec_ready;

  assign cmpl_now = head_live && ((state_r[head_r] == BAR_WAIT && head_met && !head_info.succ.r) ||
                                  state_r[head_r] == BAR_DONE);

  assign o_cmpl.valid = cmpl_now;
  assign o_cmpl.age = head_info.age;
  assign o_cmpl.fault = 1'b0;
  assign o_cmpl.cause = CAUSE_LD_MISALIGNED;
  assign o_cmpl.tval = '0;

  // The request is withdrawn in the cycle its fence is flushed
  assign o_reexec.valid = req_valid_r && head_live;
  assign o_reexec.pos = head_info.lq_pos;

  //--------------------------------------------------------------------
  // Entry updates
  //--------------------------------------------------------------------

  always_comb begin
    valid_nxt = valid_r;
    state_nxt = state_r;
    info_nxt = info_r;
    cnt_nxt = cnt_r;
    req_valid_nxt = req_valid_r && !reexec_take && head_live;

    // Count down by the previous cycle's events, from the starting counts in
    // the cycle after dispatch. An LR or AMO performs only at the retire
    // pointer, so it is older than every fence in the table.
    for (int unsigned e = 0; e < BAR_ENTRIES; e++) begin
      if (start_r[e]) begin
        cnt_nxt[e].loads = start_cnt[e].loads - LD_CNT_W'(perf_older[e]);
        cnt_nxt[e].reads = start_cnt[e].reads - ST_CNT_W'(rd_done_r);
        cnt_nxt[e].uncommitted = start_cnt[e].uncommitted - commit_prev;
        cnt_nxt[e].undrained = start_cnt[e].undrained - drain_prev;
      end else begin
        cnt_nxt[e].loads = cnt_r[e].loads - LD_CNT_W'(perf_older[e]);
        cnt_nxt[e].reads = cnt_r[e].reads - ST_CNT_W'(rd_done_r);
        cnt_nxt[e].uncommitted = cnt_r[e].uncommitted - commit_prev;
        cnt_nxt[e].undrained = cnt_r[e].undrained - drain_prev;
      end
    end

    // Oldest entry: re-execution request, then completion
    if (head_live && state_r[head_r] == BAR_WAIT && head_met && head_info.succ.r) begin
      state_nxt[head_r] = BAR_REEXEC;
      req_valid_nxt = 1'b1;
    end
    if (reexec_take) state_nxt[head_r] = BAR_DONE;
    if (cmpl_now) valid_nxt[head_r] = 1'b0;

    for (int unsigned e = 0; e < BAR_ENTRIES; e++) begin
      if (kill[e]) valid_nxt[e] = 1'b0;
    end

    // New fences, never in a flush cycle
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      if (is_fence[k]) begin
        valid_nxt[alloc_entry[k]] = 1'b1;
        state_nxt[alloc_entry[k]] = BAR_WAIT;
        info_nxt[alloc_entry[k]].age = i_bar_alloc[k].age;
        info_nxt[alloc_entry[k]].pred = i_bar_alloc[k].pred;
        info_nxt[alloc_entry[k]].succ = i_bar_alloc[k].succ;
        info_nxt[alloc_entry[k]].lq_pos = i_bar_alloc[k].lq_pos;
      end
    end
  end

  // Pointers and the credit
  always_comb begin
    head_nxt = cmpl_now ? step(head_r, 1) : head_r;
    if (i_flush_valid) begin
      used_nxt = keep_count - BAR_CNT_W'(cmpl_now);
      tail_nxt = step(head_r, int'(keep_count));
    end else begin
      used_nxt = used_r + BAR_CNT_W'(fences_before[DISP_SLOTS]) - BAR_CNT_W'(cmpl_now);
      tail_nxt = step(tail_r, int'(fences_before[DISP_SLOTS]));
    end
    // An entry freed now is counted free only from the cycle after its
    // completion is on the port, so the core never sees the credit first
    free_nxt = i_flush_valid ? '0 : BAR_CNT_W'(BAR_ENTRIES) - used_nxt - BAR_CNT_W'(cmpl_now);
  end

  assign start_nxt = alloc_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      for (int unsigned e = 0; e < BAR_ENTRIES; e++) begin
        state_r[e] <= BAR_WAIT;
      end
      head_r      <= '0;
      tail_r      <= '0;
      used_r      <= '0;
      free_r      <= '0;
      req_valid_r <= 1'b0;
      start_r     <= '0;
    end else begin
      valid_r     <= valid_nxt;
      state_r     <= state_nxt;
      head_r      <= head_nxt;
      tail_r      <= tail_nxt;
      used_r      <= used_nxt;
      free_r      <= free_nxt;
      req_valid_r <= req_valid_nxt;
      start_r     <= start_nxt;
    end
  end

  // Payload and counters, meaningful only while the entry is valid
  always_ff @(posedge i_clk) begin
    info_r <= info_nxt;
    cnt_r  <= cnt_nxt;
  end

  assign o_bar_free = free_r;

  //--------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------

`ifndef SYNTHESIS
  if (BAR_ENTRIES < 2 || BAR_ENTRIES > BAR_MAX) begin : g_bad_entries
    $error("sp_ordering: BAR_ENTRIES %0d is outside 2 to %0d", BAR_ENTRIES, BAR_MAX);
  end

  logic [BAR_CNT_W-1:0] valid_count;
  logic                 counts_ok;
  logic                 order_ok;

  always_comb begin
    valid_count = '0;
    counts_ok = 1'b1;
    order_ok = 1'b1;
    for (int unsigned e = 0; e < BAR_ENTRIES; e++) begin
      valid_count = valid_count + BAR_CNT_W'(valid_r[e]);
      if (valid_r[e] && !start_r[e]) begin
        if (cnt_r[e].loads < LD_CNT_W'(perf_older[e])) counts_ok = 1'b0;
        if (cnt_r[e].reads < ST_CNT_W'(rd_done_r)) counts_ok = 1'b0;
        if (cnt_r[e].reads > cnt_r[e].undrained) counts_ok = 1'b0;
        if (cnt_r[e].uncommitted < commit_prev) counts_ok = 1'b0;
        if (cnt_r[e].undrained < drain_prev) counts_ok = 1'b0;
        if (cnt_r[e].uncommitted > cnt_r[e].undrained) counts_ok = 1'b0;
      end
      // Entries from the head on are in age order
      if (valid_r[step(
              head_r, e
          )] && e > 0 && !age_older(
              info_r[step(head_r, e-1)].age, info_r[step(head_r, e)].age
          )) begin
        order_ok = 1'b0;
      end
      if (32'(e) < 32'(used_r) && !valid_r[step(head_r, e)]) order_ok = 1'b0;
      if (32'(e) >= 32'(used_r) && valid_r[step(head_r, e)]) order_ok = 1'b0;
    end
  end

  // Dispatch side
  a_credit_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      BAR_CNT_W'(fences_before[DISP_SLOTS]) <= free_r);

  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc_hit & valid_r) == '0);

  a_no_fence_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_valid |-> is_fence == '0);

  // Table state
  a_used_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_count == used_r);

  a_in_age_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok);

  a_tail_follows_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r == step(
      head_r, int'(used_r) % BAR_ENTRIES
  ));

  a_free_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(free_r) + 32'(used_r) <= BAR_ENTRIES);

  a_free_after_cmpl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmpl.valid |=> 32'(free_r) + 32'(used_r) < BAR_ENTRIES);

  a_counts_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counts_ok);

  // The derived events equal the store queue's own counts
  logic                history_r;
  logic                history_nxt;
  logic [ST_CNT_W-1:0] commit_seen_r;
  logic [ST_CNT_W-1:0] commit_seen_nxt;
  logic [ST_CNT_W-1:0] drain_seen_r;
  logic [ST_CNT_W-1:0] drain_seen_nxt;

  assign history_nxt     = i_rst_n;
  assign commit_seen_nxt = i_st_commit_cnt;
  assign drain_seen_nxt  = i_st_drain_cnt;

  always_ff @(posedge i_clk) begin
    history_r     <= history_nxt;
    commit_seen_r <= commit_seen_nxt;
    drain_seen_r  <= drain_seen_nxt;
  end

  a_events_derived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      history_r |-> commit_prev == commit_seen_r && drain_prev == drain_seen_r);

  // Re-execution handshake: held until taken or flushed, only for the head
  a_reexec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reexec.valid && !i_reexec_ready |=> o_reexec.valid || i_flush_valid);

  a_reexec_pos_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reexec.valid && !i_reexec_ready ##1 o_reexec.valid |-> $stable(
      o_reexec.pos
  ));

  a_reexec_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reexec.valid |-> state_r[head_r] == BAR_REEXEC && head_info.succ.r);

  // Completion comes no earlier than the cycle after the request is taken
  a_cmpl_after_reexec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmpl.valid && head_info.succ.r |-> state_r[head_r] == BAR_DONE);

  a_cmpl_not_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmpl.valid && i_flush_valid |-> age_older(
      o_cmpl.age, i_flush_age
  ));

  // Credits read zero in the cycle after reset and after a flush
  a_free_zero_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> free_r == '0);

  a_free_zero_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_valid |=> free_r == '0);

  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_cmpl.valid && !o_reexec.valid);
`endif

endmodule
