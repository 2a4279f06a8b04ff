// DTLB unit testbench with its own page tables, walker and permission rules

// Testbench helpers take whole integers and structs and use part of them
// verilator lint_off UNUSEDSIGNAL
module tb_dtlb;
  import sp_lsu_pkg::*;

  parameter int unsigned PORTS = 3;
  parameter int unsigned RANDOM_CYCLES = 20000;

  localparam int WATCHDOG_CYCLES = 100000;
  localparam int ASIDS = 4;

  logic clk;
  logic rst_n;
  xlate_ctrl_t xlate;
  tlb_req_t [PORTS-1:0] req;
  tlb_rsp_t [PORTS-1:0] rsp;
  logic [PTW_SLOTS-1:0] miss_busy;
  logic tlbi_valid;
  logic tlbi_ready;
  tlbi_kind_e tlbi_kind;
  logic [ASID_W-1:0] tlbi_asid;
  va_t tlbi_va;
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

  sp_dtlb #(
      .PORTS(PORTS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_xlate        (xlate),
      .i_req          (req),
      .o_rsp          (rsp),
      .o_miss_busy    (miss_busy),
      .o_walk_end     (),
      .i_walk_keep    ('0),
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
      .i_ptw_rsp_fault(ptw_rsp_fault)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  //--------------------------------------------------------------------
  // Page tables: a fixed layout of regions per address space
  //--------------------------------------------------------------------
  //
  // VPN[26:18] selects the region: 1 is a global 1 GiB page, 2 a 1 GiB page
  // of the address space, 3 holds four 2 MiB pages, 4 holds sixteen 4 KiB
  // pages (the first four global), 5 holds 4 KiB pages whose walk faults.

  typedef struct {
    bit         valid;
    page_size_e size;
    bit [27:0]  ppn;
    pte_perm_t  perm;
    bit         fault;
  } leaf_t;

  // Region contents: [asid][slot]; slot 0..1 gigapages, 2..5 megapages,
  // 6..21 small pages; global slots use asid 0
  localparam int SLOTS = 22;
  leaf_t table_now[ASIDS][SLOTS];

  function automatic int slot_of(bit [26:0] vpn, output bit global_page);
    global_page = 0;
    case (vpn[26:18])
      9'd1: begin
        global_page = 1;
        return 0;
      end
      9'd2: return 1;
      9'd3: return (vpn[17:11] == 0) ? 2 + int'(vpn[10:9]) : -1;
      9'd4: begin
        if (vpn[17:4] != 0) return -1;
        if (vpn[3:0] < 4) global_page = 1;
        return 6 + int'(vpn[3:0]);
      end
      default: return -1;
    endcase
  endfunction

  function automatic leaf_t walk(bit [26:0] vpn, int asid);
    leaf_t leaf;
    bit global_page;
    int slot;
    slot = slot_of(vpn, global_page);
    if (vpn[26:18] == 9'd5) begin
      leaf = '{valid: 1, size: PAGE_4K, ppn: 0, perm: '0, fault: 1};
      return leaf;
    end
    if (slot < 0) begin
      leaf = '{valid: 1, size: PAGE_4K, ppn: 0, perm: '0, fault: 0};
      return leaf;
    end
    leaf = table_now[global_page?0 : asid][slot];
    if (global_page) leaf.perm.g = 1;
    return leaf;
  endfunction

  function automatic pte_perm_t random_perm(bit mostly_good);
    pte_perm_t perm;
    perm = pte_perm_t'($urandom_range(0, 255));
    if (mostly_good && $urandom_range(0, 3) != 0) begin
      perm.v = 1;
      perm.r = 1;
      perm.a = 1;
    end
    perm.g = 0;
    return perm;
  endfunction

  task automatic remap(int asid, int slot);
    table_now[asid][slot].valid = 1;
    table_now[asid][slot].size  = slot < 2 ? PAGE_1G : (slot < 6 ? PAGE_2M : PAGE_4K);
    table_now[asid][slot].ppn   = 28'($urandom());
    table_now[asid][slot].perm  = random_perm(1);
    table_now[asid][slot].fault = 0;
  endtask

  // Expected result of a lookup that hits
  typedef struct {
    bit        fault;
    cause_e    cause;
    bit [27:0] ppn;
  } outcome_t;

  function automatic outcome_t expect_outcome(leaf_t leaf, bit [26:0] vpn, bit store,
                                              xlate_ctrl_t ctrl);
    outcome_t o;
    bit page_fault;
    bit readable;
    o.fault = 0;
    o.cause = CAUSE_LD_PAGE;
    o.ppn   = leaf.ppn;
    if (leaf.size == PAGE_1G) o.ppn[17:0] = vpn[17:0];
    if (leaf.size == PAGE_2M) o.ppn[8:0] = vpn[8:0];
    if (leaf.fault) begin
      o.fault = 1;
      o.cause = store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
      return o;
    end
    readable   = leaf.perm.r || (ctrl.mxr && leaf.perm.x);
    page_fault = !leaf.perm.v || (leaf.perm.w && !leaf.perm.r) || !leaf.perm.a;
    if (store) page_fault |= !leaf.perm.w || !leaf.perm.d;
    else page_fault |= !readable;
    if (leaf.perm.u) page_fault |= (ctrl.priv == PRIV_S && !ctrl.sum);
    else page_fault |= (ctrl.priv == PRIV_U);
    if (page_fault) begin
      o.fault = 1;
      o.cause = store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
    end
    return o;
  endfunction

  //--------------------------------------------------------------------
  // Walker: answers each request once, after a random delay, in any order
  //--------------------------------------------------------------------

  typedef struct {
    int        id;
    bit [26:0] vpn;
    int        due;
    leaf_t     leaf;
  } walk_t;

  walk_t walks[$];
  int cycle;
  int errors;
  int walker_latency_max;
  int walker_latency_min;
  int hits_checked;
  int faults_checked;
  int misses_seen;
  int requests_seen;
  int full_seen;
  int merges_seen;
  int stale_dropped;
  bit [26:0] watch_vpn;
  int watch_walks;

  // What the testbench knows of each walk slot
  bit slot_busy[PTW_SLOTS];
  bit [26:0] slot_vpn[PTW_SLOTS];
  bit slot_sent[PTW_SLOTS];
  bit slot_stale[PTW_SLOTS];
  bit slot_closing[PTW_SLOTS];  // answered, freed at the end of this cycle
  bit tlbi_now;

  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Cycle from which hits must follow the current table
  int table_settled;

  //--------------------------------------------------------------------
  // Per-cycle driving and checking
  //--------------------------------------------------------------------

  bit [26:0] port_vpn[PORTS];
  bit port_store[PORTS];
  int port_expect[PORTS];  // -1 any, 0 must miss, 1 must hit or fault, 2 must find slots full
  bit respond_enable;
  bit request_ready_random;

  task automatic clear_inputs();
    req = '0;
    tlbi_valid = 1'b0;
    tlbi_kind = TLBI_ALL;
    tlbi_asid = '0;
    tlbi_va = '0;
    ptw_rsp_valid = 1'b0;
    ptw_rsp_id = '0;
    ptw_rsp_ppn = '0;
    ptw_rsp_size = PAGE_4K;
    ptw_rsp_perm = '0;
    ptw_rsp_fault = 1'b0;
    for (int k = 0; k < int'(PORTS); k++) port_expect[k] = -1;
    tlbi_now = 0;
  endtask

  task automatic lookup(int port, bit [26:0] vpn, bit store, int expectation);
    req[port].valid = 1'b1;
    req[port].va = {vpn, 12'($urandom())};
    req[port].store = store;
    port_vpn[port] = vpn;
    port_store[port] = store;
    port_expect[port] = expectation;
  endtask

  task automatic check_lookups();
    bit [PTW_SLOTS-1:0] new_slot;
    bit [26:0] new_vpn[PTW_SLOTS];
    int used;
    bit translate;
    new_slot  = '0;
    translate = xlate.en && xlate.priv != PRIV_M;
    for (int k = 0; k < int'(PORTS); k++) begin
      tlb_rsp_t r;
      r = rsp[k];
      if (!req[k].valid) begin
        if (r.hit || r.fault || r.miss) fail($sformatf("port %0d answers without a request", k));
        continue;
      end
      if ((r.hit + r.fault + r.miss) != 1) begin
        fail($sformatf("port %0d: hit %0b fault %0b miss %0b", k, r.hit, r.fault, r.miss));
        continue;
      end
      if (!translate) begin
        if (!r.hit || r.ppn !== {1'b0, port_vpn[k]}) fail("translation off must give PA = VA");
        continue;
      end
      if (port_expect[k] == 0 && !r.miss) fail($sformatf("port %0d: expected a miss", k));
      if (port_expect[k] == 1 && r.miss) fail($sformatf("port %0d: expected a hit", k));
      if (port_expect[k] == 2 && !(r.miss && r.miss_full)) begin
        fail($sformatf("port %0d: expected every walk slot busy", k));
      end
      if (r.hit || r.fault) begin
        outcome_t o;
        o = expect_outcome(walk(port_vpn[k], int'(xlate.asid)), port_vpn[k], port_store[k], xlate);
        if (cycle >= table_settled) begin
          if (r.fault !== o.fault || (o.fault && r.cause !== o.cause) ||
              (!o.fault && r.ppn !== o.ppn)) begin
            fail($sformatf(
                 "port %0d vpn %h asid %0d: fault %0b cause %0d ppn %h, expected %0b %0d %h",
                 k,
                 port_vpn[k],
                 xlate.asid,
                 r.fault,
                 r.cause,
                 r.ppn,
                 o.fault,
                 o.cause,
                 o.ppn
                 ));
          end
        end
        if (r.fault) faults_checked++;
        else hits_checked++;
      end else begin
        misses_seen++;
        if (r.miss_full) begin
          int busy_count;
          full_seen++;
          busy_count = $countones(miss_busy) + $countones(new_slot);
          if (busy_count != PTW_SLOTS) fail("miss_full with a free walk slot");
          continue;
        end
        if (slot_busy[r.miss_id]) begin
          merges_seen++;
          if (slot_vpn[r.miss_id] !== port_vpn[k]) fail("miss merged into a walk of another page");
        end else if (new_slot[r.miss_id]) begin
          merges_seen++;
          if (new_vpn[r.miss_id] !== port_vpn[k]) fail("two pages given one new walk slot");
        end else begin
          for (int s = 0; s < int'(PTW_SLOTS); s++) begin
            if (slot_busy[s] && !slot_stale[s] && slot_vpn[s] == port_vpn[k]) begin
              fail("a page with a walk in flight opened a second walk");
            end
          end
          new_slot[r.miss_id] = 1;
          new_vpn[r.miss_id]  = port_vpn[k];
        end
      end
    end
    // Distinct pages missing in one cycle must each get a slot
    used = 0;
    for (int s = 0; s < int'(PTW_SLOTS); s++) begin
      if (new_slot[s]) begin
        slot_busy[s]  = 1;
        slot_vpn[s]   = new_vpn[s];
        slot_sent[s]  = 0;
        slot_stale[s] = 0;
        used++;
      end
    end
    if (used > 0) begin
      for (int s = 0; s < int'(PTW_SLOTS); s++) begin
        if (new_slot[s] && miss_busy[s]) fail("new walk in a busy slot");
      end
    end
  endtask

  // Walker request and response channels
  task automatic drive_walker();
    // Response
    if (respond_enable && walks.size() > 0) begin
      int pick;
      pick = -1;
      for (int i = 0; i < walks.size(); i++) begin
        if (walks[i].due <= cycle && (pick < 0 || $urandom_range(0, 1) == 0)) pick = i;
      end
      if (pick >= 0) begin
        walk_t w;
        w = walks[pick];
        ptw_rsp_valid = 1'b1;
        ptw_rsp_id = ptw_id_t'(w.id);
        ptw_rsp_ppn = w.leaf.ppn;
        // Low PPN bits of a superpage are ignored, so make them noise
        if (w.leaf.size == PAGE_1G) ptw_rsp_ppn[17:0] = 18'($urandom());
        if (w.leaf.size == PAGE_2M) ptw_rsp_ppn[8:0] = 9'($urandom());
        ptw_rsp_size  = w.leaf.size;
        ptw_rsp_perm  = w.leaf.perm;
        ptw_rsp_fault = w.leaf.fault;
      end
    end
    ptw_req_ready = request_ready_random ? ($urandom_range(0, 2) != 0) : 1'b1;
  endtask

  task automatic observe_walker();
    // A slot answered in the previous cycle stays busy through this one
    for (int s = 0; s < int'(PTW_SLOTS); s++) begin
      if (slot_closing[s]) begin
        slot_busy[s]    = 0;
        slot_sent[s]    = 0;
        slot_stale[s]   = 0;
        slot_closing[s] = 0;
      end
    end
    if (ptw_req_valid) begin
      if (!slot_busy[ptw_req_id]) fail("walker request from an idle slot");
      if (slot_sent[ptw_req_id]) fail("walker request sent twice");
      if (ptw_req_vpn !== slot_vpn[ptw_req_id]) fail("walker request for the wrong page");
    end
    if (ptw_req_valid && ptw_req_ready) begin
      walk_t w;
      requests_seen++;
      w.id   = int'(ptw_req_id);
      w.vpn  = ptw_req_vpn;
      w.due  = cycle + 1 + $urandom_range(walker_latency_min, walker_latency_max);
      // The walker reads the tables when it takes the request
      w.leaf = walk(ptw_req_vpn, int'(xlate.asid));
      walks.push_back(w);
      slot_sent[ptw_req_id] = 1;
      if (ptw_req_vpn == watch_vpn) watch_walks++;
    end
    // Walks with the walker when an invalidation is taken must be dropped
    if (tlbi_now) begin
      for (int s = 0; s < int'(PTW_SLOTS); s++) if (slot_sent[s]) slot_stale[s] = 1;
    end
    if (ptw_rsp_valid) begin
      if (!ptw_rsp_ready) fail("walker response not taken");
      for (int i = 0; i < walks.size(); i++) begin
        if (walks[i].id == int'(ptw_rsp_id)) begin
          walks.delete(i);
          break;
        end
      end
      if (slot_closing[ptw_rsp_id]) fail("walker answered a slot twice");
      slot_closing[ptw_rsp_id] = 1;
    end
  endtask

  task automatic check_busy();
    for (int s = 0; s < int'(PTW_SLOTS); s++) begin
      if (miss_busy[s] !== slot_busy[s]) fail($sformatf("busy level of slot %0d", s));
    end
  endtask

  // The walker, checks and model updates run once a cycle from the falling
  // edge; the stimulus only waits for the clock
  bit checker_on;

  initial begin
    forever begin
      @(negedge clk);
      if (!checker_on) continue;
      check_busy();
      drive_walker();
      #1;
      check_lookups();
      observe_walker();
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic step();
    @(posedge clk);
    #1;
    clear_inputs();
  endtask

  task automatic quiet(int n);
    for (int i = 0; i < n; i++) step();
  endtask

  // Let every walk finish
  task automatic settle();
    int guard;
    guard = 0;
    while ((walks.size() > 0 || miss_busy != '0) && guard < 1000) begin
      step();
      guard++;
    end
    if (guard >= 1000) fail("walks never finished");
    step();
  endtask

  task automatic invalidate(tlbi_kind_e kind, int asid, bit [26:0] vpn);
    tlbi_valid = 1'b1;
    tlbi_kind = kind;
    tlbi_asid = ASID_W'(asid);
    tlbi_va = {vpn, 12'h0};
    if (!tlbi_ready) fail("invalidation not ready");
    tlbi_now = 1;
    table_settled = cycle + 1;
  endtask

  // Walk a page in and check the following lookup hits
  task automatic fill_page(bit [26:0] vpn);
    lookup(0, vpn, 0, -1);
    step();
    settle();
    lookup(0, vpn, 0, 1);
    step();
  endtask

  //--------------------------------------------------------------------
  // Directed cases
  //--------------------------------------------------------------------

  function automatic bit [26:0] vpn_of(int region, int mid, int low);
    return {9'(region), 9'(mid), 9'(low)};
  endfunction

  task automatic directed_sizes_and_spaces();
    // One walk per page size, then other 4 KiB pages of the same superpage hit
    fill_page(vpn_of(2, 5, 7));
    lookup(1 % PORTS, vpn_of(2, 300, 1), 0, 1);
    lookup(0, vpn_of(2, 5, 8), 1, 1);
    step();
    fill_page(vpn_of(3, 2, 17));
    lookup(0, vpn_of(3, 2, 400), 0, 1);
    lookup(1 % PORTS, vpn_of(3, 3, 17), 0, 0);
    step();
    settle();
    fill_page(vpn_of(4, 0, 9));
    lookup(0, vpn_of(4, 0, 10), 0, 0);
    step();
    settle();

    // Another address space misses its own pages and hits global ones
    fill_page(vpn_of(1, 7, 7));
    fill_page(vpn_of(4, 0, 2));
    xlate.asid = 2;
    step();
    lookup(0, vpn_of(2, 5, 7), 0, 0);
    lookup(1 % PORTS, vpn_of(1, 7, 9), 0, 1);
    step();
    lookup(0, vpn_of(4, 0, 2), 0, 1);
    step();
    settle();
    xlate.asid = 1;
    step();
    lookup(0, vpn_of(2, 5, 7), 0, 1);
    step();
  endtask

  task automatic directed_permissions();
    pte_perm_t   perm;
    xlate_ctrl_t saved;
    saved = xlate;
    // Sweep the PTE bits of one page and the privilege controls
    for (int bits = 0; bits < 256; bits += 1 + $urandom_range(0, 6)) begin
      perm = pte_perm_t'(bits);
      perm.g = 0;
      table_now[1][10].perm = perm;
      invalidate(TLBI_ADDR, 1, vpn_of(4, 0, 4));
      step();
      for (int mode = 0; mode < 8; mode++) begin
        xlate.priv = mode[0] ? PRIV_U : PRIV_S;
        xlate.sum  = mode[1];
        xlate.mxr  = mode[2];
        step();
        lookup(0, vpn_of(4, 0, 4), 0, -1);
        lookup(PORTS - 1, vpn_of(4, 0, 4), 1, -1);
        step();
        settle();
        lookup(0, vpn_of(4, 0, 4), 0, 1);
        lookup(PORTS - 1, vpn_of(4, 0, 4), 1, 1);
        step();
      end
    end
    xlate = saved;
    step();
  endtask

  task automatic directed_merge_and_full();
    // Every port misses one page in one cycle: one walk
    request_ready_random = 0;
    walker_latency_min   = 20;
    walker_latency_max   = 30;
    for (int k = 0; k < int'(PORTS); k++) lookup(k, vpn_of(4, 0, 12), 0, 0);
    step();
    lookup(0, vpn_of(4, 0, 12), 1, 0);
    step();
    // Four distinct pages fill the slots, the fifth finds them full
    lookup(0, vpn_of(4, 0, 13), 0, 0);
    lookup(1 % PORTS, vpn_of(4, 0, 14), 0, 0);
    step();
    lookup(0, vpn_of(4, 0, 15), 0, 0);
    step();
    lookup(0, vpn_of(3, 1, 0), 0, 2);
    step();
    settle();
    walker_latency_min = 0;
    walker_latency_max = 6;
  endtask

  task automatic directed_invalidations();
    // A fault entry stays until an invalidation removes it
    fill_page(vpn_of(5, 0, 3));
    lookup(PORTS - 1, vpn_of(5, 0, 3), 1, 1);
    step();
    invalidate(TLBI_ADDR, 1, vpn_of(5, 0, 3));
    step();
    lookup(0, vpn_of(5, 0, 3), 0, 0);
    step();
    settle();

    // By address space: global pages stay
    fill_page(vpn_of(4, 0, 1));
    fill_page(vpn_of(4, 0, 11));
    remap(1, 6 + 11);
    invalidate(TLBI_ASID, 1, '0);
    step();
    lookup(0, vpn_of(4, 0, 1), 0, 1);
    lookup(1 % PORTS, vpn_of(4, 0, 11), 0, 0);
    step();
    settle();

    // By address: global pages go too
    fill_page(vpn_of(1, 3, 3));
    remap(0, 0);
    invalidate(TLBI_ADDR, 3, vpn_of(1, 9, 9));
    step();
    lookup(0, vpn_of(1, 3, 3), 0, 0);
    step();
    settle();

    // By address and space
    fill_page(vpn_of(3, 0, 5));
    remap(1, 2);
    invalidate(TLBI_ADDR_ASID, 1, vpn_of(3, 0, 77));
    step();
    lookup(0, vpn_of(3, 0, 5), 0, 0);
    step();
    settle();

    // All
    fill_page(vpn_of(2, 1, 1));
    for (int a = 0; a < ASIDS; a++) for (int s = 0; s < SLOTS; s++) remap(a, s);
    invalidate(TLBI_ALL, 0, '0);
    step();
    lookup(0, vpn_of(2, 1, 1), 0, 0);
    step();
    settle();

    // Against a walk in flight: the answer is dropped and the page walks again
    walker_latency_min = 10;
    walker_latency_max = 20;
    lookup(0, vpn_of(4, 0, 6), 0, 0);
    step();
    quiet(3);
    if (!slot_sent[0] && !slot_sent[1] && !slot_sent[2] && !slot_sent[3]) begin
      fail("no walk in flight for the invalidation");
    end
    remap(1, 6 + 6);
    invalidate(TLBI_ADDR, 1, vpn_of(4, 0, 6));
    step();
    settle();
    stale_dropped++;
    lookup(0, vpn_of(4, 0, 6), 0, 0);
    step();
    settle();
    lookup(0, vpn_of(4, 0, 6), 0, 1);
    step();
    walker_latency_min = 0;
    walker_latency_max = 6;
  endtask

  // A prefetch walk that faults installs nothing, also when a demand miss of
  // another page opens a walk while it is in flight. We put the probe's walk
  // in slot 0 on purpose, because a port that opens a walk holds slot 0 as
  // its index until it picks its own slot.
  task automatic directed_probe_fault();
    bit [26:0] probe_page;
    bit [26:0] demand_page;
    probe_page  = vpn_of(5, 7, 7);
    demand_page = vpn_of(4, 0, 5);
    settle();
    invalidate(TLBI_ALL, 0, '0);
    step();
    request_ready_random = 0;
    walker_latency_min = 10;
    walker_latency_max = 14;
    watch_vpn = probe_page;
    watch_walks = 0;

    lookup(0, probe_page, 0, 0);
    req[0].probe = 1'b1;
    step();
    if (!slot_busy[0] || slot_vpn[0] !== probe_page) fail("probe walk not in slot 0");
    lookup(1, demand_page, 0, 0);
    step();
    if (!slot_busy[1] || slot_vpn[1] !== demand_page) fail("demand walk not in slot 1");
    if (!slot_busy[0] || slot_closing[0]) fail("probe walk ended before the demand miss");
    settle();
    if (watch_walks != 1) fail($sformatf("%0d walks of the probe page, expected 1", watch_walks));

    // The demand load walks the page again and only then sees the fault
    lookup(0, probe_page, 0, 0);
    lookup(1, demand_page, 0, 1);
    step();
    settle();
    if (watch_walks != 2) fail($sformatf("%0d walks of the probe page, expected 2", watch_walks));
    lookup(0, probe_page, 0, 1);
    step();
    watch_vpn = '1;
    walker_latency_min = 0;
    walker_latency_max = 6;
  endtask

  //--------------------------------------------------------------------
  // Random traffic
  //--------------------------------------------------------------------

  function automatic bit [26:0] random_vpn();
    case ($urandom_range(
        0, 5
    ))
      0: return vpn_of(1, $urandom_range(0, 511), $urandom_range(0, 511));
      1: return vpn_of(2, $urandom_range(0, 511), $urandom_range(0, 511));
      2: return vpn_of(3, $urandom_range(0, 3), $urandom_range(0, 511));
      3, 4: return vpn_of(4, 0, $urandom_range(0, 15));
      default: return vpn_of(5, 0, $urandom_range(0, 3));
    endcase
  endfunction

  task automatic random_cycle();
    // Occasional table change with the invalidation that covers it
    if ($urandom_range(0, 60) == 0) begin
      int asid;
      bit [26:0] vpn;
      bit global_page;
      int slot;
      asid = $urandom_range(1, ASIDS - 1);
      vpn  = random_vpn();
      slot = slot_of(vpn, global_page);
      case ($urandom_range(
          0, 3
      ))
        0: begin
          for (int a = 0; a < ASIDS; a++) for (int s = 0; s < SLOTS; s++) remap(a, s);
          invalidate(TLBI_ALL, 0, '0);
        end
        1: begin
          for (int s = 0; s < SLOTS; s++) remap(asid, s);
          invalidate(TLBI_ASID, asid, '0);
        end
        2: begin
          if (slot >= 0) for (int a = 0; a < ASIDS; a++) remap(a, slot);
          invalidate(TLBI_ADDR, asid, vpn);
        end
        default: begin
          if (slot >= 0 && !global_page) remap(asid, slot);
          invalidate(TLBI_ADDR_ASID, asid, vpn);
        end
      endcase
    end
    for (int k = 0; k < int'(PORTS); k++) begin
      if ($urandom_range(0, 2) != 0) lookup(k, random_vpn(), k == int'(PORTS) - 1, -1);
    end
    respond_enable = $urandom_range(0, 3) != 0;
    step();
    respond_enable = 1;
  endtask

  // Switch address space or privilege with nothing in flight
  task automatic random_mode();
    settle();
    xlate.asid = ASID_W'($urandom_range(1, ASIDS - 1));
    xlate.priv = $urandom_range(0, 3) == 0 ? PRIV_U : PRIV_S;
    xlate.sum  = $urandom_range(0, 1) != 0;
    xlate.mxr  = $urandom_range(0, 1) != 0;
    xlate.en   = $urandom_range(0, 15) != 0;
    step();
  endtask

  // Reset in mid-traffic: the walker drops this node's walks, the TLB comes
  // back empty, and a lookup in the first cycle after reset misses
  task automatic reset_in_traffic();
    checker_on = 0;
    clear_inputs();
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    if (ptw_req_valid || tlbi_ready || ptw_rsp_ready) fail("outputs live in reset");
    walks.delete();
    for (int s = 0; s < int'(PTW_SLOTS); s++) begin
      slot_busy[s]    = 0;
      slot_sent[s]    = 0;
      slot_stale[s]   = 0;
      slot_closing[s] = 0;
    end
    rst_n = 1'b1;
    #1;
    if (tlbi_ready || ptw_rsp_ready || ptw_req_valid)
      fail("outputs live in the first cycle after a reset");
    checker_on = 1;
    lookup(0, vpn_of(2, 5, 7), 0, xlate.en && xlate.priv != PRIV_M ? 0 : -1);
    step();
    if (!tlbi_ready || !ptw_rsp_ready) fail("not ready in the second cycle after a reset");
    settle();
  endtask

  // The readies come from a register, so a reset holds them up until the
  // edge that samples it, and a one-cycle reset still keeps them low in the
  // cycle after it
  task automatic readies_registered();
    rst_n = 1'b0;
    #1;
    if (!tlbi_ready || !ptw_rsp_ready) fail("ready fell before the edge that samples reset");
    @(posedge clk);
    #1;
    if (tlbi_ready || ptw_rsp_ready) fail("ready after the edge that samples reset");
    rst_n = 1'b1;
    #1;
    if (tlbi_ready || ptw_rsp_ready) fail("ready in the first cycle after a one-cycle reset");
    @(posedge clk);
    #1;
    if (!tlbi_ready || !ptw_rsp_ready) fail("not ready in the second cycle after a one-cycle reset");
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    hits_checked = 0;
    faults_checked = 0;
    misses_seen = 0;
    requests_seen = 0;
    full_seen = 0;
    merges_seen = 0;
    stale_dropped = 0;
    walker_latency_max = 6;
    walker_latency_min = 0;
    respond_enable = 1;
    request_ready_random = 0;
    table_settled = 0;
    for (int s = 0; s < int'(PTW_SLOTS); s++) begin
      slot_busy[s]    = 0;
      slot_sent[s]    = 0;
      slot_stale[s]   = 0;
      slot_closing[s] = 0;
      slot_vpn[s]     = '0;
    end
    for (int a = 0; a < ASIDS; a++) for (int s = 0; s < SLOTS; s++) remap(a, s);
    // Pages the directed cases rely on
    for (int a = 0; a < ASIDS; a++) begin
      for (int s = 0; s < SLOTS; s++) begin
        table_now[a][s].perm = '{d: 1, a: 1, g: 0, u: 0, x: 0, w: 1, r: 1, v: 1};
      end
    end
    xlate = '{en: 1, asid: 1, priv: PRIV_S, sum: 0, mxr: 0};
    checker_on = 0;
    clear_inputs();
    ptw_req_ready = 1'b1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    if (ptw_req_valid) fail("walker request in reset");
    rst_n = 1'b1;
    #1;
    if (tlbi_ready || ptw_rsp_ready) fail("ready in the first cycle after reset");
    @(posedge clk);
    #1;
    if (!tlbi_ready || !ptw_rsp_ready) fail("not ready in the second cycle after reset");
    readies_registered();
    checker_on = 1;

    directed_sizes_and_spaces();
    directed_merge_and_full();
    directed_invalidations();
    directed_permissions();
    directed_probe_fault();

    // Translation off
    xlate.en = 0;
    step();
    for (int k = 0; k < int'(PORTS); k++) lookup(k, random_vpn(), k == 0, 1);
    step();
    xlate.en   = 1;
    xlate.priv = PRIV_M;
    step();
    lookup(0, random_vpn(), 0, 1);
    step();
    xlate.priv = PRIV_S;
    step();

    request_ready_random = 1;
    for (int i = 0; i < int'(RANDOM_CYCLES); i++) begin
      if (i == int'(RANDOM_CYCLES) / 2) reset_in_traffic();
      if ($urandom_range(0, 499) == 0) random_mode();
      random_cycle();
    end
    settle();

    $display(
        "tb_dtlb: %0d cycles, %0d hits, %0d faults, %0d misses, %0d merges, %0d full, %0d walks",
        cycle, hits_checked, faults_checked, misses_seen, merges_seen, full_seen, requests_seen);
    if (hits_checked < 1000 || faults_checked < 200 || merges_seen < 50 || full_seen < 1) begin
      fail("traffic too thin to mean anything");
    end
    if (errors != 0) $fatal(1, "tb_dtlb: %0d errors", errors);
    $display("tb_dtlb: PASS");
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
