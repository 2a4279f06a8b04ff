// Mark timing through a real load pipe and the load queue

// Testbench helpers take whole integers and structs and use part of them
// verilator lint_off UNUSEDSIGNAL
module tb_load_mark;
  import sp_lsu_pkg::*;

  localparam int unsigned LQ_ENTRIES = 16;
  localparam int unsigned LD_PIPES = 1;
  localparam longint LINE_BASE = 64'h8_0000;

  logic clk;
  logic rst_n;

  // Load queue side
  lq_alloc_t [DISP_SLOTS-1:0] alloc;
  logic [LD_PIPES-1:0][LQ_IDX_W-1:0] rd_idx;
  lq_static_t [LD_PIPES-1:0] rd_info;
  wait_e [LD_PIPES-1:0] rd_hold;
  lq_replay_t [LD_PIPES-1:0] replay;
  logic [LD_PIPES-1:0] replay_nxt_valid;
  logic [LD_PIPES-1:0] replay_take;
  logic [LD_PIPES-1:0] issue_valid_s0;
  logic [LD_PIPES-1:0][LQ_IDX_W-1:0] issue_idx_s0;
  lq_exec_t [LD_PIPES-1:0] exec;
  lq_report_t [LD_PIPES-1:0] report;
  lq_wb_t [LD_PIPES-1:0] lq_wb;
  line_mark_t mark;
  logic viol_valid;
  age_t viol_age;
  age_t retire_age;
  lq_pos_t head;

  // Core issue and writeback
  logic issue_valid;
  logic issue_ready;
  logic [LQ_IDX_W-1:0] issue_lq_idx;
  xdata_t issue_base;
  logic wb_valid;
  logic [LQ_IDX_W-1:0] wb_lq_idx;
  age_t wb_age;
  rd_t wb_rd;
  xdata_t wb_data;
  logic wb_fault;
  cause_e wb_cause;
  va_t wb_tval;

  // Atomics unit result and forwarding that sends loads to stage 4
  atomic_wb_t atomic_wb;
  logic atomic_ack;
  logic fwd_hit;

  // Pipe surroundings: translation off, every lookup a hit
  tlb_req_t tlb_req;
  tlb_rsp_t tlb_rsp;
  dc_ld_req_t dc_req;
  dc_ld_rsp_t dc_rsp;
  fwd_req_t fwd_req;
  fwd_rsp_t fwd_rsp;
  ld_miss_req_t miss_req;
  ld_miss_rsp_t miss_rsp;
  xlate_ctrl_t xlate;

  assign xlate  = '0;
  assign dc_rsp = '{hit: 1'b1, way: '0, state: MESI_E, data: 64'h0123_4567_89ab_cdef, pf_first: 1'b0};
  always_comb begin
    fwd_rsp = '0;
    fwd_rsp.fwd_mask = 8'h0f;
    fwd_rsp.fwd_data = 64'h0000_0000_5555_5555;
    fwd_rsp.any_store = 1'b1;
  end
  assign miss_rsp = '{ack: 1'b1, full: 1'b0, installed: 1'b0, fb_id: '0, wb_match: 1'b0, pf_merge: 1'b0};

  always_comb begin
    tlb_rsp = '0;
    tlb_rsp.hit = 1'b1;
  end

  sp_load_pipe #(
      .PIPE_ID   (0),
      .LQ_ENTRIES(LQ_ENTRIES),
      .L1_KIB    (16),
      .L1_WAYS   (2)
  ) u_pipe (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_issue_valid     (issue_valid),
      .o_issue_ready     (issue_ready),
      .i_issue_lq_idx    (issue_lq_idx),
      .i_issue_base      (issue_base),
      .i_issue_offset    (12'd0),
      .o_lq_rd_idx       (rd_idx[0]),
      .i_lq_rd_info      (rd_info[0]),
      .i_lq_rd_hold      (rd_hold[0]),
      .i_replay          (replay[0]),
      .i_replay_nxt_valid(replay_nxt_valid[0]),
      .o_replay_take     (replay_take[0]),
      .o_issue_valid_s0  (issue_valid_s0[0]),
      .o_issue_idx_s0    (issue_idx_s0[0]),
      .i_flush_valid     (1'b0),
      .i_flush_age       ('0),
      .i_xlate           (xlate),
      .i_probe           ('0),
      .o_probe_take      (),
      .i_pf_epoch        ('0),
      .i_pf_drop         (1'b0),
      .o_probe_done      (),
      .o_train           (),
      .o_pf_use          (),
      .o_tlb_req         (tlb_req),
      .i_tlb_rsp         (tlb_rsp),
      .i_head_idx        (head.idx),
      .o_tlb_head        (),
      .o_dc_req          (dc_req),
      .i_dc_grant        (1'b1),
      .i_line_wr_soon    (2'b00),
      .o_head_split_wait (),
      .o_dc_s2_valid     (),
      .o_dc_s2_tag       (),
      .i_dc_rsp          (dc_rsp),
      .o_fwd_req         (fwd_req),
      .i_fwd_hit         (fwd_hit),
      .i_fwd_rsp         (fwd_rsp),
      .o_miss_req        (miss_req),
      .i_miss_rsp        (miss_rsp),
      .i_mark            (mark),
      .o_exec            (exec[0]),
      .o_report          (report[0]),
      .o_lq_wb           (lq_wb[0]),
      .i_atomic_wb       (atomic_wb),
      .o_atomic_wb_ack   (atomic_ack),
      .o_wb_valid        (wb_valid),
      .o_wb_lq_idx       (wb_lq_idx),
      .o_wb_age          (wb_age),
      .o_wb_rd           (wb_rd),
      .o_wb_data         (wb_data),
      .o_wb_fault        (wb_fault),
      .o_wb_cause        (wb_cause),
      .o_wb_tval         (wb_tval)
  );

  sp_load_queue #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(12),
      .LD_PIPES  (LD_PIPES)
  ) u_lq (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_alloc           (alloc),
      .i_alloc_dep       ('0),
      .i_flush_valid     (1'b0),
      .i_flush_age       ('0),
      .i_retire_age      (retire_age),
      .o_head            (head),
      .o_flush_hit       (),
      .o_flush_tail      (),
      .i_rd_idx          (rd_idx),
      .o_rd_info         (rd_info),
      .o_rd_hold         (rd_hold),
      .o_replay          (replay),
      .o_replay_nxt_valid(replay_nxt_valid),
      .i_replay_take     (replay_take),
      .i_issue_valid     (issue_valid_s0),
      .i_issue_idx       (issue_idx_s0),
      .i_exec            (exec),
      .i_report          (report),
      .i_wb              (lq_wb),
      .i_mark            (mark),
      .i_viol_search     ('0),
      .i_reexec          ('0),
      .o_reexec_ready    (),
      .o_viol_valid      (viol_valid),
      .o_viol_age        (viol_age),
      .o_mdp_train       (),
      .o_ld_perf         (),
      .o_unperf_cnt      (),
      .i_sq_head         ('0),
      .i_tlb_miss_busy   ('0),
      .i_fb_busy         ('0),
      .i_fb_full         (1'b0),
      .i_sq_data_valid   ('1),
      .i_sq_addr_valid   ('1),
      .i_fb_spare        (1'b1),
      .i_head_no_walk    (1'b0),
      .o_head_pin        (),
      .o_head_fb_wait    (),
      .o_head_walk_wait  ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int cases;
  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic do_reset();
    alloc = '0;
    mark = '0;
    issue_valid = 1'b0;
    issue_lq_idx = '0;
    issue_base = '0;
    retire_age = '0;
    atomic_wb = '0;
    fwd_hit = 1'b0;
    rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    repeat (2) step();
  endtask

  task automatic dispatch(int slot, int idx, int age, ord_class_e ord, mem_size_e size);
    alloc[slot].valid = 1'b1;
    alloc[slot].pos.wrap = 1'b0;
    alloc[slot].pos.idx = LQ_IDX_W'(idx);
    alloc[slot].info = '0;
    alloc[slot].info.age = age_t'(age);
    alloc[slot].info.kind = KIND_LOAD;
    alloc[slot].info.size = size;
    alloc[slot].info.ord = ord;
    alloc[slot].pc = va_t'(age);
  endtask

  task automatic issue(int idx, longint addr);
    while (!issue_ready) step();
    issue_valid  = 1'b1;
    issue_lq_idx = LQ_IDX_W'(idx);
    issue_base   = xdata_t'(addr);
    step();
    issue_valid = 1'b0;
  endtask

  // One case: an older acquire A (age 0) and a younger load Y (age 1) at
  // address y_addr. Y is issued in cycle N, a mark for line mark_line comes
  // in cycle N + delay, and A performs afterwards. Y must be reported if
  // and only if want_marked.
  task automatic run_case(string tag, longint y_addr, mem_size_e y_size, int delay,
                          longint mark_line, bit want_marked);
    int issue_cycle;
    bit seen;
    do_reset();
    dispatch(0, 0, 0, ORD_ACQ_SC, SIZE_D);
    dispatch(1, 1, 1, ORD_NONE, y_size);
    step();
    alloc = '0;
    step();

    while (!issue_ready) step();
    issue_cycle  = cycle;
    issue_valid  = 1'b1;
    issue_lq_idx = 1;
    issue_base   = xdata_t'(y_addr);
    for (int d = 0; d <= 8; d++) begin
      mark.valid = d == delay;
      mark.line  = line_addr_t'(mark_line);
      step();
      issue_valid = 1'b0;
    end
    mark = '0;

    // The acquire performs well after Y
    issue(0, LINE_BASE + 64 * 7);
    seen = 0;
    for (int i = 0; i < 12; i++) begin
      step();
      if (viol_valid) begin
        seen = 1;
        if (viol_age != 1) fail($sformatf("%s: violation at age %0d, expected 1", tag, viol_age));
      end
    end
    if (seen != want_marked) begin
      fail($sformatf(
           "%s: mark %0d cycles after issue: violation %0b, expected %0b",
           tag,
           delay,
           seen,
           want_marked
           ));
    end
    cases++;
  endtask

  // Atomic writeback on pipe 0: eight loads issue back to back, some of them
  // forwarded so that they leave from stage 4, and the atomics unit offers its
  // result from a given cycle on. The result must be acknowledged within a few
  // cycles and appear on the port the cycle after, with load queue index zero
  // and no load queue event, while every load still writes back exactly once.
  task automatic run_atomic_case(int delay, int fwd_seed);
    localparam int LOADS = 8;
    int next_load;
    int offer_cycle;
    int ack_cycle;
    bit offered_prev;
    int wb_count[LOADS];
    do_reset();
    for (int i = 0; i < LOADS; i++) begin
      dispatch(i % 4, i, 10 + i, ORD_NONE, SIZE_D);
      if (i % 4 == 3) begin
        step();
        alloc = '0;
      end
    end
    step();
    foreach (wb_count[i]) wb_count[i] = 0;
    next_load = 0;
    offer_cycle = -1;
    ack_cycle = -1;
    offered_prev = 0;
    for (int c = 0; c < 40; c++) begin
      // This cycle's inputs
      issue_valid = next_load < LOADS && issue_ready;
      issue_lq_idx = LQ_IDX_W'(next_load);
      issue_base = xdata_t'(LINE_BASE + 8 * next_load);
      fwd_hit = ((fwd_seed >> (c % 16)) & 1) != 0;
      atomic_wb = '0;
      if (c >= delay && ack_cycle < 0) begin
        atomic_wb = '{
            valid: 1'b1,
            age: age_t'(5),
            rd: rd_t'(8'h5a),
            data: 64'hfeed_0000_0000_0001,
            fault: 1'b0,
            cause: CAUSE_LD_ACCESS,
            tval: '0
        };
        if (offer_cycle < 0) offer_cycle = c;
      end
      if (offered_prev && issue_ready)
        fail($sformatf("atomic delay %0d: issue ready while offered", delay));
      #2;
      if (atomic_ack && !atomic_wb.valid) fail("atomic acknowledge without a request");
      if (atomic_ack) ack_cycle = c;
      offered_prev = atomic_wb.valid && !atomic_ack;
      if (issue_valid) next_load++;
      step();

      // The register as this cycle's edge left it
      if (wb_valid && ack_cycle == c) begin
        if (wb_lq_idx != 0 || wb_age != 5 || wb_rd != 8'h5a || wb_data != 64'hfeed_0000_0000_0001 ||
            wb_fault) begin
          fail($sformatf("atomic delay %0d: writeback fields", delay));
        end
        if (lq_wb[0].valid)
          fail($sformatf("atomic delay %0d: load queue event for the atomic", delay));
      end else if (ack_cycle == c) begin
        fail($sformatf("atomic delay %0d: no writeback after the acknowledge", delay));
      end else if (wb_valid) begin
        if (!lq_wb[0].valid) fail("load writeback without a load queue event");
        if (int'(wb_lq_idx) < LOADS) wb_count[int'(wb_lq_idx)]++;
        else fail("writeback of an unknown load");
      end
    end
    issue_valid = 1'b0;
    atomic_wb   = '0;
    if (ack_cycle < 0) fail($sformatf("atomic delay %0d: never acknowledged", delay));
    else if (ack_cycle - offer_cycle > 6) begin
      fail($sformatf(
           "atomic delay %0d: acknowledged %0d cycles after the offer",
           delay,
           ack_cycle - offer_cycle
           ));
    end
    foreach (wb_count[i]) begin
      if (wb_count[i] != 1) begin
        fail($sformatf("atomic delay %0d: load %0d written back %0d times", delay, i, wb_count[i]));
      end
    end
    cases++;
  endtask

  initial begin
    errors = 0;
    cases  = 0;
    cycle  = 0;

    // A load in stage 0 or 1 reads the state after the mark; from stage 2
    // on it has read the state before it
    for (int d = 0; d <= 8; d++) begin
      run_case("aligned, same line", LINE_BASE, SIZE_D, d, LINE_BASE >> 6, d >= 2);
      run_case("aligned, other line", LINE_BASE, SIZE_D, d, (LINE_BASE >> 6) + 1, 0);
    end

    // A load that crosses a line: half 0 reads in stage 2 of cycle N + 2 and
    // then waits a cycle for half 1, which reads the next line in N + 3
    for (int d = 0; d <= 8; d++) begin
      run_case("split, first line", LINE_BASE + 60, SIZE_D, d, LINE_BASE >> 6, d >= 2);
      run_case("split, second line", LINE_BASE + 60, SIZE_D, d, (LINE_BASE >> 6) + 1, d >= 3);
    end

    for (int d = 0; d <= 10; d++) begin
      run_atomic_case(d, 0);
      run_atomic_case(d, 'hffff);
      run_atomic_case(d, 'h5a5a);
      run_atomic_case(d, 'h3333);
    end

    $display("tb_load_mark: %0d cases", cases);
    if (errors != 0) $fatal(1, "tb_load_mark: %0d errors", errors);
    $display("tb_load_mark: PASS");
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
