// Multi-node testbench: NODES copies of sp_lsu, each with its own core and walker, over one L2
module tb_multi
  import sp_lsu_pkg::*;
  import tb_pkg::*;
#(
    parameter int NODES = 2,
    parameter int unsigned LD_PIPES = 2,
    parameter int unsigned LQ_ENTRIES = 72,
    parameter int unsigned SQ_ENTRIES = 56,
    parameter int unsigned FILL_BUFFERS = 16,
    parameter int unsigned L1_KIB = 64,
    parameter int unsigned L1_WAYS = 4,
    parameter int unsigned WC_ENTRIES = 8,
    parameter int unsigned WB_ENTRIES = 4,
    parameter int unsigned HOLD_CYCLES = 64,
    parameter int unsigned SNOOP_ENTRIES = 4,
    parameter int unsigned PF_ENTRIES = 16,
    parameter int unsigned PF_DEPTH = 8,
    parameter int unsigned PF_FB_MAX = 8,
    parameter int unsigned PF_FB_FREE = 2,
    parameter int unsigned PF_QUEUE = 4,
    // Snoop-queue depth (Q of the interface's progress bound)
    parameter int unsigned SNOOP_QUEUE = SNOOP_ENTRIES
);

  // Axiomatic checker
  import "DPI-C" function void sp_ax_init(input int nodes);
  import "DPI-C" function void sp_ax_coherence(
    input int node,
    input longint unsigned pa_word,
    input longint unsigned value
  );
  import "DPI-C" function void sp_ax_init_word(
    input longint unsigned pa_word,
    input longint unsigned value
  );
  import "DPI-C" function void sp_ax_shared(
    input longint unsigned lo,
    input longint unsigned hi
  );
  import "DPI-C" function int sp_ax_check(input string path);

  logic clk = 0;
  always #5 clk = ~clk;

  // Prefetcher of every node: enabled unless a test drives it low
  logic pf_enable = 1'b1;
  always @(posedge clk) now = now + 1;

  logic rst_n[NODES];
  logic rst_status[NODES];

  // L2 channels
  logic l2_req_valid[NODES];
  logic l2_req_ready[NODES];
  l2_req_op_e l2_req_op[NODES];
  line_addr_t l2_req_line[NODES];
  logic [L2_ID_W-1:0] l2_req_id[NODES];
  beat_t l2_req_data[NODES];
  logic l2_req_last[NODES];
  logic l2_rsp_valid[NODES];
  logic l2_rsp_ready[NODES];
  l2_rsp_op_e l2_rsp_op[NODES];
  logic [L2_ID_W-1:0] l2_rsp_id[NODES];
  mesi_e l2_rsp_state[NODES];
  beat_t l2_rsp_data[NODES];
  logic l2_rsp_last[NODES];
  logic l2_snp_valid[NODES];
  logic l2_snp_ready[NODES];
  l2_snp_op_e l2_snp_op[NODES];
  line_addr_t l2_snp_line[NODES];
  logic [SNP_ID_W-1:0] l2_snp_id[NODES];
  logic l2_ack_valid[NODES];
  logic l2_ack_ready[NODES];
  l2_ack_op_e l2_ack_op[NODES];
  logic [L2_ID_W-1:0] l2_ack_id[NODES];
  beat_t l2_ack_data[NODES];
  logic l2_ack_last[NODES];

  // Work handed to each node's core. Program index k of a node is the k-th
  // op pushed for it.
  typedef struct {
    mem_kind_e       kind;
    ord_class_e      ord;
    rw_set_t         pred;
    rw_set_t         succ;
    bit              store;
    mem_size_e       size;
    bit              sign;
    longint unsigned va;
    longint unsigned data;
    amo_op_e         amo_op;
    bit              loop;
    ord_class_e      loop_sc_ord;
  } node_op_t;

  typedef struct {
    int flush_per_mille;
    int delay_min;
    int delay_max;
    int issue_percent;
    int dispatch_percent;
    int retire_stall_percent;
  } core_knobs_t;

  node_op_t feed[NODES][$];
  int pushed[NODES];
  bit run_node[NODES];
  bit clear_first_dispatch[NODES];
  core_knobs_t knobs[NODES];
  longint unsigned shared_lo = 0;
  longint unsigned shared_hi = 0;
  bit ax_log = 0;
  bit fences = 0;
  bit atomics = 0;

  // Node status, copied from each node every cycle
  bit node_idle[NODES];
  bit node_empty[NODES];
  longint unsigned node_last_retire[NODES];
  int node_retired_loads[NODES];
  int node_retired_stores[NODES];
  int node_flushes[NODES];
  int node_violations[NODES];
  int node_loop_retries[NODES];
  int node_atomics[NODES];
  int node_sc_successes[NODES];
  int node_fences[NODES];
  int node_fences_skipped[NODES];
  longint unsigned node_first_dispatch[NODES];
  bit snoop_ready_seen[NODES];
  // Retired results per program index
  longint unsigned result_value[NODES][$];
  longint unsigned result_cycle[NODES][$];
  longint unsigned result_retired[NODES][$];

  // Snoops each node took, in order, with the cycle of the last beat of the
  // answer (zero while open)
  typedef struct {
    longint unsigned line;
    int              id;
    bit              unique_snoop;
    longint unsigned taken;
    longint unsigned first_beat;
    longint unsigned answered;
    bit              with_data;
    bit              dropped;
  } snoop_record_t;
  snoop_record_t snoop_log[NODES][$];
  int snoops_out_of_order[NODES];

  initial begin
    for (int n = 0; n < NODES; n++) begin
      rst_n[n] = 0;
      pushed[n] = 0;
      run_node[n] = 0;
      clear_first_dispatch[n] = 0;
      knobs[n] = '{4, 0, 12, 80, 70, 20};
      node_idle[n] = 1;
      node_empty[n] = 0;
      node_last_retire[n] = 0;
      node_first_dispatch[n] = 0;
      snoop_ready_seen[n] = 0;
      snoops_out_of_order[n] = 0;
    end
  end

  for (genvar n = 0; n < NODES; n++) begin : g_node
    logic [DISP_SLOTS-1:0] disp_valid;
    disp_op_t [DISP_SLOTS-1:0] disp_op;
    logic [LQ_IDX_W-1:0] lq_free;
    logic [SQ_IDX_W:0] sq_free;
    lq_pos_t lq_tail;
    sq_pos_t sq_tail;
    logic [BAR_CNT_W-1:0] bar_free;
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
    xlate_ctrl_t xlate;
    logic tlbi_ready;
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

    assign xlate = '{en: 0, asid: '0, priv: PRIV_M, sum: 0, mxr: 0};

    logic pf_fill;
    logic [LD_PIPES-1:0] pf_use;

    sp_lsu #(
        .LD_PIPES    (LD_PIPES),
        .LQ_ENTRIES  (LQ_ENTRIES),
        .SQ_ENTRIES  (SQ_ENTRIES),
        .FILL_BUFFERS(FILL_BUFFERS),
        .L1_KIB      (L1_KIB),
        .L1_WAYS     (L1_WAYS),
        .WC_ENTRIES  (WC_ENTRIES),
        .WB_ENTRIES  (WB_ENTRIES),
        .HOLD_CYCLES (HOLD_CYCLES),
        .SNOOP_ENTRIES(SNOOP_ENTRIES),
        .PF_ENTRIES  (PF_ENTRIES),
        .PF_DEPTH    (PF_DEPTH),
        .PF_FB_MAX   (PF_FB_MAX),
        .PF_FB_FREE  (PF_FB_FREE),
        .PF_QUEUE    (PF_QUEUE)
    ) u_lsu (
        .i_clk          (clk),
        .i_rst_n        (rst_n[n]),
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
        .i_tlbi_valid   (1'b0),
        .o_tlbi_ready   (tlbi_ready),
        .i_tlbi_kind    (TLBI_ALL),
        .i_tlbi_asid    ('0),
        .i_tlbi_va      ('0),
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
        .o_l2_req_valid (l2_req_valid[n]),
        .i_l2_req_ready (l2_req_ready[n]),
        .o_l2_req_op    (l2_req_op[n]),
        .o_l2_req_line  (l2_req_line[n]),
        .o_l2_req_id    (l2_req_id[n]),
        .o_l2_req_data  (l2_req_data[n]),
        .o_l2_req_last  (l2_req_last[n]),
        .i_l2_rsp_valid (l2_rsp_valid[n]),
        .o_l2_rsp_ready (l2_rsp_ready[n]),
        .i_l2_rsp_op    (l2_rsp_op[n]),
        .i_l2_rsp_id    (l2_rsp_id[n]),
        .i_l2_rsp_state (l2_rsp_state[n]),
        .i_l2_rsp_data  (l2_rsp_data[n]),
        .i_l2_rsp_last  (l2_rsp_last[n]),
        .i_l2_snp_valid (l2_snp_valid[n]),
        .o_l2_snp_ready (l2_snp_ready[n]),
        .i_l2_snp_op    (l2_snp_op[n]),
        .i_l2_snp_line  (l2_snp_line[n]),
        .i_l2_snp_id    (l2_snp_id[n]),
        .o_l2_ack_valid (l2_ack_valid[n]),
        .i_l2_ack_ready (l2_ack_ready[n]),
        .o_l2_ack_op    (l2_ack_op[n]),
        .o_l2_ack_id    (l2_ack_id[n]),
        .o_l2_ack_data  (l2_ack_data[n]),
        .o_l2_ack_last  (l2_ack_last[n]),
        .o_rst_status   (rst_status[n])
    );

    tb_core #(
        .LD_PIPES  (LD_PIPES),
        .LQ_ENTRIES(LQ_ENTRIES),
        .SQ_ENTRIES(SQ_ENTRIES)
    ) u_core (
        .i_clk        (clk),
        .i_rst_status (rst_status[n]),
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
        .i_rst_status(rst_status[n]),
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

    initial u_core.core_id = n;

    // Bridge to the test, between the core's negedge and the next posedge
    int copied = 0;
    always @(posedge clk) begin
      #2;
      while (feed[n].size() != 0) begin
        automatic node_op_t op = feed[n].pop_front();
        case (op.kind)
          KIND_FENCE: void'(u_core.push_fence(op.pred, op.succ));
          KIND_STORE: void'(u_core.push_store_ord(op.size, op.va, op.data, op.ord));
          KIND_LR, KIND_SC, KIND_AMO: begin
            if (op.loop) void'(u_core.push_inc_loop(op.size, op.va, op.data, op.ord, op.loop_sc_ord));
            else void'(u_core.push_atomic(op.kind, op.amo_op, op.size, op.va, op.data, op.ord));
          end
          default: void'(u_core.push_load_ord(op.size, op.sign, op.va, op.ord));
        endcase
      end
      u_core.run = run_node[n];
      u_core.ax_log = ax_log;
      u_core.shared_lo = shared_lo;
      u_core.shared_hi = shared_hi;
      u_core.fences = fences;
      if (clear_first_dispatch[n]) begin
        u_core.first_dispatch = 0;
        clear_first_dispatch[n] = 0;
      end
      u_core.flush_per_mille = knobs[n].flush_per_mille;
      u_core.delay_min = knobs[n].delay_min;
      u_core.delay_max = knobs[n].delay_max;
      u_core.issue_percent = knobs[n].issue_percent;
      u_core.dispatch_percent = knobs[n].dispatch_percent;
      u_core.retire_stall_percent = knobs[n].retire_stall_percent;
      while (copied < u_core.prog.size() && (u_core.prog[copied].retired ||
                                              u_core.prog[copied].faulted ||
                                              u_core.prog[copied].skipped)) begin
        result_value[n].push_back(u_core.prog[copied].value);
        result_cycle[n].push_back(u_core.prog[copied].done_cycle);
        result_retired[n].push_back(now);
        // A loop's LR runs again after a failed SC, so its result is taken
        // again from the attempt whose SC succeeded
        if (u_core.prog[copied].loop_lr >= 0) begin
          result_value[n][u_core.prog[copied].loop_lr] = u_core.prog[u_core.prog[copied].loop_lr].value;
          result_cycle[n][u_core.prog[copied].loop_lr] =
              u_core.prog[u_core.prog[copied].loop_lr].done_cycle;
        end
        copied++;
      end
      node_idle[n] = u_core.idle() && feed[n].size() == 0;
      node_empty[n] = node_idle[n] && int'(lq_free) == LQ_ENTRIES && int'(sq_free) == SQ_ENTRIES &&
          !rst_status[n];
      node_last_retire[n] = u_core.last_retire;
      node_retired_loads[n] = u_core.retired_loads;
      node_retired_stores[n] = u_core.retired_stores;
      node_flushes[n] = u_core.flushes_viol + u_core.flushes_random;
      node_violations[n] = u_core.violations;
      node_loop_retries[n] = u_core.loop_retries;
      node_atomics[n] = u_core.retired_atomics;
      node_sc_successes[n] = u_core.sc_successes;
      node_fences[n] = u_core.retired_fences;
      node_fences_skipped[n] = u_core.fences_skipped;
      node_first_dispatch[n] = u_core.first_dispatch;
      if (l2_snp_ready[n]) snoop_ready_seen[n] = 1;
    end

    // Port rules of the specification, per node. The first cycle of every
    // reset is skipped because outputs are unknown until its edge. Sampled
    // functions take local copies, not elements of the unpacked arrays.
    logic node_rst_n;
    logic node_rst_status;
    logic req_valid;
    logic req_ready;
    l2_req_op_e req_op;
    line_addr_t req_line;
    logic [L2_ID_W-1:0] req_id;
    beat_t req_data;
    logic req_last;
    logic ack_valid;
    logic ack_ready;
    l2_ack_op_e ack_op;
    logic [L2_ID_W-1:0] ack_id;
    beat_t ack_data;
    logic ack_last;
    assign node_rst_n = rst_n[n];
    assign node_rst_status = rst_status[n];
    assign req_valid = l2_req_valid[n];
    assign req_ready = l2_req_ready[n];
    assign req_op = l2_req_op[n];
    assign req_line = l2_req_line[n];
    assign req_id = l2_req_id[n];
    assign req_data = l2_req_data[n];
    assign req_last = l2_req_last[n];
    assign ack_valid = l2_ack_valid[n];
    assign ack_ready = l2_ack_ready[n];
    assign ack_op = l2_ack_op[n];
    assign ack_id = l2_ack_id[n];
    assign ack_data = l2_ack_data[n];
    assign ack_last = l2_ack_last[n];

    bit channel_trace = 0;
    initial channel_trace = $test$plusargs("chtrace");
    always @(posedge clk) begin
      if (channel_trace && (req_valid || ack_valid))
        tb_note($sformatf(
                "node %0d wires: request %0d/%0d %s line 0x%0h id %0d last %0d, acknowledge %0d/%0d %s id %0d",
                n, req_valid, req_ready, req_op.name(), req_line, req_id, req_last, ack_valid,
                ack_ready, ack_op.name(), ack_id));
    end

    // Checks on past values are written out by hand, because sampled-value
    // functions in concurrent assertions of a generate loop misfired here
    // on the wrong node.
    bit rst_n_prev = 0;
    bit clocked = 0;
    always @(posedge clk) begin
      automatic bit settled = clocked && !(!node_rst_n && rst_n_prev);
      if (settled && !node_rst_n && !node_rst_status)
        tb_error($sformatf("node %0d: o_rst_status low while i_rst_n is low", n));
      if (clocked && node_rst_n && !rst_n_prev && !node_rst_status)
        tb_error($sformatf("node %0d: o_rst_status low in the first cycle after reset", n));
      if (clocked && node_rst_n && rst_n_prev && node_rst_status)
        tb_error($sformatf("node %0d: o_rst_status high past the first cycle after reset", n));
      if (settled && node_rst_status && (l2_rsp_ready[n] || l2_snp_ready[n] || req_valid || ack_valid ||
                                         ld_ready != '0 || sta_ready || std_ready || lq_free != 0 ||
                                         sq_free != 0))
        tb_error($sformatf("node %0d: a ready, valid or credit output is set in reset", n));
      if (clocked && node_rst_n && rst_n_prev && !l2_rsp_ready[n])
        tb_error($sformatf("node %0d: o_l2_rsp_ready low outside reset", n));
      clocked <= 1;
      rst_n_prev <= node_rst_n;
    end

    // Snoop answers match an open snoop by id. Answers to one line leave in
    // the order the snoops were taken, answers to different lines in any order.
    logic snp_valid;
    logic snp_ready;
    l2_snp_op_e snp_op;
    line_addr_t snp_line;
    logic [SNP_ID_W-1:0] snp_id;
    assign snp_valid = l2_snp_valid[n];
    assign snp_ready = l2_snp_ready[n];
    assign snp_op = l2_snp_op[n];
    assign snp_line = l2_snp_line[n];
    assign snp_id = l2_snp_id[n];
    bit answer_second_beat = 0;
    int answer_index = 0;
    int open_from = 0;
    always @(posedge clk) begin
      while (open_from < snoop_log[n].size() &&
             (snoop_log[n][open_from].answered != 0 || snoop_log[n][open_from].dropped))
        open_from++;
      if (node_rst_status) begin
        for (int i = open_from; i < snoop_log[n].size(); i++) begin
          if (snoop_log[n][i].answered == 0) snoop_log[n][i].dropped = 1;
        end
        answer_second_beat <= 0;
      end else begin
        if (ack_valid && ack_ready && ack_op inside {L2_SNOOP_ACK, L2_SNOOP_ACK_DATA}) begin
          if (answer_second_beat) begin
            snoop_log[n][answer_index].answered = now;
            answer_second_beat <= 0;
          end else begin
            automatic int open_index = -1;
            automatic bit older_open = 0;
            for (int i = open_from; i < snoop_log[n].size(); i++) begin
              if (open_index < 0 && snoop_log[n][i].answered == 0 && !snoop_log[n][i].dropped &&
                  snoop_log[n][i].id == int'(ack_id))
                open_index = i;
            end
            if (open_index < 0) begin
              tb_error($sformatf("node %0d: snoop answer with id %0d and no open snoop of that id", n, ack_id));
            end else begin
              for (int i = open_from; i < open_index; i++) begin
                if (snoop_log[n][i].answered == 0 && !snoop_log[n][i].dropped) begin
                  older_open = 1;
                  if (snoop_log[n][i].line == snoop_log[n][open_index].line)
                    tb_error($sformatf(
                             "node %0d: snoop id %0d for line 0x%0h answered before the older snoop id %0d of the same line",
                             n, ack_id, snoop_log[n][open_index].line, snoop_log[n][i].id));
                end
              end
              if (older_open) snoops_out_of_order[n]++;
              snoop_log[n][open_index].with_data = ack_op == L2_SNOOP_ACK_DATA;
              snoop_log[n][open_index].first_beat = now;
              if (ack_op == L2_SNOOP_ACK_DATA && !ack_last) begin
                answer_second_beat <= 1;
                answer_index <= open_index;
              end else begin
                snoop_log[n][open_index].answered = now;
              end
            end
          end
        end
        if (snp_valid && snp_ready) begin
          automatic snoop_record_t r;
          r.line = longint'(snp_line);
          r.id = int'(snp_id);
          r.unique_snoop = snp_op == L2_SNP_UNIQUE;
          r.taken = now;
          r.first_beat = 0;
          r.answered = 0;
          r.with_data = 0;
          r.dropped = 0;
          snoop_log[n].push_back(r);
        end
      end
    end

    // A request or acknowledge stays, unchanged, until it is taken
    bit req_wait = 0;
    bit ack_wait = 0;
    l2_req_op_e req_op_held;
    line_addr_t req_line_held;
    logic [L2_ID_W-1:0] req_id_held;
    beat_t req_data_held;
    logic req_last_held;
    l2_ack_op_e ack_op_held;
    logic [L2_ID_W-1:0] ack_id_held;
    beat_t ack_data_held;
    logic ack_last_held;
    always @(posedge clk) begin
      if (!node_rst_status && req_wait && !(req_valid && req_op == req_op_held &&
                                             req_line == req_line_held && req_id == req_id_held &&
                                             req_data == req_data_held && req_last == req_last_held))
        tb_error($sformatf("node %0d: L2 request dropped or changed before it was taken", n));
      if (!node_rst_status && ack_wait && !(ack_valid && ack_op == ack_op_held &&
                                             ack_id == ack_id_held && ack_data == ack_data_held &&
                                             ack_last == ack_last_held))
        tb_error($sformatf("node %0d: L2 acknowledge dropped or changed before it was taken", n));
      req_wait <= !node_rst_status && req_valid && !req_ready;
      req_op_held <= req_op;
      req_line_held <= req_line;
      req_id_held <= req_id;
      req_data_held <= req_data;
      req_last_held <= req_last;
      ack_wait <= !node_rst_status && ack_valid && !ack_ready;
      ack_op_held <= ack_op;
      ack_id_held <= ack_id;
      ack_data_held <= ack_data;
      ack_last_held <= ack_last;
    end
  end

  tb_l2 #(
      .NODES       (NODES),
      .FILL_BUFFERS(FILL_BUFFERS),
      .WB_ENTRIES  (WB_ENTRIES)
  ) u_l2 (
      .i_clk       (clk),
      .i_rst_status(rst_status),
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

  // Dirty shared words go to the checker in the order the L2 took them
  int coherence_reports = 0;
  longint unsigned word_history[longint unsigned][$];
  always @(posedge clk) begin
    while (u_l2.coherence.size() != 0) begin
      automatic int node = u_l2.coherence[0].node;
      automatic longint unsigned pa = u_l2.coherence[0].pa;
      automatic longint unsigned value = u_l2.coherence[0].value;
      u_l2.coherence.delete(0);
      if (pa >= shared_lo && pa < shared_hi) begin
        sp_ax_coherence(node, pa, value);
        word_history[pa].push_back(value);
        coherence_reports++;
      end
    end
  end

  // Test state
  string test_name;
  int seed = 1;
  int watchdog = 20000;
  int drain_limit = 60000;

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // Watchdog on each node's retirement progress
  always @(posedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      if (rst_n[n] && !node_idle[n] && now > node_last_retire[n] + longint'(watchdog)) begin
        tb_error($sformatf("watchdog: node %0d retired nothing for %0d cycles", n, watchdog));
        finish(0);
      end
    end
    if (errors >= error_limit) finish(0);
  end

  `include "tb_multi_tests.svh"
  `include "tb_multi_tests_cex.svh"
  `include "tb_multi_tests_pins.svh"
  `include "tb_multi_tests_pf.svh"
  `include "tb_multi_tests_starve.svh"
  `include "tb_multi_tests_snoopstream.svh"
  `include "tb_multi_tests_flood.svh"
  `include "tb_multi_tests_setfill.svh"
  `include "tb_multi_tests_held.svh"

  task automatic finish(bit normal);
    int verdict = -1;
    if (normal && errors == 0) final_checks(verdict);
    for (int n = 0; n < NODES; n++) begin
      $display("summary: node %0d retired %0d loads and %0d stores, %0d flushes, %0d violations", n,
               node_retired_loads[n], node_retired_stores[n], node_flushes[n], node_violations[n]);
      void'(sp_model_dump_log(n, $sformatf("%s.node%0d.events", test_name, n)));
    end
    $display(
        "summary: L2 GetS %0d (S %0d), GetM %0d, Upgrade %0d (with data %0d), PutM %0d (stale %0d), snoops %0d (with data %0d), dropped transactions %0d, coherence reports %0d",
        u_l2.count_gets, u_l2.count_share, u_l2.count_getm, u_l2.count_upgrade,
        u_l2.count_upgrade_data, u_l2.count_putm, u_l2.count_putm_stale, u_l2.count_snoops,
        u_l2.count_snoop_data, u_l2.count_dropped_txn, coherence_reports);
    $display(
        "summary: L2 requests taken ahead of an older one %0d, PutM written with its line open %0d (before its own CompAck %0d), stale PutM with its line open %0d, PutM waiting for a snoop answer %0d, PutAck waiting for a snoop answer %0d, most requests queued per node %0d",
        u_l2.count_passed, u_l2.count_putm_open, u_l2.count_putm_own_open,
        u_l2.count_putm_stale_open, u_l2.count_putm_waited,
        u_l2.count_putack_waited, u_l2.max_queued);
    if (errors != 0 || verdict != 0) begin
      $display("FAIL %s: %0d errors, checker verdict %0d, cycle %0d", test_name, errors, verdict,
               now);
      sp_tb_exit(1);
    end
    $display("PASS %s: cycle %0d", test_name, now);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    fences = $test$plusargs("fences");
    atomics = $test$plusargs("atomics");
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    sp_model_init(NODES, longint'(seed));
    sp_ax_init(NODES);
    u_l2.log_coherence = 1;
    $display(
        "test %s seed %0d: %0d nodes, LD_PIPES %0d LQ %0d SQ %0d FB %0d L1 %0d KiB %0d ways WC %0d WB %0d snoop queue %0d",
        test_name, seed, NODES, LD_PIPES, LQ_ENTRIES, SQ_ENTRIES, FILL_BUFFERS, L1_KIB, L1_WAYS,
        WC_ENTRIES, WB_ENTRIES, SNOOP_QUEUE);
    repeat (5) @(negedge clk);
    for (int n = 0; n < NODES; n++) rst_n[n] = 1;
    cycles(3);
    run_test(test_name);
    finish(1);
  end

endmodule
