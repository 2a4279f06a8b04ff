// Load pipe stage 4 outcome: what one half of a load did, and the join of
// the two halves of a split load. Half 0 waits in a register for half 1, which
// is always one stage behind it, and keeps collecting snoop and eviction marks
// while it waits.
module sp_load_pipe_result
  import sp_lsu_pkg::*;
#(
    parameter int unsigned PIPE_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Half in stage 4, not flushed
    input logic                      i_valid,
    input logic                      i_split,
    input logic                      i_half,
    input logic       [LQ_IDX_W-1:0] i_lq_idx,
    input byte_mask_t                i_mask,
    input wait_e                     i_hold,
    input va_t                       i_va,
    input line_addr_t                i_line,
    input logic                      i_marked,
    input line_mark_t                i_mark,

    // Translation and bank grant from stage 1
    input logic    i_ok,
    input logic    i_fault,
    input cause_e  i_cause,
    input logic    i_tlb_miss,
    input ptw_id_t i_miss_id,
    input logic    i_granted,

    // Cache, forwarding and miss answers
    input logic         i_cache_hit,
    input xdata_t       i_cache_data,
    input logic         i_fwd_hit,
    input fwd_rsp_t     i_fwd_rsp,
    // The prefetch fields of the miss answer matter only to stage 3
    /* verilator lint_off UNUSEDSIGNAL */
    input ld_miss_rsp_t i_miss,
    /* verilator lint_on UNUSEDSIGNAL */

    // This half alone
    output ld_outcome_e o_half_outcome,
    output xdata_t      o_half_data,
    output cause_e      o_half_cause,
    output va_t         o_half_tval,

    // The whole load
    output xdata_t                     o_word0,
    output ld_outcome_e                o_outcome,
    output wait_e                      o_reason,
    output logic        [SQ_IDX_W-1:0] o_wait_id,
    output cause_e                     o_cause,
    output va_t                        o_tval,
    output logic                       o_src_cache,
    output sq_pos_t                    o_src_oldest,
    output logic                       o_marked
);

  typedef struct packed {
    ld_outcome_e         outcome;
    wait_e               reason;
    logic [SQ_IDX_W-1:0] wait_id;
    logic                tlb_wait;
    cause_e              cause;
    va_t                 tval;
    xdata_t              data;
    logic                src_cache;
    logic                any_store;
    sq_pos_t             src_oldest;
    logic                marked;
  } result_t;

  byte_mask_t                fwd_mask;
  logic                      needs_cache;
  result_t                   half;
  logic                      h0_valid_r;
  logic                      h0_valid_nxt;
  logic       [LQ_IDX_W-1:0] h0_lq_idx_r;
  logic       [LQ_IDX_W-1:0] h0_lq_idx_nxt;
  line_addr_t                h0_line_r;
  line_addr_t                h0_line_nxt;
  result_t                   h0_r;
  result_t                   h0_nxt;
  logic                      h0_mark;

  assign fwd_mask = i_fwd_hit ? i_fwd_rsp.fwd_mask : '0;
  assign needs_cache = |(i_mask & ~fwd_mask);

  // Outcome of this half
  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      half.data[8*b+:8] = fwd_mask[b] ? i_fwd_rsp.fwd_data[8*b+:8] : i_cache_data[8*b+:8];
    end
    half.outcome    = OUT_DONE;
    half.reason     = WAIT_NONE;
    half.wait_id    = '0;
    half.tlb_wait   = 1'b0;
    half.cause      = i_cause;
    half.tval       = i_va;
    half.src_cache  = needs_cache;
    half.any_store  = i_fwd_hit && i_fwd_rsp.any_store;
    half.src_oldest = i_fwd_rsp.src_oldest;
    half.marked     = i_marked;

    if (i_fault) begin
      half.outcome = OUT_FAULT;
    end else if (i_tlb_miss) begin
      half.outcome  = OUT_SLEEP;
      half.reason   = WAIT_TLB_MISS;
      half.wait_id  = SQ_IDX_W'(i_miss_id);
      half.tlb_wait = 1'b1;
    end else if (!i_ok) begin
      // A full walk table, or a lookup that found nothing to say
      half.outcome  = OUT_SLEEP;
      half.reason   = WAIT_TLB_FULL;
      half.tlb_wait = 1'b1;
    end else if (i_hold != WAIT_NONE) begin
      half.outcome = OUT_SLEEP;
      half.reason  = i_hold;
    end else if (i_fwd_hit && i_fwd_rsp.wait_atomic) begin
      half.outcome = OUT_SLEEP;
      half.reason  = WAIT_ATOMIC;
      half.wait_id = i_fwd_rsp.wait_idx;
    end else if (i_fwd_hit && i_fwd_rsp.wait_data) begin
      half.outcome = OUT_SLEEP;
      half.reason  = WAIT_ST_DATA;
      half.wait_id = i_fwd_rsp.wait_idx;
    end else if (needs_cache && !i_granted) begin
      half.outcome = OUT_SLEEP;
      half.reason  = WAIT_NONE;
    end else if (needs_cache && !i_cache_hit) begin
      half.outcome = OUT_SLEEP;
      if (i_miss.ack && !i_miss.installed) begin
        half.reason  = WAIT_FILL;
        half.wait_id = SQ_IDX_W'(i_miss.fb_id);
      end else if (!i_miss.ack && i_miss.full) begin
        half.reason = WAIT_FB_FULL;
      end else begin
        half.reason = WAIT_NONE;
      end
    end
  end

  assign o_half_outcome = half.outcome;
  assign o_half_data = half.data;
  assign o_half_cause = half.cause;
  assign o_half_tval = half.tval;

  // Join the halves. A fault of half 0 wins, and so does a translation wait
  // of half 0, because half 0 might still fault.
  always_comb begin
    o_outcome    = half.outcome;
    o_reason     = half.reason;
    o_wait_id    = half.wait_id;
    o_cause      = half.cause;
    o_tval       = half.tval;
    o_src_cache  = half.src_cache;
    o_src_oldest = half.src_oldest;

    if (i_split) begin
      o_src_cache = half.src_cache || h0_r.src_cache;
      if (h0_r.any_store && (!half.any_store || sq_older(h0_r.src_oldest, half.src_oldest))) begin
        o_src_oldest = h0_r.src_oldest;
      end

      if (h0_r.outcome == OUT_FAULT || h0_r.tlb_wait) begin
        o_outcome = h0_r.outcome;
        o_reason  = h0_r.reason;
        o_wait_id = h0_r.wait_id;
        o_cause   = h0_r.cause;
        o_tval    = h0_r.tval;
      end else if (half.outcome != OUT_FAULT && h0_r.outcome == OUT_SLEEP &&
                   (h0_r.reason != WAIT_NONE || half.outcome != OUT_SLEEP)) begin
        o_outcome = OUT_SLEEP;
        o_reason  = h0_r.reason;
        o_wait_id = h0_r.wait_id;
      end
    end
  end

  assign o_word0 = i_split ? h0_r.data : half.data;

  // Half 0 keeps collecting marks while it waits for half 1
  assign h0_mark = h0_r.marked || (i_mark.valid && i_mark.line == h0_line_r);
  assign o_marked = i_marked || (i_split && h0_mark);

  // Half 0 register
  assign h0_valid_nxt = i_valid && i_split && !i_half;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h0_valid_r <= 1'b0;
    end else begin
      h0_valid_r <= h0_valid_nxt;
    end
  end

  always_comb begin
    h0_nxt        = h0_r;
    h0_lq_idx_nxt = h0_lq_idx_r;
    h0_line_nxt   = h0_line_r;
    if (h0_valid_nxt) begin
      h0_nxt        = half;
      h0_lq_idx_nxt = i_lq_idx;
      h0_line_nxt   = i_line;
    end
  end

  always_ff @(posedge i_clk) begin
    h0_r        <= h0_nxt;
    h0_lq_idx_r <= h0_lq_idx_nxt;
    h0_line_r   <= h0_line_nxt;
  end

  //--------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------

`ifndef SYNTHESIS
  // Half 1 finds half 0 of the same load waiting
  a_half0_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && i_split && i_half) |-> (h0_valid_r && h0_lq_idx_r == i_lq_idx))
  else $error("load pipe %0d: a_half0_waits", PIPE_ID);

  // Cover points of the test plan
  c_split_stores_and_cache :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_split && i_half && o_outcome == OUT_DONE &&
      h0_r.any_store && half.any_store && o_src_cache);

  c_split_second_tlb_miss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_split && i_half && i_tlb_miss && h0_r.outcome != OUT_FAULT);
`endif

endmodule
