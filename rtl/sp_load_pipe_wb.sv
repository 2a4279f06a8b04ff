// Load pipe writeback register and its writers.
//
// Stage 4 writes first. A hit or a fault in stage 3 writes when stage 4 does
// not, and otherwise moves on to write from stage 4 a cycle later. The atomics
// unit's result, on pipe 0 only, takes the register in any cycle stage 4 leaves
// free, ahead of stage 3. Its writeback has load queue index zero and makes no
// load queue event.
module sp_load_pipe_wb
  import sp_lsu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Stage 3: a hit or fault that may write now
    input  logic                      i_s3_valid,
    input  logic                      i_s3_plain,
    input  logic                      i_s3_split,
    input  logic                      i_s3_half,
    input  logic       [LQ_IDX_W-1:0] i_s3_lq_idx,
    // The writeback uses only some of a load's static fields
    // verilator lint_off UNUSEDSIGNAL
    input  lq_static_t                i_s3_info,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [         2:0] i_s3_offset,
    input  xdata_t                    i_s3_cache_data,
    input  logic                      i_s3_fault,
    input  cause_e                    i_s3_cause,
    input  va_t                       i_s3_tval,
    input  line_addr_t                i_s3_line,
    output logic                      o_s3_wb,

    // Half 0 of a split load in stage 4, beside its half 1 in stage 3
    input ld_outcome_e i_h0_outcome,
    input xdata_t      i_h0_data,
    input cause_e      i_h0_cause,
    input va_t         i_h0_tval,

    // Stage 4 writeback
    input logic                      i_s4_wb,
    input logic       [LQ_IDX_W-1:0] i_s4_lq_idx,
    // verilator lint_off UNUSEDSIGNAL
    input lq_static_t                i_s4_info,
    // verilator lint_on UNUSEDSIGNAL
    input xdata_t                    i_s4_data,
    input logic                      i_s4_fault,
    input cause_e                    i_s4_cause,
    input va_t                       i_s4_tval,
    input line_addr_t                i_s4_line,
    input logic                      i_s4_split,

    // Atomics unit
    input  atomic_wb_t i_atomic_wb,
    output logic       o_atomic_wb_ack,

    // Load queue and core
    output lq_wb_t                o_lq_wb,
    output logic                  o_wb_valid,
    output logic   [LQ_IDX_W-1:0] o_wb_lq_idx,
    output age_t                  o_wb_age,
    output rd_t                   o_wb_rd,
    output xdata_t                o_wb_data,
    output logic                  o_wb_fault,
    output cause_e                o_wb_cause,
    output va_t                   o_wb_tval
);

  function automatic logic acquire_class(ord_class_e ord);
    return ord == ORD_ACQ_PC || ord == ORD_ACQ_SC || ord == ORD_ACQ_REL;
  endfunction

  // Stage 3 writer
  //
  // Half 1 of a split load finishes here too when half 0, now in stage 4, is
  // done or faulted, so line-crossing hits do not hold up the hits behind them.
  logic   s3_h0_fault;
  logic   s3_wb_ready;
  xdata_t s3_data;

  assign s3_h0_fault = i_h0_outcome == OUT_FAULT;

  always_comb begin
    s3_wb_ready = 1'b0;
    if (i_s3_valid) begin
      if (!i_s3_split) begin
        s3_wb_ready = i_s3_plain;
      end else if (i_s3_half) begin
        s3_wb_ready = s3_h0_fault || (i_h0_outcome == OUT_DONE && i_s3_plain);
      end
    end
  end

  assign o_atomic_wb_ack = i_atomic_wb.valid && !i_s4_wb;
  assign o_s3_wb = s3_wb_ready && !i_s4_wb && !o_atomic_wb_ack;

  sp_load_pipe_align u_s3_align (
      .i_word0 (i_s3_split ? i_h0_data : i_s3_cache_data),
      .i_word1 (i_s3_cache_data),
      .i_offset(i_s3_offset),
      .i_size  (i_s3_info.size),
      .i_sign  (i_s3_info.sign),
      .o_data  (s3_data)
  );

  // Register
  logic                  wb_valid_r;
  logic                  wb_valid_nxt;
  logic                  wb_atomic_r;
  logic                  wb_atomic_nxt;
  line_addr_t            wb_line_r;
  line_addr_t            wb_line_nxt;
  line_addr_t            wb_first_line_r;
  line_addr_t            wb_first_line_nxt;
  logic                  wb_split_r;
  logic                  wb_split_nxt;
  logic                  wb_acquire_r;
  logic                  wb_acquire_nxt;
  logic   [LQ_IDX_W-1:0] wb_lq_idx_r;
  logic   [LQ_IDX_W-1:0] wb_lq_idx_nxt;
  age_t                  wb_age_r;
  age_t                  wb_age_nxt;
  rd_t                   wb_rd_r;
  rd_t                   wb_rd_nxt;
  xdata_t                wb_data_r;
  xdata_t                wb_data_nxt;
  logic                  wb_fault_r;
  logic                  wb_fault_nxt;
  cause_e                wb_cause_r;
  cause_e                wb_cause_nxt;
  va_t                   wb_tval_r;
  va_t                   wb_tval_nxt;

  assign wb_valid_nxt  = o_s3_wb || i_s4_wb || o_atomic_wb_ack;
  assign wb_atomic_nxt = o_atomic_wb_ack;

  // Line of half 0 of a split load. From stage 3 it is the line in stage 4.
  // Half 0 leaves stage 4 in the cycle before half 1 writes back from there,
  // so we keep stage 4's line for one cycle.
  line_addr_t s4_prev_line_r;
  line_addr_t s4_prev_line_nxt;

  assign s4_prev_line_nxt = i_s4_line;

  always_ff @(posedge i_clk) begin
    s4_prev_line_r <= s4_prev_line_nxt;
  end

  // Lines and class for the load queue's searches, beside the data path
  always_comb begin
    wb_line_nxt       = wb_line_r;
    wb_first_line_nxt = wb_first_line_r;
    wb_split_nxt      = wb_split_r;
    wb_acquire_nxt    = wb_acquire_r;
    if (i_s4_wb) begin
      wb_line_nxt       = i_s4_line;
      wb_first_line_nxt = i_s4_split ? s4_prev_line_r : i_s4_line;
      wb_split_nxt      = i_s4_split;
      wb_acquire_nxt    = acquire_class(i_s4_info.ord);
    end else if (o_s3_wb) begin
      wb_line_nxt       = i_s3_line;
      wb_first_line_nxt = i_s3_split ? i_s4_line : i_s3_line;
      wb_split_nxt      = i_s3_split;
      wb_acquire_nxt    = acquire_class(i_s3_info.ord);
    end
  end

  always_comb begin
    wb_lq_idx_nxt = wb_lq_idx_r;
    wb_age_nxt    = wb_age_r;
    wb_rd_nxt     = wb_rd_r;
    wb_data_nxt   = wb_data_r;
    wb_fault_nxt  = wb_fault_r;
    wb_cause_nxt  = wb_cause_r;
    wb_tval_nxt   = wb_tval_r;
    if (i_s4_wb) begin
      wb_lq_idx_nxt = i_s4_lq_idx;
      wb_age_nxt    = i_s4_info.age;
      wb_rd_nxt     = i_s4_info.rd;
      wb_data_nxt   = i_s4_data;
      wb_fault_nxt  = i_s4_fault;
      wb_cause_nxt  = i_s4_cause;
      wb_tval_nxt   = i_s4_tval;
    end else if (o_atomic_wb_ack) begin
      wb_lq_idx_nxt = '0;
      wb_age_nxt    = i_atomic_wb.age;
      wb_rd_nxt     = i_atomic_wb.rd;
      wb_data_nxt   = i_atomic_wb.data;
      wb_fault_nxt  = i_atomic_wb.fault;
      wb_cause_nxt  = i_atomic_wb.cause;
      wb_tval_nxt   = i_atomic_wb.tval;
    end else if (o_s3_wb) begin
      wb_lq_idx_nxt = i_s3_lq_idx;
      wb_age_nxt    = i_s3_info.age;
      wb_rd_nxt     = i_s3_info.rd;
      wb_data_nxt   = s3_data;
      if (i_s3_split && s3_h0_fault) begin
        wb_fault_nxt = 1'b1;
        wb_cause_nxt = i_h0_cause;
        wb_tval_nxt  = i_h0_tval;
      end else begin
        wb_fault_nxt = i_s3_fault;
        wb_cause_nxt = i_s3_cause;
        wb_tval_nxt  = i_s3_tval;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r  <= 1'b0;
      wb_atomic_r <= 1'b0;
    end else begin
      wb_valid_r  <= wb_valid_nxt;
      wb_atomic_r <= wb_atomic_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wb_line_r       <= wb_line_nxt;
    wb_first_line_r <= wb_first_line_nxt;
    wb_split_r      <= wb_split_nxt;
    wb_acquire_r    <= wb_acquire_nxt;
    wb_lq_idx_r     <= wb_lq_idx_nxt;
    wb_age_r        <= wb_age_nxt;
    wb_rd_r         <= wb_rd_nxt;
    wb_data_r       <= wb_data_nxt;
    wb_fault_r      <= wb_fault_nxt;
    wb_cause_r      <= wb_cause_nxt;
    wb_tval_r       <= wb_tval_nxt;
  end

  // Ports
  //
  // We gate the payload with valid instead of resetting it, because an AND
  // on a port is cheaper than a reset term on the D path of these
  // load-enabled registers, and the ports have most of the cycle to spare.
  // Cause and tval read zero without a fault, and data reads zero with one.
  logic wb_clean;
  logic wb_faulted;

  assign wb_clean        = wb_valid_r && !wb_fault_r;
  assign wb_faulted      = wb_valid_r && wb_fault_r;

  assign o_wb_valid      = wb_valid_r;
  assign o_wb_lq_idx     = wb_valid_r ? wb_lq_idx_r : '0;
  assign o_wb_age        = wb_valid_r ? wb_age_r : '0;
  assign o_wb_rd         = wb_valid_r ? wb_rd_r : '0;
  assign o_wb_fault      = wb_faulted;
  assign o_wb_data       = wb_clean ? wb_data_r : '0;
  assign o_wb_cause      = wb_faulted ? wb_cause_r : cause_e'(0);
  assign o_wb_tval       = wb_faulted ? wb_tval_r : '0;

  assign o_lq_wb.valid      = wb_valid_r && !wb_atomic_r;
  assign o_lq_wb.fault      = wb_fault_r;
  assign o_lq_wb.lq_idx     = wb_lq_idx_r;
  assign o_lq_wb.age        = wb_age_r;
  assign o_lq_wb.line       = wb_line_r;
  assign o_lq_wb.split      = wb_split_r;
  assign o_lq_wb.acquire    = wb_acquire_r;
  assign o_lq_wb.first_line = wb_first_line_r;

`ifndef SYNTHESIS
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_s3_wb, i_s4_wb, o_atomic_wb_ack}
  ));

  // Half 1 of a split load writes back from stage 4 right behind its half 0
  a_s4_half0_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_s4_wb && i_s4_split) |-> $past(i_s4_lq_idx) == i_s4_lq_idx);

  // Only a split load carries two lines
  a_one_line_unsplit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_lq_wb.valid && !o_lq_wb.split) |-> o_lq_wb.first_line == o_lq_wb.line);
`endif

endmodule
