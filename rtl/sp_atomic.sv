// Exclusives and atomics: LR, SC and AMO at the retire pointer
//
// We take the op at the store-queue head once the retire pointer is on it and
// run it through the line pipe, fetching ownership and resending when the line
// is not in E or M. After the op performs we ask the load queue to re-execute
// marked younger loads, write the result back through load pipe 0 and free the
// entry. The reservation and the snoop hold are kept in sp_atomic_resv, and
// o_amo_busy is raised once an SC or AMO can no longer be flushed.
module sp_atomic
  import sp_lsu_pkg::*;
#(
    parameter int unsigned HOLD_CYCLES = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Store queue head
    // The class does not matter here, because every op re-executes the
    // marked younger loads whatever its class
    /* verilator lint_off UNUSEDSIGNAL */
    input  atomic_head_t i_head,
    /* verilator lint_on UNUSEDSIGNAL */
    output atomic_done_t o_done,
    output atomic_done_t o_read,
    input  logic         i_resv_flush,
    input  age_t         i_retire_age,

    // Flush
    input logic i_flush_valid,
    input age_t i_flush_age,

    // Line pipe
    output atomic_req_t             o_dc_req,
    input  logic                    i_dc_ready,
    output logic                    o_dc_resv,
    output logic                    o_dc_kill,
    input  atomic_rsp_t             i_dc_rsp,
    input  logic        [FB_ID_W:0] i_install_now,
    input  line_mark_t              i_mark,
    output snp_hold_t               o_snp_hold,

    // Ownership
    output own_req_t              o_own_req,
    input  logic                  i_own_ack,
    input  fb_id_t                i_own_fb_id,
    input  logic     [FB_MAX-1:0] i_fb_busy,

    // Re-execution of marked younger loads
    output reexec_req_t o_reexec,
    input  logic        i_reexec_ready,

    // Writeback through load pipe 0
    output atomic_wb_t o_wb,
    input  logic       i_wb_ack,

    output logic o_amo_busy
);

  localparam int unsigned HALF_W = XLEN / 2;

  typedef enum logic [2:0] {
    OP_IDLE   = 3'd0,
    OP_START  = 3'd1,
    OP_REQ    = 3'd2,
    OP_FLIGHT = 3'd3,
    OP_FILL   = 3'd4,
    OP_REEXEC = 3'd5,
    OP_WB     = 3'd6,
    OP_DONE   = 3'd7
  } op_state_e;

  // The op as it was at the head
  typedef struct packed {
    logic [SQ_IDX_W-1:0] sq_idx;
    mem_kind_e           kind;
    amo_op_e             amo_op;
    mem_size_e           size;
    age_t                age;
    rd_t                 rd;
    lq_pos_t             lq_pos;
    logic                fault;
    cause_e              cause;
    va_t                 tval;
    word_addr_t          word_addr;
    byte_mask_t          mask;
    xdata_t              data;
  } op_t;

  //--------------------------------------------------------------------
  // Registers
  //--------------------------------------------------------------------

  op_state_e  state_r;
  op_state_e  state_nxt;
  op_t        op_r;
  op_t        op_nxt;
  logic       kill_r;
  logic       kill_nxt;
  fb_id_t     fb_r;
  fb_id_t     fb_nxt;
  xdata_t     result_r;
  xdata_t     result_nxt;
  logic       finished_r;
  logic       finished_nxt;
  logic       busy_r;
  logic       busy_nxt;
  logic       passed_r;
  logic       passed_nxt;

  //--------------------------------------------------------------------
  // Events
  //--------------------------------------------------------------------

  line_addr_t op_line;
  logic       head_ok;
  logic       head_flushed;
  logic       start;
  logic       flush_hit;
  logic       op_live;
  logic       cancel;
  logic       resv_match;
  logic       rsp_take;
  logic       rsp_killed;
  logic       performed;
  logic       own_need;
  logic       fill_installed;
  logic       fill_gone;

  assign op_line = op_r.word_addr[WORD_ADDR_W-1:BANK_W];

  // Start at the retire pointer. A flush in the same cycle that reaches the
  // head keeps us idle, and an op we have already freed is not taken again
  // while the store queue's head output still shows it.
  assign head_flushed = i_flush_valid && !age_older(i_head.age, i_flush_age);
  assign head_ok = i_head.valid && i_head.ready && i_head.age == i_retire_age &&
      !(finished_r && i_head.age == op_r.age && i_head.sq_idx == op_r.sq_idx);
  assign start = state_r == OP_IDLE && head_ok && !head_flushed;

  // A flush at or older than the op removes it. Until the commit point it
  // cancels the op, and after it only an LR can still be flushed.
  assign op_live = state_r != OP_IDLE;
  assign flush_hit = i_flush_valid && !age_older(op_r.age, i_flush_age);
  assign cancel = op_live && flush_hit;

  // Line pipe answer
  assign rsp_take = state_r == OP_FLIGHT && i_dc_rsp.valid;
  assign rsp_killed = rsp_take && (i_dc_rsp.killed || kill_r || flush_hit);
  assign performed  = rsp_take && !rsp_killed &&
      (i_dc_rsp.result == ATOMIC_DONE || i_dc_rsp.result == ATOMIC_SC_FAIL);
  assign own_need = rsp_take && !rsp_killed &&
      (i_dc_rsp.result == ATOMIC_NEED_GETM || i_dc_rsp.result == ATOMIC_NEED_UPGRADE);

  // Fill of the line we asked ownership for
  assign fill_installed = state_r == OP_FILL && i_install_now[FB_ID_W] &&
      i_install_now[FB_ID_W-1:0] == fb_r;
  assign fill_gone = state_r == OP_FILL && !i_fb_busy[fb_r];

  //--------------------------------------------------------------------
  // Result
  //--------------------------------------------------------------------

  logic   [HALF_W-1:0] old_half;
  xdata_t              load_value;

  assign old_half = op_r.mask[WORD_BYTES/2] ? i_dc_rsp.old_data[XLEN-1:HALF_W] :
      i_dc_rsp.old_data[HALF_W-1:0];
  assign load_value = (op_r.size == SIZE_W) ? {{HALF_W{old_half[HALF_W-1]}}, old_half} :
      i_dc_rsp.old_data;

  //--------------------------------------------------------------------
  // Op sequence
  //--------------------------------------------------------------------

  always_comb begin
    state_nxt    = state_r;
    op_nxt       = op_r;
    kill_nxt     = kill_r;
    fb_nxt       = fb_r;
    result_nxt   = result_r;
    finished_nxt = finished_r;

    // The freed op may be seen again only after a flush or a retire
    if (finished_r && (flush_hit || i_retire_age != op_r.age)) begin
      finished_nxt = 1'b0;
    end

    case (state_r)
      OP_IDLE: begin
        if (start) begin
          state_nxt        = OP_START;
          finished_nxt     = 1'b0;
          kill_nxt         = 1'b0;
          op_nxt.sq_idx    = i_head.sq_idx;
          op_nxt.kind      = i_head.kind;
          op_nxt.amo_op    = i_head.amo_op;
          op_nxt.size      = i_head.size;
          op_nxt.age       = i_head.age;
          op_nxt.rd        = i_head.rd;
          op_nxt.lq_pos    = i_head.lq_pos;
          op_nxt.fault     = i_head.fault;
          op_nxt.cause     = i_head.cause;
          op_nxt.tval      = i_head.tval;
          op_nxt.word_addr = i_head.word_addr;
          op_nxt.mask      = i_head.mask;
          op_nxt.data      = i_head.data;
        end
      end

      // A fault goes straight to writeback. An SC without a reservation on
      // its line fails here, which is its commit point.
      OP_START: begin
        result_nxt = '0;
        if (op_r.fault) begin
          state_nxt = OP_WB;
        end else if (op_r.kind == KIND_SC && !resv_match) begin
          result_nxt = XLEN'(1);
          state_nxt  = OP_REEXEC;
        end else begin
          state_nxt = OP_REQ;
        end
      end

      // A flushed request stays up until the line pipe takes it, and is
      // then killed in flight
      OP_REQ: begin
        if (flush_hit) begin
          kill_nxt = 1'b1;
        end
        if (i_dc_ready) begin
          state_nxt = OP_FLIGHT;
        end
      end

      OP_FLIGHT: begin
        if (flush_hit) begin
          kill_nxt = 1'b1;
        end
        if (rsp_take) begin
          if (rsp_killed) begin
            state_nxt = OP_IDLE;
          end else begin
            case (i_dc_rsp.result)
              ATOMIC_DONE: begin
                result_nxt = (op_r.kind == KIND_SC) ? '0 : load_value;
                state_nxt  = OP_REEXEC;
              end
              ATOMIC_SC_FAIL: begin
                result_nxt = XLEN'(1);
                state_nxt  = OP_REEXEC;
              end
              ATOMIC_NEED_GETM, ATOMIC_NEED_UPGRADE: begin
                fb_nxt    = i_own_fb_id;
                state_nxt = i_own_ack ? OP_FILL : OP_REQ;
              end
            endcase
          end
        end
      end

      OP_FILL: begin
        if (fill_installed || fill_gone) begin
          state_nxt = OP_REQ;
        end
      end

      OP_REEXEC: begin
        if (i_reexec_ready) begin
          state_nxt = OP_WB;
        end
      end

      OP_WB: begin
        if (i_wb_ack) begin
          state_nxt = OP_DONE;
        end
      end

      // The entry is freed once the retire pointer has left the op, so the
      // core never sees its credit before it has retired the op
      OP_DONE: begin
        if (passed_r) begin
          state_nxt    = OP_IDLE;
          finished_nxt = 1'b1;
        end
      end

      default: state_nxt = OP_IDLE;
    endcase

    // Cancel: nothing more is sent for the op. An op in the line pipe is
    // first killed there and waits for its answer.
    if (cancel && state_r != OP_REQ && state_r != OP_FLIGHT) begin
      state_nxt    = OP_IDLE;
      finished_nxt = 1'b0;
    end
  end

  //--------------------------------------------------------------------
  // Reservation and hold
  //--------------------------------------------------------------------

  logic commit_lr;
  logic commit_sc;
  logic commit_amo;
  logic cancel_resv;
  logic op_removed;

  assign commit_lr = performed && op_r.kind == KIND_LR;
  assign commit_amo = performed && op_r.kind == KIND_AMO;
  assign commit_sc = (performed && op_r.kind == KIND_SC) ||
      (state_r == OP_START && !flush_hit && !op_r.fault && op_r.kind == KIND_SC && !resv_match);

  assign op_removed = cancel || rsp_killed;

  // The read of an LR or AMO ends at its commit point, or at the writeback of
  // its fault, and the barrier counters stop counting it as a load
  assign o_read.valid = commit_lr || commit_amo ||
      (o_wb.valid && i_wb_ack && op_r.fault && op_r.kind != KIND_SC && !flush_hit);
  assign o_read.sq_idx = op_r.sq_idx;

  // A cancelled LR or SC clears the reservation, unless it faulted and never
  // reached the cache. The store queue also tells us of a flush that removes
  // the LR or SC at the retire pointer before we take it, for example while
  // the entry ahead of it is still being freed, so that the outcome does not
  // depend on how far the op got. A younger one that a flush takes with it
  // leaves the reservation.
  assign cancel_resv = (op_removed && !op_r.fault &&
      (op_r.kind == KIND_LR || op_r.kind == KIND_SC)) || i_resv_flush;

  sp_atomic_resv #(
      .HOLD_CYCLES(HOLD_CYCLES)
  ) u_resv (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_op_line       (op_line),
      .i_fill_installed(fill_installed),
      .i_cancel        (cancel),
      .i_op_removed    (op_removed),
      .i_commit_lr     (commit_lr),
      .i_commit_sc     (commit_sc),
      .i_commit_amo    (commit_amo),
      .i_cancel_resv   (cancel_resv),
      .i_mark          (i_mark),
      .o_resv_match    (resv_match),
      .o_snp_hold      (o_snp_hold)
  );

  //--------------------------------------------------------------------
  // Busy: from the cycle after an SC or AMO commit point until the cycle
  // after the retire pointer has left the op
  //--------------------------------------------------------------------

  always_comb begin
    busy_nxt = busy_r;
    if (busy_r && i_retire_age != op_r.age) begin
      busy_nxt = 1'b0;
    end
    if (commit_sc || commit_amo) begin
      busy_nxt = 1'b1;
    end
  end

  // Retire pointer past a done op
  assign passed_nxt = state_r == OP_DONE && !passed_r && i_retire_age != op_r.age && !flush_hit;

  //--------------------------------------------------------------------
  // Flops
  //--------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= OP_IDLE;
      kill_r     <= 1'b0;
      finished_r <= 1'b0;
      busy_r     <= 1'b0;
      passed_r   <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      kill_r     <= kill_nxt;
      finished_r <= finished_nxt;
      busy_r     <= busy_nxt;
      passed_r   <= passed_nxt;
    end
  end

  // Payload, qualified by the control state above
  always_ff @(posedge i_clk) begin
    op_r     <= op_nxt;
    fb_r     <= fb_nxt;
    result_r <= result_nxt;
  end

  //--------------------------------------------------------------------
  // Outputs
  //--------------------------------------------------------------------

  assign o_dc_req.valid     = state_r == OP_REQ;
  assign o_dc_req.kind      = op_r.kind;
  assign o_dc_req.amo_op    = op_r.amo_op;
  assign o_dc_req.size      = op_r.size;
  assign o_dc_req.word_addr = op_r.word_addr;
  assign o_dc_req.mask      = op_r.mask;
  assign o_dc_req.data      = op_r.data;

  // The kill follows a flush in the same cycle, because the P4 cycle is
  // still before the commit point
  assign o_dc_resv          = resv_match;
  assign o_dc_kill          = kill_r || flush_hit;

  // Ownership is asked for in the cycle of the answer, as the drain does
  assign o_own_req.valid    = own_need;
  assign o_own_req.line     = op_line;
  assign o_own_req.upgrade  = i_dc_rsp.result == ATOMIC_NEED_UPGRADE;
  assign o_own_req.way      = i_dc_rsp.way;

  assign o_reexec.valid     = state_r == OP_REEXEC;
  assign o_reexec.pos       = op_r.lq_pos;

  assign o_wb.valid         = state_r == OP_WB;
  assign o_wb.age           = op_r.age;
  assign o_wb.rd            = op_r.rd;
  assign o_wb.data          = result_r;
  assign o_wb.fault         = op_r.fault;
  assign o_wb.cause         = op_r.cause;
  assign o_wb.tval          = op_r.tval;

  assign o_done.valid       = state_r == OP_DONE && passed_r && !flush_hit;
  assign o_done.sq_idx      = op_r.sq_idx;

  assign o_amo_busy         = busy_r;

