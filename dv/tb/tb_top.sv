// Top-level testbench of sp_lsu
module tb_top
  import sp_lsu_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned LD_PIPES     = 2,
    parameter int unsigned LQ_ENTRIES   = 72,
    parameter int unsigned SQ_ENTRIES   = 56,
    parameter int unsigned FILL_BUFFERS = 16,
    parameter int unsigned L1_KIB       = 64,
    parameter int unsigned L1_WAYS      = 4,
    parameter int unsigned WC_ENTRIES   = 8,
    parameter int unsigned WB_ENTRIES   = 4,
    parameter int unsigned SNOOP_ENTRIES = 4,
    parameter int unsigned PF_ENTRIES   = 16,
    parameter int unsigned PF_DEPTH     = 8,
    parameter int unsigned PF_FB_MAX    = 8,
    parameter int unsigned PF_FB_FREE   = 2,
    parameter int unsigned PF_QUEUE     = 4
);

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = ~clk;

  always @(posedge clk) now = now + 1;

  // Dispatch and queues
  logic [DISP_SLOTS-1:0] disp_valid;
  disp_op_t [DISP_SLOTS-1:0] disp_op;
  logic [LQ_IDX_W-1:0] lq_free;
  logic [SQ_IDX_W:0] sq_free;
  lq_pos_t lq_tail;
  sq_pos_t sq_tail;
  logic [BAR_CNT_W-1:0] bar_free;

  // Issue
  logic [LD_PIPES-1:0] ld_valid;
  logic [LD_PIPES-1:0] ld_ready;
  logic [LD_PIPES-1:0][LQ_IDX_W-1:0] ld_lq_idx;
  xdata_t [LD_PIPES-1:0] ld_base;
  logic [LD_PIPES-1:0][11:0] ld_offset;
  logic sta_valid;
  logic sta_ready;
  logic [SQ_IDX_W-1:0] sta_sq_idx;
  xdata_t sta_base;
  logic [11:0] sta_offset;
  logic std_valid;
  logic std_ready;
  logic [SQ_IDX_W-1:0] std_sq_idx;
  xdata_t std_data;

  // Results
  logic [LD_PIPES-1:0] wb_valid;
  logic [LD_PIPES-1:0][LQ_IDX_W-1:0] wb_lq_idx;
  age_t [LD_PIPES-1:0] wb_age;
  rd_t [LD_PIPES-1:0] wb_rd;
  xdata_t [LD_PIPES-1:0] wb_data;
  logic [LD_PIPES-1:0] wb_fault;
  cause_e [LD_PIPES-1:0] wb_cause;
  va_t [LD_PIPES-1:0] wb_tval;
  logic amo_busy;
  cmpl_t [1:0] cmpl;
  age_t retire_age;
  logic flush_valid;
  age_t flush_age;
  logic viol_valid;
  age_t viol_age;

  // Translation
  xlate_ctrl_t xlate;
  logic tlbi_valid = 0;
  logic tlbi_ready;
  tlbi_kind_e tlbi_kind = TLBI_ALL;
  logic [ASID_W-1:0] tlbi_asid = '0;
  va_t tlbi_va = '0;
  logic ptw_req_valid;
  logic ptw_req_ready;
  ptw_id_t ptw_req_id;
  logic [VPN_W-1:0] ptw_req_vpn;
  logic ptw_rsp_valid;
  logic ptw_rsp_ready;
  ptw_id_t ptw_rsp_id;
  logic [PPN_W-1:0] ptw_rsp_ppn;
  page_size_e ptw_rsp_size;
  pte_perm_t ptw_rsp_perm;
  logic ptw_rsp_fault;

  // L2 channels, one node
  logic l2_req_valid[1];
  logic l2_req_ready[1];
  l2_req_op_e l2_req_op[1];
  line_addr_t l2_req_line[1];
  logic [L2_ID_W-1:0] l2_req_id[1];
  beat_t l2_req_data[1];
  logic l2_req_last[1];
  logic l2_rsp_valid[1];
  logic l2_rsp_ready[1];
  l2_rsp_op_e l2_rsp_op[1];
  logic [L2_ID_W-1:0] l2_rsp_id[1];
  mesi_e l2_rsp_state[1];
  beat_t l2_rsp_data[1];
  logic l2_rsp_last[1];
  logic l2_snp_valid[1];
  logic l2_snp_ready[1];
  l2_snp_op_e l2_snp_op[1];
  line_addr_t l2_snp_line[1];
  logic [SNP_ID_W-1:0] l2_snp_id[1];
  logic l2_ack_valid[1];
  logic l2_ack_ready[1];
  l2_ack_op_e l2_ack_op[1];
  logic [L2_ID_W-1:0] l2_ack_id[1];
  beat_t l2_ack_data[1];
  logic l2_ack_last[1];
  logic rst_status;
  logic rst_status_node[1];

  // Prefetcher: enabled unless a test drives it low
  logic pf_enable = 1'b1;
  logic pf_fill;
  logic [LD_PIPES-1:0] pf_use;

  assign rst_status_node[0] = rst_status;

  // A synthesized netlist has its build's parameters built in
