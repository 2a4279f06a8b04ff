// Walk slots kept for store halves: the DTLB and the store-address pipe against
// load ports that miss on a new page in nearly every cycle

// Testbench helpers take whole structs and use part of them
// verilator lint_off UNUSEDSIGNAL
module tb_walk_keep;
  import sp_lsu_pkg::*;

  parameter int unsigned LD_PORTS = 2;
  parameter int unsigned LATENCY_MAX = 20;
  parameter int unsigned RANDOM_CYCLES = 20000;

  localparam int unsigned PORTS = LD_PORTS + 1;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam longint unsigned PPN_STEP = 64'h5000;

  // The bound of the interface specification (store-address TLB misses)
  function automatic int wait_bound(int n, int walk_time);
    return n * (walk_time + 2) + 6;
  endfunction

  logic clk;
  logic rst_n;
  xlate_ctrl_t xlate;
  tlb_req_t [PORTS-1:0] req;
  tlb_rsp_t [PORTS-1:0] rsp;
  logic [PTW_SLOTS-1:0] miss_busy;
  logic [PORTS-1:0][PTW_ID_W:0] walk_keep;
  logic [PTW_ID_W:0] walk_keep_load;
  logic ptw_req_valid;
  logic ptw_req_ready;
  ptw_id_t ptw_req_id;
  logic [VPN_W-1:0] ptw_req_vpn;
  logic ptw_rsp_valid;
  logic ptw_rsp_ready;
  ptw_id_t ptw_rsp_id;
  logic [PPN_W-1:0] ptw_rsp_ppn;
  pte_perm_t ptw_rsp_perm;

  logic issue_valid;
  logic issue_ready;
  logic [SQ_IDX_W-1:0] issue_idx;
  xdata_t issue_base;
  logic [SQ_IDX_W-1:0] sq_rd_idx;
  sq_addr_t sq_addr;
  logic done_valid;
  logic [SQ_IDX_W-1:0] done_idx;

  for (genvar p = 0; p < LD_PORTS; p++) begin : g_keep
    assign walk_keep[p] = walk_keep_load;
  end

  sp_sta_pipe u_sta (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_issue_valid    (issue_valid),
      .o_issue_ready    (issue_ready),
      .i_issue_sq_idx   (issue_idx),
      .i_issue_base     (issue_base),
      .i_issue_offset   (12'd0),
      .o_sq_rd_idx      (sq_rd_idx),
      .i_sq_rd_size     (SIZE_D),
      .i_sq_rd_kind     (KIND_STORE),
      .i_sq_rd_age      (age_t'(sq_rd_idx)),
      .i_sq_head        ('0),
      .i_xlate          (xlate),
      .i_flush_valid    (1'b0),
      .i_flush_age      ('0),
      .o_tlb_req        (req[LD_PORTS]),
      .i_tlb_rsp        (rsp[LD_PORTS]),
      .i_tlb_miss_busy  (miss_busy),
      .o_walk_keep_load (walk_keep_load),
      .o_walk_keep_store(walk_keep[LD_PORTS]),
      .o_sq_addr        (sq_addr),
      .o_viol_search    (),
      .o_done_valid     (done_valid),
      .o_done_idx       (done_idx)
  );

  sp_dtlb #(
      .PORTS(PORTS)
  ) u_dtlb (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_xlate        (xlate),
      .i_req          (req),
      .o_rsp          (rsp),
      .o_miss_busy    (miss_busy),
      .o_walk_end     (),
      .i_walk_keep    (walk_keep),
      .i_tlbi_valid   (1'b0),
      .o_tlbi_ready   (),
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
      .i_ptw_rsp_size (PAGE_4K),
      .i_ptw_rsp_perm (ptw_rsp_perm),
      .i_ptw_rsp_fault(1'b0)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle;
  int errors;

  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  //--------------------------------------------------------------------
  // Walker: takes every request at once and answers it after 1 to
  // LATENCY_MAX cycles, one answer a cycle, oldest due first
  //--------------------------------------------------------------------

  bit pending[PTW_SLOTS];
  int due[PTW_SLOTS];
  logic [VPN_W-1:0] pending_vpn[PTW_SLOTS];
  int taken_at[PTW_SLOTS];
  int latency_seen;
  int walks;

  assign ptw_req_ready = rst_n;

  always_comb begin
    int best;
    best = -1;
    for (int s = 0; s < PTW_SLOTS; s++) begin
      if (pending[s] && due[s] <= cycle && (best < 0 || due[s] < due[best])) best = s;
    end
    ptw_rsp_valid = best >= 0;
    ptw_rsp_id = ptw_id_t'(best >= 0 ? best : 0);
    ptw_rsp_ppn = PPN_W'((best >= 0 ? longint'(pending_vpn[best]) : 64'd0) + PPN_STEP);
    ptw_rsp_perm = '{d: 1'b1, a: 1'b1, g: 1'b0, u: 1'b0, x: 1'b0, w: 1'b1, r: 1'b1, v: 1'b1};
  end

  //--------------------------------------------------------------------
  // Monitors of the lookup ports, the walk slots and the walker, at the
  // falling edge after the inputs of the cycle have settled
  //--------------------------------------------------------------------

  // Lookup that opened each walk, for the walk time T of the bound
  int opened_at[PTW_SLOTS];
  int walk_time;

  // Store halves waiting for a walk slot, by page, in the order they began
  typedef struct {
    int vpn;
    int start;
    int n;
  } wait_t;

  wait_t waiting[$];
  wait_t served[$];
  int max_n;
  int load_walks;
  int load_refused;

  function automatic int find_wait(int vpn);
    foreach (waiting[i]) if (waiting[i].vpn == vpn) return i;
    return -1;
  endfunction

  initial forever begin
    @(negedge clk);
    if (rst_n) begin
      // New walks: a miss with a slot that was free
      for (int p = 0; p < int'(PORTS); p++) begin
        if (req[p].valid && rsp[p].miss && !rsp[p].miss_full && !miss_busy[rsp[p].miss_id]) begin
          opened_at[rsp[p].miss_id] = cycle;
          if (p < int'(LD_PORTS)) load_walks++;
        end
        if (p < int'(LD_PORTS) && req[p].valid && rsp[p].miss_full) load_refused++;
      end

      // Store-address lookups
      if (req[LD_PORTS].valid) begin
        int vpn;
        int at;
        vpn = int'(req[LD_PORTS].va[VA_W-1:PAGE_OFF_W]);
        at  = find_wait(vpn);
        if (rsp[LD_PORTS].miss_full) begin
          if (at < 0) begin
            wait_t w;
            w.vpn = vpn;
            w.start = cycle;
            w.n = waiting.size() + 1;
            if (w.n > max_n) max_n = w.n;
            waiting.push_back(w);
          end
        end else if (at >= 0) begin
          if (!rsp[LD_PORTS].hit && !rsp[LD_PORTS].miss) fail("store lookup without an outcome");
          served.push_back(waiting[at]);
          served[$].start = cycle - waiting[at].start;
          waiting.delete(at);
        end
      end

      // Walker handshakes
      if (ptw_rsp_valid && ptw_rsp_ready) begin
        int s;
        s = int'(ptw_rsp_id);
        if (cycle - taken_at[s] > latency_seen) latency_seen = cycle - taken_at[s];
        if (cycle - opened_at[s] > walk_time) walk_time = cycle - opened_at[s];
        pending[s] = 0;
      end
      if (ptw_req_valid && ptw_req_ready) begin
        int s;
        s = int'(ptw_req_id);
        if (pending[s]) fail($sformatf("walk request on busy walker slot %0d", s));
        pending[s] = 1;
        pending_vpn[s] = ptw_req_vpn;
        taken_at[s] = cycle;
        due[s] = cycle + $urandom_range(1, LATENCY_MAX);
        walks++;
      end
    end
  end

  //--------------------------------------------------------------------
  // Stores: every store writes the physical word of its page
  //--------------------------------------------------------------------

  longint unsigned st_addr[SQ_MAX];
  bit st_live[SQ_MAX];
  int st_writes[SQ_MAX];
  int stores_done;

  initial forever begin
    @(negedge clk);
    if (rst_n && sq_addr.valid) begin
      int i;
      i = int'(sq_addr.sq_idx);
      if (!st_live[i]) fail($sformatf("address write of idle store %0d", i));
      else if (sq_addr.fault) fail($sformatf("store %0d faulted", i));
      else if (longint'(sq_addr.word_addr) !=
               (((st_addr[i] >> PAGE_OFF_W) + PPN_STEP) << (PAGE_OFF_W - 3) |
                (st_addr[i] & 64'hfff) >> 3))
        fail($sformatf("store %0d wrote word 0x%0h", i, sq_addr.word_addr));
      st_writes[i]++;
    end
    if (rst_n && done_valid) begin
      int i;
      i = int'(done_idx);
      if (!st_live[i] || st_writes[i] != 1) fail($sformatf("store %0d done without its write", i));
      st_live[i] = 0;
      stores_done++;
    end
  end

  //--------------------------------------------------------------------
  // Stimulus
  //--------------------------------------------------------------------

  // Pages: loads miss on pages from 0x10000 up, stores on pages from
  // 0x20000 up, and stores hit on the pages their earlier stores mapped
  int load_vpn;
  int store_vpn;
  int load_percent;
  int store_percent;
  int next_idx;

  initial forever begin
    @(posedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_walk_keep: watchdog after %0d cycles", cycle);
  end

  // Loads look up a new page in most cycles. The TLB is asked directly,
  // because only its walk slots matter here.
  initial forever begin
    @(posedge clk);
    #1;
    for (int p = 0; p < int'(LD_PORTS); p++) begin
      req[p].valid = rst_n && $urandom_range(0, 99) < load_percent;
      req[p].store = 1'b0;
      req[p].probe = 1'b0;
      req[p].va = va_t'(longint'(load_vpn) << PAGE_OFF_W);
      load_vpn++;
    end
  end

  task automatic step();
    @(posedge clk);
    #2;
  endtask

  // One store address, taken when ready is high
  task automatic issue_store();
    int idx;
    longint unsigned addr;
    idx = next_idx;
    next_idx = next_idx % (SQ_MAX - 1) + 1;
    while (st_live[idx]) step();
    if (store_vpn > 32'h20000 && $urandom_range(0, 3) == 0) begin
      addr = longint'($urandom_range(32'h20000, store_vpn - 1)) << PAGE_OFF_W;
    end else begin
      addr = longint'(store_vpn) << PAGE_OFF_W;
      store_vpn++;
    end
    addr |= longint'($urandom_range(0, 511)) << 3;
    st_addr[idx] = addr;
    st_writes[idx] = 0;
    st_live[idx] = 1;
    issue_valid = 1'b1;
    issue_idx = SQ_IDX_W'(idx);
    issue_base = xdata_t'(addr);
    while (!issue_ready) step();
    step();
    issue_valid = 1'b0;
  endtask

  task automatic run(int cycles);
    int end_cycle;
    end_cycle = cycle + cycles;
    while (cycle < end_cycle) begin
      if ($urandom_range(0, 99) < store_percent) issue_store();
      else step();
    end
  endtask

  int longest;

  initial begin
    errors = 0;
    cycle = 0;
    longest = 0;
    walks = 0;
    latency_seen = 0;
    walk_time = 0;
    max_n = 0;
    load_walks = 0;
    load_refused = 0;
    stores_done = 0;
    next_idx = 1;
    load_vpn = 32'h10000;
    store_vpn = 32'h20000;
    load_percent = 0;
    store_percent = 0;
    foreach (pending[s]) pending[s] = 0;
    foreach (st_live[i]) st_live[i] = 0;
    issue_valid = 1'b0;
    issue_idx = '0;
    issue_base = '0;
    xlate = '0;
    xlate.en = 1'b1;
    xlate.priv = PRIV_S;
    rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    repeat (2) step();

    // Loads take every slot that frees, stores come in bursts
    load_percent = 95;
    for (int burst = 0; burst < int'(RANDOM_CYCLES) / 500; burst++) begin
      store_percent = (burst % 3 == 0) ? 90 : 20;
      run(500);
    end

    // Loads stop, and every store still waiting must finish
    load_percent = 0;
    store_percent = 0;
    repeat (20 * LATENCY_MAX + 100) step();

    foreach (served[i]) begin
      if (served[i].start > longest) longest = served[i].start;
      if (served[i].start > wait_bound(served[i].n, walk_time)) begin
        fail($sformatf("store half of page 0x%0h waited %0d cycles behind %0d, bound %0d",
                       served[i].vpn, served[i].start, served[i].n - 1,
                       wait_bound(served[i].n, walk_time)));
      end
    end
    if (waiting.size() != 0) fail($sformatf("%0d store halves never got a walk", waiting.size()));
    foreach (st_live[i]) if (st_live[i]) fail($sformatf("store %0d never done", i));

    $display(
        "tb_walk_keep: %0d cycles, %0d walks (%0d by loads, %0d load misses refused), %0d stores",
        cycle, walks, load_walks, load_refused, stores_done);
    $display(
        "tb_walk_keep: %0d store halves waited for a slot, up to %0d in line, longest wait %0d cycles, walk time %0d (walker %0d)",
        served.size(), max_n, longest, walk_time, latency_seen);
    if (served.size() < 100 || max_n < int'(PTW_SLOTS) || load_walks < 1000 || stores_done < 1000)
      fail("traffic too thin to mean anything");
    if (errors != 0) $fatal(1, "tb_walk_keep: %0d errors", errors);
    $display("tb_walk_keep: PASS");
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
