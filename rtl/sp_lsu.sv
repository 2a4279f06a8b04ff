// Saltpan-LSU top: dispatch, address pipes, queues, TLB, data cache, miss
// handling, store drain and the stride prefetcher on one core clock.
module sp_lsu
  import sp_lsu_pkg::*;
#(
    parameter int unsigned LD_PIPES      = 2,
    parameter int unsigned LQ_ENTRIES    = 72,
    parameter int unsigned SQ_ENTRIES    = 56,
    parameter int unsigned FILL_BUFFERS  = 16,
    parameter int unsigned L1_KIB        = 64,
    parameter int unsigned L1_WAYS       = 4,
    parameter int unsigned WC_ENTRIES    = 8,
    parameter int unsigned WB_ENTRIES    = 4,
    parameter int unsigned BAR_ENTRIES   = 4,
    parameter int unsigned HOLD_CYCLES   = 64,
    parameter int unsigned SNOOP_ENTRIES = 4,
    parameter int unsigned PF_ENTRIES    = 16,
    parameter int unsigned PF_DEPTH      = 8,
    parameter int unsigned PF_FB_MAX     = 8,
    parameter int unsigned PF_FB_FREE    = 2,
    parameter int unsigned PF_QUEUE      = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch
    input logic     [DISP_SLOTS-1:0] i_disp_valid,
    input disp_op_t [DISP_SLOTS-1:0] i_disp_op,

    // Queue credits
    output logic    [ LQ_IDX_W-1:0] o_lq_free,
    output logic    [   SQ_IDX_W:0] o_sq_free,
    output lq_pos_t                 o_lq_tail,
    output sq_pos_t                 o_sq_tail,
    output logic    [BAR_CNT_W-1:0] o_bar_free,

    // Load issue
    input  logic   [LD_PIPES-1:0]               i_ld_valid,
    output logic   [LD_PIPES-1:0]               o_ld_ready,
    input  logic   [LD_PIPES-1:0][LQ_IDX_W-1:0] i_ld_lq_idx,
    input  xdata_t [LD_PIPES-1:0]               i_ld_base,
    input  logic   [LD_PIPES-1:0][        11:0] i_ld_offset,

    // Store-address issue
    input  logic                  i_sta_valid,
    output logic                  o_sta_ready,
    input  logic   [SQ_IDX_W-1:0] i_sta_sq_idx,
    input  xdata_t                i_sta_base,
    input  logic   [        11:0] i_sta_offset,

    // Store data
    input  logic                  i_std_valid,
    output logic                  o_std_ready,
    input  logic   [SQ_IDX_W-1:0] i_std_sq_idx,
    input  xdata_t                i_std_data,

    // Load writeback
    output logic   [LD_PIPES-1:0]               o_wb_valid,
    output logic   [LD_PIPES-1:0][LQ_IDX_W-1:0] o_wb_lq_idx,
    output age_t   [LD_PIPES-1:0]               o_wb_age,
    output rd_t    [LD_PIPES-1:0]               o_wb_rd,
    output xdata_t [LD_PIPES-1:0]               o_wb_data,
    output logic   [LD_PIPES-1:0]               o_wb_fault,
    output cause_e [LD_PIPES-1:0]               o_wb_cause,
    output va_t    [LD_PIPES-1:0]               o_wb_tval,

    // Atomic busy
    output logic o_amo_busy,

    // Completion
    output cmpl_t [1:0] o_cmpl,

    // Commit
    input age_t i_retire_age,

    // Flush
    input logic i_flush_valid,
    input age_t i_flush_age,

    // Violation
    output logic o_viol_valid,
    output age_t o_viol_age,

    // Translation control
    input xlate_ctrl_t i_xlate,

    // Prefetcher
    input  logic                i_pf_enable,
    output logic                o_pf_fill,
    output logic [LD_PIPES-1:0] o_pf_use,

    // TLB invalidate
    input  logic                    i_tlbi_valid,
    output logic                    o_tlbi_ready,
    input  tlbi_kind_e              i_tlbi_kind,
    input  logic       [ASID_W-1:0] i_tlbi_asid,
    input  va_t                     i_tlbi_va,

    // Walker
    output logic                   o_ptw_req_valid,
    input  logic                   i_ptw_req_ready,
    output ptw_id_t                o_ptw_req_id,
    output logic       [VPN_W-1:0] o_ptw_req_vpn,
    input  logic                   i_ptw_rsp_valid,
    output logic                   o_ptw_rsp_ready,
    input  ptw_id_t                i_ptw_rsp_id,
    input  logic       [PPN_W-1:0] i_ptw_rsp_ppn,
    input  page_size_e             i_ptw_rsp_size,
    input  pte_perm_t              i_ptw_rsp_perm,
    input  logic                   i_ptw_rsp_fault,

    // L2 request
    output logic                     o_l2_req_valid,
    input  logic                     i_l2_req_ready,
    output l2_req_op_e               o_l2_req_op,
    output line_addr_t               o_l2_req_line,
    output logic       [L2_ID_W-1:0] o_l2_req_id,
    output beat_t                    o_l2_req_data,
    output logic                     o_l2_req_last,

    // L2 response
    input  logic                     i_l2_rsp_valid,
    output logic                     o_l2_rsp_ready,
    input  l2_rsp_op_e               i_l2_rsp_op,
    input  logic       [L2_ID_W-1:0] i_l2_rsp_id,
    input  mesi_e                    i_l2_rsp_state,
    input  beat_t                    i_l2_rsp_data,
    input  logic                     i_l2_rsp_last,

    // L2 snoop
    input  logic                      i_l2_snp_valid,
    output logic                      o_l2_snp_ready,
    input  l2_snp_op_e                i_l2_snp_op,
    input  line_addr_t                i_l2_snp_line,
    input  logic       [SNP_ID_W-1:0] i_l2_snp_id,

    // L2 acknowledge
    output logic                     o_l2_ack_valid,
    input  logic                     i_l2_ack_ready,
    output l2_ack_op_e               o_l2_ack_op,
    output logic       [L2_ID_W-1:0] o_l2_ack_id,
    output beat_t                    o_l2_ack_data,
    output logic                     o_l2_ack_last,

    // Reset status
    output logic o_rst_status
);

  localparam int unsigned TLB_PORTS = LD_PIPES + 1;

  // Drain holds: two, or one while the snoop queue leaves room for one hold
  localparam int unsigned DRAIN_HOLDS = (SNOOP_ENTRIES > 2) ? 2 : 1;

  // Reset status: high in reset and in the cycle after it
  logic rst_seen_r;
  logic rst_seen_nxt;

  assign rst_seen_nxt = 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rst_seen_r <= 1'b0;
    end else begin
      rst_seen_r <= rst_seen_nxt;
    end
  end

  assign o_rst_status = !i_rst_n || !rst_seen_r;

  // Prefetcher control. The enable is registered like a translation control.
  // A mode change moves the prefetcher's epoch, and in its own cycle the pipes
  // drop every probe in flight, because the epoch moves only at its end.
  typedef struct packed {
    logic              en;
    logic [ASID_W-1:0] asid;
    priv_e             priv;
  } mode_t;

  logic        pf_enable_r;
  logic        pf_enable_nxt;
  mode_t       mode_r;
  mode_t       mode_nxt;
  logic        tlbi_space;
  logic        mode_change;
  logic        pf_drop;

  assign pf_enable_nxt = i_pf_enable;
  assign mode_nxt      = '{en: i_xlate.en, asid: i_xlate.asid, priv: i_xlate.priv};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_enable_r <= 1'b0;
      mode_r      <= '0;
    end else begin
      pf_enable_r <= pf_enable_nxt;
      mode_r      <= mode_nxt;
    end
  end

  assign tlbi_space = i_tlbi_valid && o_tlbi_ready &&
      (i_tlbi_kind == TLBI_ALL || (i_tlbi_kind == TLBI_ASID && i_tlbi_asid == i_xlate.asid));
  assign mode_change = tlbi_space || mode_nxt != mode_r;
  assign pf_drop = mode_change || !pf_enable_r;

  // Dispatch and queue pointers
  lq_alloc_t    [DISP_SLOTS-1:0]               lq_alloc;
  sq_alloc_t    [DISP_SLOTS-1:0]               sq_alloc;
  lq_pos_t                                     lq_head;
  sq_pos_t                                     sq_head;
  logic                                        lq_flush_hit;
  lq_pos_t                                     lq_flush_tail;
  logic                                        sq_flush_hit;
  sq_pos_t                                     sq_flush_tail;

  // Load pipe to load queue
  logic         [  LD_PIPES-1:0][LQ_IDX_W-1:0] lq_rd_idx;
  lq_static_t   [  LD_PIPES-1:0]               lq_rd_info;
  wait_e        [  LD_PIPES-1:0]               lq_rd_hold;
  lq_replay_t   [  LD_PIPES-1:0]               lq_replay;
  logic         [  LD_PIPES-1:0]               lq_replay_nxt_valid;
  logic         [  LD_PIPES-1:0]               lq_replay_take;
  logic         [  LD_PIPES-1:0]               lq_issue_valid;
  logic         [  LD_PIPES-1:0][LQ_IDX_W-1:0] lq_issue_idx;
  lq_exec_t     [  LD_PIPES-1:0]               lq_exec;
  lq_report_t   [  LD_PIPES-1:0]               lq_report;
  lq_wb_t       [  LD_PIPES-1:0]               lq_wb;

  // Load queue ordering inputs
  line_mark_t                                  dc_mark;
  mdp_dep_t     [DISP_SLOTS-1:0]               lq_alloc_dep;

  // Translation
  tlb_req_t     [ TLB_PORTS-1:0]               tlb_req;
  tlb_rsp_t     [ TLB_PORTS-1:0]               tlb_rsp;
  logic         [ TLB_PORTS-1:0][  PTW_ID_W:0] walk_keep;
  logic         [    PTW_ID_W:0]               walk_keep_load;
  logic         [ PTW_SLOTS-1:0]               tlb_miss_busy;
  logic         [  LD_PIPES-1:0]               tlb_head;
  logic                                        head_walk_wait;
  logic                                        head_no_walk_r;
  logic                                        head_no_walk_nxt;

  // Data cache load ports
  dc_ld_req_t   [  LD_PIPES-1:0]               dc_ld_req;
  logic         [  LD_PIPES-1:0]               dc_ld_grant;
  logic         [           1:0]               dc_line_wr_soon;
  logic         [  LD_PIPES-1:0]               ld_head_split_wait;
  logic         [  LD_PIPES-1:0]               dc_ld_s2_valid;
  tag_t         [  LD_PIPES-1:0]               dc_ld_s2_tag;
  dc_ld_rsp_t   [  LD_PIPES-1:0]               dc_ld_rsp;

  // Store-queue forwarding
  fwd_req_t     [  LD_PIPES-1:0]               fwd_req;
  logic         [  LD_PIPES-1:0]               fwd_hit;
  fwd_rsp_t     [  LD_PIPES-1:0]               fwd_rsp;

  // Load misses
  ld_miss_req_t [  LD_PIPES-1:0]               ld_miss_req;
  ld_miss_rsp_t [  LD_PIPES-1:0]               ld_miss_rsp;

  // Store-address pipe
  logic         [  SQ_IDX_W-1:0]               sq_rd_idx;
  mem_size_e                                   sq_rd_size;
  mem_kind_e                                   sq_rd_kind;
  age_t                                        sq_rd_age;
  sq_addr_t                                    sq_addr;
  viol_search_t                                viol_search;
  logic                                        sta_done_valid;
  logic         [  SQ_IDX_W-1:0]               sta_done_idx;

  // Store queue levels for load wake-up
  logic         [    SQ_MAX-1:0]               sq_data_valid;
  logic         [    SQ_MAX-1:0]               sq_addr_valid;

  // Ordering unit
  bar_alloc_t   [DISP_SLOTS-1:0]               bar_alloc;
  cmpl_t                                       bar_cmpl;
  reexec_req_t                                 bar_reexec;
  logic                                        bar_reexec_ready;
  reexec_req_t                                 reexec;
  logic                                        reexec_ready;
  logic         [    LQ_IDX_W:0]               ld_unperf;
  ld_perf_t     [  LD_PIPES-1:0]               ld_perf;
  logic         [    SQ_IDX_W:0]               st_uncommitted;
  logic         [    SQ_IDX_W:0]               st_undrained;
  logic         [    SQ_IDX_W:0]               st_commit_cnt;
  logic         [    SQ_IDX_W:0]               st_drain_cnt;
  logic         [    SQ_IDX_W:0]               st_reads_open;
  logic                                        st_read_done;

  // Store drain
  drain_store_t [           1:0]               drain_store;
  logic         [           1:0]               drain_store_ready;
  drain_slot_t  [           1:0]               drain_store_slot;
  logic         [    WC_MAX-1:0]               wc_done;
  drain_req_t                                  dc_drain_req;
  logic                                        dc_drain_ready;
  drain_rsp_t                                  dc_drain_rsp;
  logic                                        dc_drain_done_valid;
  wc_id_t                                      dc_drain_done_id;
  own_req_t                                    own_req;
  own_req_t                                    own_req_sent;
  logic                                        own_refuse;
  logic                                        own_ack;
  fb_id_t                                      own_fb_id;

  // Miss handling
  logic         [    FB_MAX-1:0]               fb_busy;
  logic                                        fb_full;
  logic                                        fb_spare;
  logic                                        head_fb_wait;
  pin_t         [    FB_MAX-1:0]               fb_pin;
  install_req_t                                install_req;
  logic                                        install_ready;
  logic                                        install_no_way;
  logic                                        install_done_valid;
  fb_id_t                                      install_done_id;
  evict_t                                      evict;
  snoop_req_t                                  dc_snoop;
  logic                                        dc_snoop_ready;
  snoop_rsp_t                                  dc_snoop_rsp;

  // Dependence prediction
  mdp_train_t                                  mdp_train;

  // Prefetcher
  pf_probe_t    [  LD_PIPES-1:0]               pf_probe;
  logic         [  LD_PIPES-1:0]               pf_probe_take;
  pf_epoch_t                                   pf_epoch;
  pf_done_t     [  LD_PIPES-1:0]               pf_done;
  pf_train_t    [  LD_PIPES-1:0]               pf_train;
  logic         [  LD_PIPES-1:0]               pf_use;
  logic                                        pf_fill;
  walk_end_t                                   walk_end;

  // Exclusives and atomics
  atomic_head_t                                atomic_head;
  atomic_done_t                                atomic_done;
  atomic_done_t                                atomic_read;
  logic                                        resv_flush;
  atomic_req_t                                 dc_atomic_req;
  logic                                        dc_atomic_ready;
  logic                                        dc_atomic_resv;
  logic                                        dc_atomic_kill;
  atomic_rsp_t                                 dc_atomic_rsp;
  logic         [     FB_ID_W:0]               install_now;
  snp_hold_t                                   snp_hold;
  own_req_t                                    atomic_own_req;
  own_req_t                                    atomic_own_req_sent;
  logic                                        atomic_own_refuse;
  logic                                        atomic_own_ack;
  fb_id_t                                      atomic_own_fb_id;
  reexec_req_t                                 atomic_reexec;
  logic                                        atomic_reexec_ready;
  atomic_wb_t                                  atomic_wb;
  atomic_wb_t   [  LD_PIPES-1:0]               ld_atomic_wb;
  // Only pipe 0 takes the atomics unit's writeback
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [  LD_PIPES-1:0]               ld_atomic_wb_ack;
  /* verilator lint_on UNUSEDSIGNAL */

  sp_dispatch #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_dispatch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_disp_valid   (i_disp_valid),
      .i_disp_op      (i_disp_op),
      .i_flush_valid  (i_flush_valid),
      .i_flush_age    (i_flush_age),
      .i_lq_head      (lq_head),
      .i_sq_head      (sq_head),
      .i_lq_flush_hit (lq_flush_hit),
      .i_lq_flush_tail(lq_flush_tail),
      .i_sq_flush_hit (sq_flush_hit),
      .i_sq_flush_tail(sq_flush_tail),
      .o_lq_alloc     (lq_alloc),
      .o_sq_alloc     (sq_alloc),
      .o_bar_alloc    (bar_alloc),
      .o_lq_free      (o_lq_free),
      .o_sq_free      (o_sq_free),
      .o_lq_tail      (o_lq_tail),
      .o_sq_tail      (o_sq_tail)
  );

  sp_ordering #(
      .BAR_ENTRIES(BAR_ENTRIES),
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .LD_PIPES   (LD_PIPES)
  ) u_ordering (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bar_alloc     (bar_alloc),
      .i_sq_alloc      (sq_alloc),
      .i_lq_tail       (o_lq_tail),
      .i_sq_tail       (o_sq_tail),
      .i_flush_valid   (i_flush_valid),
      .i_flush_age     (i_flush_age),
      .i_ld_unperf     (ld_unperf),
      .i_ld_perf       (ld_perf),
      .i_st_uncommitted(st_uncommitted),
      .i_st_undrained  (st_undrained),
      .i_st_commit_cnt (st_commit_cnt),
      .i_st_drain_cnt  (st_drain_cnt),
      .i_rd_open       (st_reads_open),
      .i_rd_done       (st_read_done),
      .o_reexec        (bar_reexec),
      .i_reexec_ready  (bar_reexec_ready),
      .o_cmpl          (bar_cmpl),
      .o_bar_free      (o_bar_free)
  );

  sp_mdp #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_mdp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_disp_valid    (i_disp_valid),
      .i_disp_op       (i_disp_op),
      .i_sq_alloc      (sq_alloc),
      .i_flush_valid   (i_flush_valid),
      .i_sq_flush_hit  (sq_flush_hit),
      .i_sq_flush_tail (sq_flush_tail),
      .i_sta_done_valid(sta_done_valid),
      .i_sta_done_idx  (sta_done_idx),
      .i_train         (mdp_train),
      .o_dep           (lq_alloc_dep)
  );

  // Lines of the head load, kept in the cache
  head_pin_t [1:0] head_pin;

  sp_load_queue #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .LD_PIPES  (LD_PIPES)
  ) u_load_queue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc           (lq_alloc),
      .i_alloc_dep       (lq_alloc_dep),
      .i_flush_valid     (i_flush_valid),
      .i_flush_age       (i_flush_age),
      .i_retire_age      (i_retire_age),
      .o_head            (lq_head),
      .o_flush_hit       (lq_flush_hit),
      .o_flush_tail      (lq_flush_tail),
      .i_rd_idx          (lq_rd_idx),
      .o_rd_info         (lq_rd_info),
      .o_rd_hold         (lq_rd_hold),
      .o_replay          (lq_replay),
      .o_replay_nxt_valid(lq_replay_nxt_valid),
      .i_replay_take     (lq_replay_take),
      .i_issue_valid     (lq_issue_valid),
      .i_issue_idx       (lq_issue_idx),
      .i_exec            (lq_exec),
      .i_report          (lq_report),
      .i_wb              (lq_wb),
      .i_mark            (dc_mark),
      .i_viol_search     (viol_search),
      .i_reexec          (reexec),
      .o_reexec_ready    (reexec_ready),
      .o_viol_valid      (o_viol_valid),
      .o_viol_age        (o_viol_age),
      .o_mdp_train       (mdp_train),
      .o_ld_perf         (ld_perf),
      .o_unperf_cnt      (ld_unperf),
      .i_sq_head         (sq_head),
      .i_tlb_miss_busy   (tlb_miss_busy),
      .i_fb_busy         (fb_busy),
      .i_fb_full         (fb_full),
      .i_sq_data_valid   (sq_data_valid),
      .i_sq_addr_valid   (sq_addr_valid),
      .i_fb_spare        (fb_spare),
      .i_head_no_walk    (head_no_walk_r),
      .o_head_pin        (head_pin),
      .o_head_fb_wait    (head_fb_wait),
      .o_head_walk_wait  (head_walk_wait)
  );

  sp_store_queue #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .LQ_ENTRIES(LQ_ENTRIES),
      .LD_PIPES  (LD_PIPES)
  ) u_store_queue (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alloc          (sq_alloc),
      .i_flush_valid    (i_flush_valid),
      .i_flush_age      (i_flush_age),
      .i_retire_age     (i_retire_age),
      .o_head           (sq_head),
      .o_flush_hit      (sq_flush_hit),
      .o_flush_tail     (sq_flush_tail),
      .i_rd_idx         (sq_rd_idx),
      .o_rd_size        (sq_rd_size),
      .o_rd_kind        (sq_rd_kind),
      .o_rd_age         (sq_rd_age),
      .i_addr           (sq_addr),
      .i_addr_done_valid(sta_done_valid),
      .i_addr_done_idx  (sta_done_idx),
      .i_std_valid      (i_std_valid),
      .o_std_ready      (o_std_ready),
      .i_std_sq_idx     (i_std_sq_idx),
      .i_std_data       (i_std_data),
      .i_fwd_req        (fwd_req),
      .o_fwd_hit        (fwd_hit),
      .o_fwd_rsp        (fwd_rsp),
      .i_bar_cmpl       (bar_cmpl),
      .o_cmpl           (o_cmpl),
      .o_uncommitted    (st_uncommitted),
      .o_undrained      (st_undrained),
      .o_commit_cnt     (st_commit_cnt),
      .o_drain_cnt      (st_drain_cnt),
      .o_reads_open     (st_reads_open),
      .o_read_done      (st_read_done),
      .o_atomic_head    (atomic_head),
      .i_atomic_done    (atomic_done),
      .i_atomic_read    (atomic_read),
      .o_resv_flush     (resv_flush),
      .o_drain_store    (drain_store),
      .i_drain_ready    (drain_store_ready),
      .i_drain_slot     (drain_store_slot),
      .i_wc_done        (wc_done),
      .o_data_valid     (sq_data_valid),
      .o_addr_valid     (sq_addr_valid)
  );

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_load_pipe
    sp_load_pipe #(
        .PIPE_ID   (p),
        .LQ_ENTRIES(LQ_ENTRIES),
        .L1_KIB    (L1_KIB),
        .L1_WAYS   (L1_WAYS)
    ) u_load_pipe (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_issue_valid     (i_ld_valid[p]),
        .o_issue_ready     (o_ld_ready[p]),
        .i_issue_lq_idx    (i_ld_lq_idx[p]),
        .i_issue_base      (i_ld_base[p]),
        .i_issue_offset    (i_ld_offset[p]),
        .o_lq_rd_idx       (lq_rd_idx[p]),
        .i_lq_rd_info      (lq_rd_info[p]),
        .i_lq_rd_hold      (lq_rd_hold[p]),
        .i_replay          (lq_replay[p]),
        .i_replay_nxt_valid(lq_replay_nxt_valid[p]),
        .o_replay_take     (lq_replay_take[p]),
        .o_issue_valid_s0  (lq_issue_valid[p]),
        .o_issue_idx_s0    (lq_issue_idx[p]),
        .i_probe           (pf_probe[p]),
        .o_probe_take      (pf_probe_take[p]),
        .i_pf_epoch        (pf_epoch),
        .i_pf_drop         (pf_drop),
        .o_probe_done      (pf_done[p]),
        .o_train           (pf_train[p]),
        .o_pf_use          (pf_use[p]),
        .i_flush_valid     (i_flush_valid),
        .i_flush_age       (i_flush_age),
        .i_xlate           (i_xlate),
        .o_tlb_req         (tlb_req[p]),
        .i_tlb_rsp         (tlb_rsp[p]),
        .i_head_idx        (lq_head.idx),
        .o_tlb_head        (tlb_head[p]),
        .o_dc_req          (dc_ld_req[p]),
        .i_dc_grant        (dc_ld_grant[p]),
        .i_line_wr_soon    (dc_line_wr_soon),
        .o_head_split_wait (ld_head_split_wait[p]),
        .o_dc_s2_valid     (dc_ld_s2_valid[p]),
        .o_dc_s2_tag       (dc_ld_s2_tag[p]),
        .i_dc_rsp          (dc_ld_rsp[p]),
        .o_fwd_req         (fwd_req[p]),
        .i_fwd_hit         (fwd_hit[p]),
        .i_fwd_rsp         (fwd_rsp[p]),
        .o_miss_req        (ld_miss_req[p]),
        .i_miss_rsp        (ld_miss_rsp[p]),
        .i_mark            (dc_mark),
        .o_exec            (lq_exec[p]),
        .o_report          (lq_report[p]),
        .o_lq_wb           (lq_wb[p]),
        .i_atomic_wb       (ld_atomic_wb[p]),
        .o_atomic_wb_ack   (ld_atomic_wb_ack[p]),
        .o_wb_valid        (o_wb_valid[p]),
        .o_wb_lq_idx       (o_wb_lq_idx[p]),
        .o_wb_age          (o_wb_age[p]),
        .o_wb_rd           (o_wb_rd[p]),
        .o_wb_data         (o_wb_data[p]),
        .o_wb_fault        (o_wb_fault[p]),
        .o_wb_cause        (o_wb_cause[p]),
        .o_wb_tval         (o_wb_tval[p])
    );

    if (p > 0) begin : g_no_atomic
      assign ld_atomic_wb[p] = '0;
    end
  end

  assign ld_atomic_wb[0] = atomic_wb;

  sp_sta_pipe u_sta_pipe (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_issue_valid    (i_sta_valid),
      .o_issue_ready    (o_sta_ready),
      .i_issue_sq_idx   (i_sta_sq_idx),
      .i_issue_base     (i_sta_base),
      .i_issue_offset   (i_sta_offset),
      .o_sq_rd_idx      (sq_rd_idx),
      .i_sq_rd_size     (sq_rd_size),
      .i_sq_rd_kind     (sq_rd_kind),
      .i_sq_rd_age      (sq_rd_age),
      .i_sq_head        (sq_head),
      .i_xlate          (i_xlate),
      .i_flush_valid    (i_flush_valid),
      .i_flush_age      (i_flush_age),
      .o_tlb_req        (tlb_req[LD_PIPES]),
      .i_tlb_rsp        (tlb_rsp[LD_PIPES]),
      .i_tlb_miss_busy  (tlb_miss_busy),
      .o_walk_keep_load (walk_keep_load),
      .o_walk_keep_store(walk_keep[LD_PIPES]),
      .o_sq_addr        (sq_addr),
      .o_viol_search    (viol_search),
      .o_done_valid     (sta_done_valid),
      .o_done_idx       (sta_done_idx)
  );

  // The load ports leave as many free walk slots as store halves wait for,
  // and one more while the head load waits for a slot and the port carries
  // another load or a probe
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_walk_keep
    assign walk_keep[p] = walk_keep_load + (PTW_ID_W + 1)'(head_walk_wait && !tlb_head[p]);
  end

  // Head load refused a walk slot, registered off the lookup path
  always_comb begin
    head_no_walk_nxt = 1'b0;
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      head_no_walk_nxt |= tlb_req[p].valid && tlb_head[p] && tlb_rsp[p].miss_full;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_no_walk_r <= 1'b0;
    end else begin
      head_no_walk_r <= head_no_walk_nxt;
    end
  end

  sp_dtlb #(
      .PORTS(TLB_PORTS)
  ) u_dtlb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_xlate        (i_xlate),
      .i_req          (tlb_req),
      .o_rsp          (tlb_rsp),
      .o_miss_busy    (tlb_miss_busy),
      .o_walk_end     (walk_end),
      .i_walk_keep    (walk_keep),
      .i_tlbi_valid   (i_tlbi_valid),
      .o_tlbi_ready   (o_tlbi_ready),
      .i_tlbi_kind    (i_tlbi_kind),
      .i_tlbi_asid    (i_tlbi_asid),
      .i_tlbi_va      (i_tlbi_va),
      .o_ptw_req_valid(o_ptw_req_valid),
      .i_ptw_req_ready(i_ptw_req_ready),
      .o_ptw_req_id   (o_ptw_req_id),
      .o_ptw_req_vpn  (o_ptw_req_vpn),
      .i_ptw_rsp_valid(i_ptw_rsp_valid),
      .o_ptw_rsp_ready(o_ptw_rsp_ready),
      .i_ptw_rsp_id   (i_ptw_rsp_id),
      .i_ptw_rsp_ppn  (i_ptw_rsp_ppn),
      .i_ptw_rsp_size (i_ptw_rsp_size),
      .i_ptw_rsp_perm (i_ptw_rsp_perm),
      .i_ptw_rsp_fault(i_ptw_rsp_fault)
  );

  // Held lines for the snoop queue, the atomic hold on top
  snp_hold_t [DRAIN_HOLDS-1:0] drain_holds;
  snp_hold_t [  DRAIN_HOLDS:0] snoop_holds;

  assign snoop_holds = {snp_hold, drain_holds};

  sp_dcache #(
      .L1_KIB       (L1_KIB),
      .L1_WAYS      (L1_WAYS),
      .LD_PIPES     (LD_PIPES),
      .HOLD_CYCLES  (HOLD_CYCLES),
      .SNOOP_ENTRIES(SNOOP_ENTRIES),
      .FILL_BUFFERS (FILL_BUFFERS)
  ) u_dcache (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_ld_req            (dc_ld_req),
      .o_ld_grant          (dc_ld_grant),
      .o_line_wr_soon      (dc_line_wr_soon),
      .i_head_split_wait   (ld_head_split_wait != '0),
      .i_ld_s2_valid       (dc_ld_s2_valid),
      .i_ld_s2_tag         (dc_ld_s2_tag),
      .o_ld_rsp            (dc_ld_rsp),
      .i_install           (install_req),
      .o_install_ready     (install_ready),
      .o_install_no_way    (install_no_way),
      .o_install_done_valid(install_done_valid),
      .o_install_done_id   (install_done_id),
      .o_install_now       (install_now),
      .o_evict             (evict),
      .i_pin               (fb_pin),
      .i_head_pin          (head_pin),
      .i_drain             (dc_drain_req),
      .o_drain_ready       (dc_drain_ready),
      .o_drain_rsp         (dc_drain_rsp),
      .o_drain_done_valid  (dc_drain_done_valid),
      .o_drain_done_id     (dc_drain_done_id),
      .i_drain_own_ack     (own_ack),
      .o_drain_own_refuse  (own_refuse),
      .i_snoop             (dc_snoop),
      .o_snoop_ready       (dc_snoop_ready),
      .o_snoop_rsp         (dc_snoop_rsp),
      .i_snp_hold          (snp_hold),
      .o_drain_holds       (drain_holds),
      .i_atomic            (dc_atomic_req),
      .o_atomic_ready      (dc_atomic_ready),
      .i_atomic_resv       (dc_atomic_resv),
      .i_atomic_kill       (dc_atomic_kill),
      .o_atomic_rsp        (dc_atomic_rsp),
      .i_atomic_own_ack    (atomic_own_ack),
      .o_atomic_own_refuse (atomic_own_refuse),
      .o_mark              (dc_mark)
  );

  // An Upgrade that would leave its set with no open way is refused by the
  // data cache and never reaches the miss unit
  always_comb begin
    own_req_sent              = own_req;
    own_req_sent.valid        = own_req.valid && !own_refuse;
    atomic_own_req_sent       = atomic_own_req;
    atomic_own_req_sent.valid = atomic_own_req.valid && !atomic_own_refuse;
  end

  sp_miss_unit #(
      .FILL_BUFFERS (FILL_BUFFERS),
      .WB_ENTRIES   (WB_ENTRIES),
      .LD_PIPES     (LD_PIPES),
      .SNOOP_ENTRIES(SNOOP_ENTRIES),
      .HOLDS        (DRAIN_HOLDS + 1),
      .PF_FB_MAX    (PF_FB_MAX),
      .PF_FB_FREE   (PF_FB_FREE)
  ) u_miss_unit (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_ld_miss           (ld_miss_req),
      .o_ld_miss_rsp       (ld_miss_rsp),
      .i_head_fb_wait      (head_fb_wait),
      .i_own_req           (own_req_sent),
      .o_own_ack           (own_ack),
      .o_own_fb_id         (own_fb_id),
      .i_atomic_own_req    (atomic_own_req_sent),
      .o_atomic_own_ack    (atomic_own_ack),
      .o_atomic_own_fb_id  (atomic_own_fb_id),
      .o_install           (install_req),
      .i_install_ready     (install_ready),
      .i_install_no_way    (install_no_way),
      .i_install_done_valid(install_done_valid),
      .i_install_done_id   (install_done_id),
      .i_evict             (evict),
      .o_snoop             (dc_snoop),
      .i_snoop_ready       (dc_snoop_ready),
      .i_snoop_rsp         (dc_snoop_rsp),
      .i_holds             (snoop_holds),
      .o_fb_busy           (fb_busy),
      .o_fb_full           (fb_full),
      .o_fb_spare          (fb_spare),
      .o_pin               (fb_pin),
      .o_l2_req_valid      (o_l2_req_valid),
      .i_l2_req_ready      (i_l2_req_ready),
      .o_l2_req_op         (o_l2_req_op),
      .o_l2_req_line       (o_l2_req_line),
      .o_l2_req_id         (o_l2_req_id),
      .o_l2_req_data       (o_l2_req_data),
      .o_l2_req_last       (o_l2_req_last),
      .i_l2_rsp_valid      (i_l2_rsp_valid),
      .o_l2_rsp_ready      (o_l2_rsp_ready),
      .i_l2_rsp_op         (i_l2_rsp_op),
      .i_l2_rsp_id         (i_l2_rsp_id),
      .i_l2_rsp_state      (i_l2_rsp_state),
      .i_l2_rsp_data       (i_l2_rsp_data),
      .i_l2_rsp_last       (i_l2_rsp_last),
      .i_l2_snp_valid      (i_l2_snp_valid),
      .o_l2_snp_ready      (o_l2_snp_ready),
      .i_l2_snp_op         (i_l2_snp_op),
      .i_l2_snp_line       (i_l2_snp_line),
      .i_l2_snp_id         (i_l2_snp_id),
      .o_l2_ack_valid      (o_l2_ack_valid),
      .i_l2_ack_ready      (i_l2_ack_ready),
      .o_l2_ack_op         (o_l2_ack_op),
      .o_l2_ack_id         (o_l2_ack_id),
      .o_l2_ack_data       (o_l2_ack_data),
      .o_l2_ack_last       (o_l2_ack_last),
      .o_pf_fill           (pf_fill)
  );

  sp_prefetch #(
      .LD_PIPES  (LD_PIPES),
      .PF_ENTRIES(PF_ENTRIES),
      .PF_DEPTH  (PF_DEPTH),
      .PF_QUEUE  (PF_QUEUE)
  ) u_prefetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pf_enable   (pf_enable_r),
      .i_xlate       (i_xlate),
      .i_mode_change (mode_change),
      .i_retire_age  (i_retire_age),
      .i_flush_valid (i_flush_valid),
      .i_flush_age   (i_flush_age),
      .i_train       (pf_train),
      .o_probe       (pf_probe),
      .i_probe_take  (pf_probe_take),
      .o_epoch       (pf_epoch),
      .i_probe_done  (pf_done),
      .i_walk_busy   (tlb_miss_busy),
      .i_walk_end    (walk_end)
  );

  // Prefetch events for the core's counters, none in the first cycle after
  // reset whatever the units show
  logic                pf_fill_r;
  logic                pf_fill_nxt;
  logic [LD_PIPES-1:0] pf_use_r;
  logic [LD_PIPES-1:0] pf_use_nxt;

  assign pf_fill_nxt = pf_fill && rst_seen_r;
  assign pf_use_nxt  = rst_seen_r ? pf_use : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_fill_r <= 1'b0;
      pf_use_r  <= '0;
    end else begin
      pf_fill_r <= pf_fill_nxt;
      pf_use_r  <= pf_use_nxt;
    end
  end

  assign o_pf_fill = pf_fill_r;
  assign o_pf_use  = pf_use_r;

  sp_store_drain #(
      .WC_ENTRIES(WC_ENTRIES)
  ) u_store_drain (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_store        (drain_store),
      .o_store_ready  (drain_store_ready),
      .o_store_slot   (drain_store_slot),
      .o_dc_req       (dc_drain_req),
      .i_dc_ready     (dc_drain_ready),
      .i_dc_rsp       (dc_drain_rsp),
      .i_dc_done_valid(dc_drain_done_valid),
      .i_dc_done_id   (dc_drain_done_id),
      .o_own_req      (own_req),
      .i_own_ack      (own_ack),
      .i_own_fb_id    (own_fb_id),
      .i_fb_busy      (fb_busy),
      .o_wc_done      (wc_done)
  );

  sp_atomic #(
      .HOLD_CYCLES(HOLD_CYCLES)
  ) u_atomic (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_head        (atomic_head),
      .o_done        (atomic_done),
      .o_read        (atomic_read),
      .i_resv_flush  (resv_flush),
      .i_retire_age  (i_retire_age),
      .i_flush_valid (i_flush_valid),
      .i_flush_age   (i_flush_age),
      .o_dc_req      (dc_atomic_req),
      .i_dc_ready    (dc_atomic_ready),
      .o_dc_resv     (dc_atomic_resv),
      .o_dc_kill     (dc_atomic_kill),
      .i_dc_rsp      (dc_atomic_rsp),
      .i_install_now (install_now),
      .i_mark        (dc_mark),
      .o_snp_hold    (snp_hold),
      .o_own_req     (atomic_own_req),
      .i_own_ack     (atomic_own_ack),
      .i_own_fb_id   (atomic_own_fb_id),
      .i_fb_busy     (fb_busy),
      .o_reexec      (atomic_reexec),
      .i_reexec_ready(atomic_reexec_ready),
      .o_wb          (atomic_wb),
      .i_wb_ack      (ld_atomic_wb_ack[0]),
      .o_amo_busy    (o_amo_busy)
  );

  // Re-execution requests: the atomics unit's first, then the ordering unit's
  assign reexec              = atomic_reexec.valid ? atomic_reexec : bar_reexec;
  assign atomic_reexec_ready = reexec_ready;
  assign bar_reexec_ready    = reexec_ready && !atomic_reexec.valid;

