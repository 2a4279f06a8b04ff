// Store-to-load forwarding select for one load pipe.
//
// Stage 2 compares the load word against both word addresses of every entry
// and keeps, per load byte, the vector of older entries that write it. Stage 3
// picks the youngest writer inside each group of eight entries and captures its
// data byte, and stage 4 picks the youngest group and builds the response.
// Older entries come in two runs (the current lap below the load's position and
// the previous lap at or above it), and any hit in the current lap wins.
module sp_store_queue_fwd
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SQ_ENTRIES = 56
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entry state
    input logic       [SQ_ENTRIES-1:0] i_valid,
    input logic       [SQ_ENTRIES-1:0] i_wrap,
    input logic       [SQ_ENTRIES-1:0] i_atomic,
    input logic       [SQ_ENTRIES-1:0] i_live0,
    input word_addr_t                  i_word0     [SQ_ENTRIES],
    input byte_mask_t                  i_mask0     [SQ_ENTRIES],
    input logic       [SQ_ENTRIES-1:0] i_live1,
    input word_addr_t                  i_word1     [SQ_ENTRIES],
    input byte_mask_t                  i_mask1     [SQ_ENTRIES],
    input logic       [SQ_ENTRIES-1:0] i_data_ready,
    input xdata_t                      i_data      [SQ_ENTRIES],

    // Load side
    input  fwd_req_t i_req,
    output logic     o_hit,
    output fwd_rsp_t o_rsp
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned GROUPS = (SQ_ENTRIES + GROUP - 1) / GROUP;
  localparam int unsigned SLOTS = GROUPS * GROUP;
  localparam int unsigned GROUP_IDX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  typedef logic [SLOTS-1:0] entry_vec_t;
  typedef logic [GROUP-1:0] group_vec_t;

  localparam int unsigned SLOT_W = GROUP_IDX_W + GROUP_W;

  function automatic logic [SQ_IDX_W-1:0] queue_index(logic [SLOT_W-1:0] slot);
    logic [SQ_IDX_W-1:0] index;
    index = '0;
    index[SLOT_W-1:0] = slot;
    return index;
  endfunction

  // Highest set bit of a group vector
  function automatic logic [GROUP_W-1:0] top_bit(group_vec_t vec);
    logic [GROUP_W-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < GROUP; i++) begin
      if (vec[i]) index = GROUP_W'(i);
    end
    return index;
  endfunction

  function automatic logic [GROUP_IDX_W-1:0] top_group(logic [GROUPS-1:0] vec);
    logic [GROUP_IDX_W-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < GROUPS; i++) begin
      if (vec[i]) index = GROUP_IDX_W'(i);
    end
    return index;
  endfunction

  // Entries below an index: the current lap of a load at that position
  function automatic entry_vec_t below(logic [SQ_IDX_W-1:0] index);
    entry_vec_t vec;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      vec[i] = (SQ_IDX_W'(i) < index);
    end
    return vec;
  endfunction

  //--------------------------------------------------------------------
  // Stage 2: per-byte writer vectors
  //--------------------------------------------------------------------

  entry_vec_t lap_now;
  entry_vec_t older;
  entry_vec_t writes_nxt[WORD_BYTES];
  entry_vec_t writes_r[WORD_BYTES];
  sq_pos_t req_pos_r;
  sq_pos_t req_pos_nxt;
  logic hit_r;
  logic hit_nxt;

  assign lap_now = below(i_req.sq_pos.idx);

  // An entry one full queue behind the load shares its index and has the
  // other wrap bit, so the previous lap includes the load's own index.
  always_comb begin
    older = '0;
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      older[i] = i_valid[i] && ((i_wrap[i] == i_req.sq_pos.wrap) ? lap_now[i] : !lap_now[i]);
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < WORD_BYTES; b++) writes_nxt[b] = '0;
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      logic match0;
      logic match1;
      match0 = older[i] && i_live0[i] && (i_word0[i] == i_req.word_addr);
      match1 = older[i] && i_live1[i] && (i_word1[i] == i_req.word_addr);
      for (int unsigned b = 0; b < WORD_BYTES; b++) begin
        writes_nxt[b][i] = i_req.valid && i_req.mask[b] &&
            ((match0 && i_mask0[i][b]) || (match1 && i_mask1[i][b]));
      end
    end
  end

  always_comb begin
    hit_nxt = 1'b0;
    for (int unsigned b = 0; b < WORD_BYTES; b++) hit_nxt = hit_nxt || (writes_nxt[b] != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r    <= 1'b0;
      writes_r <= '{default: '0};
    end else begin
      hit_r    <= hit_nxt;
      writes_r <= writes_nxt;
    end
  end

  assign req_pos_nxt = i_req.sq_pos;

  always_ff @(posedge i_clk) begin
    req_pos_r <= req_pos_nxt;
  end

  assign o_hit = hit_r;

  //--------------------------------------------------------------------
  // Stage 3: youngest writer within each group
  //--------------------------------------------------------------------

  typedef struct packed {
    logic               any_now;
    logic               any_prev;
    logic [GROUP_W-1:0] index;
    logic               ready;
    logic               atomic;
    logic [7:0]         data;
  } group_pick_t;

  entry_vec_t lap_now_r;
  group_pick_t pick_nxt[GROUPS][WORD_BYTES];
  group_pick_t pick_r[GROUPS][WORD_BYTES];
  entry_vec_t ready_pad;
  entry_vec_t atomic_pad;
  xdata_t data_pad[SLOTS];

  assign lap_now_r = below(req_pos_r.idx);

  always_comb begin
    ready_pad  = '0;
    atomic_pad = '0;
    for (int unsigned i = 0; i < SLOTS; i++) data_pad[i] = '0;
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      ready_pad[i]  = i_data_ready[i];
      atomic_pad[i] = i_atomic[i];
      data_pad[i]   = i_data[i];
    end
  end

  // Data and readiness are sampled here rather than in stage 4, because an
  // entry that drains after stage 2 may be freed and reused by then.
  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned b = 0; b < WORD_BYTES; b++) begin
        group_vec_t now;
        group_vec_t prev;
        logic [GROUP_W-1:0] index;
        logic [SLOT_W-1:0] slot;
        now = writes_r[b][g*GROUP+:GROUP] & lap_now_r[g*GROUP+:GROUP];
        prev = writes_r[b][g*GROUP+:GROUP] & ~lap_now_r[g*GROUP+:GROUP];
        index = (|now) ? top_bit(now) : top_bit(prev);
        slot = {GROUP_IDX_W'(g), index};
        pick_nxt[g][b].any_now = |now;
        pick_nxt[g][b].any_prev = |prev;
        pick_nxt[g][b].index = index;
        pick_nxt[g][b].ready = ready_pad[slot];
        pick_nxt[g][b].atomic = atomic_pad[slot];
        pick_nxt[g][b].data = data_pad[slot][8*b+:8];
      end
    end
  end

  logic load_wrap_r;
  logic load_wrap_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r <= '{default: '0};
    end else begin
      pick_r <= pick_nxt;
    end
  end

  assign load_wrap_nxt = req_pos_r.wrap;

  always_ff @(posedge i_clk) begin
    load_wrap_r <= load_wrap_nxt;
  end

  //--------------------------------------------------------------------
  // Stage 4: youngest group and the response
  //--------------------------------------------------------------------

  // Age key of a byte's writer: previous lap first, then by index
  localparam int unsigned KEY_W = 1 + SLOT_W;

  logic [WORD_BYTES-1:0] byte_store;
  logic [WORD_BYTES-1:0] byte_ready;
  logic [WORD_BYTES-1:0] byte_atomic;
  logic [WORD_BYTES-1:0] byte_now;
  logic [WORD_BYTES-1:0][SLOT_W-1:0] byte_slot;
  xdata_t byte_data;

  always_comb begin
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      logic [GROUPS-1:0] any_now;
      logic [GROUPS-1:0] any_prev;
      logic [GROUPS-1:0] candidates;
      logic [GROUP_IDX_W-1:0] group;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        any_now[g]  = pick_r[g][b].any_now;
        any_prev[g] = pick_r[g][b].any_prev;
      end
      candidates = (|any_now) ? any_now : any_prev;
      group = top_group(candidates);
      byte_now[b] = |any_now;
      byte_store[b] = |candidates;
      byte_ready[b] = pick_r[group][b].ready;
      byte_atomic[b] = pick_r[group][b].atomic;
      byte_slot[b] = {group, pick_r[group][b].index};
      byte_data[8*b+:8] = pick_r[group][b].data;
    end
  end

  logic [WORD_BYTES-1:0] byte_fwd;
  logic [WORD_BYTES-1:0] byte_wait;
  logic [WORD_BYTES-1:0] byte_hold;

  assign byte_fwd  = byte_store & byte_ready & ~byte_atomic;
  assign byte_wait = byte_store & ~byte_ready & ~byte_atomic;
  assign byte_hold = byte_store & byte_atomic;

  // Entry to wait on: the writer of the lowest held byte, because the load
  // pipe sleeps on an atomic first, else that of the lowest waiting byte
  logic [WORD_BYTES-1:0] wait_bytes;
  logic [SLOT_W-1:0] wait_slot;

  assign wait_bytes = (|byte_hold) ? byte_hold : byte_wait;

  always_comb begin
    wait_slot = '0;
    for (int i = WORD_BYTES - 1; i >= 0; i--) begin
      if (wait_bytes[i]) wait_slot = byte_slot[i];
    end
  end

  // Oldest supplying store: the smallest age key, reduced in pairs so the
  // path is three compares deep
  logic [KEY_W-1:0] key_byte[WORD_BYTES];
  logic [KEY_W-1:0] key_pair[WORD_BYTES/2];
  logic [KEY_W-1:0] key_quad[WORD_BYTES/4];
  logic [KEY_W-1:0] oldest_key;

  function automatic logic [KEY_W-1:0] min_key(logic [KEY_W-1:0] a, logic [KEY_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  always_comb begin
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      key_byte[b] = byte_fwd[b] ? {byte_now[b], byte_slot[b]} : '1;
    end
    for (int unsigned b = 0; b < WORD_BYTES / 2; b++) begin
      key_pair[b] = min_key(key_byte[2*b], key_byte[2*b+1]);
    end
    for (int unsigned b = 0; b < WORD_BYTES / 4; b++) begin
      key_quad[b] = min_key(key_pair[2*b], key_pair[2*b+1]);
    end
    oldest_key = min_key(key_quad[0], key_quad[1]);
  end

  always_comb begin
    o_rsp = '0;
    o_rsp.fwd_mask = byte_fwd;
    o_rsp.fwd_data = byte_data;
    o_rsp.wait_data = |byte_wait;
    o_rsp.wait_atomic = |byte_hold;
    o_rsp.wait_idx = queue_index(wait_slot);
    o_rsp.any_store = |byte_store;
    o_rsp.src_oldest.idx = queue_index(oldest_key[KEY_W-2:0]);
    o_rsp.src_oldest.wrap = oldest_key[KEY_W-1] ? load_wrap_r : !load_wrap_r;
  end

`ifndef SYNTHESIS
  // Reported entries lie inside the queue
  a_group_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp.wait_data || o_rsp.wait_atomic |-> int'(o_rsp.wait_idx) < SQ_ENTRIES);
  a_src_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |byte_fwd |-> int'(o_rsp.src_oldest.idx) < SQ_ENTRIES);

  // Cover point of the test plan: one half takes bytes from two stores
  logic two_stores;

  always_comb begin
    two_stores = 1'b0;
    for (int unsigned a = 0; a < WORD_BYTES; a++) begin
      for (int unsigned b = 0; b < WORD_BYTES; b++) begin
        if (byte_fwd[a] && byte_fwd[b] && byte_slot[a] != byte_slot[b]) two_stores = 1'b1;
      end
    end
  end

  c_fwd_two_stores :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) two_stores);
`endif

endmodule