`ifndef SYNTHESIS
  logic reexec_taken_r;
  logic reexec_taken_nxt;
  logic wb_taken_r;
  logic wb_taken_nxt;

  always_comb begin
    reexec_taken_nxt = reexec_taken_r;
    wb_taken_nxt     = wb_taken_r;

    if (start) begin
      reexec_taken_nxt = 1'b0;
      wb_taken_nxt     = 1'b0;
    end else begin
      if (o_reexec.valid && i_reexec_ready) reexec_taken_nxt = 1'b1;
      if (o_wb.valid && i_wb_ack) wb_taken_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reexec_taken_r <= 1'b0;
      wb_taken_r     <= 1'b0;
    end else begin
      reexec_taken_r <= reexec_taken_nxt;
      wb_taken_r     <= wb_taken_nxt;
    end
  end

  // One op at a time
  a_one_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_dc_req.valid, o_reexec.valid, o_wb.valid, o_done.valid}
  ));

  // The op just freed is never taken again
  a_start_new_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> !(busy_r && i_retire_age == op_r.age));

  // The entry freed is the store-queue head
  a_done_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done.valid |-> i_head.valid && i_head.sq_idx == o_done.sq_idx);

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dc_rsp.valid |-> state_r == OP_FLIGHT);

  a_killed_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dc_rsp.valid && o_dc_kill |-> i_dc_rsp.killed);

  a_own_only_lr_amo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_own_req.valid |-> op_r.kind != KIND_SC);

  // No writeback of a performed op before its re-execution request was taken,
  // and no free before the writeback
  a_wb_after_reexec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb.valid && !op_r.fault |-> reexec_taken_r);

  a_done_after_wb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done.valid |-> wb_taken_r);

  // Requests stay up, unchanged, until taken
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dc_req.valid && !i_dc_ready |=> o_dc_req.valid && $stable(
      o_dc_req
  ));

  a_reexec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reexec.valid && !i_reexec_ready |=> (o_reexec.valid && $stable(
      o_reexec
  )) || $past(
      cancel
  ));

  a_wb_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb.valid && !i_wb_ack |=> (o_wb.valid && $stable(
      o_wb
  )) || $past(
      cancel
  ));

  // Busy
  a_busy_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_amo_busy);

  a_busy_rises_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_amo_busy ##1 o_amo_busy |-> $past(
      commit_sc || commit_amo
  ));

  a_busy_no_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_amo_busy && i_flush_valid |-> age_older(
      op_r.age, i_flush_age
  ));

  a_busy_not_cancelled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_amo_busy |-> !cancel);

  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_dc_req.valid && !o_reexec.valid &&
      !o_wb.valid && !o_done.valid && !o_snp_hold.valid && !o_own_req.valid);

  // Cover points of the test plan
  c_flush_at_sc_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take && op_r.kind == KIND_SC && i_dc_rsp.result == ATOMIC_DONE && flush_hit);
`endif

endmodule
