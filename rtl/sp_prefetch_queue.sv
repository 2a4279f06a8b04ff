// Prefetch queue: lines waiting for a probe slot in load stage 0
//
// An entry holds one line from its insert until its probe ends with PF_DONE,
// so a probe that is refused or waits for a walk is sent again from here and
// never lost. Offers to the pipes come from registered state only, and go to
// distinct entries. An entry that waits for a walk holds back the table entry
// that made it, and a walk that faults drops it and stops that table entry.
module sp_prefetch_queue
  import sp_lsu_pkg::*;
#(
    parameter int unsigned LD_PIPES = 2,
    parameter int unsigned PF_ENTRIES = 16,
    parameter int unsigned PF_QUEUE = 4,
    localparam int unsigned ENTRY_W = $clog2(PF_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_empty,
    input logic      i_offer_enable,
    input pf_epoch_t i_epoch,

    input  logic                  i_insert_valid,
    input  va_line_t              i_insert_line,
    input  logic    [ENTRY_W-1:0] i_insert_src,
    output logic                  o_room,

    output pf_probe_t [LD_PIPES-1:0] o_probe,
    input  logic      [LD_PIPES-1:0] i_probe_take,
    input  pf_done_t  [LD_PIPES-1:0] i_probe_done,

    input logic      [PTW_SLOTS-1:0] i_walk_busy,
    input walk_end_t                 i_walk_end,

    output logic [PF_ENTRIES-1:0] o_hold,
    output logic [PF_ENTRIES-1:0] o_stop,
    output logic [     VPN_W-1:0] o_stop_vpn
);

  localparam int unsigned QIDX_W = $clog2(PF_QUEUE);

  typedef enum logic [1:0] {
    Q_FREE   = 2'd0,
    Q_READY  = 2'd1,
    Q_FLIGHT = 2'd2,
    Q_WAIT   = 2'd3
  } q_state_e;

  q_state_e [PF_QUEUE-1:0] state_r;
  q_state_e [PF_QUEUE-1:0] state_nxt;
  va_line_t [PF_QUEUE-1:0] line_r;
  logic [PF_QUEUE-1:0][ENTRY_W-1:0] src_r;
  ptw_id_t [PF_QUEUE-1:0] walk_r;
  ptw_id_t [PF_QUEUE-1:0] walk_nxt;
  pf_epoch_t [PF_QUEUE-1:0] epoch_r;

  logic [PF_QUEUE-1:0] used;
  logic [PF_QUEUE-1:0] ready;

  always_comb begin
    for (int unsigned q = 0; q < PF_QUEUE; q++) begin
      used[q]  = state_r[q] != Q_FREE;
      ready[q] = state_r[q] == Q_READY;
    end
  end

  //--------------------------------------------------------------------
  // Offers
  //--------------------------------------------------------------------

  logic [LD_PIPES-1:0][PF_QUEUE-1:0] offer_grant;
  logic [LD_PIPES-1:0] offer_any;
  logic [LD_PIPES-1:0][QIDX_W-1:0] offer_idx;

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_offer
    logic [PF_QUEUE-1:0] offer_req;

    if (p == 0) begin : g_first
      assign offer_req = ready;
    end else begin : g_rest
      assign offer_req = ready & ~offer_grant[p-1];
    end

    sp_prio_pick #(
        .N(PF_QUEUE)
    ) u_pick (
        .i_req  (offer_req),
        .o_grant(offer_grant[p]),
        .o_valid(offer_any[p])
    );

    sp_onehot_enc #(
        .N(PF_QUEUE)
    ) u_enc (
        .i_onehot(offer_grant[p]),
        .o_index (offer_idx[p])
    );

    always_comb begin
      o_probe[p].valid = offer_any[p] && i_offer_enable;
      o_probe[p].line = line_r[offer_idx[p]];
      o_probe[p].qidx = PF_QIDX_W'(offer_idx[p]);
      o_probe[p].epoch = epoch_r[offer_idx[p]];
    end
  end

  //--------------------------------------------------------------------
  // Insert
  //--------------------------------------------------------------------

  logic [PF_QUEUE-1:0] same_line;
  logic [PF_QUEUE-1:0] free_first;
  logic insert;

  always_comb begin
    for (int unsigned q = 0; q < PF_QUEUE; q++) begin
      same_line[q] = used[q] && line_r[q] == i_insert_line;
    end
    free_first = ~used & (used + 1'b1);
    insert = i_insert_valid && same_line == '0 && !i_empty;
  end

  assign o_room = !(&used);

  //--------------------------------------------------------------------
  // Results and walks
  //--------------------------------------------------------------------

  logic [PF_QUEUE-1:0] fault;
  logic [LD_PIPES-1:0][QIDX_W-1:0] done_idx;

  always_comb begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      done_idx[p] = QIDX_W'(i_probe_done[p].qidx);
    end
  end

  always_comb begin
    state_nxt = state_r;
    walk_nxt = walk_r;
    fault = '0;

    for (int unsigned q = 0; q < PF_QUEUE; q++) begin
      if (state_r[q] == Q_WAIT) begin
        if (i_walk_end.valid && i_walk_end.fault && i_walk_end.id == walk_r[q]) begin
          state_nxt[q] = Q_FREE;
          fault[q] = 1'b1;
        end else if (!i_walk_busy[walk_r[q]]) begin
          state_nxt[q] = Q_READY;
        end
      end
    end

    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      if (o_probe[p].valid && i_probe_take[p]) state_nxt[offer_idx[p]] = Q_FLIGHT;
    end

    // A walk that faults in the cycle its result arrives is taken as seen
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      if (i_probe_done[p].valid && i_probe_done[p].epoch == i_epoch) begin
        case (i_probe_done[p].result)
          PF_DONE: state_nxt[done_idx[p]] = Q_FREE;
          PF_RETRY: state_nxt[done_idx[p]] = Q_READY;
          PF_WALK: begin
            if (i_walk_end.valid && i_walk_end.fault && i_walk_end.id == i_probe_done[p].walk_id)
            begin
              state_nxt[done_idx[p]] = Q_FREE;
              fault[done_idx[p]] = 1'b1;
            end else begin
              state_nxt[done_idx[p]] = Q_WAIT;
            end
            walk_nxt[done_idx[p]] = i_probe_done[p].walk_id;
          end
          default: ;
        endcase
      end
    end

    for (int unsigned q = 0; q < PF_QUEUE; q++) begin
      if (insert && free_first[q]) state_nxt[q] = Q_READY;
    end

    if (i_empty) state_nxt = '{default: Q_FREE};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: Q_FREE};
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    walk_r <= walk_nxt;
    for (int unsigned q = 0; q < PF_QUEUE; q++) begin
      if (insert && free_first[q]) begin
        line_r[q]  <= i_insert_line;
        src_r[q]   <= i_insert_src;
        epoch_r[q] <= i_epoch;
      end
    end
  end

  //--------------------------------------------------------------------
  // Table entries held by a walk or stopped by a fault
  //--------------------------------------------------------------------

  always_comb begin
    o_hold = '0;
    o_stop = '0;
    o_stop_vpn = '0;
    for (int unsigned q = 0; q < PF_QUEUE; q++) begin
      if (state_r[q] == Q_WAIT) o_hold[src_r[q]] = 1'b1;
    end
    for (int unsigned q = PF_QUEUE; q > 0; q--) begin
      if (fault[q-1] && !i_empty) begin
        o_stop[src_r[q-1]] = 1'b1;
        o_stop_vpn = line_r[q-1][VA_W-1:PAGE_OFF_W];
      end
    end
  end

`ifndef SYNTHESIS
  if (PF_QUEUE < 2 || PF_QUEUE > PF_QUEUE_MAX) begin : g_bad_queue
    $error("sp_prefetch_queue: PF_QUEUE %0d is outside 2 to %0d", PF_QUEUE, PF_QUEUE_MAX);
  end

  logic line_twice;
  logic [LD_PIPES-1:0] done_current;
  logic [LD_PIPES-1:0] done_in_flight;
  logic [PF_QUEUE-1:0] epoch_old;

  always_comb begin
    line_twice = 1'b0;
    for (int unsigned q = 0; q < PF_QUEUE; q++) begin
      epoch_old[q] = used[q] && epoch_r[q] != i_epoch;
      for (int unsigned r = q + 1; r < PF_QUEUE; r++) begin
        line_twice |= used[q] && used[r] && line_r[q] == line_r[r];
      end
    end
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      done_current[p] = i_probe_done[p].valid && i_probe_done[p].epoch == i_epoch;
      done_in_flight[p] = 32'(i_probe_done[p].qidx) < PF_QUEUE
          && state_r[QIDX_W'(i_probe_done[p].qidx)] == Q_FLIGHT;
    end
  end

  a_no_duplicate_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !line_twice);

  a_entries_current_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) epoch_old == '0);

  a_insert_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) insert |-> o_room);

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_pipe_checks
    a_take_only_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_probe_take[p] |-> o_probe[p].valid);

    a_offer_current_epoch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_probe[p].valid |-> o_probe[p].epoch == i_epoch);

    a_result_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        done_current[p] |-> done_in_flight[p]);

    for (genvar r = p + 1; r < LD_PIPES; r++) begin : g_distinct
      a_offers_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_probe[p].valid && o_probe[r].valid |-> o_probe[p].qidx != o_probe[r].qidx);

      a_results_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          done_current[p] && done_current[r] |-> i_probe_done[p].qidx != i_probe_done[r].qidx);
    end
  end

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_empty, i_offer_enable, i_insert_valid, i_probe_take, i_walk_end.valid}
  ));
`endif

endmodule
