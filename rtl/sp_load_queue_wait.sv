// Load queue wait table
//
// Each entry keeps the reason and id of its last sleep, and two waits that it
// carries from dispatch: a predicted store whose address must be known, and an
// RCsc release store that must drain. Every wait is a level, so a sleeping
// entry wakes in the first cycle its level is over, and a load that reports a
// sleep in a cycle where the level is already over goes straight to ready. A
// load behind an LR, SC or AMO waits until the store queue head has passed it.
// While the head load waits for a fill buffer or a walk slot, the last free
// one is kept for it, so the other loads wait for two.
module sp_load_queue_wait
  import sp_lsu_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = 72,
    parameter int unsigned LD_PIPES   = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    input lq_alloc_t [DISP_SLOTS-1:0] i_alloc,
    input mdp_dep_t  [DISP_SLOTS-1:0] i_alloc_dep,

    // Store queue position each load recorded at dispatch
    input sq_pos_t [LQ_ENTRIES-1:0] i_sq_pos,

    // Reports and core issue reads
    input  lq_report_t [LD_PIPES-1:0]               i_report,
    input  logic       [LD_PIPES-1:0][LQ_IDX_W-1:0] i_rd_idx,
    output wait_e      [LD_PIPES-1:0]               o_rd_hold,

    // Levels
    input sq_pos_t                 i_sq_head,
    input logic    [PTW_SLOTS-1:0] i_tlb_miss_busy,
    input logic    [   FB_MAX-1:0] i_fb_busy,
    input logic                    i_fb_full,
    input logic    [   SQ_MAX-1:0] i_sq_data_valid,
    input logic    [   SQ_MAX-1:0] i_sq_addr_valid,
    input logic                    i_fb_spare,

    // Head entry, and entries in use
    input logic [LQ_ENTRIES-1:0] i_at_head,
    input logic [  LQ_IDX_W-1:0] i_head_idx,
    input logic [LQ_ENTRIES-1:0] i_valid,
    input logic                  i_head_no_walk,

    // Head load waits for a fill buffer or a walk slot
    output logic o_head_fb_wait,
    output logic o_head_walk_wait,

    // Per entry
    output logic [LQ_ENTRIES-1:0] o_wake,
    output logic [LQ_ENTRIES-1:0] o_report_wake,
    output logic [LQ_ENTRIES-1:0] o_held
);

  localparam int unsigned N = LQ_ENTRIES;

  wait_e   [N-1:0]               reason_r;
  wait_e   [N-1:0]               reason_nxt;
  logic    [N-1:0][SQ_IDX_W-1:0] wait_id_r;
  logic    [N-1:0][SQ_IDX_W-1:0] wait_id_nxt;
  logic    [N-1:0]               dep_wait_r;
  logic    [N-1:0]               dep_wait_nxt;
  logic    [N-1:0]               dep_wait_kept;
  sq_pos_t [N-1:0]               dep_pos_r;
  sq_pos_t [N-1:0]               dep_pos_nxt;
  logic    [N-1:0]               rel_wait_r;
  logic    [N-1:0]               rel_wait_nxt;
  logic    [N-1:0]               rel_wait_kept;
  sq_pos_t [N-1:0]               rel_pos_r;
  sq_pos_t [N-1:0]               rel_pos_nxt;
  logic    [N-1:0]               held_nxt;

  // Levels a sleeping load waits on, true when it may replay. The dependence
  // and release waits are the entry's own and come in as held, and an atomic
  // that the head has passed comes in as op_gone. A free walk slot or fill
  // buffer counts for the entry only if it may take it.
  function automatic logic wait_over(wait_e reason, logic [SQ_IDX_W-1:0] id, logic held,
                                     logic op_gone, logic [PTW_SLOTS-1:0] tlb_miss_busy,
                                     logic walk_free, logic [FB_MAX-1:0] fb_busy, logic fb_free,
                                     logic [SQ_MAX-1:0] sq_data_valid);
    case (reason)
      WAIT_TLB_MISS: return !tlb_miss_busy[id[PTW_ID_W-1:0]];
      WAIT_TLB_FULL: return walk_free;
      WAIT_FILL:     return !fb_busy[id[FB_ID_W-1:0]];
      WAIT_FB_FULL:  return fb_free;
      WAIT_ST_DATA:  return sq_data_valid[id];
      WAIT_ST_ADDR:  return !held;
      WAIT_RELEASE:  return !held;
      WAIT_ATOMIC:   return op_gone;
      default:       return 1'b1;
    endcase
  endfunction

  // Position of an older store queue entry from its index. It lies within one
  // lap before the load's recorded position, and an equal index is a whole lap
  // behind.
  function automatic sq_pos_t older_pos(logic [SQ_IDX_W-1:0] id, sq_pos_t load_pos);
    sq_pos_t pos;
    pos.idx  = id;
    pos.wrap = (id < load_pos.idx) ? load_pos.wrap : !load_pos.wrap;
    return pos;
  endfunction

  //--------------------------------------------------------------------
  // Dispatch waits
  //--------------------------------------------------------------------

  // A predicted store is done when its address is known or it has left the
  // store queue. The second test matters because a freed entry can be taken
  // by a younger store whose address is not known yet.
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      dep_wait_kept[i] = dep_wait_r[i] && !i_sq_addr_valid[dep_pos_r[i].idx] &&
          !sq_older(dep_pos_r[i], i_sq_head);
      rel_wait_kept[i] = rel_wait_r[i] && !sq_older(rel_pos_r[i], i_sq_head);
      held_nxt[i] = dep_wait_kept[i] || rel_wait_kept[i];
    end
  end

  // Allocation sets both waits anew
  always_comb begin
    dep_wait_nxt = dep_wait_kept;
    rel_wait_nxt = rel_wait_kept;
    dep_pos_nxt  = dep_pos_r;
    rel_pos_nxt  = rel_pos_r;

    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
        if (i_alloc[k].valid && 32'(i_alloc[k].pos.idx) == i) begin
          dep_wait_nxt[i] = i_alloc_dep[k].valid;
          rel_wait_nxt[i] = i_alloc[k].rel_wait;
          dep_pos_nxt[i]  = i_alloc_dep[k].pos;
          rel_pos_nxt[i]  = i_alloc[k].rel_pos;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dep_wait_r <= '0;
      rel_wait_r <= '0;
    end else begin
      dep_wait_r <= dep_wait_nxt;
      rel_wait_r <= rel_wait_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    dep_pos_r <= dep_pos_nxt;
    rel_pos_r <= rel_pos_nxt;
  end

  // Hold for a load the core issues. A wait only ever clears after
  // dispatch, so a hold read at stage 0 is at worst one cycle stale, and a
  // stale hold costs one sleep that wakes at once. The index comes late from
  // the core, so the waits are read by a plain index into vectors padded to
  // every index value, which synthesizes as a mux tree and not as a chain of
  // compares.
  localparam int unsigned IDX_SPAN = 1 << LQ_IDX_W;

  logic [IDX_SPAN-1:0] rel_wait_span;
  logic [IDX_SPAN-1:0] dep_wait_span;

  assign rel_wait_span = IDX_SPAN'(rel_wait_r);
  assign dep_wait_span = IDX_SPAN'(dep_wait_r);

  always_comb begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      if (rel_wait_span[i_rd_idx[p]]) begin
        o_rd_hold[p] = WAIT_RELEASE;
      end else if (dep_wait_span[i_rd_idx[p]]) begin
        o_rd_hold[p] = WAIT_ST_ADDR;
      end else begin
        o_rd_hold[p] = WAIT_NONE;
      end
    end
  end

  assign o_held = dep_wait_r | rel_wait_r;

  //--------------------------------------------------------------------
  // Sleep reasons
  //--------------------------------------------------------------------

  // A new load starts with no reason, so a stale one never reserves
  // anything for it
  always_comb begin
    reason_nxt  = reason_r;
    wait_id_nxt = wait_id_r;

    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
        if (i_alloc[k].valid && 32'(i_alloc[k].pos.idx) == i) begin
          reason_nxt[i] = WAIT_NONE;
        end
      end
      for (int unsigned p = 0; p < LD_PIPES; p++) begin
        if (i_report[p].valid && 32'(i_report[p].lq_idx) == i) begin
          reason_nxt[i]  = i_report[p].reason;
          wait_id_nxt[i] = i_report[p].wait_id;

          // A head that lost its bank on the way to its buffer has not asked
          // for one yet, so it keeps its wait and the buffer stays kept
          if (i_at_head[i] && reason_r[i] == WAIT_FB_FULL && i_report[p].outcome == OUT_SLEEP &&
              i_report[p].reason == WAIT_NONE) begin
            reason_nxt[i] = WAIT_FB_FULL;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    reason_r  <= reason_nxt;
    wait_id_r <= wait_id_nxt;
  end

  //--------------------------------------------------------------------
  // Head reservation
  //--------------------------------------------------------------------

  // The head waits from the report of its refusal until its next report, so
  // the reservation covers the replay up to the request that it protects. A
  // walk slot refused in stage 1 is reported three cycles later, so the
  // refusal itself, registered, holds the walk flag up until that report.
  // The flags read the head's reason from its register, with a report of the
  // head in this cycle on top, because the reason's own next value comes too
  // late behind allocation and flush. A flushed head keeps its flag for one
  // cycle more, which only delays other loads.
  logic head_fb_wait_r;
  logic head_fb_wait_nxt;
  logic head_walk_wait_r;
  logic head_walk_wait_nxt;
  logic walk_bridge_r;
  logic walk_bridge_nxt;
  logic head_valid;
  logic head_fb_reason;
  logic head_walk_reason;
  logic head_report;
  logic report_fb;
  logic report_walk;

  always_comb begin
    head_valid       = 1'b0;
    head_fb_reason   = 1'b0;
    head_walk_reason = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      head_valid       = head_valid || (i_at_head[i] && i_valid[i]);
      head_fb_reason   = head_fb_reason || (i_at_head[i] && reason_r[i] == WAIT_FB_FULL);
      head_walk_reason = head_walk_reason || (i_at_head[i] && reason_r[i] == WAIT_TLB_FULL);
    end

    head_report = 1'b0;
    report_fb   = 1'b0;
    report_walk = 1'b0;
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      if (i_report[p].valid && i_report[p].lq_idx == i_head_idx) begin
        head_report = 1'b1;
        report_fb   = i_report[p].outcome == OUT_SLEEP && (i_report[p].reason == WAIT_FB_FULL ||
            (i_report[p].reason == WAIT_NONE && head_fb_reason));
        report_walk = i_report[p].outcome == OUT_SLEEP && i_report[p].reason == WAIT_TLB_FULL;
      end
    end

    walk_bridge_nxt = head_valid && (i_head_no_walk || (walk_bridge_r && !head_report));
    head_fb_wait_nxt = head_valid && (head_report ? report_fb : head_fb_reason);
    head_walk_wait_nxt = walk_bridge_nxt ||
        (head_valid && (head_report ? report_walk : head_walk_reason));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_fb_wait_r   <= 1'b0;
      head_walk_wait_r <= 1'b0;
      walk_bridge_r    <= 1'b0;
    end else begin
      head_fb_wait_r   <= head_fb_wait_nxt;
      head_walk_wait_r <= head_walk_wait_nxt;
      walk_bridge_r    <= walk_bridge_nxt;
    end
  end

  assign o_head_fb_wait   = head_fb_wait_r;
  assign o_head_walk_wait = head_walk_wait_r;

  // Room for an entry. The head may take the last walk slot or the last
  // buffer free for loads, the others only while the head does not wait for
  // one or a spare one is free.
  logic         walk_spare;
  logic         walk_any;
  logic [N-1:0] walk_open;
  logic [N-1:0] fb_open;

  always_comb begin
    walk_any   = 1'b0;
    walk_spare = 1'b0;
    for (int unsigned s = 0; s < PTW_SLOTS; s++) begin
      walk_spare = walk_spare || (walk_any && !i_tlb_miss_busy[s]);
      walk_any   = walk_any || !i_tlb_miss_busy[s];
    end
    for (int unsigned i = 0; i < N; i++) begin
      walk_open[i] = walk_any && (i_at_head[i] || !head_walk_wait_r || walk_spare);
      fb_open[i]   = !i_fb_full && (i_at_head[i] || !head_fb_wait_r || i_fb_spare);
    end
  end

  // Wake-up, from levels every cycle and at the report itself. The atomic
  // wait compares against the head, so a freed entry that a younger store
  // has taken again never looks like the atomic.
  logic [N-1:0] atomic_gone;
  logic [N-1:0] report_atomic_gone;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      atomic_gone[i] = sq_older(older_pos(wait_id_r[i], i_sq_pos[i]), i_sq_head);
      report_atomic_gone[i] = 1'b0;
      for (int unsigned p = 0; p < LD_PIPES; p++) begin
        if (i_report[p].valid && 32'(i_report[p].lq_idx) == i) begin
          report_atomic_gone[i] = sq_older(older_pos(i_report[p].wait_id, i_sq_pos[i]), i_sq_head);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      o_wake[i] = wait_over(
        reason_r[i],
        wait_id_r[i],
        held_nxt[i],
        atomic_gone[i],
        i_tlb_miss_busy,
        walk_open[i],
        i_fb_busy,
        fb_open[i],
        i_sq_data_valid
      );
      o_report_wake[i] = 1'b0;
      for (int unsigned p = 0; p < LD_PIPES; p++) begin
        if (i_report[p].valid && 32'(i_report[p].lq_idx) == i) begin
          o_report_wake[i] = wait_over(
            i_report[p].reason,
            i_report[p].wait_id,
            held_nxt[i],
            report_atomic_gone[i],
            i_tlb_miss_busy,
            walk_open[i],
            i_fb_busy,
            fb_open[i],
            i_sq_data_valid
          );
        end
      end
    end
  end

  //--------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [LD_PIPES-1:0] hold_reason_bad;

  always_comb begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      hold_reason_bad[p] = !(o_rd_hold[p] inside {WAIT_NONE, WAIT_ST_ADDR, WAIT_RELEASE});
    end
  end

  a_hold_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_reason_bad == '0);

  // A wait set at dispatch only clears
  a_dep_only_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dep_wait_kept & ~dep_wait_r) == '0);

  a_rel_only_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rel_wait_kept & ~rel_wait_r) == '0);

  // A prediction comes only with a load, and names an older store
  logic [DISP_SLOTS-1:0] dep_bad;

  always_comb begin
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      dep_bad[k] = i_alloc_dep[k].valid &&
          (!i_alloc[k].valid || !sq_older(i_alloc_dep[k].pos, i_alloc[k].info.sq_pos));
    end
  end

  a_dep_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dep_bad == '0);

  // The head's report follows its refusal within a few cycles
  a_bridge_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_bridge_r |-> ##[0:4] !walk_bridge_r);

  // Another load that waits for the last free buffer or walk slot sleeps on
  // while the head waits for it too
  logic [N-1:0] wake_on_kept;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      wake_on_kept[i] = i_valid[i] && o_wake[i] && !i_at_head[i] &&
          ((reason_r[i] == WAIT_FB_FULL && head_fb_wait_r && !i_fb_spare) ||
           (reason_r[i] == WAIT_TLB_FULL && head_walk_wait_r && !walk_spare));
    end
  end

  a_kept_no_wake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wake_on_kept == '0);
`endif

endmodule
