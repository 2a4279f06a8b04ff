// Load queue
//
// Every dispatched load holds an entry from dispatch until it retires. The
// entry follows the load through its trips down a load pipe: it waits for the
// core's issue, is in flight, and then either is done or sleeps until the
// level it waits on clears and it becomes a replay candidate. The wait table,
// the violation searches with the snoop marks, and the perform count are in
// modules of their own.
module sp_load_queue
  import sp_lsu_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = 72,
    parameter int unsigned SQ_ENTRIES = 56,
    parameter int unsigned LD_PIPES   = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation, flush and retire
    input  lq_alloc_t [DISP_SLOTS-1:0] i_alloc,
    input  mdp_dep_t  [DISP_SLOTS-1:0] i_alloc_dep,
    input  logic                       i_flush_valid,
    input  age_t                       i_flush_age,
    input  age_t                       i_retire_age,
    output lq_pos_t                    o_head,
    output logic                       o_flush_hit,
    output lq_pos_t                    o_flush_tail,

    // Core issue and replay
    input  logic       [LD_PIPES-1:0][LQ_IDX_W-1:0] i_rd_idx,
    output lq_static_t [LD_PIPES-1:0]               o_rd_info,
    output wait_e      [LD_PIPES-1:0]               o_rd_hold,
    output lq_replay_t [LD_PIPES-1:0]               o_replay,
    output logic       [LD_PIPES-1:0]               o_replay_nxt_valid,
    input  logic       [LD_PIPES-1:0]               i_replay_take,
    input  logic       [LD_PIPES-1:0]               i_issue_valid,
    input  logic       [LD_PIPES-1:0][LQ_IDX_W-1:0] i_issue_idx,

    // Load pipe stage 2, stage 4 and writeback
    input lq_exec_t   [LD_PIPES-1:0] i_exec,
    input lq_report_t [LD_PIPES-1:0] i_report,
    input lq_wb_t     [LD_PIPES-1:0] i_wb,

    // Marks, violation searches and re-execution
    input  line_mark_t   i_mark,
    input  viol_search_t i_viol_search,
    input  reexec_req_t  i_reexec,
    output logic         o_reexec_ready,
    output logic         o_viol_valid,
    output age_t         o_viol_age,
    output mdp_train_t   o_mdp_train,

    // Perform events
    output ld_perf_t [LD_PIPES-1:0] o_ld_perf,
    output logic     [  LQ_IDX_W:0] o_unperf_cnt,

    // Wake-up levels
    input sq_pos_t                 i_sq_head,
    input logic    [PTW_SLOTS-1:0] i_tlb_miss_busy,
    input logic    [   FB_MAX-1:0] i_fb_busy,
    input logic                    i_fb_full,
    input logic    [   SQ_MAX-1:0] i_sq_data_valid,
    input logic    [   SQ_MAX-1:0] i_sq_addr_valid,
    input logic                    i_fb_spare,
    input logic                    i_head_no_walk,

    // Lines of the head load, kept from eviction
    output head_pin_t [1:0] o_head_pin,

    // Head load waits for a fill buffer or a walk slot, which the other
    // loads then leave to it
    output logic o_head_fb_wait,
    output logic o_head_walk_wait
);

  localparam int unsigned N = LQ_ENTRIES;
  localparam int unsigned IDX_W = $clog2(N);
  localparam int unsigned HALVES = 2;
  localparam int unsigned FREE_PER_CYCLE = 4;
  localparam int unsigned FREE_CNT_W = $clog2(FREE_PER_CYCLE + 1);

  // The replay address is as wide as the pipes make it. With translation off
  // it must hold every physical address bit.
  localparam int unsigned VA_KEEP_W = $bits(o_replay[0].va);

  typedef enum logic [2:0] {
    ST_FREE       = 3'd0,
    ST_ISSUE_WAIT = 3'd1,
    ST_IN_FLIGHT  = 3'd2,
    ST_SLEEP      = 3'd3,
    ST_READY      = 3'd4,
    ST_DONE       = 3'd5
  } entry_state_e;

  // Entry control
  entry_state_e [N-1:0]                state_r;
  entry_state_e [N-1:0]                state_nxt;
  logic         [N-1:0][   HALVES-1:0] executed_r;
  logic         [N-1:0][   HALVES-1:0] executed_nxt;
  logic         [N-1:0]                retired_r;
  logic         [N-1:0]                retired_nxt;
  logic         [N-1:0]                src_cache_r;
  logic         [N-1:0]                src_cache_nxt;
  logic         [N-1:0][   HALVES-1:0] addressed_r;
  logic         [N-1:0][   HALVES-1:0] addressed_nxt;

  // Entry contents, in flops
  lq_static_t   [N-1:0]                info_r;
  lq_static_t   [N-1:0]                info_nxt;
  logic         [N-1:0]                wrap_r;
  logic         [N-1:0]                wrap_nxt;
  logic         [N-1:0][VA_KEEP_W-1:0] va_r;
  logic         [N-1:0][VA_KEEP_W-1:0] va_nxt;

  // Head
  lq_pos_t                             head_r;
  lq_pos_t                             head_nxt;
  logic         [N-1:0]                from_head_r;
  logic         [N-1:0]                from_head_nxt;
  logic         [N-1:0]                at_head_r;
  logic         [N-1:0]                at_head_nxt;

  // Per-entry events of this cycle
  logic         [N-1:0]                valid;
  logic         [N-1:0]                alloc_hit;
  logic         [N-1:0]                issue_hit;
  logic         [N-1:0]                take_hit;
  logic         [N-1:0]                kill;
  logic         [N-1:0]                free_mask;
  logic         [N-1:0]                wake;
  logic         [N-1:0]                report_wake;
  logic         [N-1:0]                held;
  logic         [N-1:0]                live;
  logic         [N-1:0]                done;
  logic         [N-1:0]                ready_vec;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      valid[i]     = state_r[i] != ST_FREE;
      done[i]      = state_r[i] == ST_DONE;
      ready_vec[i] = state_r[i] == ST_READY;
    end
  end

  //--------------------------------------------------------------------
  // Event decode
  //--------------------------------------------------------------------

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      alloc_hit[i] = 1'b0;
      for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
        alloc_hit[i] |= i_alloc[k].valid && 32'(i_alloc[k].pos.idx) == i;
      end

      issue_hit[i] = 1'b0;
      take_hit[i]  = 1'b0;
      for (int unsigned p = 0; p < LD_PIPES; p++) begin
        issue_hit[i] |= i_issue_valid[p] && 32'(i_issue_idx[p]) == i;
        take_hit[i] |= i_replay_take[p] && o_replay[p].valid && 32'(o_replay[p].lq_idx) == i;
      end
    end
  end

  // Flush: entries at or younger than the flush age that have not retired
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      kill[i] = i_flush_valid && valid[i] && !retired_r[i] &&
          !age_older(info_r[i].age, i_flush_age);
    end
  end

  // Wait table
  sq_pos_t [N-1:0] sq_pos;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) sq_pos[i] = info_r[i].sq_pos;
  end

  sp_load_queue_wait #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .LD_PIPES  (LD_PIPES)
  ) u_wait (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc         (i_alloc),
      .i_alloc_dep     (i_alloc_dep),
      .i_sq_pos        (sq_pos),
      .i_report        (i_report),
      .i_rd_idx        (i_rd_idx),
      .o_rd_hold       (o_rd_hold),
      .i_sq_head       (i_sq_head),
      .i_tlb_miss_busy (i_tlb_miss_busy),
      .i_fb_busy       (i_fb_busy),
      .i_fb_full       (i_fb_full),
      .i_sq_data_valid (i_sq_data_valid),
      .i_sq_addr_valid (i_sq_addr_valid),
      .i_fb_spare      (i_fb_spare),
      .i_at_head       (at_head_r),
      .i_head_idx      (head_r.idx),
      .i_valid         (valid),
      .i_head_no_walk  (i_head_no_walk),
      .o_head_fb_wait  (o_head_fb_wait),
      .o_head_walk_wait(o_head_walk_wait),
      .o_wake          (wake),
      .o_report_wake   (report_wake),
      .o_held          (held)
  );

  //--------------------------------------------------------------------
  // Head and retire
  //--------------------------------------------------------------------

  logic [FREE_CNT_W-1:0] free_count;

  // Up to four retired entries leave from the head each cycle
  always_comb begin
    logic [N-1:0] at_offset;
    logic run;
    free_mask  = '0;
    free_count = '0;
    run        = 1'b1;
    for (int unsigned k = 0; k < FREE_PER_CYCLE; k++) begin
      for (int unsigned i = 0; i < N; i++) begin
        at_offset[i] = at_head_r[(i+N-k)%N];
      end
      run = run && |(at_offset & valid & retired_r);
      if (run) begin
        free_mask |= at_offset;
        free_count += 1'b1;
      end
    end
  end

  always_comb begin
    head_nxt = lq_add(head_r, int'(free_count), N);
    for (int unsigned i = 0; i < N; i++) begin
      from_head_nxt[i] = i >= 32'(head_nxt.idx);
      at_head_nxt[i]   = i == 32'(head_nxt.idx);
    end
  end

  //--------------------------------------------------------------------
  // Entry state
  //--------------------------------------------------------------------

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      state_nxt[i]     = state_r[i];
      executed_nxt[i]  = executed_r[i];
      retired_nxt[i]   = retired_r[i];
      src_cache_nxt[i] = src_cache_r[i];
      addressed_nxt[i] = addressed_r[i];

      if (state_r[i] == ST_SLEEP && wake[i]) begin
        state_nxt[i] = ST_READY;
      end

      if (issue_hit[i] || take_hit[i]) begin
        state_nxt[i] = ST_IN_FLIGHT;
      end

      // Until the report says otherwise the bytes count as read from the
      // cache, the conservative source for the search.
      for (int unsigned p = 0; p < LD_PIPES; p++) begin
        if (i_exec[p].valid && 32'(i_exec[p].lq_idx) == i) begin
          executed_nxt[i][i_exec[p].half] = 1'b1;
          src_cache_nxt[i] = 1'b1;
          addressed_nxt[i][i_exec[p].half] = i_exec[p].mask != '0;
        end
      end

      for (int unsigned p = 0; p < LD_PIPES; p++) begin
        if (i_report[p].valid && 32'(i_report[p].lq_idx) == i) begin
          case (i_report[p].outcome)
            OUT_DONE: begin
              state_nxt[i] = ST_DONE;
              src_cache_nxt[i] = i_report[p].src_cache;
            end
            OUT_SLEEP: begin
              state_nxt[i] = report_wake[i] ? ST_READY : ST_SLEEP;
              executed_nxt[i] = '0;
            end
            default: begin
              state_nxt[i] = ST_DONE;
              executed_nxt[i] = '0;
            end
          endcase
        end
      end

      if (valid[i] && age_older(info_r[i].age, i_retire_age)) begin
        retired_nxt[i] = 1'b1;
      end

      if (alloc_hit[i]) begin
        state_nxt[i]     = ST_ISSUE_WAIT;
        executed_nxt[i]  = '0;
        retired_nxt[i]   = 1'b0;
        src_cache_nxt[i] = 1'b0;
        addressed_nxt[i] = '0;
      end

      if (kill[i] || free_mask[i]) begin
        state_nxt[i]     = ST_FREE;
        executed_nxt[i]  = '0;
        retired_nxt[i]   = 1'b0;
        addressed_nxt[i] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= {N{ST_FREE}};
      executed_r  <= '0;
      retired_r   <= '0;
      src_cache_r <= '0;
      addressed_r <= '0;
      head_r      <= '0;
      from_head_r <= '1;
      at_head_r   <= N'(1);
    end else begin
      state_r     <= state_nxt;
      executed_r  <= executed_nxt;
      retired_r   <= retired_nxt;
      src_cache_r <= src_cache_nxt;
      addressed_r <= addressed_nxt;
      head_r      <= head_nxt;
      from_head_r <= from_head_nxt;
      at_head_r   <= at_head_nxt;
    end
  end

  always_comb begin
    info_nxt = info_r;
    wrap_nxt = wrap_r;
    va_nxt   = va_r;

    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
        if (i_alloc[k].valid && 32'(i_alloc[k].pos.idx) == i) begin
          info_nxt[i] = i_alloc[k].info;
          wrap_nxt[i] = i_alloc[k].pos.wrap;
        end
      end

      for (int unsigned p = 0; p < LD_PIPES; p++) begin
        if (i_exec[p].valid && 32'(i_exec[p].lq_idx) == i) begin
          // Replays start again from the address of the first half
          if (!i_exec[p].half) begin
            va_nxt[i] = i_exec[p].va;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    info_r <= info_nxt;
    wrap_r <= wrap_nxt;
    va_r   <= va_nxt;
  end

  assign o_head = head_r;

  //--------------------------------------------------------------------
  // Flush rollback
  //--------------------------------------------------------------------

  // Killed entries are a run that ends at the tail, so the oldest one is the
  // only killed entry whose predecessor lives on or that sits at the head.
  logic [N-1:0] kill_first;
  logic [IDX_W-1:0] kill_first_idx;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      kill_first[i] = kill[i] && (at_head_r[i] || !kill[(i+N-1)%N]);
    end
  end

  sp_onehot_enc #(
      .N(N)
  ) u_kill_enc (
      .i_onehot(kill_first),
      .o_index (kill_first_idx)
  );

  always_comb begin
    o_flush_hit                 = |kill;
    o_flush_tail.wrap           = |(kill_first & wrap_r);
    o_flush_tail.idx            = '0;
    o_flush_tail.idx[IDX_W-1:0] = kill_first_idx;
  end

  //--------------------------------------------------------------------
  // Replay pick
  //--------------------------------------------------------------------

  logic [N-1:0] replay_ready;

  assign replay_ready = ready_vec & ~take_hit & ~held;

  sp_load_queue_replay #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .LD_PIPES  (LD_PIPES)
  ) u_replay (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush_valid     (i_flush_valid),
      .i_ready           (replay_ready),
      .i_from_head       (from_head_r),
      .i_va              (va_r),
      .i_info            (info_r),
      .o_replay          (o_replay),
      .o_replay_nxt_valid(o_replay_nxt_valid)
  );

  // Core issue read
  always_comb begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      o_rd_info[p] = '0;
      for (int unsigned i = 0; i < N; i++) begin
        o_rd_info[p] |= 32'(i_rd_idx[p]) == i ? info_r[i] : '0;
      end
    end
  end

  //--------------------------------------------------------------------
  // Violation searches and perform events
  //--------------------------------------------------------------------

  assign live = valid & ~retired_r & ~kill;

  word_addr_t [N-1:0][HALVES-1:0] word_addr;

  sp_load_queue_viol #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .LD_PIPES  (LD_PIPES)
  ) u_viol (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (i_alloc),
      .i_exec        (i_exec),
      .i_report      (i_report),
      .i_live        (live),
      .i_done        (done),
      .i_executed    (executed_r),
      .i_src_cache   (src_cache_r),
      .i_wrap        (wrap_r),
      .i_info        (info_r),
      .i_from_head   (from_head_r),
      .i_mark        (i_mark),
      .i_viol_search (i_viol_search),
      .i_wb          (i_wb),
      .i_reexec      (i_reexec),
      .o_reexec_ready(o_reexec_ready),
      .o_viol_valid  (o_viol_valid),
      .o_viol_age    (o_viol_age),
      .o_mdp_train   (o_mdp_train),
      .o_word_addr   (word_addr)
  );

  //--------------------------------------------------------------------
  // Head pin
  //--------------------------------------------------------------------

  // The cache keeps the lines of the oldest load that has not written back,
  // so that a load woken by its fill reads the line before later installs
  // into the set evict it. A half is pinned from its first trip with a
  // physical address, across sleeps and replays, until the load is done.
  head_pin_t [HALVES-1:0] head_pin_r;
  head_pin_t [HALVES-1:0] head_pin_nxt;

  always_comb begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      head_pin_nxt[h] = '0;
      for (int unsigned i = 0; i < N; i++) begin
        head_pin_nxt[h].valid |= at_head_r[i] && valid[i] && !done[i] && !kill[i] &&
            addressed_r[i][h];
        head_pin_nxt[h].line |= at_head_r[i] ? word_addr[i][h][WORD_ADDR_W-1:LINE_OFF_W-3] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      head_pin_r[h].line <= head_pin_nxt[h].line;
      if (!i_rst_n) begin
        head_pin_r[h].valid <= 1'b0;
      end else begin
        head_pin_r[h].valid <= head_pin_nxt[h].valid;
      end
    end
  end

  assign o_head_pin = head_pin_r;

  sp_load_queue_perf #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .LD_PIPES  (LD_PIPES)
  ) u_perf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc      (i_alloc),
      .i_flush_valid(i_flush_valid),
      .i_flush_age  (i_flush_age),
      .i_kill       (kill),
      .i_free       (free_mask),
      .i_wrap       (wrap_r),
      .i_wb         (i_wb),
      .o_ld_perf    (o_ld_perf),
      .o_unperf_cnt (o_unperf_cnt)
  );

  //--------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------

