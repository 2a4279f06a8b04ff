// Reservation and snoop hold of the atomics unit
//
// We keep the reservation of the last LR and one snoop hold. An LR opens the
// hold window on its line when it performs, and a fill that the op fetched
// for ownership opens a short hold from its install until the op performs or
// goes. A snoop or an eviction of the line, the SC, a cancelled LR or SC and
// the counter end them.
module sp_atomic_resv
  import sp_lsu_pkg::*;
#(
    parameter int unsigned HOLD_CYCLES = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // The op's line and its events
    input line_addr_t i_op_line,
    input logic       i_fill_installed,
    input logic       i_cancel,
    input logic       i_op_removed,
    input logic       i_commit_lr,
    input logic       i_commit_sc,
    input logic       i_commit_amo,
    input logic       i_cancel_resv,

    // Snoops and evictions
    input line_mark_t i_mark,

    output logic      o_resv_match,
    output snp_hold_t o_snp_hold
);

  localparam int unsigned HOLD_CNT_W = $clog2(HOLD_CYCLES);

  typedef logic [HOLD_CNT_W-1:0] hold_cnt_t;

  logic       resv_valid_r;
  logic       resv_valid_nxt;
  line_addr_t resv_line_r;
  line_addr_t resv_line_nxt;

  logic       hold_valid_r;
  logic       hold_valid_nxt;
  logic       hold_window_r;
  logic       hold_window_nxt;
  line_addr_t hold_line_r;
  line_addr_t hold_line_nxt;
  hold_cnt_t  hold_cnt_r;
  hold_cnt_t  hold_cnt_nxt;

  logic       mark_resv;
  logic       mark_hold;
  logic       cancel_fetch;

  // Marks
  assign mark_resv = i_mark.valid && resv_valid_r && i_mark.line == resv_line_r;
  assign mark_hold = i_mark.valid && hold_valid_r && i_mark.line == hold_line_r;
  assign o_resv_match = resv_valid_r && resv_line_r == i_op_line && !mark_resv;

  // The short hold of a fetched line ends with its op
  assign cancel_fetch = i_op_removed && hold_valid_r && !hold_window_r;

  always_comb begin
    resv_valid_nxt  = resv_valid_r;
    resv_line_nxt   = resv_line_r;
    hold_valid_nxt  = hold_valid_r;
    hold_window_nxt = hold_window_r;
    hold_line_nxt   = hold_line_r;
    hold_cnt_nxt    = hold_cnt_r;

    // Window time
    if (hold_valid_r) begin
      hold_cnt_nxt = hold_cnt_r + 1'b1;
      if (hold_cnt_r == HOLD_CNT_W'(HOLD_CYCLES - 1)) begin
        hold_valid_nxt = 1'b0;
      end
    end

    // A snoop or an eviction took the line
    if (mark_resv) begin
      resv_valid_nxt = 1'b0;
      if (hold_window_r) begin
        hold_valid_nxt = 1'b0;
      end
    end
    if (mark_hold) begin
      hold_valid_nxt = 1'b0;
    end

    // Short hold from the cycle after the install, so no snoop gets in first
    if (i_fill_installed && !i_cancel) begin
      hold_valid_nxt  = 1'b1;
      hold_window_nxt = 1'b0;
      hold_line_nxt   = i_op_line;
      hold_cnt_nxt    = '0;
    end

    // Commit point
    if (i_commit_lr) begin
      resv_valid_nxt  = 1'b1;
      resv_line_nxt   = i_op_line;
      hold_valid_nxt  = 1'b1;
      hold_window_nxt = 1'b1;
      hold_line_nxt   = i_op_line;
      hold_cnt_nxt    = '0;
    end
    if (i_commit_sc) begin
      resv_valid_nxt = 1'b0;
      hold_valid_nxt = 1'b0;
    end
    if (i_commit_amo && !hold_window_r) begin
      hold_valid_nxt = 1'b0;
    end

    // Cancel
    if (i_cancel_resv) begin
      resv_valid_nxt = 1'b0;
      hold_valid_nxt = 1'b0;
    end
    if (cancel_fetch) begin
      hold_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_valid_r  <= 1'b0;
      hold_valid_r  <= 1'b0;
      hold_window_r <= 1'b0;
      hold_cnt_r    <= '0;
    end else begin
      resv_valid_r  <= resv_valid_nxt;
      hold_valid_r  <= hold_valid_nxt;
      hold_window_r <= hold_window_nxt;
      hold_cnt_r    <= hold_cnt_nxt;
    end
  end

  // Lines, qualified by the valid bits above
  always_ff @(posedge i_clk) begin
    resv_line_r <= resv_line_nxt;
    hold_line_r <= hold_line_nxt;
  end

  assign o_snp_hold.valid = hold_valid_r;
  assign o_snp_hold.line  = hold_line_r;

`ifndef SYNTHESIS
  if (HOLD_CYCLES < 16 || HOLD_CYCLES > 256) begin : g_bad_hold_cycles
    $error("sp_atomic_resv: HOLD_CYCLES %0d is outside 16 to 256", HOLD_CYCLES);
  end

  a_hold_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_snp_hold.valid |-> 32'(hold_cnt_r) < HOLD_CYCLES);

  a_hold_window_resv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_valid_r && hold_window_r |-> resv_valid_r && resv_line_r == hold_line_r);

  c_hold_window_ends :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_valid_r && hold_window_r && hold_cnt_r == HOLD_CNT_W'(HOLD_CYCLES - 1));
`endif

endmodule
