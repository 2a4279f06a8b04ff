// Unknown-value checks on every port of sp_lsu. They fire only in four
// states: in two states $isunknown is always false.
module tb_xcheck
  import sp_lsu_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned LD_PIPES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch and credits
    input logic     [DISP_SLOTS-1:0] i_disp_valid,
    input disp_op_t [DISP_SLOTS-1:0] i_disp_op,
    input logic     [  LQ_IDX_W-1:0] i_lq_free,
    input logic     [    SQ_IDX_W:0] i_sq_free,
    input lq_pos_t                   i_lq_tail,
    input sq_pos_t                   i_sq_tail,
    input logic     [ BAR_CNT_W-1:0] i_bar_free,

    // Issue and store data
    input logic   [LD_PIPES-1:0]               i_ld_valid,
    input logic   [LD_PIPES-1:0]               i_ld_ready,
    input logic   [LD_PIPES-1:0][LQ_IDX_W-1:0] i_ld_lq_idx,
    input xdata_t [LD_PIPES-1:0]               i_ld_base,
    input logic   [LD_PIPES-1:0][        11:0] i_ld_offset,
    input logic                                i_sta_valid,
    input logic                                i_sta_ready,
    input logic   [SQ_IDX_W-1:0]               i_sta_sq_idx,
    input xdata_t                              i_sta_base,
    input logic   [        11:0]               i_sta_offset,
    input logic                                i_std_valid,
    input logic                                i_std_ready,
    input logic   [SQ_IDX_W-1:0]               i_std_sq_idx,
    input xdata_t                              i_std_data,

    // Writeback, completion, commit, flush and violation
    input logic   [LD_PIPES-1:0]               i_wb_valid,
    input logic   [LD_PIPES-1:0][LQ_IDX_W-1:0] i_wb_lq_idx,
    input age_t   [LD_PIPES-1:0]               i_wb_age,
    input rd_t    [LD_PIPES-1:0]               i_wb_rd,
    input xdata_t [LD_PIPES-1:0]               i_wb_data,
    input logic   [LD_PIPES-1:0]               i_wb_fault,
    input cause_e [LD_PIPES-1:0]               i_wb_cause,
    input va_t    [LD_PIPES-1:0]               i_wb_tval,
    input logic                                i_amo_busy,
    input cmpl_t  [         1:0]               i_cmpl,
    input age_t                                i_retire_age,
    input logic                                i_flush_valid,
    input age_t                                i_flush_age,
    input logic                                i_viol_valid,
    input age_t                                i_viol_age,

    // Translation and walker
    input xlate_ctrl_t              i_xlate,
    input logic                     i_pf_enable,
    input logic                     i_pf_fill,
    input logic        [LD_PIPES-1:0] i_pf_use,
    input logic                     i_tlbi_valid,
    input logic                     i_tlbi_ready,
    input tlbi_kind_e               i_tlbi_kind,
    input logic        [ASID_W-1:0] i_tlbi_asid,
    input va_t                      i_tlbi_va,
    input logic                     i_ptw_req_valid,
    input logic                     i_ptw_req_ready,
    input ptw_id_t                  i_ptw_req_id,
    input logic        [ VPN_W-1:0] i_ptw_req_vpn,
    input logic                     i_ptw_rsp_valid,
    input logic                     i_ptw_rsp_ready,
    input ptw_id_t                  i_ptw_rsp_id,
    input logic        [ PPN_W-1:0] i_ptw_rsp_ppn,
    input page_size_e               i_ptw_rsp_size,
    input pte_perm_t                i_ptw_rsp_perm,
    input logic                     i_ptw_rsp_fault,

    // L2 channels
    input logic                      i_l2_req_valid,
    input logic                      i_l2_req_ready,
    input l2_req_op_e                i_l2_req_op,
    input line_addr_t                i_l2_req_line,
    input logic       [ L2_ID_W-1:0] i_l2_req_id,
    input beat_t                     i_l2_req_data,
    input logic                      i_l2_req_last,
    input logic                      i_l2_rsp_valid,
    input logic                      i_l2_rsp_ready,
    input l2_rsp_op_e                i_l2_rsp_op,
    input logic       [ L2_ID_W-1:0] i_l2_rsp_id,
    input mesi_e                     i_l2_rsp_state,
    input beat_t                     i_l2_rsp_data,
    input logic                      i_l2_rsp_last,
    input logic                      i_l2_snp_valid,
    input logic                      i_l2_snp_ready,
    input l2_snp_op_e                i_l2_snp_op,
    input line_addr_t                i_l2_snp_line,
    input logic       [SNP_ID_W-1:0] i_l2_snp_id,
    input logic                      i_l2_ack_valid,
    input logic                      i_l2_ack_ready,
    input l2_ack_op_e                i_l2_ack_op,
    input logic       [ L2_ID_W-1:0] i_l2_ack_id,
    input beat_t                     i_l2_ack_data,
    input logic                      i_l2_ack_last,

    input logic i_rst_status
);

  // Armed from the edge after the first one that samples reset low, when
  // every registered output has taken its reset value
  bit reset_seen = 0;
  always @(posedge i_clk) if (i_rst_n === 1'b0) reset_seen <= 1;

  // Cause and tval are the fault report and data is the value of a load that
  // did not fault, so each is checked only for its own kind of result.
  // +x_strict checks them on every result, and every payload while idle.
  bit strict;
  initial strict = $test$plusargs("x_strict");

  function automatic void report(string what);
    tb_error({"unknown value: ", what});
  endfunction

  // The core drops a result at or younger than a flush in the same cycle
  function automatic bit older(age_t a, age_t b);
    return a[8] == b[8] ? a[7:0] < b[7:0] : a[7:0] > b[7:0];
  endfunction

  logic [LD_PIPES-1:0] wb_flushed;
  logic [1:0] cmpl_flushed;
  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) wb_flushed[p] = i_flush_valid && !older(i_wb_age[p], i_flush_age);
    for (int j = 0; j < 2; j++) cmpl_flushed[j] = i_flush_valid && !older(i_cmpl[j].age, i_flush_age);
  end

  // Reset and levels
  assert property (@(posedge i_clk) !$isunknown(i_rst_n))
  else report("i_rst_n");
  assert property (@(posedge i_clk) reset_seen |-> !$isunknown(i_rst_status))
  else report("o_rst_status");
  assert property (@(posedge i_clk)
      reset_seen |-> !$isunknown({i_lq_free, i_sq_free, i_lq_tail, i_sq_tail, i_bar_free}))
  else
    report($sformatf("credits o_lq_free %b o_sq_free %b o_lq_tail %b o_sq_tail %b o_bar_free %b",
                     $sampled(i_lq_free), $sampled(i_sq_free), $sampled(i_lq_tail),
                     $sampled(i_sq_tail), $sampled(i_bar_free)));
  assert property (@(posedge i_clk) reset_seen |-> !$isunknown(i_amo_busy))
  else report("o_amo_busy");
  assert property (@(posedge i_clk) reset_seen && !i_rst_status |-> !$isunknown(i_retire_age))
  else report("i_retire_age");
  assert property (@(posedge i_clk) reset_seen |-> !$isunknown(i_xlate))
  else report("i_xlate");
  assert property (@(posedge i_clk) reset_seen |-> !$isunknown({i_pf_enable, i_pf_fill, i_pf_use}))
  else report("i_pf_enable, o_pf_fill or o_pf_use");

  // Valids and readies
  assert property (@(posedge i_clk)
      reset_seen |-> !$isunknown({i_disp_valid, i_ld_valid, i_sta_valid, i_std_valid}))
  else
    report($sformatf("i_disp_valid %b i_ld_valid %b i_sta_valid %b i_std_valid %b",
                     $sampled(i_disp_valid), $sampled(i_ld_valid), $sampled(i_sta_valid),
                     $sampled(i_std_valid)));
  assert property (@(posedge i_clk)
      reset_seen |-> !$isunknown({i_ld_ready, i_sta_ready, i_std_ready, i_tlbi_ready}))
  else
    report($sformatf("o_ld_ready %b o_sta_ready %b o_std_ready %b o_tlbi_ready %b",
                     $sampled(i_ld_ready), $sampled(i_sta_ready), $sampled(i_std_ready),
                     $sampled(i_tlbi_ready)));
  assert property (@(posedge i_clk)
      reset_seen |-> !$isunknown({i_wb_valid, i_cmpl[0].valid, i_cmpl[1].valid, i_viol_valid}))
  else
    report($sformatf("o_wb_valid %b o_cmpl valid %b %b o_viol_valid %b", $sampled(i_wb_valid),
                     $sampled(i_cmpl[0].valid), $sampled(i_cmpl[1].valid), $sampled(i_viol_valid)));
  assert property (@(posedge i_clk) reset_seen |-> !$isunknown({i_flush_valid, i_tlbi_valid}))
  else report("i_flush_valid or i_tlbi_valid");
  assert property (@(posedge i_clk)
      reset_seen |-> !$isunknown({i_ptw_req_valid, i_ptw_req_ready, i_ptw_rsp_valid, i_ptw_rsp_ready}))
  else
    report($sformatf("walker valid and ready: request %b %b, response %b %b",
                     $sampled(i_ptw_req_valid), $sampled(i_ptw_req_ready),
                     $sampled(i_ptw_rsp_valid), $sampled(i_ptw_rsp_ready)));
  assert property (@(posedge i_clk)
      reset_seen |-> !$isunknown({i_l2_req_valid, i_l2_req_ready, i_l2_rsp_valid, i_l2_rsp_ready,
                                  i_l2_snp_valid, i_l2_snp_ready, i_l2_ack_valid, i_l2_ack_ready}))
  else
    report($sformatf("L2 valid and ready: request %b %b, response %b %b, snoop %b %b, ack %b %b",
                     $sampled(i_l2_req_valid), $sampled(i_l2_req_ready), $sampled(i_l2_rsp_valid),
                     $sampled(i_l2_rsp_ready), $sampled(i_l2_snp_valid), $sampled(i_l2_snp_ready),
                     $sampled(i_l2_ack_valid), $sampled(i_l2_ack_ready)));

  // Dispatch and issue payloads
  for (genvar k = 0; k < DISP_SLOTS; k++) begin : g_disp
    assert property (@(posedge i_clk) reset_seen && i_disp_valid[k] |-> !$isunknown(i_disp_op[k]))
    else report($sformatf("i_disp_op[%0d] %h", k, $sampled(i_disp_op[k])));
  end

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_pipe
    assert property (@(posedge i_clk)
        reset_seen && i_ld_valid[p] |-> !$isunknown({i_ld_lq_idx[p], i_ld_base[p], i_ld_offset[p]}))
    else
      report($sformatf("load issue %0d: lq_idx %b base %h offset %h", p, $sampled(i_ld_lq_idx[p]),
                       $sampled(i_ld_base[p]), $sampled(i_ld_offset[p])));
  end

  assert property (@(posedge i_clk)
      reset_seen && i_sta_valid |-> !$isunknown({i_sta_sq_idx, i_sta_base, i_sta_offset}))
  else
    report($sformatf("store address: sq_idx %b base %h offset %h", $sampled(i_sta_sq_idx),
                     $sampled(i_sta_base), $sampled(i_sta_offset)));
  assert property (@(posedge i_clk) reset_seen && i_std_valid |-> !$isunknown({i_std_sq_idx, i_std_data}))
  else report($sformatf("store data: sq_idx %b data %h", $sampled(i_std_sq_idx), $sampled(i_std_data)));
  assert property (@(posedge i_clk) reset_seen && i_flush_valid |-> !$isunknown(i_flush_age))
  else report("i_flush_age");
  assert property (@(posedge i_clk)
      reset_seen && i_tlbi_valid |-> !$isunknown({i_tlbi_kind, i_tlbi_asid, i_tlbi_va}))
  else report("TLB invalidate payload");

  // Result payloads
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_wb
    assert property (@(posedge i_clk)
        reset_seen && i_wb_valid[p] |-> !$isunknown({i_wb_lq_idx[p], i_wb_age[p], i_wb_rd[p], i_wb_fault[p]}))
    else
      report($sformatf("writeback %0d: lq_idx %b age %b rd %b fault %b", p, $sampled(i_wb_lq_idx[p]),
                       $sampled(i_wb_age[p]), $sampled(i_wb_rd[p]), $sampled(i_wb_fault[p])));
    assert property (@(posedge i_clk)
        reset_seen && i_wb_valid[p] && !wb_flushed[p] && (!i_wb_fault[p] || strict) |->
        !$isunknown(i_wb_data[p]))
    else
      report($sformatf("writeback %0d: data %h (age %0d rd %0d fault %b)", p, $sampled(i_wb_data[p]),
                       $sampled(i_wb_age[p]), $sampled(i_wb_rd[p]), $sampled(i_wb_fault[p])));
    assert property (@(posedge i_clk)
        reset_seen && i_wb_valid[p] && !wb_flushed[p] && (i_wb_fault[p] || strict) |->
        !$isunknown({i_wb_cause[p], i_wb_tval[p]}))
    else
      report($sformatf("writeback %0d: cause %b tval %h (age %0d fault %b)", p, $sampled(i_wb_cause[p]),
                       $sampled(i_wb_tval[p]), $sampled(i_wb_age[p]), $sampled(i_wb_fault[p])));
  end

  for (genvar j = 0; j < 2; j++) begin : g_cmpl
    assert property (@(posedge i_clk)
        reset_seen && i_cmpl[j].valid |-> !$isunknown({i_cmpl[j].age, i_cmpl[j].fault}))
    else
      report($sformatf("o_cmpl[%0d] age %b fault %b", j, $sampled(i_cmpl[j].age),
                       $sampled(i_cmpl[j].fault)));
    assert property (@(posedge i_clk)
        reset_seen && i_cmpl[j].valid && !cmpl_flushed[j] && (i_cmpl[j].fault || strict) |->
        !$isunknown({i_cmpl[j].cause, i_cmpl[j].tval}))
    else
      report($sformatf("o_cmpl[%0d] cause %b tval %h (age %0d fault %b)", j, $sampled(i_cmpl[j].cause),
                       $sampled(i_cmpl[j].tval), $sampled(i_cmpl[j].age), $sampled(i_cmpl[j].fault)));
  end

  assert property (@(posedge i_clk) reset_seen && i_viol_valid |-> !$isunknown(i_viol_age))
  else report($sformatf("o_viol_age %b", $sampled(i_viol_age)));

  // Walker payloads
  assert property (@(posedge i_clk)
      reset_seen && i_ptw_req_valid |-> !$isunknown({i_ptw_req_id, i_ptw_req_vpn}))
  else report($sformatf("walker request: id %b vpn %h", $sampled(i_ptw_req_id), $sampled(i_ptw_req_vpn)));
  assert property (@(posedge i_clk)
      reset_seen && i_ptw_rsp_valid |->
      !$isunknown({i_ptw_rsp_id, i_ptw_rsp_ppn, i_ptw_rsp_size, i_ptw_rsp_perm, i_ptw_rsp_fault}))
  else report("walker response payload");

  // L2 payloads
  assert property (@(posedge i_clk)
      reset_seen && i_l2_req_valid |->
      !$isunknown({i_l2_req_op, i_l2_req_line, i_l2_req_id, i_l2_req_data, i_l2_req_last}))
  else
    report($sformatf("L2 request: op %b line %h id %0d last %b data %h", $sampled(i_l2_req_op),
                     $sampled(i_l2_req_line), $sampled(i_l2_req_id), $sampled(i_l2_req_last),
                     $sampled(i_l2_req_data)));
  assert property (@(posedge i_clk)
      reset_seen && i_l2_rsp_valid |->
      !$isunknown({i_l2_rsp_op, i_l2_rsp_id, i_l2_rsp_state, i_l2_rsp_data, i_l2_rsp_last}))
  else
    report($sformatf("L2 response: op %b id %0d state %b last %b data %h", $sampled(i_l2_rsp_op),
                     $sampled(i_l2_rsp_id), $sampled(i_l2_rsp_state), $sampled(i_l2_rsp_last),
                     $sampled(i_l2_rsp_data)));
  assert property (@(posedge i_clk)
      reset_seen && i_l2_snp_valid |-> !$isunknown({i_l2_snp_op, i_l2_snp_line, i_l2_snp_id}))
  else report("L2 snoop payload");
  assert property (@(posedge i_clk)
      reset_seen && i_l2_ack_valid |-> !$isunknown({i_l2_ack_op, i_l2_ack_id, i_l2_ack_data, i_l2_ack_last}))
  else
    report($sformatf("L2 acknowledge: op %b id %0d last %b data %h", $sampled(i_l2_ack_op),
                     $sampled(i_l2_ack_id), $sampled(i_l2_ack_last), $sampled(i_l2_ack_data)));

  // Idle payloads. The interface gives every output a known value from the
  // first cycle after reset, so under +x_strict each payload is also checked
  // while its valid is low, in every cycle outside reset.
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_wb_idle
    assert property (@(posedge i_clk)
        reset_seen && strict && i_rst_n && !i_wb_valid[p] |->
        !$isunknown({i_wb_lq_idx[p], i_wb_age[p], i_wb_rd[p], i_wb_fault[p], i_wb_cause[p],
                     i_wb_tval[p], i_wb_data[p]}))
    else
      report($sformatf("idle writeback %0d: lq_idx %b age %b rd %b fault %b cause %b tval %h data %h", p,
                       $sampled(i_wb_lq_idx[p]), $sampled(i_wb_age[p]), $sampled(i_wb_rd[p]),
                       $sampled(i_wb_fault[p]), $sampled(i_wb_cause[p]), $sampled(i_wb_tval[p]),
                       $sampled(i_wb_data[p])));
  end

  for (genvar j = 0; j < 2; j++) begin : g_cmpl_idle
    assert property (@(posedge i_clk)
        reset_seen && strict && i_rst_n && !i_cmpl[j].valid |-> !$isunknown(i_cmpl[j]))
    else report($sformatf("idle o_cmpl[%0d] %h", j, $sampled(i_cmpl[j])));
  end

  assert property (@(posedge i_clk)
      reset_seen && strict && i_rst_n && !i_viol_valid |-> !$isunknown(i_viol_age))
  else report($sformatf("idle o_viol_age %b", $sampled(i_viol_age)));
  assert property (@(posedge i_clk)
      reset_seen && strict && i_rst_n && !i_ptw_req_valid |-> !$isunknown({i_ptw_req_id, i_ptw_req_vpn}))
  else
    report($sformatf("idle o_ptw_req_*: id %b vpn %h", $sampled(i_ptw_req_id), $sampled(i_ptw_req_vpn)));
  assert property (@(posedge i_clk)
      reset_seen && strict && i_rst_n && !i_l2_req_valid |->
      !$isunknown({i_l2_req_op, i_l2_req_line, i_l2_req_id, i_l2_req_data, i_l2_req_last}))
  else
    report($sformatf("idle o_l2_req_*: op %b line %h id %b last %b data %h", $sampled(i_l2_req_op),
                     $sampled(i_l2_req_line), $sampled(i_l2_req_id), $sampled(i_l2_req_last),
                     $sampled(i_l2_req_data)));
  assert property (@(posedge i_clk)
      reset_seen && strict && i_rst_n && !i_l2_ack_valid |->
      !$isunknown({i_l2_ack_op, i_l2_ack_id, i_l2_ack_data, i_l2_ack_last}))
  else
    report($sformatf("idle o_l2_ack_*: op %b id %b last %b data %h", $sampled(i_l2_ack_op),
                     $sampled(i_l2_ack_id), $sampled(i_l2_ack_last), $sampled(i_l2_ack_data)));

  // Fixed values, under +x_strict only. A result without a fault carries zero
  // cause and tval and a faulted writeback zero data, and an idle payload shows
  // the value the interface gives it, flushed results included.
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_wb_value
    assert property (@(posedge i_clk)
        reset_seen && strict && i_wb_valid[p] && i_wb_fault[p] === 1'b0 |->
        i_wb_cause[p] === '0 && i_wb_tval[p] === '0)
    else
      tb_error($sformatf("writeback %0d without a fault: cause %b tval %h, both must be zero (age %0d)", p,
                         $sampled(i_wb_cause[p]), $sampled(i_wb_tval[p]), $sampled(i_wb_age[p])));
    assert property (@(posedge i_clk)
        reset_seen && strict && i_wb_valid[p] && i_wb_fault[p] === 1'b1 |-> i_wb_data[p] === '0)
    else
      tb_error($sformatf("writeback %0d with a fault: data %h, must be zero (age %0d)", p,
                         $sampled(i_wb_data[p]), $sampled(i_wb_age[p])));
    assert property (@(posedge i_clk)
        reset_seen && strict && i_rst_n && !i_wb_valid[p] |->
        {i_wb_lq_idx[p], i_wb_age[p], i_wb_rd[p], i_wb_fault[p], i_wb_cause[p], i_wb_tval[p],
         i_wb_data[p]} === '0)
    else
      tb_error($sformatf("idle writeback %0d not zero: lq_idx %b age %b rd %b fault %b cause %b tval %h data %h",
                         p, $sampled(i_wb_lq_idx[p]), $sampled(i_wb_age[p]), $sampled(i_wb_rd[p]),
                         $sampled(i_wb_fault[p]), $sampled(i_wb_cause[p]), $sampled(i_wb_tval[p]),
                         $sampled(i_wb_data[p])));
  end

  for (genvar j = 0; j < 2; j++) begin : g_cmpl_value
    assert property (@(posedge i_clk)
        reset_seen && strict && i_cmpl[j].valid && i_cmpl[j].fault === 1'b0 |->
        i_cmpl[j].cause === '0 && i_cmpl[j].tval === '0)
    else
      tb_error($sformatf("o_cmpl[%0d] without a fault: cause %b tval %h, both must be zero (age %0d)", j,
                         $sampled(i_cmpl[j].cause), $sampled(i_cmpl[j].tval), $sampled(i_cmpl[j].age)));
    assert property (@(posedge i_clk) reset_seen && strict && i_rst_n && !i_cmpl[j].valid |-> i_cmpl[j] === '0)
    else tb_error($sformatf("idle o_cmpl[%0d] not zero: %h", j, $sampled(i_cmpl[j])));
  end

  assert property (@(posedge i_clk) reset_seen && strict && i_rst_n && !i_viol_valid |-> i_viol_age === '0)
  else tb_error($sformatf("idle o_viol_age not zero: %b", $sampled(i_viol_age)));
  assert property (@(posedge i_clk)
      reset_seen && strict && i_rst_n && !i_ptw_req_valid |-> {i_ptw_req_id, i_ptw_req_vpn} === '0)
  else
    tb_error($sformatf("idle o_ptw_req_* not zero: id %b vpn %h", $sampled(i_ptw_req_id),
                       $sampled(i_ptw_req_vpn)));

  // An idle acknowledge is a CompAck with zero data and last set, and keeps
  // the id of the last CompAck, zero after reset
  logic [L2_ID_W-1:0] comp_ack_id = '0;
  always @(posedge i_clk)
    if (i_rst_n === 1'b0) comp_ack_id <= '0;
    else if (i_l2_ack_valid === 1'b1 && i_l2_ack_op === L2_COMP_ACK) comp_ack_id <= i_l2_ack_id;

  assert property (@(posedge i_clk)
      reset_seen && strict && i_rst_n && !i_l2_ack_valid |->
      i_l2_ack_op === L2_COMP_ACK && i_l2_ack_id === comp_ack_id && i_l2_ack_data === '0 &&
      i_l2_ack_last === 1'b1)
  else
    tb_error($sformatf("idle o_l2_ack_*: op %b id %0d (last CompAck %0d) last %b data %h",
                       $sampled(i_l2_ack_op), $sampled(i_l2_ack_id), $sampled(comp_ack_id),
                       $sampled(i_l2_ack_last), $sampled(i_l2_ack_data)));

endmodule