`ifndef SYNTHESIS
  if (LQ_ENTRIES < 16 || LQ_ENTRIES > LQ_MAX) begin : g_bad_lq_entries
    $error("sp_load_queue: LQ_ENTRIES %0d is outside 16 to %0d", LQ_ENTRIES, LQ_MAX);
  end
  if (SQ_ENTRIES < 12 || SQ_ENTRIES > SQ_MAX) begin : g_bad_sq_entries
    $error("sp_load_queue: SQ_ENTRIES %0d is outside 12 to %0d", SQ_ENTRIES, SQ_MAX);
  end
  if (LD_PIPES < 1 || LD_PIPES > LD_PIPES_MAX) begin : g_bad_pipes
    $error("sp_load_queue: LD_PIPES %0d is outside 1 to %0d", LD_PIPES, LD_PIPES_MAX);
  end

  logic [N-1:0] alloc_into_busy;
  logic [N-1:0] issue_not_waiting;
  logic [N-1:0] exec_not_in_flight;
  logic [N-1:0] report_not_in_flight;
  logic [N-1:0] sleep_without_va;
  logic [N-1:0] retired_not_done;
  logic [DISP_SLOTS-1:0] alloc_out_of_order;
  logic [LD_PIPES-1:0] cand_not_ready;
  logic [LD_PIPES-1:0] cand_held;
  logic [LD_PIPES-1:0] take_without_cand;
  logic head_entry_ok;

  function automatic logic [N-1:0] decode_lq(logic [LQ_IDX_W-1:0] idx);
    logic [N-1:0] onehot;
    for (int unsigned i = 0; i < N; i++) begin
      onehot[i] = 32'(idx) == i;
    end
    return onehot;
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      alloc_into_busy[i] = alloc_hit[i] && valid[i];
      issue_not_waiting[i] = issue_hit[i] && state_r[i] != ST_ISSUE_WAIT;
      retired_not_done[i] = retired_r[i] && valid[i] && state_r[i] != ST_DONE;
      exec_not_in_flight[i] = 1'b0;
      report_not_in_flight[i] = 1'b0;
      sleep_without_va[i] = 1'b0;
      for (int unsigned p = 0; p < LD_PIPES; p++) begin
        exec_not_in_flight[i] |= i_exec[p].valid && 32'(i_exec[p].lq_idx) == i &&
            state_r[i] != ST_IN_FLIGHT;
        report_not_in_flight[i] |= i_report[p].valid && 32'(i_report[p].lq_idx) == i &&
            state_r[i] != ST_IN_FLIGHT;
        sleep_without_va[i] |= i_report[p].valid && 32'(i_report[p].lq_idx) == i &&
            i_report[p].outcome == OUT_SLEEP && !executed_r[i][0];
      end
    end

    // Loads of one group take consecutive positions
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      alloc_out_of_order[k] = i_alloc[k].valid && 32'(i_alloc[k].pos.idx) >= N;
      for (int unsigned j = 0; j < k; j++) begin
        alloc_out_of_order[k] |= i_alloc[k].valid && i_alloc[j].valid &&
            i_alloc[k].pos == i_alloc[j].pos;
      end
      if (k > 0 && i_alloc[k].valid && i_alloc[k-1].valid) begin
        alloc_out_of_order[k] |= i_alloc[k].pos != lq_add(i_alloc[k-1].pos, 1, N);
      end
    end

    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      cand_not_ready[p] = o_replay[p].valid && !(|(ready_vec & decode_lq(o_replay[p].lq_idx)));
      cand_held[p] = o_replay[p].valid && |(held & decode_lq(o_replay[p].lq_idx));
      take_without_cand[p] = i_replay_take[p] && !o_replay[p].valid;
    end

    // The head is the oldest live entry whenever the queue holds any
    head_entry_ok = valid == '0 || (|(at_head_r & valid) && |(at_head_r & wrap_r) == head_r.wrap);
  end

  // Allocation
  a_alloc_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_into_busy == '0);

  a_alloc_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_out_of_order == '0);

  // Head and tail
  a_head_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(head_r.idx) < N);

  a_head_is_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_entry_ok);

  a_head_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(at_head_r));

  a_flush_run_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(kill_first));

  a_retired_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retired_not_done == '0);

  // Pipe handshakes
  a_issue_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_not_waiting == '0);

  a_issue_pipes_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      LD_PIPES < 2 || !(i_issue_valid == '1 && i_issue_idx[0] == i_issue_idx[LD_PIPES-1]));

  a_exec_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_not_in_flight == '0);

  a_report_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_not_in_flight == '0);

  // A replay needs the address that the first half recorded on this trip
  a_sleep_after_exec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sleep_without_va == '0);

  // Replay candidates are ready entries, never flushed or in flight
  a_cand_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_not_ready == '0);

  a_take_with_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_without_cand == '0);

  // A dispatch wait only clears, so a candidate picked without one keeps it clear
  a_cand_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_held == '0);
`endif

endmodule
