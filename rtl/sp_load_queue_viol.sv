// Load queue violation searches and snoop marks
//
// A snoop or an eviction marks every performed load to its line, and the load
// pipes mark the loads they carry in stages 2 to 4. Three searches then pick
// loads that must re-execute: a store whose address resolves finds younger
// loads that read stale bytes, a load that writes back finds younger marked
// loads that share a line with it (or every younger marked load when it is an
// acquire), and the ordering unit asks for every marked load from a queue
// position on. All hits of a cycle meet in one oldest-first pick, because the
// core flushes everything from the reported load on, and that covers every
// younger hit.
module sp_load_queue_viol
  import sp_lsu_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = 72,
    parameter int unsigned LD_PIPES   = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entry events from the queue
    input lq_alloc_t  [DISP_SLOTS-1:0] i_alloc,
    // verilator lint_off UNUSEDSIGNAL
    // The split flag is not kept because the executed flag of each half says
    // enough for the searches.
    input lq_exec_t   [  LD_PIPES-1:0] i_exec,
    // verilator lint_on UNUSEDSIGNAL
    input lq_report_t [  LD_PIPES-1:0] i_report,

    // Entry state from the queue
    input logic       [LQ_ENTRIES-1:0]      i_live,
    input logic       [LQ_ENTRIES-1:0]      i_done,
    input logic       [LQ_ENTRIES-1:0][1:0] i_executed,
    input logic       [LQ_ENTRIES-1:0]      i_src_cache,
    input logic       [LQ_ENTRIES-1:0]      i_wrap,
    input lq_static_t [LQ_ENTRIES-1:0]      i_info,
    input logic       [LQ_ENTRIES-1:0]      i_from_head,

    // Marks and searches
    input  line_mark_t                  i_mark,
    // verilator lint_off UNUSEDSIGNAL
    // Every half is searched alike, so the last-half flag is not needed here.
    input  viol_search_t                i_viol_search,
    // verilator lint_on UNUSEDSIGNAL
    // The age of a writeback matters only to the perform events, and its
    // split flag to no search
    // verilator lint_off UNUSEDSIGNAL
    input  lq_wb_t       [LD_PIPES-1:0] i_wb,
    // verilator lint_on UNUSEDSIGNAL
    input  reexec_req_t                 i_reexec,
    output logic                        o_reexec_ready,

    // Report
    output logic       o_viol_valid,
    output age_t       o_viol_age,
    output mdp_train_t o_mdp_train,

    // Physical words of every entry, for the head pin
    output word_addr_t [LQ_ENTRIES-1:0][1:0] o_word_addr
);

  localparam int unsigned N = LQ_ENTRIES;
  localparam int unsigned HALVES = 2;

  // Search fields, in flops
  word_addr_t [N-1:0][HALVES-1:0] word_addr_r;
  word_addr_t [N-1:0][HALVES-1:0] word_addr_nxt;
  byte_mask_t [N-1:0][HALVES-1:0] mask_r;
  byte_mask_t [N-1:0][HALVES-1:0] mask_nxt;
  sq_pos_t    [N-1:0]             src_oldest_r;
  sq_pos_t    [N-1:0]             src_oldest_nxt;
  va_t        [N-1:0]             pc_r;
  va_t        [N-1:0]             pc_nxt;
  logic       [N-1:0]             marked_r;
  logic       [N-1:0]             marked_nxt;

  // This cycle's reports, by entry
  logic       [N-1:0]             report_done;
  logic       [N-1:0]             report_marked;
  logic       [N-1:0]             report_other;

  // Loads that have performed, or perform in this cycle, and whether a
  // mark covers them
  logic       [N-1:0]             performed;
  logic       [N-1:0]             marked_now;
  logic       [N-1:0]             mark_hit;
  lq_pos_t    [N-1:0]             pos;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      pos[i].wrap = i_wrap[i];
      pos[i].idx  = LQ_IDX_W'(i);
    end
  end

  always_comb begin
    pc_nxt         = pc_r;
    word_addr_nxt  = word_addr_r;
    mask_nxt       = mask_r;
    src_oldest_nxt = src_oldest_r;

    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
        if (i_alloc[k].valid && 32'(i_alloc[k].pos.idx) == i) begin
          pc_nxt[i] = i_alloc[k].pc;
        end
      end

      for (int unsigned p = 0; p < LD_PIPES; p++) begin
        if (i_exec[p].valid && 32'(i_exec[p].lq_idx) == i) begin
          word_addr_nxt[i][i_exec[p].half] = i_exec[p].word_addr;
          mask_nxt[i][i_exec[p].half] = i_exec[p].mask;
        end
        if (i_report[p].valid && 32'(i_report[p].lq_idx) == i) begin
          src_oldest_nxt[i] = i_report[p].src_oldest;
        end
      end
    end
  end

  assign o_word_addr = word_addr_r;

  always_ff @(posedge i_clk) begin
    pc_r         <= pc_nxt;
    word_addr_r  <= word_addr_nxt;
    mask_r       <= mask_nxt;
    src_oldest_r <= src_oldest_nxt;
  end

  //--------------------------------------------------------------------
  // Marks
  //--------------------------------------------------------------------

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      report_done[i]   = 1'b0;
      report_marked[i] = 1'b0;
      report_other[i]  = 1'b0;
      for (int unsigned p = 0; p < LD_PIPES; p++) begin
        if (i_report[p].valid && 32'(i_report[p].lq_idx) == i) begin
          report_done[i]   = i_report[p].outcome == OUT_DONE;
          report_marked[i] = i_report[p].outcome == OUT_DONE && i_report[p].marked;
          report_other[i]  = i_report[p].outcome != OUT_DONE;
        end
      end
    end
  end

  // A faulted load has no executed half, so it is never marked
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      mark_hit[i] = 1'b0;
      for (int unsigned h = 0; h < HALVES; h++) begin
        mark_hit[i] |= i_executed[i][h] && word_addr_r[i][h][WORD_ADDR_W-1:LINE_OFF_W-3] ==
            i_mark.line;
      end
      mark_hit[i]   = mark_hit[i] && i_mark.valid && i_done[i] && i_live[i];

      performed[i]  = i_live[i] && i_executed[i][0] && (i_done[i] || report_done[i]);
      marked_now[i] = marked_r[i] || mark_hit[i] || report_marked[i];

      marked_nxt[i] = marked_r[i] || mark_hit[i] || report_marked[i];
      if (report_other[i]) begin
        marked_nxt[i] = 1'b0;
      end
      for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
        if (i_alloc[k].valid && 32'(i_alloc[k].pos.idx) == i) begin
          marked_nxt[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marked_r <= '0;
    end else begin
      marked_r <= marked_nxt;
    end
  end

  //--------------------------------------------------------------------
  // Store-address search
  //--------------------------------------------------------------------

  // Store s is older than a load that saw store tail p at dispatch. The two
  // can be a whole queue apart (the queue was full when the load came), so
  // equal indices with different wrap bits count as older.
  function automatic logic store_before_load(sq_pos_t s, sq_pos_t p);
    if (s.wrap == p.wrap) return s.idx < p.idx;
    return s.idx >= p.idx;
  endfunction

  logic [N-1:0] store_hit;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      logic overlap;
      logic younger;
      logic stale_source;
      overlap = 1'b0;
      for (int unsigned h = 0; h < HALVES; h++) begin
        overlap |= i_executed[i][h] && word_addr_r[i][h] == i_viol_search.word_addr &&
            |(mask_r[i][h] & i_viol_search.mask);
      end
      younger = store_before_load(i_viol_search.sq_pos, i_info[i].sq_pos);
      stale_source = i_src_cache[i] || sq_older(src_oldest_r[i], i_viol_search.sq_pos);
      store_hit[i] = i_viol_search.valid && i_live[i] && overlap && younger && stale_source;
    end
  end

  //--------------------------------------------------------------------
  // Same-address and acquire searches
  //--------------------------------------------------------------------

  // Each executed half of an entry compares its line with both lines of the
  // writeback. The two lines differ only for a load that crosses a line, and
  // its half 1 may lie on another page, so neither side's second line is
  // derived from its first.
  logic [LD_PIPES-1:0][N-1:0] perf_hit;

  always_comb begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      lq_pos_t wb_pos;
      logic wb_search;
      wb_pos.idx  = i_wb[p].lq_idx;
      wb_pos.wrap = 1'b0;
      for (int unsigned i = 0; i < N; i++) begin
        wb_pos.wrap |= 32'(i_wb[p].lq_idx) == i && i_wrap[i];
      end
      wb_search = i_wb[p].valid && !i_wb[p].fault;

      for (int unsigned i = 0; i < N; i++) begin
        logic same_line;
        same_line = 1'b0;
        for (int unsigned h = 0; h < HALVES; h++) begin
          line_addr_t entry_line;
          entry_line = word_addr_r[i][h][WORD_ADDR_W-1:LINE_OFF_W-3];
          same_line |= i_executed[i][h] &&
              (entry_line == i_wb[p].line || entry_line == i_wb[p].first_line);
        end
        perf_hit[p][i] = wb_search && performed[i] && marked_now[i] && lq_older(wb_pos, pos[i]) &&
            (i_wb[p].acquire || same_line);
      end
    end
  end

  //--------------------------------------------------------------------
  // Re-execution requests
  //--------------------------------------------------------------------

  logic         reexec_ready_r;
  logic         reexec_ready_nxt;
  logic [N-1:0] reexec_hit;

  // Ready is registered and low in reset and in the cycle after it. Every
  // request is answered in its own cycle, so it stays high after that.
  assign reexec_ready_nxt = 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reexec_ready_r <= 1'b0;
    end else begin
      reexec_ready_r <= reexec_ready_nxt;
    end
  end

  assign o_reexec_ready = reexec_ready_r;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      reexec_hit[i] = i_reexec.valid && reexec_ready_r && performed[i] && marked_now[i] &&
          !lq_older(pos[i], i_reexec.pos);
    end
  end

  //--------------------------------------------------------------------
  // Oldest hit
  //--------------------------------------------------------------------

  logic       [N-1:0] any_hit;
  logic       [N-1:0] viol_grant;
  logic               viol_any;
  logic       [N-1:0] store_grant;
  logic               store_any;
  logic               viol_valid_r;
  logic               viol_valid_nxt;
  age_t               viol_age_r;
  age_t               viol_age_nxt;
  mdp_train_t         train_r;
  mdp_train_t         train_nxt;

  always_comb begin
    any_hit = store_hit | reexec_hit;
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      any_hit |= perf_hit[p];
    end
  end

  sp_load_queue_pick #(
      .N(N)
  ) u_viol_pick (
      .i_req      (any_hit),
      .i_from_head(i_from_head),
      .o_grant    (viol_grant),
      .o_valid    (viol_any)
  );

  // The predictor learns from the store's own oldest victim, even when an
  // older hit from another search takes the report.
  sp_load_queue_pick #(
      .N(N)
  ) u_store_pick (
      .i_req      (store_hit),
      .i_from_head(i_from_head),
      .o_grant    (store_grant),
      .o_valid    (store_any)
  );

  assign viol_valid_nxt = viol_any;

  always_comb begin
    viol_age_nxt = '0;
    train_nxt = '0;
    train_nxt.valid = store_any;
    train_nxt.store_idx = i_viol_search.sq_pos.idx;
    for (int unsigned i = 0; i < N; i++) begin
      viol_age_nxt |= viol_grant[i] ? i_info[i].age : '0;
      train_nxt.load_pc |= store_grant[i] ? pc_r[i] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      viol_valid_r  <= 1'b0;
      train_r.valid <= 1'b0;
    end else begin
      viol_valid_r  <= viol_valid_nxt;
      train_r.valid <= train_nxt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    viol_age_r        <= viol_age_nxt;
    train_r.load_pc   <= train_nxt.load_pc;
    train_r.store_idx <= train_nxt.store_idx;
  end

  assign o_viol_valid = viol_valid_r;
  assign o_viol_age   = viol_valid_r ? viol_age_r : '0;
  assign o_mdp_train  = train_r;

  //--------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [N-1:0] marked_not_done;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      marked_not_done[i] = marked_r[i] && i_live[i] && !i_done[i];
    end
  end

  // Only a performed load stays marked
  a_marked_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) marked_not_done == '0);

  // A store's search hit is always reported, by itself or by an older load
  a_store_hit_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_any |-> viol_any);

  a_train_with_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) train_r.valid |-> viol_valid_r);

  a_viol_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_viol_valid));

  a_reexec_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_reexec.valid));

  // Cover points of the test plan
  logic acquire_hit;

  always_comb begin
    acquire_hit = 1'b0;
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      if (i_wb[p].acquire && |perf_hit[p]) acquire_hit = 1'b1;
    end
  end

  c_store_hit_after_forward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(store_hit & ~i_src_cache));

  c_acquire_reexec :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) acquire_hit);
`endif

endmodule
