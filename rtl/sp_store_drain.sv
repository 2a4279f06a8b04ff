// Write-combine buffer between the committed stores and the line pipe
//
// Up to two committed stores a cycle merge into line-sized entries, and each
// entry later drains into the line pipe as one masked line write. There is at
// most one open entry per line, so a store half either merges into that one or
// allocates a new entry that drains after every older entry of the line. A
// release opens an entry of its own that drains after every older entry and
// closes every open entry, so younger stores merge only into the release's
// entry or newer ones, which wait for the release's predecessors. When a drain
// finds the line without ownership, we ask the miss unit for it, wait until its
// fill buffer is done and send the drain again.
module sp_store_drain
  import sp_lsu_pkg::*;
#(
    parameter int unsigned WC_ENTRIES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Committed stores
    input  drain_store_t [1:0] i_store,
    output logic         [1:0] o_store_ready,
    output drain_slot_t  [1:0] o_store_slot,

    // Line pipe
    output drain_req_t o_dc_req,
    input  logic       i_dc_ready,
    input  drain_rsp_t i_dc_rsp,
    input  logic       i_dc_done_valid,
    input  wc_id_t     i_dc_done_id,

    // Ownership
    output own_req_t              o_own_req,
    input  logic                  i_own_ack,
    input  fb_id_t                i_own_fb_id,
    input  logic     [FB_MAX-1:0] i_fb_busy,

    // Drained entries
    output logic [WC_MAX-1:0] o_wc_done
);

  localparam int unsigned HALVES = 4;
  localparam int unsigned WORD_IDX_W = 3;
  localparam int unsigned OPEN_CNT_W = 4;
  localparam int unsigned FREE_CNT_W = $clog2(WC_ENTRIES + 1);
  localparam int unsigned ENTRY_W = $clog2(WC_ENTRIES);

  // An entry that has been open this many cycles drains once it misses a
  // cycle of merges, even with the buffer far from full.
  localparam logic [OPEN_CNT_W-1:0] HOLD_CYCLES = OPEN_CNT_W'(4);

  // An open entry this old takes no more merges, so a store loop to one line
  // cannot keep it open forever.
  localparam logic [OPEN_CNT_W-1:0] OPEN_CYCLES_MAX = '1;

  // Below this many free entries, open entries drain as soon as they are idle
  localparam int unsigned FREE_LOW = 3;

  typedef enum logic [2:0] {
    WC_FREE   = 3'd0,
    WC_OPEN   = 3'd1,
    WC_CLOSED = 3'd2,
    WC_ISSUE  = 3'd3,
    WC_WRITE  = 3'd4,
    WC_FILL   = 3'd6,
    WC_DONE   = 3'd7
  } wc_state_e;

  typedef logic [WC_ENTRIES-1:0] wc_vec_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  // Entry state
  wc_state_e  [WC_ENTRIES-1:0]                 state_r;
  wc_state_e  [WC_ENTRIES-1:0]                 state_nxt;
  line_addr_t [WC_ENTRIES-1:0]                 line_r;
  line_addr_t [WC_ENTRIES-1:0]                 line_nxt;
  line_mask_t [WC_ENTRIES-1:0]                 mask_r;
  line_mask_t [WC_ENTRIES-1:0]                 mask_nxt;
  line_data_t [WC_ENTRIES-1:0]                 data_r;
  line_data_t [WC_ENTRIES-1:0]                 data_nxt;
  logic       [WC_ENTRIES-1:0][OPEN_CNT_W-1:0] open_cnt_r;
  logic       [WC_ENTRIES-1:0][OPEN_CNT_W-1:0] open_cnt_nxt;
  fb_id_t     [WC_ENTRIES-1:0]                 fb_r;
  fb_id_t     [WC_ENTRIES-1:0]                 fb_nxt;

  // older_r[i][j]: entry j was allocated before entry i. wait_r[i][j]: entry i
  // may not drain before entry j is freed.
  wc_vec_t    [WC_ENTRIES-1:0]                 older_r;
  wc_vec_t    [WC_ENTRIES-1:0]                 older_nxt;
  wc_vec_t    [WC_ENTRIES-1:0]                 wait_r;
  wc_vec_t    [WC_ENTRIES-1:0]                 wait_nxt;

  // Entry opened by a release
  wc_vec_t                                     release_r;
  wc_vec_t                                     release_nxt;

  // Drain request register
  logic                                        req_valid_r;
  logic                                        req_valid_nxt;
  entry_t                                      req_id_r;
  entry_t                                      req_id_nxt;

  // Store halves, in program order
  logic       [    HALVES-1:0]                 half_valid;
  logic       [    HALVES-1:0]                 half_release;
  line_addr_t [    HALVES-1:0]                 half_line;
  logic       [    HALVES-1:0][WORD_IDX_W-1:0] half_word;
  byte_mask_t [    HALVES-1:0]                 half_mask;
  xdata_t     [    HALVES-1:0]                 half_data;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      half_valid[2*k]     = i_store[k].valid;
      half_valid[2*k+1]   = i_store[k].valid && i_store[k].split;
      half_release[2*k]   = i_store[k].release_store;
      half_release[2*k+1] = i_store[k].release_store;
      half_line[2*k]      = i_store[k].word_addr0[WORD_ADDR_W-1:WORD_IDX_W];
      half_line[2*k+1]    = i_store[k].word_addr1[WORD_ADDR_W-1:WORD_IDX_W];
      half_word[2*k]      = i_store[k].word_addr0[WORD_IDX_W-1:0];
      half_word[2*k+1]    = i_store[k].word_addr1[WORD_IDX_W-1:0];
      half_mask[2*k]      = i_store[k].mask0;
      half_mask[2*k+1]    = i_store[k].mask1;
      half_data[2*k]      = i_store[k].data0;
      half_data[2*k+1]    = i_store[k].data1;
    end
  end

  // Entry classes
  wc_vec_t free_now;
  wc_vec_t done_now;
  wc_vec_t live;
  wc_vec_t mergeable;
  logic [FREE_CNT_W-1:0] free_count;

  always_comb begin
    free_count = '0;
    for (int unsigned e = 0; e < WC_ENTRIES; e++) begin
      done_now[e]  = i_dc_done_valid && (i_dc_done_id == WC_ID_W'(e));
      free_now[e]  = (state_r[e] == WC_FREE) || done_now[e];
      live[e]      = !free_now[e];
      mergeable[e] = (state_r[e] == WC_OPEN) && (open_cnt_r[e] != OPEN_CYCLES_MAX);
      free_count   = free_count + FREE_CNT_W'(state_r[e] == WC_FREE);
    end
  end

  // A release taken now comes first of the pair, so every live entry is older
  // than it and the store behind it may not merge into one of them
  logic release_now;

  assign release_now = i_store[0].valid && i_store[0].release_store;

  // Entries older than an undrained release, which newer entries wait for
  wc_vec_t release_pred;

  always_comb begin
    release_pred = '0;
    for (int unsigned e = 0; e < WC_ENTRIES; e++) begin
      if (release_r[e] && state_r[e] != WC_FREE) release_pred = release_pred | wait_r[e];
    end
  end

  // Line matches against entries and against earlier halves
  logic    [HALVES-1:0][WC_ENTRIES-1:0] line_eq;
  logic    [HALVES-1:0][WC_ENTRIES-1:0] merge_hit;
  logic    [HALVES-1:0]                 join_valid;
  logic    [HALVES-1:0][           1:0] join_src;
  wc_vec_t                              hit_any;

  always_comb begin
    hit_any = '0;
    for (int unsigned q = 0; q < HALVES; q++) begin
      for (int unsigned e = 0; e < WC_ENTRIES; e++) begin
        line_eq[q][e] = line_r[e] == half_line[q];
        merge_hit[q][e] = half_valid[q] && !half_release[q] && mergeable[e] && line_eq[q][e] &&
            !(q >= 2 && release_now);
      end
      hit_any = hit_any | merge_hit[q];

      // Every earlier half of the same line has one target, so take the first
      join_valid[q] = 1'b0;
      join_src[q] = '0;
      for (int j = int'(q) - 1; j >= 0; j--) begin
        if (half_valid[j] && half_line[j] == half_line[q]) begin
          join_valid[q] = 1'b1;
          join_src[q]   = 2'(j);
        end
      end
    end
  end

  // Free entries for up to two allocations: the lowest and the highest
  entry_t alloc_id[2];
  logic alloc_avail[2];

  always_comb begin
    alloc_id[0]    = '0;
    alloc_id[1]    = '0;
    alloc_avail[0] = 1'b0;
    alloc_avail[1] = 1'b0;
    for (int e = WC_ENTRIES - 1; e >= 0; e--) begin
      if (free_now[e]) begin
        alloc_id[0]    = ENTRY_W'(e);
        alloc_avail[0] = 1'b1;
      end
    end
    for (int unsigned e = 0; e < WC_ENTRIES; e++) begin
      if (free_now[e]) begin
        alloc_id[1] = ENTRY_W'(e);
      end
    end
    alloc_avail[1] = alloc_avail[0] && (alloc_id[1] != alloc_id[0]);
  end

  // Allocation needs and store acceptance
  logic [HALVES-1:0]      need_alloc;
  logic [HALVES-1:0][1:0] alloc_rank;
  logic [       2:0]      allocs_first;
  logic [       2:0]      allocs_both;
  logic [       2:0]      allocs_avail;
  logic [       1:0]      store_take;
  logic [HALVES-1:0]      half_take;

  always_comb begin
    for (int unsigned q = 0; q < HALVES; q++) begin
      need_alloc[q] = half_valid[q] && !join_valid[q] && !(|merge_hit[q]);
    end

    for (int unsigned q = 0; q < HALVES; q++) begin
      alloc_rank[q] = '0;
      for (int unsigned j = 0; j < q; j++) begin
        alloc_rank[q] = alloc_rank[q] + 2'(need_alloc[j]);
      end
    end

    allocs_first = 3'(need_alloc[0]) + 3'(need_alloc[1]);
    allocs_both = allocs_first + 3'(need_alloc[2]) + 3'(need_alloc[3]);
    allocs_avail = 3'(alloc_avail[0]) + 3'(alloc_avail[1]);

    // A release store enters only as the first of the pair, so its halves
    // never meet an entry opened by an older store of the same cycle.
    store_take[0] = i_store[0].valid && (allocs_first <= allocs_avail);
    store_take[1] = store_take[0] && i_store[1].valid && !i_store[1].release_store
        && (allocs_both <= allocs_avail);

    for (int unsigned q = 0; q < HALVES; q++) begin
      half_take[q] = half_valid[q] && store_take[q/2];
    end
  end

  assign o_store_ready = store_take;

  // Target entry of each half
  entry_t [HALVES-1:0] target;
  entry_t [HALVES-1:0] own_target;

  always_comb begin
    for (int unsigned q = 0; q < HALVES; q++) begin
      own_target[q] = alloc_rank[q] == 2'd0 ? alloc_id[0] : alloc_id[1];
      for (int unsigned e = 0; e < WC_ENTRIES; e++) begin
        if (merge_hit[q][e]) begin
          own_target[q] = ENTRY_W'(e);
        end
      end
    end

    for (int unsigned q = 0; q < HALVES; q++) begin
      target[q] = join_valid[q] ? own_target[join_src[q]] : own_target[q];
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      o_store_slot[k].wc0 = WC_ID_W'(target[2*k]);
      o_store_slot[k].wc1 = WC_ID_W'(target[2*k+1]);
    end
  end

  // New entries: their line, the entries they drain after, release flag
  logic       [1:0] alloc_use;
  line_addr_t [1:0] alloc_line;
  logic       [1:0] alloc_release;
  logic       [1:0] alloc_behind;
  wc_vec_t    [1:0] alloc_same_line;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      alloc_use[s]       = 1'b0;
      alloc_line[s]      = '0;
      alloc_release[s]   = 1'b0;
      alloc_behind[s]    = 1'b0;
      alloc_same_line[s] = '0;
      for (int unsigned q = 0; q < HALVES; q++) begin
        if (half_take[q] && need_alloc[q] && alloc_rank[q] == 2'(s)) begin
          alloc_use[s]       = 1'b1;
          alloc_line[s]      = half_line[q];
          alloc_release[s]   = half_release[q];
          alloc_behind[s]    = q >= 2 && release_now;
          alloc_same_line[s] = line_eq[q];
        end
      end
    end
  end

  // Drain pick: the oldest entry that may go, when the request register frees
  logic    free_low;
  logic    req_accept;
  logic    pick_ok;
  wc_vec_t drain_cand;
  wc_vec_t drain_pick;
  entry_t  drain_pick_id;

  assign free_low   = free_count < FREE_CNT_W'(FREE_LOW);
  assign req_accept = req_valid_r && i_dc_ready;
  assign pick_ok    = !req_valid_r || i_dc_ready;

  always_comb begin
    for (int unsigned e = 0; e < WC_ENTRIES; e++) begin
      drain_cand[e] = !(|wait_r[e]) && ((state_r[e] == WC_CLOSED) ||
          ((state_r[e] == WC_OPEN) && !hit_any[e] &&
           (!mergeable[e] || free_low || !i_store[0].valid || open_cnt_r[e] >= HOLD_CYCLES)));
    end

    drain_pick_id = '0;
    for (int unsigned e = 0; e < WC_ENTRIES; e++) begin
      drain_pick[e] = pick_ok && drain_cand[e] && !(|(drain_cand & older_r[e]));
      drain_pick_id = drain_pick_id | (drain_pick[e] ? ENTRY_W'(e) : '0);
    end
  end

  always_comb begin
    req_valid_nxt = req_valid_r && !i_dc_ready;
    req_id_nxt    = req_id_r;
    if (|drain_pick) begin
      req_valid_nxt = 1'b1;
      req_id_nxt    = drain_pick_id;
    end
  end

  assign o_dc_req.valid = req_valid_r;
  assign o_dc_req.wc_id = WC_ID_W'(req_id_r);
  assign o_dc_req.line  = line_r[req_id_r];
  assign o_dc_req.mask  = mask_r[req_id_r];
  assign o_dc_req.data  = data_r[req_id_r];

  // Ownership request, in the cycle of the line pipe's answer. Asking later
  // would race a fill of the same line that installs after the lookup and
  // frees its buffer, and then a Get would go out for a line already held.
  // An answer the miss unit cannot take sends the entry back for a new lookup.
  logic own_need;

  assign own_need = i_dc_rsp.valid &&
      (i_dc_rsp.result == DRAIN_NEED_GETM || i_dc_rsp.result == DRAIN_NEED_UPGRADE);

  // The payload is gated with the valid, so it is known whatever the line
  // pipe's idle answer holds
  assign o_own_req.valid = own_need;
  assign o_own_req.line = own_need ? line_r[ENTRY_W'(i_dc_rsp.wc_id)] : '0;
  assign o_own_req.upgrade = own_need && i_dc_rsp.result == DRAIN_NEED_UPGRADE;
  assign o_own_req.way = own_need ? i_dc_rsp.way : '0;

  // Entry updates
  always_comb begin
    state_nxt    = state_r;
    line_nxt     = line_r;
    mask_nxt     = mask_r;
    data_nxt     = data_r;
    open_cnt_nxt = open_cnt_r;
    fb_nxt       = fb_r;
    older_nxt    = older_r;
    wait_nxt     = wait_r;
    release_nxt  = release_r;

    for (int unsigned e = 0; e < WC_ENTRIES; e++) begin
      // Open time
      if (state_r[e] == WC_OPEN && open_cnt_r[e] != OPEN_CYCLES_MAX) begin
        open_cnt_nxt[e] = open_cnt_r[e] + 1'b1;
      end

      // Line pipe answers
      if (i_dc_rsp.valid && i_dc_rsp.wc_id == WC_ID_W'(e)) begin
        if (i_dc_rsp.result == DRAIN_WRITTEN) begin
          state_nxt[e] = WC_DONE;
        end else begin
          state_nxt[e] = i_own_ack ? WC_FILL : WC_CLOSED;
          fb_nxt[e]    = i_own_fb_id;
        end
      end

      // Ownership
      if (state_r[e] == WC_FILL && !i_fb_busy[fb_r[e]]) begin
        state_nxt[e] = WC_CLOSED;
      end

      // Request register
      if (req_accept && req_id_r == ENTRY_W'(e)) begin
        state_nxt[e] = WC_WRITE;
      end
      if (drain_pick[e]) begin
        state_nxt[e] = WC_ISSUE;
      end

      // A new entry of a line closes the older open one, and a release
      // closes every open entry
      for (int unsigned s = 0; s < 2; s++) begin
        if (alloc_use[s] && alloc_same_line[s][e] && mergeable[e] && !drain_pick[e]) begin
          state_nxt[e] = WC_CLOSED;
        end
      end
      if (release_now && store_take[0] && state_r[e] == WC_OPEN && !drain_pick[e]) begin
        state_nxt[e] = WC_CLOSED;
      end

      // Freed entries drop out of every order vector
      if (done_now[e]) begin
        state_nxt[e]   = WC_FREE;
        release_nxt[e] = 1'b0;
      end
      for (int unsigned i = 0; i < WC_ENTRIES; i++) begin
        if (done_now[e]) begin
          older_nxt[i][e] = 1'b0;
          wait_nxt[i][e]  = 1'b0;
        end
      end
    end

    // Allocation
    for (int unsigned s = 0; s < 2; s++) begin
      if (alloc_use[s]) begin
        state_nxt[alloc_id[s]]    = WC_OPEN;
        line_nxt[alloc_id[s]]     = alloc_line[s];
        mask_nxt[alloc_id[s]]     = '0;
        open_cnt_nxt[alloc_id[s]] = '0;
        older_nxt[alloc_id[s]]    = live;
        release_nxt[alloc_id[s]]  = alloc_release[s];
        if (alloc_release[s] || alloc_behind[s]) begin
          wait_nxt[alloc_id[s]] = live;
        end else begin
          wait_nxt[alloc_id[s]] = live & (alloc_same_line[s] | release_pred);
        end
      end
    end
    if (alloc_use[0] && alloc_use[1]) begin
      older_nxt[alloc_id[1]][alloc_id[0]] = 1'b1;
      if (alloc_release[1]) begin
        wait_nxt[alloc_id[1]][alloc_id[0]] = 1'b1;
      end
    end

    // Merge bytes, later halves over earlier ones
    for (int unsigned q = 0; q < HALVES; q++) begin
      if (half_take[q]) begin
        for (int unsigned b = 0; b < WORD_BYTES; b++) begin
          if (half_mask[q][b]) begin
            mask_nxt[target[q]][WORD_BYTES*half_word[q]+b]        = 1'b1;
            data_nxt[target[q]][8*(WORD_BYTES*half_word[q]+b)+:8] = half_data[q][8*b+:8];
          end
        end
      end
    end
  end

  // Drained entries, to the store queue
  always_comb begin
    o_wc_done = '0;
    o_wc_done[WC_ENTRIES-1:0] = done_now;
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned e = 0; e < WC_ENTRIES; e++) begin
        state_r[e] <= WC_FREE;
      end
      older_r     <= '0;
      wait_r      <= '0;
      release_r   <= '0;
      open_cnt_r  <= '0;
      req_valid_r <= 1'b0;
      req_id_r    <= '0;
      line_r      <= '0;
    end else begin
      state_r     <= state_nxt;
      older_r     <= older_nxt;
      wait_r      <= wait_nxt;
      release_r   <= release_nxt;
      open_cnt_r  <= open_cnt_nxt;
      req_valid_r <= req_valid_nxt;
      req_id_r    <= req_id_nxt;
      line_r      <= line_nxt;
    end
  end

  // Payload and per-entry fields, meaningful only while the entry is live.
  // The line is reset, because the miss unit and the line pipe compare it
  // before their valids gate the result, and a netlist started from unknown
  // values would carry that into their valids.
  always_ff @(posedge i_clk) begin
    mask_r <= mask_nxt;
    data_r <= data_nxt;
    fb_r   <= fb_nxt;
  end

`ifndef SYNTHESIS
  if (WC_ENTRIES < 2 || WC_ENTRIES > WC_MAX) begin : g_bad_entries
    $error("sp_store_drain: WC_ENTRIES %0d outside 2..%0d", WC_ENTRIES, WC_MAX);
  end

  // Store handshake
  a_store_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_store[1].valid |-> i_store[0].valid);

  a_ready_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_store_ready[1] |-> o_store_ready[0]);

  a_ready_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_store_ready & ~{i_store[1].valid, i_store[0].valid}) == '0);

  // Line pipe handshake
  logic req_stall;

  assign req_stall = req_valid_r && !i_dc_ready;

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_stall |=> req_valid_r);

  a_req_id_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_stall |=> $stable(req_id_r));

  a_req_entry_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dc_req.valid |-> state_r[req_id_r] == WC_ISSUE);

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dc_rsp.valid |-> {1'b0, i_dc_rsp.wc_id} < (WC_ID_W + 1)'(WC_ENTRIES) &&
      state_r[ENTRY_W'(i_dc_rsp.wc_id)] == WC_WRITE);

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dc_done_valid |-> {1'b0, i_dc_done_id} < (WC_ID_W + 1)'(WC_ENTRIES) &&
      (state_r[ENTRY_W'(i_dc_done_id)] == WC_DONE || state_r[ENTRY_W'(i_dc_done_id)] == WC_WRITE));

  // At most one open entry per line
  for (genvar i = 0; i < WC_ENTRIES; i++) begin : g_one_open
    for (genvar j = i + 1; j < WC_ENTRIES; j++) begin : g_pair
      a_one_open_per_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(mergeable[i] && mergeable[j] && line_r[i] == line_r[j]));
    end
  end

  // Order vectors name only live, older entries
  for (genvar i = 0; i < WC_ENTRIES; i++) begin : g_order
    a_wait_subset_older :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (wait_r[i] & ~older_r[i]) == '0);

    a_older_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[i] != WC_FREE |-> (older_r[i] & ~live & ~done_now) == '0);

    a_older_antisymmetric :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !older_r[i][i]);
  end

  // Quiet outputs after reset
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_dc_req.valid && !o_own_req.valid &&
      o_wc_done == '0);
`endif

endmodule
