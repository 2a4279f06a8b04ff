// Store queue head, drain hand-over pointer and flush roll-back
//
// Committed stores are offered to the drain in order, two a cycle, from the
// hand-over pointer. The head frees up to four entries a cycle once every half
// of each has drained, or once the atomics unit is done with an atomic entry.
// An atomic is never offered, so the hand-over pointer waits on it until it is
// done, which can only happen at the head. A flush rolls the tail back to the
// oldest removed entry, the one that follows an entry that stays.
module sp_store_queue_head
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SQ_ENTRIES = 56,
    localparam int unsigned IDX_W = $clog2(SQ_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entry state
    input logic [SQ_ENTRIES-1:0] i_valid,
    input logic [SQ_ENTRIES-1:0] i_committed,
    input logic [SQ_ENTRIES-1:0] i_handed,
    input logic [SQ_ENTRIES-1:0] i_atomic,
    input logic [SQ_ENTRIES-1:0] i_drained,
    input logic [SQ_ENTRIES-1:0] i_atomic_done,

    // Drain
    output logic        [1:0][IDX_W-1:0] o_drain_entry,
    output logic        [1:0]            o_drain_cand,
    input  logic        [1:0]            i_drain_ready,
    input  drain_slot_t [1:0]            i_drain_slot,

    // Entry updates
    output logic    [SQ_ENTRIES-1:0] o_hand_now,
    output wc_id_t  [SQ_ENTRIES-1:0] o_hand_wc0,
    output wc_id_t  [SQ_ENTRIES-1:0] o_hand_wc1,
    output logic    [SQ_ENTRIES-1:0] o_free_now,
    output sq_pos_t                  o_head,

    // Flush
    input  logic    [SQ_ENTRIES-1:0] i_kill,
    input  logic    [SQ_ENTRIES-1:0] i_wrap,
    output logic                     o_flush_hit,
    output sq_pos_t                  o_flush_tail
);

  localparam int unsigned FREE_PER_CYCLE = 4;

  // Queue indices are sized for the largest queue, their upper bits are zero
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [IDX_W-1:0] entry_index(logic [SQ_IDX_W-1:0] index);
    return index[IDX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [IDX_W-1:0] step(logic [IDX_W-1:0] entry, int unsigned n);
    int unsigned sum;
    sum = int'(entry) + n;
    if (sum >= SQ_ENTRIES) sum = sum - SQ_ENTRIES;
    return IDX_W'(sum);
  endfunction

  sq_pos_t head_r;
  sq_pos_t head_nxt;
  sq_pos_t drain_pos_r;
  sq_pos_t drain_pos_nxt;

  // Hand-over
  sq_pos_t drain_pos1;
  logic [IDX_W-1:0] drain_entry0;
  logic [IDX_W-1:0] drain_entry1;
  logic drain_cand0;
  logic drain_cand1;
  logic drain_take0;
  logic drain_take1;

  assign drain_pos1 = sq_add(drain_pos_r, 1, SQ_ENTRIES);
  assign drain_entry0 = entry_index(drain_pos_r.idx);
  assign drain_entry1 = entry_index(drain_pos1.idx);
  assign drain_cand0 = i_valid[drain_entry0] && i_committed[drain_entry0] &&
      !i_handed[drain_entry0] && !i_atomic[drain_entry0];
  assign drain_cand1 = drain_cand0 && i_valid[drain_entry1] && i_committed[drain_entry1] &&
      !i_handed[drain_entry1] && !i_atomic[drain_entry1];
  assign drain_take0 = drain_cand0 && i_drain_ready[0];
  assign drain_take1 = drain_take0 && drain_cand1 && i_drain_ready[1];

  assign o_drain_entry[0] = drain_entry0;
  assign o_drain_entry[1] = drain_entry1;
  assign o_drain_cand[0] = drain_cand0;
  assign o_drain_cand[1] = drain_cand1;

  always_comb begin
    o_hand_now = '0;
    o_hand_wc0 = '0;
    o_hand_wc1 = '0;
    if (drain_take0) begin
      o_hand_now[drain_entry0] = 1'b1;
      o_hand_wc0[drain_entry0] = i_drain_slot[0].wc0;
      o_hand_wc1[drain_entry0] = i_drain_slot[0].wc1;
    end
    if (drain_take1) begin
      o_hand_now[drain_entry1] = 1'b1;
      o_hand_wc0[drain_entry1] = i_drain_slot[1].wc0;
      o_hand_wc1[drain_entry1] = i_drain_slot[1].wc1;
    end
  end

  always_comb begin
    drain_pos_nxt = drain_pos_r;
    if (drain_take1) begin
      drain_pos_nxt = sq_add(drain_pos_r, 2, SQ_ENTRIES);
    end else if (drain_take0 || i_atomic_done[drain_entry0]) begin
      drain_pos_nxt = drain_pos1;
    end
  end

  // Free from the head
  logic [$clog2(FREE_PER_CYCLE+1)-1:0] free_count;

  always_comb begin
    logic run;
    run = 1'b1;
    o_free_now = '0;
    free_count = '0;
    for (int unsigned k = 0; k < FREE_PER_CYCLE; k++) begin
      logic [IDX_W-1:0] entry;
      entry = step(entry_index(head_r.idx), k);
      run = run && i_valid[entry] && (i_atomic_done[entry] || (i_handed[entry] && i_drained[entry]));
      if (run) begin
        o_free_now[entry] = 1'b1;
        free_count = free_count + 1'b1;
      end
    end
  end

  assign head_nxt = sq_add(head_r, int'(free_count), SQ_ENTRIES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      drain_pos_r <= '0;
    end else begin
      head_r      <= head_nxt;
      drain_pos_r <= drain_pos_nxt;
    end
  end

  assign o_head = head_r;

  // Flush roll-back
  logic [SQ_ENTRIES-1:0] kill_first;
  logic [IDX_W-1:0] kill_entry;

  always_comb begin
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      kill_first[i] = i_kill[i] &&
          (!i_kill[step(IDX_W'(i), SQ_ENTRIES-1)] || SQ_IDX_W'(i) == head_r.idx);
    end
  end

  sp_onehot_enc #(
      .N(SQ_ENTRIES)
  ) u_kill_enc (
      .i_onehot(kill_first),
      .o_index (kill_entry)
  );

  assign o_flush_hit = |i_kill;
  assign o_flush_tail.idx = SQ_IDX_W'(kill_entry);
  assign o_flush_tail.wrap = i_wrap[kill_entry];

`ifndef SYNTHESIS
  a_flush_tail_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      kill_first
  ) && (o_flush_hit == |kill_first));

  a_drain_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_ready[1] && drain_cand1 |-> i_drain_ready[0]);

  // The atomics unit finishes only the head entry, where the hand-over waits
  a_atomic_done_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_atomic_done != '0 |->
      i_atomic_done == (SQ_ENTRIES'(1) << entry_index(
      head_r.idx
  )) && drain_pos_r == head_r);

  a_atomic_never_handed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_hand_now & i_atomic) == '0);

  // Entry reads stay inside a queue that is not a power of two long
  a_drain_pos_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(drain_pos_r.idx) < SQ_ENTRIES && 32'(drain_pos1.idx) < SQ_ENTRIES);

  a_head_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(head_r.idx) < SQ_ENTRIES);

  for (genvar k = 0; k < FREE_PER_CYCLE; k++) begin : g_free_range
    a_free_entry_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(step(
        entry_index(head_r.idx), k
    )) < SQ_ENTRIES);
  end

  a_flush_tail_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(kill_entry) < SQ_ENTRIES);
`endif

endmodule
