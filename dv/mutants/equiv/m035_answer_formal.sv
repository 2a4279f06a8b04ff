// Invariants that the m035 proof of the miss unit assumes
module m035_answer_formal
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SETS          = 128,
    parameter int unsigned WAYS          = 2,
    parameter int unsigned HOLD_CYCLES   = 64,
    parameter int unsigned SNOOP_ENTRIES = 2,
    parameter int unsigned HOLDS         = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rst_done,
    input logic i_l2_snp_valid,
    input l2_snp_op_e i_l2_snp_op,
    input line_addr_t i_l2_snp_line,
    input logic [SNP_ID_W-1:0] i_l2_snp_id,
    input snp_hold_t [HOLDS-1:0] i_holds,
    input logic i_wb_hit,
    input line_data_t i_wb_data,
    input logic i_answer_done
);

  snoop_req_t snoop;
  logic       snoop_ready;
  snoop_rsp_t snoop_rsp;
  logic       reset_seen_r = 1'b0;

  sp_miss_unit_snoop #(
      .SNOOP_ENTRIES(SNOOP_ENTRIES),
      .HOLDS        (HOLDS)
  ) u_snoop (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rst_done       (i_rst_done),
      .i_l2_snp_valid   (i_l2_snp_valid),
      .o_l2_snp_ready   (),
      .i_l2_snp_op      (i_l2_snp_op),
      .i_l2_snp_line    (i_l2_snp_line),
      .i_l2_snp_id      (i_l2_snp_id),
      .i_holds          (i_holds),
      .o_snoop          (snoop),
      .i_snoop_ready    (snoop_ready),
      .i_snoop_rsp      (snoop_rsp),
      .o_wb_lookup_valid(),
      .o_wb_lookup_line (),
      .i_wb_hit         (i_wb_hit),
      .i_wb_data        (i_wb_data),
      .o_answer_valid   (),
      .o_answer_next    (),
      .o_answer_data    (),
      .o_answer_id      (),
      .o_answer_line    (),
      .i_answer_done    (i_answer_done)
  );

  sp_dcache_line_pipe #(
      .SETS         (SETS),
      .WAYS         (WAYS),
      .HOLD_CYCLES  (HOLD_CYCLES),
      .SNOOP_ENTRIES(SNOOP_ENTRIES)
  ) u_line_pipe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_snoop      (snoop),
      .o_snoop_ready(snoop_ready),
      .o_snoop_rsp  (snoop_rsp)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  // Answer four cycles after the take, and a snoop presented exactly when selected
  always_comb begin
    if (reset_seen_r) begin
      assert (snoop_rsp.valid == u_snoop.stage_valid_r[3]);
      assert (u_snoop.u_queue.select_valid_r == (u_snoop.u_queue.select_r != '0));
    end
  end

endmodule
