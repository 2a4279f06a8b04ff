// Fill buffer allocation of the miss unit
//
// The load pipes, the drain and the atomics unit ask for a fill buffer by
// line. A request on a line that already has a buffer, or that an earlier
// requester asks for in the same cycle, merges into it; the others take one
// of the two free buffers a cycle, the drain and the atomics unit first, in
// turns, then loads. An atomic request that finds its line's buffer
// already installed is refused, because it would wait for an install that
// has passed. A prefetch from a load pipe merges into nothing: it ends on
// any buffer of its line, stops on the write-back buffer, and takes a free
// buffer last of all and only within its budget. Demand loads leave the last
// free buffer to the drain and the atomics unit, which the retire pointer can
// wait for, and while the head load waits for a buffer the other loads leave
// it one more.
module sp_miss_unit_alloc
  import sp_lsu_pkg::*;
#(
    parameter int unsigned FILL_BUFFERS = 16,
    parameter int unsigned WB_ENTRIES = 4,
    parameter int unsigned LD_PIPES = 2,
    parameter int unsigned PF_FB_MAX = FILL_BUFFERS / 2,
    parameter int unsigned PF_FB_FREE = (FILL_BUFFERS >= 16) ? 2 : 1,
    localparam int unsigned FB_W = $clog2(FILL_BUFFERS),
    localparam int unsigned REQUESTERS = LD_PIPES + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests
    input  ld_miss_req_t [LD_PIPES-1:0] i_ld_miss,
    output ld_miss_rsp_t [LD_PIPES-1:0] o_ld_miss_rsp,
    input  own_req_t                    i_own_req,
    output logic                        o_own_ack,
    output fb_id_t                      o_own_fb_id,
    input  own_req_t                    i_atomic_own_req,
    output logic                        o_atomic_own_ack,
    output fb_id_t                      o_atomic_own_fb_id,
    input  logic                        i_head_fb_wait,

    // Fill buffers and write-back entries
    input logic       [FILL_BUFFERS-1:0] i_fb_live,
    input logic       [FILL_BUFFERS-1:0] i_fb_free,
    input logic       [FILL_BUFFERS-1:0] i_fb_installed,
    input line_addr_t [FILL_BUFFERS-1:0] i_fb_line,
    input logic       [FILL_BUFFERS-1:0] i_fb_prefetch,
    input logic       [FILL_BUFFERS-1:0] i_fb_pf_open,
    input logic       [  WB_ENTRIES-1:0] i_wb_held,
    input line_addr_t [  WB_ENTRIES-1:0] i_wb_line,
    input logic                          i_evict_dirty,
    input line_addr_t                    i_evict_line,

    // New buffers, one per requester at most
    output logic       [REQUESTERS-1:0]           o_alloc,
    output logic       [REQUESTERS-1:0][FB_W-1:0] o_alloc_id,
    output logic       [REQUESTERS-1:0]           o_alloc_hold,
    output line_addr_t [REQUESTERS-1:0]           o_alloc_line,
    output l2_req_op_e [REQUESTERS-1:0]           o_alloc_op,
    output way_t       [REQUESTERS-1:0]           o_alloc_way,
    output logic       [REQUESTERS-1:0]           o_alloc_prefetch,

    // Prefetch marks that a demand load's merge clears
    output logic [FILL_BUFFERS-1:0] o_pf_clear
);

  localparam int unsigned OWN = LD_PIPES;
  localparam int unsigned ATOMIC = LD_PIPES + 1;
  localparam int unsigned FB_COUNT_W = $clog2(FILL_BUFFERS + 1);
  // Wide enough for a count plus a rank without wrapping
  localparam int unsigned BUDGET_W = FB_COUNT_W + 2;

  typedef logic [FB_W-1:0] fb_idx_t;

  logic       [REQUESTERS-1:0]                   rq_valid;
  logic       [REQUESTERS-1:0]                   rq_pf;
  line_addr_t [REQUESTERS-1:0]                   rq_line;
  logic       [REQUESTERS-1:0][FILL_BUFFERS-1:0] rq_match;
  logic       [REQUESTERS-1:0]                   rq_share;
  logic       [REQUESTERS-1:0][             1:0] rq_share_src;
  logic       [REQUESTERS-1:0]                   rq_want;
  logic       [REQUESTERS-1:0]                   rq_kept;
  logic       [REQUESTERS-1:0]                   rq_need;
  logic       [REQUESTERS-1:0]                   rq_head;
  logic       [REQUESTERS-1:0][  REQUESTERS-1:0] rq_ahead;
  logic       [REQUESTERS-1:0][             1:0] rq_rank;
  logic       [REQUESTERS-1:0]                   rq_alloc;
  logic       [REQUESTERS-1:0]                   rq_ok;
  fb_idx_t    [REQUESTERS-1:0]                   rq_own_id;
  fb_idx_t    [REQUESTERS-1:0]                   rq_id;
  logic       [REQUESTERS-1:0]                   rq_wb_hold;
  logic       [REQUESTERS-1:0]                   rq_wb_stop;
  logic       [REQUESTERS-1:0]                   rq_stop;
  logic       [REQUESTERS-1:0]                   rq_pf_merge;
  logic       [REQUESTERS-1:0]                   pf_budget;
  logic       [  BUDGET_W-1:0]                   pf_allocs;
  logic       [  BUDGET_W-1:0]                   pf_keep;
  logic       [FB_COUNT_W-1:0]                   free_count;
  logic       [FB_COUNT_W-1:0]                   mark_count;
  logic                                          atomic_first_r;
  logic                                          atomic_first_nxt;

  always_comb begin
    rq_pf   = '0;
    rq_head = '0;
    for (int unsigned r = 0; r < LD_PIPES; r++) begin
      rq_valid[r] = i_ld_miss[r].valid;
      rq_line[r]  = i_ld_miss[r].line;
      rq_pf[r]    = i_ld_miss[r].valid && i_ld_miss[r].prefetch;
      rq_head[r]  = i_ld_miss[r].valid && !i_ld_miss[r].prefetch && i_ld_miss[r].head;
    end
    rq_valid[OWN]    = i_own_req.valid;
    rq_line[OWN]     = i_own_req.line;
    rq_valid[ATOMIC] = i_atomic_own_req.valid;
    rq_line[ATOMIC]  = i_atomic_own_req.line;
  end

  // Two free buffers a cycle: the lowest and the highest
  fb_idx_t alloc_id[2];
  logic    alloc_avail[2];

  always_comb begin
    alloc_id[0]    = '0;
    alloc_id[1]    = '0;
    alloc_avail[0] = 1'b0;
    for (int f = FILL_BUFFERS - 1; f >= 0; f--) begin
      if (i_fb_free[f]) begin
        alloc_id[0]    = FB_W'(f);
        alloc_avail[0] = 1'b1;
      end
    end
    for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
      if (i_fb_free[f]) begin
        alloc_id[1] = FB_W'(f);
      end
    end
    alloc_avail[1] = alloc_avail[0] && (alloc_id[1] != alloc_id[0]);
  end

  // Buffers free now, and buffers that prefetches hold
  always_comb begin
    free_count = '0;
    mark_count = '0;
    for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
      free_count = free_count + FB_COUNT_W'(i_fb_free[f]);
      mark_count = mark_count + FB_COUNT_W'(i_fb_prefetch[f]);
    end
  end

  // Order for free buffers: the drain and the atomics unit in the order of
  // the turn bit, which are older than every load, then demand loads, then
  // prefetches
  always_comb begin
    rq_ahead = '0;
    for (int unsigned r = 0; r < LD_PIPES; r++) begin
      for (int unsigned j = 0; j < LD_PIPES; j++) begin
        if (rq_pf[j]) begin
          rq_ahead[r][j] = rq_pf[r] && j < r;
        end else begin
          rq_ahead[r][j] = rq_pf[r] || j < r;
        end
      end
      rq_ahead[r][OWN]    = 1'b1;
      rq_ahead[r][ATOMIC] = 1'b1;
    end
    rq_ahead[OWN][ATOMIC] = atomic_first_r;
    rq_ahead[ATOMIC][OWN] = !atomic_first_r;
  end

  // Match, share and allocate
  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
        rq_match[r][f] = rq_valid[r] && i_fb_live[f] && i_fb_line[f] == rq_line[r];
      end

      // A requester on the line of an earlier one in this cycle shares its
      // answer. An idle requester shares nothing, or a load on the line it
      // last showed would acknowledge it and mark a buffer as the drain's.
      // A demand never shares a prefetch's answer, and a prefetch shares a
      // demand's answer wherever that demand stands.
      rq_share[r]     = 1'b0;
      rq_share_src[r] = '0;
      for (int j = int'(r) - 1; j >= 0; j--) begin
        if (rq_valid[r] && rq_valid[j] && rq_line[j] == rq_line[r] && (rq_pf[r] || !rq_pf[j])) begin
          rq_share[r]     = 1'b1;
          rq_share_src[r] = 2'(j);
        end
      end
      if (rq_pf[r]) begin
        for (int j = int'(REQUESTERS) - 1; j > int'(r); j--) begin
          if (rq_valid[j] && !rq_pf[j] && rq_line[j] == rq_line[r]) begin
            rq_share[r]     = 1'b1;
            rq_share_src[r] = 2'(j);
          end
        end
      end

      rq_wb_hold[r] = i_evict_dirty && i_evict_line == rq_line[r];
      for (int unsigned w = 0; w < WB_ENTRIES; w++) begin
        rq_wb_hold[r] = rq_wb_hold[r] || (i_wb_held[w] && i_wb_line[w] == rq_line[r]);
      end

      // A prefetch on a line in the write-back buffer stops there
      rq_wb_stop[r] = rq_pf[r] && !rq_share[r] && !(|rq_match[r]) && rq_wb_hold[r];
      rq_want[r] = rq_valid[r] && !rq_share[r] && !(|rq_match[r]) && !rq_wb_stop[r];

      // A demand load's merge into a prefetch's buffer, before its install,
      // is the first use of that prefetch
      rq_pf_merge[r] = r < LD_PIPES && rq_valid[r] && !rq_pf[r] && !rq_share[r] &&
          (rq_match[r] & i_fb_pf_open) != '0;
    end

    // A demand load takes a buffer only if one stays free after it and the
    // requests ahead of it, and two while the head load waits for one. A
    // load held back takes nothing, so it does not count for the next pipe.
    // A load on the line of the head's request in this cycle counts as the
    // head, because the head shares its answer.
    rq_kept = '0;
    for (int unsigned r = 0; r < LD_PIPES; r++) begin
      logic [BUDGET_W-1:0] ahead;
      logic                head_line;
      logic [BUDGET_W-1:0] keep;
      ahead = BUDGET_W'(rq_want[OWN]) + BUDGET_W'(rq_want[ATOMIC]);
      head_line = 1'b0;
      for (int unsigned j = 0; j < LD_PIPES; j++) begin
        if (j < r) begin
          ahead = ahead + BUDGET_W'(rq_want[j] && !rq_pf[j] && !rq_kept[j]);
        end
        if (j != r && rq_head[j] && rq_line[j] == rq_line[r]) begin
          head_line = 1'b1;
        end
      end
      keep = (i_head_fb_wait && !rq_head[r] && !head_line) ? BUDGET_W'(3) : BUDGET_W'(2);
      rq_kept[r] = rq_want[r] && !rq_pf[r] && BUDGET_W'(free_count) < keep + ahead;
    end
    rq_need   = rq_want & ~rq_kept;

    // A prefetch takes a buffer only while fewer than PF_FB_MAX are marked
    // and PF_FB_FREE stay free after every allocation of this cycle, and two
    // while the head load waits. Every demand ranks ahead of it, so the rank
    // counts them all.
    pf_keep   = (i_head_fb_wait && PF_FB_FREE < 2) ? BUDGET_W'(2) : BUDGET_W'(PF_FB_FREE);
    pf_allocs = '0;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      rq_rank[r] = '0;
      for (int unsigned j = 0; j < REQUESTERS; j++) begin
        rq_rank[r] = rq_rank[r] + 2'(rq_need[j] && rq_ahead[r][j]);
      end
      pf_budget[r] = BUDGET_W'(mark_count) + pf_allocs < BUDGET_W'(PF_FB_MAX) &&
          BUDGET_W'(free_count) >= pf_keep + BUDGET_W'(rq_rank[r]) + 1'b1;
      rq_alloc[r] = rq_need[r] && (!rq_pf[r] || pf_budget[r]) &&
          ((rq_rank[r] == 2'd0) ? alloc_avail[0] : (rq_rank[r] == 2'd1) ? alloc_avail[1] : 1'b0);
      pf_allocs = pf_allocs + BUDGET_W'(rq_alloc[r] && rq_pf[r]);

      rq_own_id[r] = (rq_rank[r] == 2'd0) ? alloc_id[0] : alloc_id[1];
      for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
        if (rq_match[r][f]) begin
          rq_own_id[r] = FB_W'(f);
        end
      end
    end

    // A prefetch may share the answer of a later demand, whose own answer
    // never depends on it
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      rq_ok[r]   = rq_valid[r] && (|rq_match[r] || rq_alloc[r]);
      rq_stop[r] = rq_wb_stop[r];
      rq_id[r]   = rq_own_id[r];
      for (int unsigned j = 0; j < REQUESTERS; j++) begin
        if (j != r && rq_share[r] && rq_share_src[r] == 2'(j)) begin
          rq_ok[r]   = |rq_match[j] || rq_alloc[j];
          rq_stop[r] = rq_wb_stop[j];
          rq_id[r]   = rq_own_id[j];
        end
      end
    end
  end

  // Answers
  always_comb begin
    o_pf_clear = '0;
    for (int unsigned r = 0; r < LD_PIPES; r++) begin
      o_ld_miss_rsp[r].ack       = rq_ok[r];
      o_ld_miss_rsp[r].full      = rq_valid[r] && !rq_ok[r] && !rq_stop[r];
      o_ld_miss_rsp[r].installed = rq_ok[r] && i_fb_installed[rq_id[r]];
      o_ld_miss_rsp[r].fb_id     = FB_ID_W'(rq_id[r]);
      o_ld_miss_rsp[r].wb_match  = rq_stop[r];
      o_ld_miss_rsp[r].pf_merge  = rq_pf_merge[r];
      if (rq_pf_merge[r]) begin
        o_pf_clear[rq_own_id[r]] = 1'b1;
      end
    end
  end

  assign o_own_ack          = rq_ok[OWN];
  assign o_own_fb_id        = FB_ID_W'(rq_id[OWN]);
  assign o_atomic_own_ack   = rq_ok[ATOMIC] && !i_fb_installed[rq_id[ATOMIC]];
  assign o_atomic_own_fb_id = FB_ID_W'(rq_id[ATOMIC]);

  // Turns: whichever of the two was served gives way next time
  always_comb begin
    atomic_first_nxt = atomic_first_r;
    if (o_atomic_own_ack) begin
      atomic_first_nxt = 1'b0;
    end else if (o_own_ack && rq_valid[ATOMIC]) begin
      atomic_first_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      atomic_first_r <= 1'b0;
    end else begin
      atomic_first_r <= atomic_first_nxt;
    end
  end

  // New buffers
  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      o_alloc[r]          = rq_alloc[r];
      o_alloc_id[r]       = rq_own_id[r];
      o_alloc_hold[r]     = rq_wb_hold[r];
      o_alloc_line[r]     = rq_line[r];
      o_alloc_op[r]       = L2_GETS;
      o_alloc_way[r]      = '0;
      o_alloc_prefetch[r] = rq_pf[r];
    end
    o_alloc_op[OWN]     = i_own_req.upgrade ? L2_UPGRADE : L2_GETM;
    o_alloc_way[OWN]    = i_own_req.way;
    o_alloc_op[ATOMIC]  = i_atomic_own_req.upgrade ? L2_UPGRADE : L2_GETM;
    o_alloc_way[ATOMIC] = i_atomic_own_req.way;
  end

`ifndef SYNTHESIS
  if (PF_FB_MAX < 1 || PF_FB_MAX > FILL_BUFFERS - 1) begin : g_bad_pf_max
    $error("sp_miss_unit_alloc: PF_FB_MAX %0d outside 1..%0d", PF_FB_MAX, FILL_BUFFERS - 1);
  end
  if (PF_FB_FREE < 1 || PF_FB_FREE > FILL_BUFFERS - PF_FB_MAX) begin : g_bad_pf_free
    $error(
        "sp_miss_unit_alloc: PF_FB_FREE %0d outside 1..%0d", PF_FB_FREE, FILL_BUFFERS - PF_FB_MAX
    );
  end

  // An Upgrade is asked only for a line that is not in the write-back buffer
  a_upgrade_not_in_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rq_alloc[OWN] && i_own_req.upgrade |-> !rq_wb_hold[OWN]);

  a_atomic_upgrade_not_in_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rq_alloc[ATOMIC] && i_atomic_own_req.upgrade |-> !rq_wb_hold[ATOMIC]);

  // Answers go only to requests
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_answer
    a_ok_needs_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_ok[r] |-> rq_valid[r]);
  end

  // A prefetch merges into nothing: it takes a free buffer of its own or
  // names one of its line, and never clears a mark
  for (genvar r = 0; r < LD_PIPES; r++) begin : g_prefetch
    a_prefetch_alloc_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rq_alloc[r] && rq_pf[r] |-> i_fb_free[rq_own_id[r]]);

    a_prefetch_not_merge :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rq_pf[r] |-> !o_ld_miss_rsp[r].pf_merge);

    a_prefetch_answer_own_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rq_pf[r] && rq_ok[r] && !rq_alloc[r] |->
        (i_fb_live[rq_id[r]] && i_fb_line[rq_id[r]] == rq_line[r]) || rq_share[r]);

    a_answer_one_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_valid[r] |-> $onehot(
        {o_ld_miss_rsp[r].ack, o_ld_miss_rsp[r].full, o_ld_miss_rsp[r].wb_match}
    ));

    a_wb_match_prefetch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ld_miss_rsp[r].wb_match |-> rq_pf[r]);
  end

  // The loads and prefetches that take a buffer leave one free, and two
  // while the head load waits for one, unless the head is served in the
  // same cycle
  int unsigned load_allocs;
  int unsigned own_allocs;
  logic        other_alloc;
  logic        head_served;

  always_comb begin
    load_allocs = 0;
    other_alloc = 1'b0;
    head_served = 1'b0;
    for (int unsigned r = 0; r < LD_PIPES; r++) begin
      load_allocs += int'(rq_alloc[r]);
      other_alloc = other_alloc || (rq_alloc[r] && !rq_head[r]);
      head_served = head_served || (rq_head[r] && rq_ok[r]);
    end
    own_allocs = int'(rq_alloc[OWN]) + int'(rq_alloc[ATOMIC]);
  end

  a_last_buffer_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_allocs != 0 |-> int'(free_count) > load_allocs + own_allocs);

  a_head_buffer_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_fb_wait && other_alloc && !head_served |->
      int'(free_count) > load_allocs + own_allocs + 1);

  // No load takes a buffer in a cycle in which the drain or the atomics unit
  // is refused one
  a_own_not_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rq_want[OWN] && !rq_alloc[OWN]) || (rq_want[ATOMIC] && !rq_alloc[ATOMIC]) |->
      load_allocs == 0);

  // A load held back is answered full
  for (genvar r = 0; r < LD_PIPES; r++) begin : g_kept
    a_kept_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rq_kept[r] && !rq_share[r] |-> o_ld_miss_rsp[r].full);
  end

  // Two new buffers a cycle at most, and never the same one twice
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_alloc
    for (genvar j = r + 1; j < REQUESTERS; j++) begin : g_pair
      a_alloc_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          rq_alloc[r] && rq_alloc[j] |-> rq_own_id[r] != rq_own_id[j]);
    end
  end
`endif

endmodule