`ifndef SYNTHESIS
  if (SNOOP_ENTRIES < 2 || SNOOP_ENTRIES > 8) begin : g_bad_snoop_entries
    $error("sp_lsu: SNOOP_ENTRIES %0d is outside 2 to 8", SNOOP_ENTRIES);
  end

  // Registered outputs take their reset values at the first edge in reset,
  // so each reset rule is checked from the cycle after a reset cycle. That
  // covers every reset cycle but the first, and the cycle after reset.
  logic [LD_PIPES-1:0] wb_any_valid;
  logic                cmpl_any_valid;

  assign wb_any_valid   = o_wb_valid;
  assign cmpl_any_valid = o_cmpl[0].valid || o_cmpl[1].valid;

  // Reset: no ready, no credit, no transfer
  a_reset_no_ready :
  assert property (@(posedge i_clk) !i_rst_n |=> o_ld_ready == '0 && !o_sta_ready &&
      !o_std_ready && !o_tlbi_ready && !o_ptw_rsp_ready && !o_l2_rsp_ready && !o_l2_snp_ready);

  a_reset_no_credit :
  assert property (@(posedge i_clk) !i_rst_n |=> o_lq_free == '0 && o_sq_free == '0 &&
      o_bar_free == '0);

  a_reset_no_valid :
  assert property (@(posedge i_clk) !i_rst_n |=> wb_any_valid == '0 && !cmpl_any_valid &&
      !o_viol_valid && !o_ptw_req_valid && !o_l2_req_valid && !o_l2_ack_valid && !o_amo_busy);

  // Prefetch events are quiet in reset and in the cycle after it
  a_reset_pf_events :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pf_fill && o_pf_use == '0);

  a_reset_pf_events_after :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |=> !o_pf_fill && o_pf_use == '0);

  // Probe handshake
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_pf_check
    a_pf_take_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pf_probe_take[p] |-> pf_probe[p].valid);
  end

  a_reset_status :
  assert property (@(posedge i_clk) !i_rst_n |=> o_rst_status);

  // Payloads after reset: zero, except the L2 request and acknowledge, which
  // show fill buffer zero's request and a CompAck
  a_reset_payloads :
  assert property (@(posedge i_clk) !i_rst_n |=> o_wb_lq_idx == '0 && o_wb_age == '0 &&
      o_wb_rd == '0 && o_wb_data == '0 && o_wb_fault == '0 && o_wb_cause == '0 &&
      o_wb_tval == '0 && o_cmpl == '0 && o_ptw_req_id == '0 && o_ptw_req_vpn == '0);

  a_reset_l2_payloads :
  assert property (@(posedge i_clk) !i_rst_n |=> o_l2_req_op == L2_GETS &&
      o_l2_req_line == '0 && o_l2_req_id == '0 && o_l2_req_data == '0 && o_l2_req_last &&
      o_l2_ack_op == L2_COMP_ACK && o_l2_ack_id == '0 && o_l2_ack_data == '0 && o_l2_ack_last);

  // Idle payloads read zero, and a result carries cause and tval only with a
  // fault and data only without one
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_wb_payload
    a_wb_idle_zero :
    assert property (@(posedge i_clk) !o_wb_valid[p] |->
        {o_wb_lq_idx[p], o_wb_age[p], o_wb_rd[p], o_wb_data[p], o_wb_fault[p], o_wb_cause[p],
         o_wb_tval[p]} == '0);

    a_wb_report_only_fault :
    assert property (@(posedge i_clk) !o_wb_fault[p] |-> o_wb_cause[p] == '0 && o_wb_tval[p] == '0);

    a_wb_data_no_fault :
    assert property (@(posedge i_clk) o_wb_fault[p] |-> o_wb_data[p] == '0);
  end

  for (genvar j = 0; j < 2; j++) begin : g_cmpl_payload
    a_cmpl_idle_zero :
    assert property (@(posedge i_clk) !o_cmpl[j].valid |-> o_cmpl[j] == '0);

    a_cmpl_report_only_fault :
    assert property (@(posedge i_clk) !o_cmpl[j].fault |-> o_cmpl[j].cause == '0 &&
        o_cmpl[j].tval == '0);
  end

  a_ptw_req_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_ptw_req_valid |-> o_ptw_req_id == '0 && o_ptw_req_vpn == '0);

  a_viol_idle_zero :
  assert property (@(posedge i_clk) !o_viol_valid |-> o_viol_age == '0);

  a_response_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rst_status |-> o_l2_rsp_ready);

  // Outbound channels hold valid and payload until ready
  a_l2_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_l2_req_valid && !i_l2_req_ready |=> o_l2_req_valid &&
      $stable(
      {o_l2_req_op, o_l2_req_line, o_l2_req_id, o_l2_req_data, o_l2_req_last}
  ));

  a_l2_ack_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_l2_ack_valid && !i_l2_ack_ready |=> o_l2_ack_valid &&
      $stable(
      {o_l2_ack_op, o_l2_ack_id, o_l2_ack_data, o_l2_ack_last}
  ));

  a_ptw_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ptw_req_valid && !i_ptw_req_ready |=> o_ptw_req_valid &&
      $stable(
      {o_ptw_req_id, o_ptw_req_vpn}
  ));

  // While the head load waits for a walk slot, a load port that carries
  // another load or a probe opens a walk only if a slot stays free beyond
  // those that store halves wait for. A new walk is a miss on a slot that
  // was free and that no lower port opened in this cycle.
  logic [LD_PIPES-1:0] load_walk_new;
  logic [LD_PIPES-1:0] load_walk_kept_bad;

  always_comb begin
    int unsigned free_left;
    free_left = 0;
    for (int unsigned s = 0; s < PTW_SLOTS; s++) free_left += int'(!tlb_miss_busy[s]);
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      load_walk_new[p] = tlb_req[p].valid && tlb_rsp[p].miss && !tlb_rsp[p].miss_full &&
          !tlb_miss_busy[tlb_rsp[p].miss_id];
      for (int unsigned j = 0; j < p; j++) begin
        if (load_walk_new[j] && tlb_rsp[j].miss_id == tlb_rsp[p].miss_id) load_walk_new[p] = 1'b0;
      end
      load_walk_kept_bad[p] = load_walk_new[p] && head_walk_wait && !tlb_head[p] &&
          free_left < int'(walk_keep_load) + 2;
      if (load_walk_new[p]) free_left -= 1;
    end
  end

  a_head_walk_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_walk_kept_bad == '0);

  // Rules the core keeps
  a_retire_forward :
  assert property (@(posedge i_clk) disable iff (o_rst_status) !age_older(
      i_retire_age, $past(i_retire_age)
  ));

  a_flush_not_retired :
  assert property (@(posedge i_clk) disable iff (o_rst_status) i_flush_valid |-> !age_older(
      i_flush_age, i_retire_age
  ));

  a_core_inputs_known :
  assert property (@(posedge i_clk) disable iff (o_rst_status) !$isunknown(
      {i_flush_valid, i_ld_valid, i_sta_valid, i_std_valid, i_tlbi_valid}
  ));

  // The core never flushes an SC or AMO while o_amo_busy is high. The op's
  // age is the retire pointer of the cycle before busy rises.
  age_t amo_age_r;
  age_t amo_age_nxt;

  always_comb begin
    amo_age_nxt = amo_age_r;
    if (!o_amo_busy) begin
      amo_age_nxt = i_retire_age;
    end
  end

  always_ff @(posedge i_clk) begin
    amo_age_r <= amo_age_nxt;
  end

  a_amo_busy_no_flush :
  assert property (@(posedge i_clk) disable iff (o_rst_status)
      o_amo_busy && i_flush_valid |-> age_older(
      amo_age_r, i_flush_age
  ));

  // Busy stays up while the retire pointer is on the op, and falls only after
  // the pointer has moved past it
  a_amo_busy_held :
  assert property (@(posedge i_clk) disable iff (o_rst_status)
      o_amo_busy && i_retire_age == amo_age_r |=> o_amo_busy);

  a_amo_busy_falls :
  assert property (@(posedge i_clk) disable iff (o_rst_status) o_amo_busy ##1 !o_amo_busy |-> $past(
      i_retire_age
  ) != amo_age_r);

  // Rules the L2 and the walker keep
  a_l2_inputs_known :
  assert property (@(posedge i_clk) disable iff (o_rst_status) !$isunknown(
      {
        i_l2_req_ready,
        i_l2_rsp_valid,
        i_l2_snp_valid,
        i_l2_ack_ready,
        i_ptw_req_ready,
        i_ptw_rsp_valid
      }
  ));
`endif

endmodule
