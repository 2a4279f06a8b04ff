// Stride prefetcher table: training and frontier advance
//
// Each entry tracks one load PC hash: its last trained address and age, a
// stride, a 2-bit confidence, and a frontier kept as its lead over the last
// address. Training takes two cycles: stage A finds the entry and the deltas,
// stage B updates stride, confidence and frontier and writes the entry. Two
// loads of one entry in one cycle are applied in age order within stage B.
// Every cycle one eligible entry, picked round-robin from registered
// eligibility, moves its frontier one step and hands the line to the queue.
// A load of a new PC that missed takes the first free entry, or else the
// entry at a replacement pointer that moves on with every replacement.
module sp_prefetch_table
  import sp_lsu_pkg::*;
#(
    parameter int unsigned LD_PIPES = 2,
    parameter int unsigned PF_ENTRIES = 16,
    parameter int unsigned PF_DEPTH = 8,
    localparam int unsigned ENTRY_W = $clog2(PF_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_advance_enable,
    input logic i_xlate_en,

    input age_t i_retire_age,
    input logic i_flush_valid,
    input age_t i_flush_age,

    input pf_train_t [LD_PIPES-1:0] i_train,

    input  logic                  i_queue_room,
    output logic                  o_advance_valid,
    output va_line_t              o_advance_line,
    output logic    [ENTRY_W-1:0] o_advance_src,

    input logic [PF_ENTRIES-1:0] i_hold,
    input logic [PF_ENTRIES-1:0] i_stop,
    input logic [     VPN_W-1:0] i_stop_vpn
);

  localparam int unsigned STRIDE_W = 17;
  localparam int unsigned LEAD_W = 24;
  localparam int unsigned AHEAD_W = $clog2(PF_DEPTH + 1);
  localparam int unsigned DELTA_W = VA_W + 1;
  localparam int signed STRIDE_MAX = 32768;
  localparam int unsigned SLOTS = 2;

  typedef logic signed [STRIDE_W-1:0] stride_t;
  typedef logic signed [LEAD_W-1:0] lead_t;
  typedef logic [AHEAD_W-1:0] ahead_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic [PF_ENTRIES-1:0] entry_vec_t;

  // A delta as stage B needs it: as a stride candidate and as a window offset
  typedef struct packed {
    logic    stride_ok;
    stride_t stride;
    logic    fits;
    lead_t   lead;
  } delta_info_t;

  typedef struct packed {
    logic                 train;
    logic                 alloc;
    logic [ENTRY_W-1:0]   idx;
    pc_hash_t             pc;
    va_t                  va;
    age_t                 age;
    logic                 dead;
    delta_info_t          delta;
  } slot_t;

  //--------------------------------------------------------------------
  // Helpers
  //--------------------------------------------------------------------

  function automatic logic gone(age_t age, age_t retire_age, logic flush_valid, age_t flush_age);
    return age_older(age, retire_age) || (flush_valid && !age_older(age, flush_age));
  endfunction

  function automatic delta_info_t delta_info(delta_t delta);
    delta_info_t info;
    info.stride_ok = delta != '0 && delta >= -DELTA_W'(STRIDE_MAX) && delta <= DELTA_W'(STRIDE_MAX);
    info.stride = stride_t'(delta);
    info.fits = delta >= -(DELTA_W'(1) <<< (LEAD_W - 2)) && delta < (DELTA_W'(1) <<< (LEAD_W - 2));
    info.lead = lead_t'(delta);
    return info;
  endfunction

  localparam stride_t LINE_STRIDE = stride_t'(LINE_BYTES);

  function automatic logic stride_small(stride_t stride);
    return stride > -LINE_STRIDE && stride < LINE_STRIDE;
  endfunction

  // Step as a signed lead and as a magnitude
  function automatic lead_t step_lead(stride_t stride);
    if (!stride_small(stride)) return lead_t'(stride);
    return stride[STRIDE_W-1] ? -lead_t'(LINE_BYTES) : lead_t'(LINE_BYTES);
  endfunction

  function automatic lead_t step_size(stride_t stride);
    if (!stride_small(stride)) return stride[STRIDE_W-1] ? -lead_t'(stride) : lead_t'(stride);
    return lead_t'(LINE_BYTES);
  endfunction

  // Lead of a restarted frontier: one step ahead of the load. Under a line
  // the frontier sits on the edge of the next line, its first byte going up
  // and its last byte going down, so that whole lines count as steps.
  function automatic lead_t restart_lead(stride_t stride, logic [LINE_OFF_W-1:0] offset);
    if (stride == '0) return '0;
    if (!stride_small(stride)) return lead_t'(stride);
    if (!stride[STRIDE_W-1]) return lead_t'(LINE_BYTES) - lead_t'(offset);
    return -(lead_t'(offset) + lead_t'(1));
  endfunction

  // Distance in the stride's direction
  function automatic lead_t directed(lead_t value, stride_t stride);
    return stride[STRIDE_W-1] ? -value : value;
  endfunction

  typedef struct packed {
    stride_t    stride;
    logic [1:0] conf;
    logic       changed;
  } stride_upd_t;

  function automatic stride_upd_t stride_update(stride_t stride, logic [1:0] conf,
                                                logic delta_ok, stride_t delta);
    stride_upd_t upd;
    upd.stride = stride;
    upd.conf = conf;
    upd.changed = 1'b0;
    if (stride != '0 && delta_ok && delta == stride) begin
      upd.conf = (conf == 2'd3) ? conf : conf + 2'd1;
    end else if (conf == 2'd0) begin
      if (delta_ok) begin
        upd.stride  = delta;
        upd.changed = 1'b1;
      end
    end else begin
      upd.conf = conf - 2'd1;
    end
    return upd;
  endfunction

  // The demand stream has reached a faulted page
  function automatic logic page_reached(logic [VPN_W-1:0] page, logic [VPN_W-1:0] vpn,
                                        stride_t stride);
    if (stride == '0) return page == vpn;
    if (stride[STRIDE_W-1]) return page <= vpn;
    return page >= vpn;
  endfunction

  //--------------------------------------------------------------------
  // Entries
  //--------------------------------------------------------------------

  entry_vec_t valid_r;
  entry_vec_t valid_nxt;
  entry_vec_t live_r;
  entry_vec_t live_nxt;
  entry_vec_t stop_r;
  entry_vec_t stop_nxt;
  entry_vec_t eligible_r;
  entry_vec_t eligible_nxt;
  logic [PF_ENTRIES-1:0][1:0] conf_r;
  logic [PF_ENTRIES-1:0][1:0] conf_nxt;
  ahead_t [PF_ENTRIES-1:0] ahead_r;
  ahead_t [PF_ENTRIES-1:0] ahead_nxt;

  pc_hash_t [PF_ENTRIES-1:0] tag_r;
  pc_hash_t [PF_ENTRIES-1:0] tag_nxt;
  va_t [PF_ENTRIES-1:0] last_va_r;
  va_t [PF_ENTRIES-1:0] last_va_nxt;
  age_t [PF_ENTRIES-1:0] last_age_r;
  age_t [PF_ENTRIES-1:0] last_age_nxt;
  stride_t [PF_ENTRIES-1:0] stride_r;
  stride_t [PF_ENTRIES-1:0] stride_nxt;
  lead_t [PF_ENTRIES-1:0] lead_r;
  lead_t [PF_ENTRIES-1:0] lead_nxt;
  logic [PF_ENTRIES-1:0][VPN_W-1:0] stop_vpn_r;
  logic [PF_ENTRIES-1:0][VPN_W-1:0] stop_vpn_nxt;
  va_line_t [PF_ENTRIES-1:0] next_line_r;
  va_line_t [PF_ENTRIES-1:0] next_line_nxt;

  logic [ENTRY_W-1:0] replace_r;
  logic [ENTRY_W-1:0] replace_nxt;

  //--------------------------------------------------------------------
  // Stage A: registered trainings, entry match, deltas
  //--------------------------------------------------------------------

  logic      [LD_PIPES-1:0] a_valid_r;
  pf_train_t [LD_PIPES-1:0] a_train_r;
  logic      [LD_PIPES-1:0] a_dead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= '0;
      a_dead_r  <= '0;
    end else begin
      for (int unsigned p = 0; p < LD_PIPES; p++) begin
        a_valid_r[p] <= i_train[p].valid && !i_clear;
        a_dead_r[p] <= gone(i_train[p].age, i_retire_age, i_flush_valid, i_flush_age);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      if (i_train[p].valid) a_train_r[p] <= i_train[p];
    end
  end

  // Stage B registers, read by stage A for the write that lands this cycle
  logic [SLOTS-1:0] b_valid_r;
  slot_t [SLOTS-1:0] b_slot_r;
  stride_t [SLOTS-1:0] b_stride_r;
  stride_t [SLOTS-1:0] a_stride;
  stride_t [SLOTS-1:0] w_stride;
  logic b_chain_r;
  delta_info_t b_pair_delta_r;

  logic [SLOTS-1:0] b_write;
  entry_vec_t [SLOTS-1:0] b_write_vec;

  always_comb begin
    b_write[0] = b_valid_r[0] && !(b_chain_r && b_valid_r[1]);
    b_write[1] = b_valid_r[1];
    for (int unsigned s = 0; s < SLOTS; s++) begin
      b_write_vec[s] = b_write[s] ? entry_vec_t'(1) << b_slot_r[s].idx : '0;
    end
  end

  // Match, with the tags that stage B writes this cycle
  entry_vec_t [LD_PIPES-1:0] a_hit_vec;
  logic [LD_PIPES-1:0] a_hit;
  logic [LD_PIPES-1:0][ENTRY_W-1:0] a_idx;
  va_t [LD_PIPES-1:0] a_last_va;
  age_t [LD_PIPES-1:0] a_last_age;
  logic [LD_PIPES-1:0] a_live;
  logic [LD_PIPES-1:0] a_younger;
  delta_info_t [LD_PIPES-1:0] a_delta;

  always_comb begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      for (int unsigned i = 0; i < PF_ENTRIES; i++) begin
        a_hit_vec[p][i] = valid_r[i] && tag_r[i] == a_train_r[p].pc_hash;
        for (int unsigned s = 0; s < SLOTS; s++) begin
          if (b_write_vec[s][i]) a_hit_vec[p][i] = b_slot_r[s].pc == a_train_r[p].pc_hash;
        end
      end
      a_hit_vec[p] &= {PF_ENTRIES{a_valid_r[p]}};
      a_hit[p] = |a_hit_vec[p];

      a_idx[p] = '0;
      a_last_va[p] = '0;
      a_last_age[p] = '0;
      a_live[p] = 1'b0;
      for (int unsigned i = 0; i < PF_ENTRIES; i++) begin
        if (a_hit_vec[p][i]) begin
          a_idx[p] |= ENTRY_W'(i);
          a_last_va[p] |= last_va_r[i];
          a_last_age[p] |= last_age_r[i];
          a_live[p] |= live_r[i];
        end
      end
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (b_write[s] && b_slot_r[s].idx == a_idx[p]) begin
          a_last_va[p] = b_slot_r[s].va;
          a_last_age[p] = b_slot_r[s].age;
          a_live[p] = !b_slot_r[s].dead;
        end
      end

      a_younger[p] = !a_live[p] || age_older(a_last_age[p], a_train_r[p].age);
      a_delta[p] = delta_info(delta_t'({1'b0, a_train_r[p].va}) - delta_t'({1'b0, a_last_va[p]}));
    end
  end

  // Slots: two loads of one PC go older first; otherwise pipe order
  logic a_pair;
  logic a_x;
  logic a_y;

  always_comb begin
    a_pair = 1'b0;
    a_x = 1'b0;
    if (LD_PIPES > 1) begin
      a_pair = &a_valid_r && a_train_r[0].pc_hash == a_train_r[LD_PIPES-1].pc_hash;
      a_x = a_pair && age_older(a_train_r[LD_PIPES-1].age, a_train_r[0].age);
    end
    a_y = !a_x;
  end

  // Allocation: one a cycle, the first free entry, else the replacement
  // pointer unless another training of this cycle holds that entry
  logic a_want_x;
  logic a_want_y;
  logic a_alloc_pipe;
  entry_vec_t a_busy;
  entry_vec_t a_free;
  entry_vec_t a_free_first;
  logic a_victim_ok;
  logic a_victim_replace;
  logic [ENTRY_W-1:0] a_victim;

  always_comb begin
    a_want_x = a_valid_r[a_x] && !a_hit[a_x] && a_train_r[a_x].miss;
    a_want_y = 1'b0;
    if (LD_PIPES > 1) begin
      a_want_y = a_valid_r[a_y] && !a_hit[a_y] && a_train_r[a_y].miss && !a_want_x;
    end
    a_alloc_pipe = a_want_x ? a_x : a_y;

    a_busy = b_write_vec[0] | b_write_vec[1];
    if (LD_PIPES > 1 && !a_pair) a_busy |= a_hit_vec[!a_alloc_pipe];

    a_free = ~valid_r & ~a_busy;
    a_free_first = a_free & (~a_free + 1'b1);
    a_victim = '0;
    for (int unsigned i = 0; i < PF_ENTRIES; i++) begin
      if (a_free_first[i]) a_victim |= ENTRY_W'(i);
    end
    a_victim_replace = a_free == '0;
    if (a_victim_replace) a_victim = replace_r;
    a_victim_ok = !a_busy[a_victim];
  end

  // Stage B inputs
  logic [SLOTS-1:0] a_slot_valid;
  slot_t [SLOTS-1:0] a_slot;
  logic a_chain;
  delta_info_t a_pair_delta;

  always_comb begin
    a_slot = '0;
    a_slot_valid = '0;
    a_chain = 1'b0;
    a_pair_delta = '0;

    a_slot[0].train = a_valid_r[a_x] && a_hit[a_x] && a_younger[a_x];
    a_slot[0].alloc = a_want_x && a_victim_ok;
    a_slot_valid[0] = a_slot[0].train || a_slot[0].alloc;
    a_slot[0].idx = a_slot[0].alloc ? a_victim : a_idx[a_x];
    a_slot[0].pc = a_train_r[a_x].pc_hash;
    a_slot[0].va = a_train_r[a_x].va;
    a_slot[0].age = a_train_r[a_x].age;
    a_slot[0].dead = a_dead_r[a_x]
        || gone(a_train_r[a_x].age, i_retire_age, i_flush_valid, i_flush_age);
    a_slot[0].delta = a_delta[a_x];

    if (LD_PIPES > 1) begin
      a_chain = a_pair && a_slot_valid[0];
      a_pair_delta = delta_info(delta_t'({1'b0, a_train_r[a_y].va})
          - delta_t'({1'b0, a_train_r[a_x].va}));
      if (a_chain) begin
        a_slot[1].train = age_older(a_train_r[a_x].age, a_train_r[a_y].age);
        a_slot[1].idx = a_slot[0].idx;
      end else begin
        a_slot[1].train = a_valid_r[a_y] && a_hit[a_y] && a_younger[a_y];
        a_slot[1].alloc = a_want_y && a_victim_ok;
        a_slot[1].idx = a_slot[1].alloc ? a_victim : a_idx[a_y];
      end
      a_slot_valid[1] = a_slot[1].train || a_slot[1].alloc;
      a_slot[1].pc = a_train_r[a_y].pc_hash;
      a_slot[1].va = a_train_r[a_y].va;
      a_slot[1].age = a_train_r[a_y].age;
      a_slot[1].dead = a_dead_r[a_y]
          || gone(a_train_r[a_y].age, i_retire_age, i_flush_valid, i_flush_age);
      a_slot[1].delta = a_delta[a_y];
    end

    if (i_clear) a_slot_valid = '0;
  end

  // Stride of each slot's entry for stage B, taking the stride that stage B
  // writes this cycle. Stage B then starts its step and window thresholds
  // from a register instead of a table mux. The read follows the match
  // vector, because an allocated entry's old stride is never used.
  stride_t [LD_PIPES-1:0] a_hit_stride;

  always_comb begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      a_hit_stride[p] = '0;
      for (int unsigned i = 0; i < PF_ENTRIES; i++) begin
        if (a_hit_vec[p][i]) a_hit_stride[p] |= stride_r[i];
      end
      for (int unsigned w = 0; w < SLOTS; w++) begin
        if ((b_write_vec[w] & a_hit_vec[p]) != '0) a_hit_stride[p] = w_stride[w];
      end
    end
    a_stride[0] = a_hit_stride[a_x];
    a_stride[1] = '0;
    if (LD_PIPES > 1) a_stride[1] = a_hit_stride[a_y];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= '0;
      b_chain_r <= 1'b0;
    end else begin
      b_valid_r <= a_slot_valid;
      b_chain_r <= a_chain;
    end
  end

  always_ff @(posedge i_clk) begin
    b_slot_r <= a_slot;
    b_stride_r <= a_stride;
    b_pair_delta_r <= a_pair_delta;
  end

  //--------------------------------------------------------------------
  // Advance pick
  //--------------------------------------------------------------------

  logic advance_any;
  entry_vec_t advance_pick;
  entry_vec_t advance_grant;
  logic [ENTRY_W-1:0] advance_idx;

  sp_rr_arb #(
      .N(PF_ENTRIES)
  ) u_advance_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (eligible_r & {PF_ENTRIES{i_queue_room}}),
      .i_accept     (i_advance_enable),
      .o_grant      (advance_pick),
      .o_grant_index(advance_idx),
      .o_valid      (advance_any)
  );

  // The enable gates the pick's result, not its requests, to keep the
  // enable off the pick and line mux path
  assign advance_grant = advance_pick & {PF_ENTRIES{i_advance_enable}};
  assign o_advance_valid = advance_any && i_advance_enable;
  assign o_advance_line  = next_line_r[advance_idx];
  assign o_advance_src   = advance_idx;

  //--------------------------------------------------------------------
  // Stage B: stride, confidence and frontier
  //--------------------------------------------------------------------

  // Entry state of each slot
  stride_t [SLOTS-1:0] b_stride;
  logic [SLOTS-1:0][1:0] b_conf;
  lead_t [SLOTS-1:0] b_lead;
  logic [SLOTS-1:0] b_stop;
  logic [SLOTS-1:0][VPN_W-1:0] b_stop_vpn;
  logic [SLOTS-1:0] b_advanced;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      b_stride[s] = b_stride_r[s];
      b_conf[s] = conf_r[b_slot_r[s].idx];
      b_lead[s] = lead_r[b_slot_r[s].idx];
      b_stop[s] = stop_r[b_slot_r[s].idx];
      b_stop_vpn[s] = stop_vpn_r[b_slot_r[s].idx];
      b_advanced[s] = advance_grant[b_slot_r[s].idx];
    end
  end

  // Older load
  stride_upd_t x_upd;
  lead_t x_dist;
  logic x_within;
  ahead_t x_window_ahead;
  logic x_restart;
  lead_t x_lead;
  ahead_t x_ahead;
  logic x_stop;

  always_comb begin
    x_upd = stride_update(b_stride[0], b_conf[0], b_slot_r[0].delta.stride_ok,
                          b_slot_r[0].delta.stride);
    if (b_slot_r[0].alloc) x_upd = '0;
    x_dist = directed(b_lead[0] - b_slot_r[0].delta.lead, x_upd.stride);
  end

  sp_prefetch_window #(
      .PF_DEPTH(PF_DEPTH),
      .LEAD_W  (LEAD_W)
  ) u_x_window (
      .i_dist    (x_dist),
      .i_step    (step_size(b_stride[0])),
      .i_advanced(b_advanced[0]),
      .o_within  (x_within),
      .o_ahead   (x_window_ahead)
  );

  always_comb begin
    x_restart = b_slot_r[0].alloc || x_upd.stride == '0 || x_upd.changed
        || !b_slot_r[0].delta.fits || !x_within;
    if (x_restart) begin
      x_lead  = restart_lead(x_upd.stride, b_slot_r[0].va[LINE_OFF_W-1:0]);
      x_ahead = '0;
    end else begin
      x_lead = b_lead[0] - b_slot_r[0].delta.lead
          + (b_advanced[0] ? step_lead(b_stride[0]) : lead_t'(0));
      x_ahead = x_window_ahead;
    end
    x_stop = !b_slot_r[0].alloc && b_stop[0]
        && !page_reached(b_slot_r[0].va[VA_W-1:PAGE_OFF_W], b_stop_vpn[0], x_upd.stride);
  end

  // Younger load, alone or after the older one on the same entry. Its window
  // is found for the three frontiers it can meet: the entry's, and the one
  // the older load restarted under either the old or the new stride.
  stride_t y_base_stride;
  logic [1:0] y_base_conf;
  logic y_stride_ok;
  stride_t y_stride_value;
  stride_upd_t y_upd;
  lead_t y_keep_dist;
  lead_t y_old_lead;
  lead_t y_old_dist;
  lead_t y_new_lead;
  lead_t y_new_dist;
  logic y_keep_within;
  logic y_old_within;
  logic y_new_within;
  ahead_t y_keep_ahead;
  ahead_t y_old_ahead;
  ahead_t y_new_ahead;
  logic y_within;
  logic y_restart;
  lead_t y_lead;
  ahead_t y_ahead;
  logic y_base_stop;
  logic y_stop;

  always_comb begin
    y_base_stride = b_chain_r ? x_upd.stride : b_stride[1];
    y_base_conf = b_chain_r ? x_upd.conf : b_conf[1];
    y_stride_ok = b_chain_r ? b_pair_delta_r.stride_ok : b_slot_r[1].delta.stride_ok;
    y_stride_value = b_chain_r ? b_pair_delta_r.stride : b_slot_r[1].delta.stride;
    y_upd = stride_update(y_base_stride, y_base_conf, y_stride_ok, y_stride_value);
    if (b_slot_r[1].alloc) y_upd = '0;

    y_keep_dist = directed(b_lead[1] - b_slot_r[1].delta.lead, b_stride[1]);
    y_old_lead = restart_lead(b_stride[1], b_slot_r[0].va[LINE_OFF_W-1:0]);
    y_old_dist = directed(y_old_lead - b_pair_delta_r.lead, b_stride[1]);
    y_new_lead = restart_lead(b_slot_r[0].delta.stride, b_slot_r[0].va[LINE_OFF_W-1:0]);
    y_new_dist = directed(y_new_lead - b_pair_delta_r.lead, b_slot_r[0].delta.stride);
  end

  sp_prefetch_window #(
      .PF_DEPTH(PF_DEPTH),
      .LEAD_W  (LEAD_W)
  ) u_y_keep_window (
      .i_dist    (y_keep_dist),
      .i_step    (step_size(b_stride[1])),
      .i_advanced(b_advanced[1]),
      .o_within  (y_keep_within),
      .o_ahead   (y_keep_ahead)
  );

  sp_prefetch_window #(
      .PF_DEPTH(PF_DEPTH),
      .LEAD_W  (LEAD_W)
  ) u_y_old_window (
      .i_dist    (y_old_dist),
      .i_step    (step_size(b_stride[1])),
      .i_advanced(1'b0),
      .o_within  (y_old_within),
      .o_ahead   (y_old_ahead)
  );

  sp_prefetch_window #(
      .PF_DEPTH(PF_DEPTH),
      .LEAD_W  (LEAD_W)
  ) u_y_new_window (
      .i_dist    (y_new_dist),
      .i_step    (step_size(b_slot_r[0].delta.stride)),
      .i_advanced(1'b0),
      .o_within  (y_new_within),
      .o_ahead   (y_new_ahead)
  );

  always_comb begin
    if (b_chain_r && x_restart) begin
      y_within = x_upd.changed ? y_new_within : y_old_within;
      y_restart = !b_pair_delta_r.fits;
    end else begin
      y_within = y_keep_within;
      y_restart = !b_slot_r[1].delta.fits;
    end
    y_restart |= b_slot_r[1].alloc || y_upd.stride == '0 || y_upd.changed || !y_within;

    if (y_restart) begin
      y_lead  = restart_lead(y_upd.stride, b_slot_r[1].va[LINE_OFF_W-1:0]);
      y_ahead = '0;
    end else if (b_chain_r && x_restart) begin
      y_lead  = x_lead - b_pair_delta_r.lead;
      y_ahead = x_upd.changed ? y_new_ahead : y_old_ahead;
    end else begin
      y_lead = b_lead[1] - b_slot_r[1].delta.lead
          + (b_advanced[1] ? step_lead(b_stride[1]) : lead_t'(0));
      y_ahead = y_keep_ahead;
    end

    y_base_stop = b_chain_r ? x_stop : b_stop[1];
    y_stop = !b_slot_r[1].alloc && y_base_stop
        && !page_reached(b_slot_r[1].va[VA_W-1:PAGE_OFF_W], b_stop_vpn[1], y_upd.stride);
  end

  //--------------------------------------------------------------------
  // Entry update
  //--------------------------------------------------------------------

  logic [SLOTS-1:0][1:0] w_conf;
  lead_t [SLOTS-1:0] w_lead;
  ahead_t [SLOTS-1:0] w_ahead;
  logic [SLOTS-1:0] w_stop;
  logic [SLOTS-1:0] w_live;

  always_comb begin
    w_stride[0] = x_upd.stride;
    w_conf[0] = x_upd.conf;
    w_lead[0] = x_lead;
    w_ahead[0] = x_ahead;
    w_stop[0] = x_stop;
    w_stride[1] = y_upd.stride;
    w_conf[1] = y_upd.conf;
    w_lead[1] = y_lead;
    w_ahead[1] = y_ahead;
    w_stop[1] = y_stop;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      w_live[s] = !b_slot_r[s].dead
          && !gone(b_slot_r[s].age, i_retire_age, i_flush_valid, i_flush_age);
    end
  end

  entry_vec_t written;
  va_t [PF_ENTRIES-1:0] next_va;
  logic [PF_ENTRIES-1:0] fence_ok;

  always_comb begin
    valid_nxt = valid_r;
    live_nxt = live_r;
    stop_nxt = stop_r;
    conf_nxt = conf_r;
    ahead_nxt = ahead_r;
    tag_nxt = tag_r;
    last_va_nxt = last_va_r;
    last_age_nxt = last_age_r;
    stride_nxt = stride_r;
    lead_nxt = lead_r;
    stop_vpn_nxt = stop_vpn_r;
    replace_nxt = replace_r;
    written = '0;

    for (int unsigned i = 0; i < PF_ENTRIES; i++) begin
      live_nxt[i] = live_r[i] && !gone(last_age_r[i], i_retire_age, i_flush_valid, i_flush_age);

      if (advance_grant[i]) begin
        lead_nxt[i]  = lead_r[i] + step_lead(stride_r[i]);
        ahead_nxt[i] = ahead_r[i] + 1'b1;
        written[i]   = 1'b1;
      end

      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (b_write_vec[s][i]) begin
          valid_nxt[i] = 1'b1;
          live_nxt[i] = w_live[s];
          stop_nxt[i] = w_stop[s];
          conf_nxt[i] = w_conf[s];
          ahead_nxt[i] = w_ahead[s];
          tag_nxt[i] = b_slot_r[s].pc;
          last_va_nxt[i] = b_slot_r[s].va;
          last_age_nxt[i] = b_slot_r[s].age;
          stride_nxt[i] = w_stride[s];
          lead_nxt[i] = w_lead[s];
          written[i] = 1'b1;
        end
      end

      if (i_stop[i]) begin
        stop_nxt[i] = 1'b1;
        stop_vpn_nxt[i] = i_stop_vpn;
        written[i] = 1'b1;
      end
    end

    if (a_victim_replace && (a_slot[0].alloc || a_slot[1].alloc) && !i_clear) begin
      replace_nxt = (replace_r == ENTRY_W'(PF_ENTRIES - 1)) ? '0 : replace_r + 1'b1;
    end

    if (i_clear) valid_nxt = '0;
  end

  // Next frontier and eligibility, from registers only
  always_comb begin
    for (int unsigned i = 0; i < PF_ENTRIES; i++) begin
      next_va[i] = last_va_r[i] + va_t'(lead_r[i]);
      next_line_nxt[i] = next_va[i][VA_W-1:LINE_OFF_W];
      fence_ok[i] = i_xlate_en
          || next_va[i][VA_W-1:PAGE_OFF_W] == last_va_r[i][VA_W-1:PAGE_OFF_W];
      eligible_nxt[i] = valid_r[i] && conf_r[i][1] && 32'(ahead_r[i]) < PF_DEPTH && !stop_r[i]
          && !i_hold[i] && fence_ok[i] && !written[i] && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      live_r <= '0;
      stop_r <= '0;
      eligible_r <= '0;
      conf_r <= '0;
      ahead_r <= '0;
      replace_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      live_r <= live_nxt;
      stop_r <= stop_nxt;
      eligible_r <= eligible_nxt;
      conf_r <= conf_nxt;
      ahead_r <= ahead_nxt;
      replace_r <= replace_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r <= tag_nxt;
    last_va_r <= last_va_nxt;
    last_age_r <= last_age_nxt;
    stride_r <= stride_nxt;
    lead_r <= lead_nxt;
    stop_vpn_r <= stop_vpn_nxt;
    next_line_r <= next_line_nxt;
  end

`ifndef SYNTHESIS
  if (PF_ENTRIES < 4 || PF_ENTRIES > PF_ENTRIES_MAX) begin : g_bad_entries
    $error("sp_prefetch_table: PF_ENTRIES %0d is outside 4 to %0d", PF_ENTRIES, PF_ENTRIES_MAX);
  end
  if (PF_DEPTH < 2 || PF_DEPTH > 16 || (PF_DEPTH & (PF_DEPTH - 1)) != 0) begin : g_bad_depth
    $error("sp_prefetch_table: PF_DEPTH %0d is not a power of two from 2 to 16", PF_DEPTH);
  end

  // Table invariants
  entry_vec_t tag_twice;
  entry_vec_t conf_bad;
  entry_vec_t ahead_bad;

  always_comb begin
    tag_twice = '0;
    for (int unsigned i = 0; i < PF_ENTRIES; i++) begin
      conf_bad[i] = valid_r[i] && conf_r[i] != 2'd0
          && (stride_r[i] == '0 || stride_r[i] > stride_t'(STRIDE_MAX)
              || stride_r[i] < -stride_t'(STRIDE_MAX));
      ahead_bad[i] = valid_r[i] && 32'(ahead_r[i]) > PF_DEPTH;
      for (int unsigned j = i + 1; j < PF_ENTRIES; j++) begin
        tag_twice[i] |= valid_r[i] && valid_r[j] && tag_r[i] == tag_r[j];
      end
    end
  end

  a_one_entry_per_pc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_twice == '0);

  a_confidence_needs_stride :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) conf_bad == '0);

  a_ahead_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead_bad == '0);

  a_advance_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_advance_valid |-> valid_r[o_advance_src] && conf_r[o_advance_src][1]
          && !stop_r[o_advance_src] && i_queue_room && i_advance_enable);

  a_advance_rests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_advance_valid |=> !(o_advance_valid && $past(o_advance_src) == o_advance_src));

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_clear, i_advance_enable, i_queue_room, i_hold, i_stop}
  ));
`endif

endmodule