`ifdef TB_NETLIST
  sp_lsu u_lsu (
`else
  sp_lsu #(
      .LD_PIPES    (LD_PIPES),
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FILL_BUFFERS(FILL_BUFFERS),
      .L1_KIB      (L1_KIB),
      .L1_WAYS     (L1_WAYS),
      .WC_ENTRIES  (WC_ENTRIES),
      .WB_ENTRIES  (WB_ENTRIES),
      .SNOOP_ENTRIES(SNOOP_ENTRIES),
      .PF_ENTRIES  (PF_ENTRIES),
      .PF_DEPTH    (PF_DEPTH),
      .PF_FB_MAX   (PF_FB_MAX),
      .PF_FB_FREE  (PF_FB_FREE),
      .PF_QUEUE    (PF_QUEUE)
  ) u_lsu (
`endif
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_disp_valid   (disp_valid),
      .i_disp_op      (disp_op),
      .o_lq_free      (lq_free),
      .o_sq_free      (sq_free),
      .o_lq_tail      (lq_tail),
      .o_sq_tail      (sq_tail),
      .o_bar_free     (bar_free),
      .i_ld_valid     (ld_valid),
      .o_ld_ready     (ld_ready),
      .i_ld_lq_idx    (ld_lq_idx),
      .i_ld_base      (ld_base),
      .i_ld_offset    (ld_offset),
      .i_sta_valid    (sta_valid),
      .o_sta_ready    (sta_ready),
      .i_sta_sq_idx   (sta_sq_idx),
      .i_sta_base     (sta_base),
      .i_sta_offset   (sta_offset),
      .i_std_valid    (std_valid),
      .o_std_ready    (std_ready),
      .i_std_sq_idx   (std_sq_idx),
      .i_std_data     (std_data),
      .o_wb_valid     (wb_valid),
      .o_wb_lq_idx    (wb_lq_idx),
      .o_wb_age       (wb_age),
      .o_wb_rd        (wb_rd),
      .o_wb_data      (wb_data),
      .o_wb_fault     (wb_fault),
      .o_wb_cause     (wb_cause),
      .o_wb_tval      (wb_tval),
      .o_amo_busy     (amo_busy),
      .o_cmpl         (cmpl),
      .i_retire_age   (retire_age),
      .i_flush_valid  (flush_valid),
      .i_flush_age    (flush_age),
      .o_viol_valid   (viol_valid),
      .o_viol_age     (viol_age),
      .i_xlate        (xlate),
      .i_pf_enable    (pf_enable),
      .o_pf_fill      (pf_fill),
      .o_pf_use       (pf_use),
      .i_tlbi_valid   (tlbi_valid),
      .o_tlbi_ready   (tlbi_ready),
      .i_tlbi_kind    (tlbi_kind),
      .i_tlbi_asid    (tlbi_asid),
      .i_tlbi_va      (tlbi_va),
      .o_ptw_req_valid(ptw_req_valid),
      .i_ptw_req_ready(ptw_req_ready),
      .o_ptw_req_id   (ptw_req_id),
      .o_ptw_req_vpn  (ptw_req_vpn),
      .i_ptw_rsp_valid(ptw_rsp_valid),
      .o_ptw_rsp_ready(ptw_rsp_ready),
      .i_ptw_rsp_id   (ptw_rsp_id),
      .i_ptw_rsp_ppn  (ptw_rsp_ppn),
      .i_ptw_rsp_size (ptw_rsp_size),
      .i_ptw_rsp_perm (ptw_rsp_perm),
      .i_ptw_rsp_fault(ptw_rsp_fault),
      .o_l2_req_valid (l2_req_valid[0]),
      .i_l2_req_ready (l2_req_ready[0]),
      .o_l2_req_op    (l2_req_op[0]),
      .o_l2_req_line  (l2_req_line[0]),
      .o_l2_req_id    (l2_req_id[0]),
      .o_l2_req_data  (l2_req_data[0]),
      .o_l2_req_last  (l2_req_last[0]),
      .i_l2_rsp_valid (l2_rsp_valid[0]),
      .o_l2_rsp_ready (l2_rsp_ready[0]),
      .i_l2_rsp_op    (l2_rsp_op[0]),
      .i_l2_rsp_id    (l2_rsp_id[0]),
      .i_l2_rsp_state (l2_rsp_state[0]),
      .i_l2_rsp_data  (l2_rsp_data[0]),
      .i_l2_rsp_last  (l2_rsp_last[0]),
      .i_l2_snp_valid (l2_snp_valid[0]),
      .o_l2_snp_ready (l2_snp_ready[0]),
      .i_l2_snp_op    (l2_snp_op[0]),
      .i_l2_snp_line  (l2_snp_line[0]),
      .i_l2_snp_id    (l2_snp_id[0]),
      .o_l2_ack_valid (l2_ack_valid[0]),
      .i_l2_ack_ready (l2_ack_ready[0]),
      .o_l2_ack_op    (l2_ack_op[0]),
      .o_l2_ack_id    (l2_ack_id[0]),
      .o_l2_ack_data  (l2_ack_data[0]),
      .o_l2_ack_last  (l2_ack_last[0]),
      .o_rst_status   (rst_status)
  );

  tb_core #(
      .LD_PIPES  (LD_PIPES),
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_core (
      .i_clk        (clk),
      .i_rst_status (rst_status),
      .i_xlate      (xlate),
      .o_disp_valid (disp_valid),
      .o_disp_op    (disp_op),
      .i_lq_free    (lq_free),
      .i_sq_free    (sq_free),
      .i_lq_tail    (lq_tail),
      .i_sq_tail    (sq_tail),
      .i_bar_free   (bar_free),
      .o_ld_valid   (ld_valid),
      .i_ld_ready   (ld_ready),
      .o_ld_lq_idx  (ld_lq_idx),
      .o_ld_base    (ld_base),
      .o_ld_offset  (ld_offset),
      .o_sta_valid  (sta_valid),
      .i_sta_ready  (sta_ready),
      .o_sta_sq_idx (sta_sq_idx),
      .o_sta_base   (sta_base),
      .o_sta_offset (sta_offset),
      .o_std_valid  (std_valid),
      .i_std_ready  (std_ready),
      .o_std_sq_idx (std_sq_idx),
      .o_std_data   (std_data),
      .i_wb_valid   (wb_valid),
      .i_wb_lq_idx  (wb_lq_idx),
      .i_wb_age     (wb_age),
      .i_wb_rd      (wb_rd),
      .i_wb_data    (wb_data),
      .i_wb_fault   (wb_fault),
      .i_wb_cause   (wb_cause),
      .i_wb_tval    (wb_tval),
      .i_cmpl       (cmpl),
      .o_retire_age (retire_age),
      .o_flush_valid(flush_valid),
      .o_flush_age  (flush_age),
      .i_viol_valid (viol_valid),
      .i_viol_age   (viol_age),
      .i_amo_busy   (amo_busy)
  );

  tb_walker u_walker (
      .i_clk       (clk),
      .i_rst_status(rst_status),
      .i_asid      (xlate.asid),
      .i_req_valid (ptw_req_valid),
      .o_req_ready (ptw_req_ready),
      .i_req_id    (ptw_req_id),
      .i_req_vpn   (ptw_req_vpn),
      .o_rsp_valid (ptw_rsp_valid),
      .i_rsp_ready (ptw_rsp_ready),
      .o_rsp_id    (ptw_rsp_id),
      .o_rsp_ppn   (ptw_rsp_ppn),
      .o_rsp_size  (ptw_rsp_size),
      .o_rsp_perm  (ptw_rsp_perm),
      .o_rsp_fault (ptw_rsp_fault)
  );

  tb_l2 #(
      .NODES       (1),
      .FILL_BUFFERS(FILL_BUFFERS),
      .WB_ENTRIES  (WB_ENTRIES)
  ) u_l2 (
      .i_clk       (clk),
      .i_rst_status(rst_status_node),
      .i_req_valid (l2_req_valid),
      .o_req_ready (l2_req_ready),
      .i_req_op    (l2_req_op),
      .i_req_line  (l2_req_line),
      .i_req_id    (l2_req_id),
      .i_req_data  (l2_req_data),
      .i_req_last  (l2_req_last),
      .o_rsp_valid (l2_rsp_valid),
      .i_rsp_ready (l2_rsp_ready),
      .o_rsp_op    (l2_rsp_op),
      .o_rsp_id    (l2_rsp_id),
      .o_rsp_state (l2_rsp_state),
      .o_rsp_data  (l2_rsp_data),
      .o_rsp_last  (l2_rsp_last),
      .o_snp_valid (l2_snp_valid),
      .i_snp_ready (l2_snp_ready),
      .o_snp_op    (l2_snp_op),
      .o_snp_line  (l2_snp_line),
      .o_snp_id    (l2_snp_id),
      .i_ack_valid (l2_ack_valid),
      .o_ack_ready (l2_ack_ready),
      .i_ack_op    (l2_ack_op),
      .i_ack_id    (l2_ack_id),
      .i_ack_data  (l2_ack_data),
      .i_ack_last  (l2_ack_last)
  );

  // Unknown values on the ports
  tb_xcheck #(
      .LD_PIPES(LD_PIPES)
  ) u_xcheck (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_disp_valid   (disp_valid),
      .i_disp_op      (disp_op),
      .i_lq_free      (lq_free),
      .i_sq_free      (sq_free),
      .i_lq_tail      (lq_tail),
      .i_sq_tail      (sq_tail),
      .i_bar_free     (bar_free),
      .i_ld_valid     (ld_valid),
      .i_ld_ready     (ld_ready),
      .i_ld_lq_idx    (ld_lq_idx),
      .i_ld_base      (ld_base),
      .i_ld_offset    (ld_offset),
      .i_sta_valid    (sta_valid),
      .i_sta_ready    (sta_ready),
      .i_sta_sq_idx   (sta_sq_idx),
      .i_sta_base     (sta_base),
      .i_sta_offset   (sta_offset),
      .i_std_valid    (std_valid),
      .i_std_ready    (std_ready),
      .i_std_sq_idx   (std_sq_idx),
      .i_std_data     (std_data),
      .i_wb_valid     (wb_valid),
      .i_wb_lq_idx    (wb_lq_idx),
      .i_wb_age       (wb_age),
      .i_wb_rd        (wb_rd),
      .i_wb_data      (wb_data),
      .i_wb_fault     (wb_fault),
      .i_wb_cause     (wb_cause),
      .i_wb_tval      (wb_tval),
      .i_amo_busy     (amo_busy),
      .i_cmpl         (cmpl),
      .i_retire_age   (retire_age),
      .i_flush_valid  (flush_valid),
      .i_flush_age    (flush_age),
      .i_viol_valid   (viol_valid),
      .i_viol_age     (viol_age),
      .i_xlate        (xlate),
      .i_pf_enable    (pf_enable),
      .i_pf_fill      (pf_fill),
      .i_pf_use       (pf_use),
      .i_tlbi_valid   (tlbi_valid),
      .i_tlbi_ready   (tlbi_ready),
      .i_tlbi_kind    (tlbi_kind),
      .i_tlbi_asid    (tlbi_asid),
      .i_tlbi_va      (tlbi_va),
      .i_ptw_req_valid(ptw_req_valid),
      .i_ptw_req_ready(ptw_req_ready),
      .i_ptw_req_id   (ptw_req_id),
      .i_ptw_req_vpn  (ptw_req_vpn),
      .i_ptw_rsp_valid(ptw_rsp_valid),
      .i_ptw_rsp_ready(ptw_rsp_ready),
      .i_ptw_rsp_id   (ptw_rsp_id),
      .i_ptw_rsp_ppn  (ptw_rsp_ppn),
      .i_ptw_rsp_size (ptw_rsp_size),
      .i_ptw_rsp_perm (ptw_rsp_perm),
      .i_ptw_rsp_fault(ptw_rsp_fault),
      .i_l2_req_valid (l2_req_valid[0]),
      .i_l2_req_ready (l2_req_ready[0]),
      .i_l2_req_op    (l2_req_op[0]),
      .i_l2_req_line  (l2_req_line[0]),
      .i_l2_req_id    (l2_req_id[0]),
      .i_l2_req_data  (l2_req_data[0]),
      .i_l2_req_last  (l2_req_last[0]),
      .i_l2_rsp_valid (l2_rsp_valid[0]),
      .i_l2_rsp_ready (l2_rsp_ready[0]),
      .i_l2_rsp_op    (l2_rsp_op[0]),
      .i_l2_rsp_id    (l2_rsp_id[0]),
      .i_l2_rsp_state (l2_rsp_state[0]),
      .i_l2_rsp_data  (l2_rsp_data[0]),
      .i_l2_rsp_last  (l2_rsp_last[0]),
      .i_l2_snp_valid (l2_snp_valid[0]),
      .i_l2_snp_ready (l2_snp_ready[0]),
      .i_l2_snp_op    (l2_snp_op[0]),
      .i_l2_snp_line  (l2_snp_line[0]),
      .i_l2_snp_id    (l2_snp_id[0]),
      .i_l2_ack_valid (l2_ack_valid[0]),
      .i_l2_ack_ready (l2_ack_ready[0]),
      .i_l2_ack_op    (l2_ack_op[0]),
      .i_l2_ack_id    (l2_ack_id[0]),
      .i_l2_ack_data  (l2_ack_data[0]),
      .i_l2_ack_last  (l2_ack_last[0]),
      .i_rst_status   (rst_status)
  );

  // Port rules of the specification. Outputs are unknown until the first edge
  // in reset, and a synchronous reset acts only at the edge that ends its
  // first cycle, so the rules skip the first cycle of every reset.
  bit   started = 0;
  bit   clocked = 0;
  bit   rst_n_prev = 0;
  logic reset_settled;
  always @(posedge clk) begin
    clocked <= 1;
    rst_n_prev <= rst_n;
    if (rst_n) started <= 1;
  end
  assign reset_settled = clocked && !(!rst_n && rst_n_prev);

  assert property (@(posedge clk) reset_settled && !rst_n |-> rst_status)
  else tb_error("o_rst_status low while i_rst_n is low");
  assert property (@(posedge clk) started && rst_n && $past(rst_n) |-> !rst_status)
  else tb_error("o_rst_status high past the first cycle after reset");
  assert property (@(posedge clk) $rose(rst_n) |-> rst_status)
  else tb_error("o_rst_status low in the first cycle after reset");
  assert property (@(posedge clk)
      reset_settled && rst_status |-> ld_ready == '0 && !sta_ready && !std_ready && !tlbi_ready && !ptw_rsp_ready &&
      !l2_rsp_ready[0] && !l2_snp_ready[0])
  else tb_error("a ready output is high while o_rst_status is high");
  assert property (@(posedge clk) reset_settled && rst_status |-> lq_free == 0 && sq_free == 0 && bar_free == 0)
  else tb_error("a credit output is nonzero while o_rst_status is high");
  assert property (@(posedge clk)
      reset_settled && rst_status |-> wb_valid == '0 && !cmpl[0].valid && !cmpl[1].valid && !viol_valid &&
      !ptw_req_valid && !l2_req_valid[0] && !l2_ack_valid[0])
  else tb_error("a valid output is high while o_rst_status is high");
  assert property (@(posedge clk) started && reset_settled |-> l2_rsp_ready[0] == !rst_status)
  else tb_error("o_l2_rsp_ready low outside reset");
  assert property (@(posedge clk) started && reset_settled |-> std_ready == !rst_status)
  else tb_error("o_std_ready low outside reset");
  assert property (@(posedge clk) started && reset_settled |-> ptw_rsp_ready == !rst_status)
  else tb_error("o_ptw_rsp_ready low outside reset");
  assert property (@(posedge clk) reset_settled && rst_status |-> !amo_busy)
  else tb_error("o_amo_busy high while o_rst_status is high");
  assert property (@(posedge clk) clocked |-> int'(bar_free) <= BAR_MAX)
  else tb_error("o_bar_free above the largest barrier table");
  assert property (@(posedge clk) started |-> int'(lq_free) <= LQ_ENTRIES && int'(sq_free) <= SQ_ENTRIES)
  else tb_error("credits above the queue size");
  assert property (@(posedge clk) clocked |-> lq_tail.idx < LQ_ENTRIES && sq_tail.idx < SQ_ENTRIES)
  else tb_error("queue tail index out of range");

  // Requests stay until taken
  l2_req_op_e req_op_seen;
  line_addr_t req_line_seen;
  logic [L2_ID_W-1:0] req_id_seen;
  logic req_last_seen;
  beat_t req_data_seen;
  l2_ack_op_e ack_op_seen;
  logic [L2_ID_W-1:0] ack_id_seen;
  assign req_op_seen   = l2_req_op[0];
  assign req_line_seen = l2_req_line[0];
  assign req_id_seen   = l2_req_id[0];
  assign req_last_seen = l2_req_last[0];
  assign req_data_seen = l2_req_data[0];
  assign ack_op_seen   = l2_ack_op[0];
  assign ack_id_seen   = l2_ack_id[0];

  assert property (@(posedge clk) disable iff (rst_status)
      ptw_req_valid && !ptw_req_ready |=> ptw_req_valid && $stable(
      ptw_req_id
  ) && $stable(
      ptw_req_vpn
  ))
  else tb_error("walker request dropped or changed before it was taken");
  assert property (@(posedge clk) disable iff (rst_status)
      l2_req_valid[0] && !l2_req_ready[0] |=> l2_req_valid[0] && $stable(
      req_op_seen
  ) && $stable(
      req_line_seen
  ) && $stable(
      req_id_seen
  ) && $stable(
      req_last_seen
  ) && $stable(
      req_data_seen
  ))
  else tb_error("L2 request dropped or changed before it was taken");
  assert property (@(posedge clk) disable iff (rst_status)
      l2_ack_valid[0] && !l2_ack_ready[0] |=> l2_ack_valid[0] && $stable(
      ack_op_seen
  ) && $stable(
      ack_id_seen
  ))
  else tb_error("L2 acknowledge dropped or changed before it was taken");

  // Ownership requests and their answers on the L2 wires, by line, for the
  // tests that order a fence or an acquire against a store's drain
  bit own_req_fire;
  bit own_rsp_fire;
  l2_req_op_e own_req_op;
  line_addr_t own_req_line;
  logic [L2_ID_W-1:0] own_req_id;
  logic [L2_ID_W-1:0] own_rsp_id;
  l2_rsp_op_e own_rsp_op;
  logic own_rsp_last;
  longint unsigned id_line[FB_MAX];
  bit id_own[FB_MAX];
  longint unsigned own_req_cycle[longint unsigned];
  longint unsigned own_rsp_cycle[longint unsigned];

  always @(posedge clk) begin
    own_req_fire <= l2_req_valid[0] && l2_req_ready[0];
    own_req_op <= l2_req_op[0];
    own_req_line <= l2_req_line[0];
    own_req_id <= l2_req_id[0];
    own_rsp_fire <= l2_rsp_valid[0] && l2_rsp_ready[0];
    own_rsp_op <= l2_rsp_op[0];
    own_rsp_id <= l2_rsp_id[0];
    own_rsp_last <= l2_rsp_last[0];
  end

  always @(negedge clk) begin
    if (own_req_fire && int'(own_req_id) < FB_MAX) begin
      id_line[own_req_id] = longint'(own_req_line);
      id_own[own_req_id]  = own_req_op == L2_GETM || own_req_op == L2_UPGRADE;
      if (id_own[own_req_id]) own_req_cycle[longint'(own_req_line)] = now - 1;
    end
    if (own_rsp_fire && own_rsp_last && int'(own_rsp_id) < FB_MAX && id_own[own_rsp_id] &&
        own_rsp_op != L2_PUT_ACK) begin
      own_rsp_cycle[id_line[own_rsp_id]] = now - 1;
      id_own[own_rsp_id] = 0;
    end
  end

  function automatic longint unsigned owned_at(longint unsigned pa);
    return own_rsp_cycle.exists(pa >> 6) ? own_rsp_cycle[pa>>6] : 0;
  endfunction

  function automatic longint unsigned own_asked_at(longint unsigned pa);
    return own_req_cycle.exists(pa >> 6) ? own_req_cycle[pa>>6] : 0;
  endfunction

  // Translation maintenance from the tests
  bit tlbi_fire;
  int tlbi_count = 0;
  always @(posedge clk) tlbi_fire <= tlbi_valid && tlbi_ready;

  task automatic tlbi(tlbi_kind_e kind, int asid, longint unsigned va);
    @(negedge clk);
    tlbi_valid = 1;
    tlbi_kind = kind;
    tlbi_asid = ASID_W'(asid);
    tlbi_va = va_t'(va);
    do @(negedge clk); while (!tlbi_fire);
    tlbi_valid = 0;
    tlbi_count++;
  endtask

  // Test state
  string test_name;
  int seed = 1;
  int watchdog = 20000;
  int drain_limit = 40000;
  bit readback = 1;
  int target_missed = 0;

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic reset_lsu(int length);
    @(negedge clk);
    rst_n = 0;
    repeat (length) @(negedge clk);
    rst_n = 1;
  endtask

  // Watchdog on retirement progress
  always @(posedge clk) begin
    if (rst_n && !u_core.idle() && now > u_core.last_retire + longint'(watchdog)) begin
      tb_error($sformatf(
               "watchdog: no retirement for %0d cycles (%0d ops dispatched of %0d)",
               watchdog,
               u_core.disp_idx,
               u_core.prog.size()
               ));
      finish(0);
    end
    if (errors >= error_limit) finish(0);
  end

  // Wait until the program has retired
  task automatic run_program();
    u_core.run = 1;
    while (!u_core.idle()) begin
      cycles(1);
      if (errors != 0) finish(0);
    end
  endtask

  // Wait until the LSU holds no work: every queue free and the L2 quiet
  task automatic drain();
    int quiet = 0;
    longint unsigned start = now;
    while (quiet < 16) begin
      cycles(1);
      if (u_core.idle() && lq_free == LQ_IDX_W'(LQ_ENTRIES) && sq_free == (SQ_IDX_W + 1)'(SQ_ENTRIES) &&
          u_l2.idle() && !ptw_rsp_valid)
        quiet++;
      else quiet = 0;
      if (now > start + longint'(drain_limit)) begin
        tb_error($sformatf(
                 "LSU not drained after %0d cycles (LQ free %0d, SQ free %0d, L2 idle %0d)",
                 drain_limit,
                 lq_free,
                 sq_free,
                 u_l2.idle()
                 ));
        finish(0);
      end
    end
  endtask

  // Translation changes only with nothing in flight
  task automatic set_xlate(bit en, int asid, priv_e priv, bit sum, bit mxr);
    drain();
    @(negedge clk);
    xlate.en   = en;
    xlate.asid = ASID_W'(asid);
    xlate.priv = priv;
    xlate.sum  = sum;
    xlate.mxr  = mxr;
    cycles(2);
  endtask

  // A reset of the LSU alone loses its dirty lines: the model takes the L2's bytes
  task automatic resync_after_reset();
    int lines = sp_model_touched_count();
    for (int i = 0; i < lines; i++) begin
      longint unsigned line = sp_model_touched_line(i);
      for (int w = 0; w < 8; w++) begin
        longint unsigned pa = (line << 6) + longint'(8 * w);
        sp_model_set_word(pa, u_l2.read_word(pa));
      end
    end
    sp_model_forget_core(0);
  endtask

  // Read back every stored byte through the LSU, by physical address
  task automatic read_back();
    int lines = sp_model_touched_count();
    int loads = 0;
    u_core.flush_per_mille = 0;
    set_xlate(0, 0, PRIV_M, 0, 0);
    for (int i = 0; i < lines; i++) begin
      longint unsigned line = sp_model_touched_line(i);
      longint unsigned mask = sp_model_touched_mask(i);
      for (int w = 0; w < 8; w++) begin
        if (mask[8*w+:8] != 0) begin
          void'(u_core.push_load(SIZE_D, 0, (line << 6) + longint'(8 * w)));
          loads++;
        end
      end
    end
    run_program();
    drain();
    $display("read-back: %0d words in %0d lines", loads, lines);
  endtask

  task automatic finish(bit normal);
    if (normal && errors == 0 && readback) begin
      read_back();
      void'(u_l2.check_memory());
    end
    $display(
        "summary: %0d loads and %0d stores retired, %0d traps, %0d violations, %0d violation flushes, %0d random flushes",
        u_core.retired_loads, u_core.retired_stores, u_core.traps, u_core.violations,
        u_core.flushes_viol, u_core.flushes_random);
    $display(
        "summary: %0d fences retired, %0d fence completions, %0d fences dropped with fences off, %0d loads in the shared range not value-checked",
        u_core.retired_fences, u_core.fence_completions, u_core.fences_skipped,
        u_core.unchecked_loads);
    $display(
        "summary: %0d LR, SC and AMO retired, SC %0d succeeded and %0d failed, %0d loop retries, %0d SC or AMO cancelled by a flush, %0d flushes refused while o_amo_busy was high",
        u_core.retired_atomics, u_core.sc_successes, u_core.sc_failures, u_core.loop_retries,
        u_core.atomic_cancels, u_core.flushes_refused);
    $display(
        "summary: L2 GetS %0d (S %0d), GetM %0d, Upgrade %0d (with data %0d), PutM %0d, most fills %0d, Gets for lines granted M %0d; walks %0d",
        u_l2.count_gets, u_l2.count_share, u_l2.count_getm, u_l2.count_upgrade,
        u_l2.count_upgrade_data, u_l2.count_putm, u_l2.max_fills, u_l2.count_m_dropped,
        u_walker.requests);
    void'(sp_model_dump_log(0, {test_name, ".events"}));
    if (errors != 0 || target_missed != 0) begin
      $display("FAIL %s: %0d errors, %0d targets missed, cycle %0d", test_name, errors,
               target_missed, now);
      sp_tb_exit(1);
    end
    $display("PASS %s: cycle %0d", test_name, now);
    $finish;
  endtask

  `include "tb_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("seed=%d", seed));
    if ($test$plusargs("fences")) u_core.fences = 1;
    void'($urandom(seed));
    sp_model_init(1, longint'(seed));
    xlate = '{en: 0, asid: '0, priv: PRIV_M, sum: 0, mxr: 0};
    $display(
        "test %s seed %0d: LD_PIPES %0d LQ %0d SQ %0d FB %0d L1 %0d KiB %0d ways WC %0d WB %0d",
        test_name, seed, LD_PIPES, LQ_ENTRIES, SQ_ENTRIES, FILL_BUFFERS, L1_KIB, L1_WAYS,
        WC_ENTRIES, WB_ENTRIES);
    rst_n = 0;
    repeat (5) @(negedge clk);
    rst_n = 1;
    cycles(3);
    run_test(test_name);
    drain();
    finish(1);
  end

endmodule
