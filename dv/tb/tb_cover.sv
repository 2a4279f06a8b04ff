// Functional coverage of one node: the LSU's ports, the core model's records and the L2 model
//
// One instance sits inside each core model. It reads the node's sp_lsu ports
// and the L2 model through upward references (u_lsu and u_l2 are siblings of
// the core model in both testbenches), and the core model calls the sample
// functions below with what only it knows. Every covergroup takes its values
// as arguments of sample(), because a covergroup that reads the module's
// variables sampled another instance's copy in the two-node testbench.
module tb_cover
  import sp_lsu_pkg::*;
  import tb_pkg::*;
(
    input logic i_clk
);

  // Load outcome and queue names
  typedef enum int {
    OUT_HIT,
    OUT_MISS,
    OUT_FORWARD
  } outcome_e;

  typedef enum int {
    FULL_LQ,
    FULL_SQ,
    FULL_BARRIER,
    FULL_FILL,
    FULL_WRITEBACK,
    FULL_WALK,
    FULL_SNOOP,
    FULL_LOAD_PIPE,
    FULL_STA_PIPE
  } full_e;

  typedef enum int {
    PEND_NONE,
    PEND_FILL,
    PEND_WRITEBACK,
    PEND_WRITE,
    PEND_READ,
    PEND_HOLD
  } pending_e;

  typedef enum int {
    TLB_HIT,
    TLB_FIRST,
    TLB_SECOND,
    TLB_BOTH
  } split_tlb_e;

  typedef enum int {
    FLUSH_BEFORE_HEAD,
    FLUSH_AT_HEAD,
    FLUSH_REFUSED
  } flush_when_e;

  typedef enum int {
    ATOMIC_LR,
    ATOMIC_SC,
    ATOMIC_AMO
  } atomic_e;

  typedef enum int {
    PF_FILL,
    PF_FILL_LOAD_WAITING,
    PF_USE,
    PF_ENABLE_FELL_IN_FLIGHT,
    PF_MODE_CHANGE_IN_FLIGHT,
    PF_RESET_IN_FLIGHT,
    PF_BURST_AT_BUDGET
  } prefetch_e;

  int node = 0;

  covergroup cg_load with function sample (ord_class_e load_ord, outcome_e load_outcome);
    cp_ord: coverpoint load_ord {
      bins none = {ORD_NONE};
      bins acquire_pc = {ORD_ACQ_PC};
      bins acquire_sc = {ORD_ACQ_SC};
    }
    cp_outcome: coverpoint load_outcome {
      bins hit = {OUT_HIT};
      bins miss = {OUT_MISS};
      bins forward = {OUT_FORWARD};
    }
    x_ord_outcome: cross cp_ord, cp_outcome;
  endgroup

  covergroup cg_merge with function sample (int merged);
    cp_stores: coverpoint merged {
      bins none = {0};
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four_or_more = {[4:8]};
    }
  endgroup

  covergroup cg_fence with function sample (rw_set_t fence_pred, rw_set_t fence_succ);
    cp_pred: coverpoint fence_pred {
      bins none = {2'b00};
      bins w = {2'b01};
      bins r = {2'b10};
      bins rw = {2'b11};
    }
    cp_succ: coverpoint fence_succ {
      bins none = {2'b00};
      bins w = {2'b01};
      bins r = {2'b10};
      bins rw = {2'b11};
    }
    x_pred_succ: cross cp_pred, cp_succ;
  endgroup

  covergroup cg_snoop with function sample (
      l2_snp_op_e snoop_op, int snoop_state, pending_e snoop_pending
  );
    cp_op: coverpoint snoop_op {
      bins shared = {L2_SNP_SHARED};
      bins unique_ = {L2_SNP_UNIQUE};
    }
    cp_state: coverpoint snoop_state {
      bins i = {0};
      bins s = {1};
      bins e = {2};
      bins m = {3};
    }
    cp_pending: coverpoint snoop_pending {
      bins none = {PEND_NONE};
      bins fill = {PEND_FILL};
      bins writeback = {PEND_WRITEBACK};
      bins queued_write = {PEND_WRITE};
      bins parked_read = {PEND_READ};
      bins hold_window = {PEND_HOLD};
    }
    x_op_state: cross cp_op, cp_state;
    x_op_pending: cross cp_op, cp_pending;
  endgroup

  covergroup cg_full with function sample (full_e full_what);
    cp_what: coverpoint full_what {
      bins load_queue = {FULL_LQ};
      bins store_queue = {FULL_SQ};
      bins barrier_table = {FULL_BARRIER};
      bins fill_buffers = {FULL_FILL};
      bins writeback_buffer = {FULL_WRITEBACK};
      bins walk_slots = {FULL_WALK};
      bins snoop = {FULL_SNOOP};
      bins load_pipe = {FULL_LOAD_PIPE};
      bins store_address_pipe = {FULL_STA_PIPE};
    }
  endgroup

  covergroup cg_split with function sample (split_tlb_e split_tlb, bit split_forward);
    cp_tlb: coverpoint split_tlb {
      bins hit = {TLB_HIT};
      bins first_miss = {TLB_FIRST};
      bins second_miss = {TLB_SECOND};
      bins both_miss = {TLB_BOTH};
    }
    cp_forward: coverpoint split_forward {
      bins cache = {0};
      bins forward = {1};
    }
    x_tlb_forward: cross cp_tlb, cp_forward;
  endgroup

  covergroup cg_atomic with function sample (mem_kind_e atomic_kind, mem_size_e atomic_size);
    cp_op: coverpoint atomic_kind {
      bins lr = {KIND_LR};
      bins sc = {KIND_SC};
      bins amo = {KIND_AMO};
    }
    cp_size: coverpoint atomic_size {
      bins word = {SIZE_W};
      bins double = {SIZE_D};
    }
    x_op_size: cross cp_op, cp_size;
  endgroup

  covergroup cg_amo with function sample (amo_op_e atomic_amo, mem_size_e atomic_size);
    cp_amo: coverpoint atomic_amo {
      bins swap = {AMO_SWAP};
      bins add = {AMO_ADD};
      bins xor_ = {AMO_XOR};
      bins and_ = {AMO_AND};
      bins or_ = {AMO_OR};
      bins min = {AMO_MIN};
      bins max = {AMO_MAX};
      bins minu = {AMO_MINU};
      bins maxu = {AMO_MAXU};
    }
    cp_size: coverpoint atomic_size {
      bins word = {SIZE_W};
      bins double = {SIZE_D};
    }
    x_amo_size: cross cp_amo, cp_size;
  endgroup

  covergroup cg_sc with function sample (bit sc_success, mem_size_e atomic_size);
    cp_result: coverpoint sc_success {
      bins fail = {0};
      bins success = {1};
    }
    cp_size: coverpoint atomic_size {
      bins word = {SIZE_W};
      bins double = {SIZE_D};
    }
    x_result_size: cross cp_result, cp_size;
  endgroup

  covergroup cg_atomic_flush with function sample (atomic_e flush_kind, flush_when_e flush_when);
    cp_kind: coverpoint flush_kind {
      bins lr = {ATOMIC_LR};
      bins sc = {ATOMIC_SC};
      bins amo = {ATOMIC_AMO};
    }
    cp_when: coverpoint flush_when {
      bins before_head = {FLUSH_BEFORE_HEAD};
      bins at_head = {FLUSH_AT_HEAD};
      bins refused = {FLUSH_REFUSED};
    }
    x_kind_when: cross cp_kind, cp_when;
  endgroup

  // Flush offsets of the sweeps, relative to the calibrated commit point
  covergroup cg_commit with function sample (bit sweep_amo, int sweep_offset);
    cp_kind: coverpoint sweep_amo {
      bins sc = {0};
      bins amo = {1};
    }
    cp_offset: coverpoint sweep_offset {
      bins early = {[-100:-2]};
      bins one_before = {-1};
      bins at_commit = {0};
      bins one_after = {1};
      bins later = {[2:100]};
    }
    x_kind_offset: cross cp_kind, cp_offset;
  endgroup

  // Prefetcher events as the prefetch tests see them at the ports
  covergroup cg_prefetch with function sample (prefetch_e prefetch_what);
    cp_event: coverpoint prefetch_what {
      bins fill = {PF_FILL};
      bins fill_load_waiting = {PF_FILL_LOAD_WAITING};
      bins first_use = {PF_USE};
      bins enable_fell_in_flight = {PF_ENABLE_FELL_IN_FLIGHT};
      bins mode_change_in_flight = {PF_MODE_CHANGE_IN_FLIGHT};
      bins reset_in_flight = {PF_RESET_IN_FLIGHT};
      bins burst_at_budget = {PF_BURST_AT_BUDGET};
    }
  endgroup

  cg_load cov_load = new;
  cg_prefetch cov_prefetch = new;
  cg_merge cov_merge = new;
  cg_fence cov_fence = new;
  cg_snoop cov_snoop = new;
  cg_full cov_full = new;
  cg_split cov_split = new;
  cg_atomic cov_atomic = new;
  cg_amo cov_amo = new;
  cg_sc cov_sc = new;
  cg_atomic_flush cov_atomic_flush = new;
  cg_commit cov_commit = new;

  // Port history
  longint unsigned line_request[longint unsigned];
  longint unsigned line_fill[longint unsigned];
  longint unsigned page_walk[longint unsigned];
  logic [L2_ID_W-1:0] fill_line_id[FB_MAX];
  bit fill_open[FB_MAX];
  bit writeback_open[WB_MAX];
  bit walk_open[4];

  // Reservation and recent stores, from the core model
  bit lr_open = 0;
  longint unsigned lr_line;
  longint unsigned lr_cycle;
  longint unsigned store_line_cycle[longint unsigned];

  initial begin
    for (int i = 0; i < FB_MAX; i++) fill_open[i] = 0;
    for (int i = 0; i < WB_MAX; i++) writeback_open[i] = 0;
    for (int i = 0; i < 4; i++) walk_open[i] = 0;
  end

  function automatic int count_open_fills();
    int count = 0;
    for (int i = 0; i < FB_MAX; i++) count += int'(fill_open[i]);
    return count;
  endfunction

  function automatic int count_open_writebacks();
    int count = 0;
    for (int i = 0; i < WB_MAX; i++) count += int'(writeback_open[i]);
    return count;
  endfunction

  function automatic int count_open_walks();
    int count = 0;
    for (int i = 0; i < 4; i++) count += int'(walk_open[i]);
    return count;
  endfunction

  function automatic void sample_full(full_e what);
    cov_full.sample(what);
  endfunction

  // Sizes of the LSU. A netlist has its parameters built in, so netlist
  // builds take the testbench's build parameters, and the hold window that
  // the interface gives for every build.
`ifdef TB_NETLIST
  function automatic int lsu_fill_buffers();
    return int'(tb_top.FILL_BUFFERS);
  endfunction

  function automatic int lsu_wb_entries();
    return int'(tb_top.WB_ENTRIES);
  endfunction

  function automatic longint unsigned lsu_hold_cycles();
    return 64;
  endfunction
`else
  function automatic int lsu_fill_buffers();
    return int'(u_lsu.FILL_BUFFERS);
  endfunction

  function automatic int lsu_wb_entries();
    return int'(u_lsu.WB_ENTRIES);
  endfunction

  function automatic longint unsigned lsu_hold_cycles();
    return longint'(u_lsu.HOLD_CYCLES);
  endfunction
`endif

  // Ports, every cycle. The typed ports are copied into typed variables,
  // because a netlist has them as plain bits.
  always @(posedge i_clk) begin
    node = u_core.core_id;
    if (u_lsu.o_rst_status) begin
      for (int i = 0; i < FB_MAX; i++) fill_open[i] = 0;
      for (int i = 0; i < WB_MAX; i++) writeback_open[i] = 0;
      for (int i = 0; i < 4; i++) walk_open[i] = 0;
      lr_open = 0;
    end else begin
      automatic xlate_ctrl_t xlate = u_lsu.i_xlate;

      // Queues and tables full with a request arriving
      if (count_open_fills() >= lsu_fill_buffers() && u_lsu.i_ld_valid != '0)
        sample_full(FULL_FILL);
      if (count_open_writebacks() >= lsu_wb_entries() && u_lsu.i_l2_rsp_valid &&
          u_lsu.i_l2_rsp_op == L2_DATA)
        sample_full(FULL_WRITEBACK);
      if (count_open_walks() == 4 && (u_lsu.i_ld_valid != '0 || u_lsu.i_sta_valid) &&
          xlate.en)
        sample_full(FULL_WALK);
      if (u_lsu.i_l2_snp_valid && !u_lsu.o_l2_snp_ready) sample_full(FULL_SNOOP);
      if ((u_lsu.i_ld_valid & ~u_lsu.o_ld_ready) != '0) sample_full(FULL_LOAD_PIPE);
      if (u_lsu.i_sta_valid && !u_lsu.o_sta_ready) sample_full(FULL_STA_PIPE);

      // Requests, fills, write-backs and walks in flight
      if (u_lsu.o_l2_req_valid && u_lsu.i_l2_req_ready) begin
        automatic longint unsigned line = longint'(u_lsu.o_l2_req_line);
        automatic int id = int'(u_lsu.o_l2_req_id);
        if (u_lsu.o_l2_req_op == L2_PUTM) begin
          if (u_lsu.o_l2_req_last && id >= 16 && id < 16 + WB_MAX) writeback_open[id-16] = 1;
        end else if (id < FB_MAX) begin
          fill_open[id] = 1;
          line_request[line] = now;
        end
      end
      if (u_lsu.i_l2_rsp_valid && u_lsu.o_l2_rsp_ready && u_lsu.i_l2_rsp_last) begin
        automatic int id = int'(u_lsu.i_l2_rsp_id);
        if (u_lsu.i_l2_rsp_op == L2_PUT_ACK) begin
          if (id >= 16 && id < 16 + WB_MAX) writeback_open[id-16] = 0;
        end else if (id < FB_MAX) begin
          fill_open[id] = 0;
        end
      end
      if (u_lsu.o_ptw_req_valid && u_lsu.i_ptw_req_ready) begin
        walk_open[u_lsu.o_ptw_req_id] = 1;
        page_walk[longint'(u_lsu.o_ptw_req_vpn)] = now;
      end
      if (u_lsu.i_ptw_rsp_valid && u_lsu.o_ptw_rsp_ready) walk_open[u_lsu.i_ptw_rsp_id] = 0;

      // Snoops as they are accepted, completed by the core model's next call
      if (u_lsu.i_l2_snp_valid && u_lsu.o_l2_snp_ready) note_snoop();
    end
  end

  // Fills are seen on the L2 model's side, where the line is known
  always @(posedge i_clk) begin
    if (u_lsu.i_l2_rsp_valid && u_lsu.o_l2_rsp_ready && u_lsu.i_l2_rsp_op == L2_DATA &&
        int'(u_lsu.i_l2_rsp_id) < FB_MAX && u_l2.fb_busy[node][u_lsu.i_l2_rsp_id])
      line_fill[u_l2.fb_line[node][u_lsu.i_l2_rsp_id]] = now;
  end

  bit snoop_seen = 0;
  longint unsigned snoop_line;
  l2_snp_op_e snoop_op;
  int snoop_state;
  bit snoop_fill;
  bit snoop_writeback;

  function automatic void note_snoop();
    longint unsigned line = longint'(u_lsu.i_l2_snp_line);
    longint unsigned key = (line << 2) | longint'(node);
    snoop_seen = 1;
    snoop_line = line;
    snoop_op = l2_snp_op_e'(u_lsu.i_l2_snp_op);
    snoop_state = u_l2.dir.exists(key) ? int'(u_l2.dir[key]) : 0;
    snoop_fill = 0;
    snoop_writeback = 0;
    for (int i = 0; i < FB_MAX; i++) begin
      if (u_l2.fb_busy[node][i] && u_l2.fb_line[node][i] == line) snoop_fill = 1;
    end
    for (int i = 0; i < WB_MAX; i++) begin
      if (u_l2.wb_busy[node][i] && u_l2.wb_line[node][i] == line) snoop_writeback = 1;
    end
  endfunction

  function automatic void sample_snoop(bit write_queued, bit read_parked);
    longint unsigned line = snoop_line;
    bit any = 0;
    snoop_seen = 0;
    if (snoop_fill) begin
      cov_snoop.sample(snoop_op, snoop_state, PEND_FILL);
      any = 1;
    end
    if (snoop_writeback) begin
      cov_snoop.sample(snoop_op, snoop_state, PEND_WRITEBACK);
      any = 1;
    end
    if (write_queued || (store_line_cycle.exists(line) && now <= store_line_cycle[line] + 32)) begin
      cov_snoop.sample(snoop_op, snoop_state, PEND_WRITE);
      any = 1;
    end
    if (read_parked) begin
      cov_snoop.sample(snoop_op, snoop_state, PEND_READ);
      any = 1;
    end
    if (lr_open && lr_line == line && now <= lr_cycle + lsu_hold_cycles()) begin
      cov_snoop.sample(snoop_op, snoop_state, PEND_HOLD);
      any = 1;
    end
    if (!any) cov_snoop.sample(snoop_op, snoop_state, PEND_NONE);
  endfunction

  // Calls from the core model
  function automatic void sample_waiting(bit load, bit store, bit fence, int lq_free, int sq_free,
                                         int bar_free);
    if (load && lq_free == 0) sample_full(FULL_LQ);
    if (store && sq_free == 0) sample_full(FULL_SQ);
    if (fence && bar_free == 0) sample_full(FULL_BARRIER);
  endfunction

  function automatic void sample_load(ord_class_e ord, longint unsigned pa, int stores,
                                      longint unsigned issued, longint unsigned done);
    longint unsigned line = pa >> 6;
    bit missed = (line_request.exists(line) && line_request[line] >= issued) ||
        (line_fill.exists(line) && line_fill[line] >= issued && line_fill[line] <= done);
    cov_load.sample(ord, stores != 0 ? OUT_FORWARD : missed ? OUT_MISS : OUT_HIT);
    cov_merge.sample(stores);
  endfunction

  function automatic void sample_split(longint unsigned va, mem_size_e size, bit translated,
                                       int stores, longint unsigned issued);
    longint unsigned first = (va >> 12) & ((64'd1 << 27) - 1);
    longint unsigned second = ((va + longint'(1 << size) - 1) >> 12) & ((64'd1 << 27) - 1);
    bit first_miss = translated && page_walk.exists(first) && page_walk[first] >= issued;
    bit second_miss = translated && second != first && page_walk.exists(second) &&
        page_walk[second] >= issued;
    cov_split.sample(first_miss && second_miss ? TLB_BOTH : first_miss ? TLB_FIRST :
                     second_miss ? TLB_SECOND : TLB_HIT, stores != 0);
  endfunction

  function automatic void sample_fence(rw_set_t pred, rw_set_t succ);
    cov_fence.sample(pred, succ);
  endfunction

  function automatic void sample_atomic(mem_kind_e kind, amo_op_e amo, mem_size_e size,
                                        bit success, longint unsigned pa, longint unsigned done);
    cov_atomic.sample(kind, size);
    if (kind == KIND_AMO) cov_amo.sample(amo, size);
    if (kind == KIND_SC) begin
      cov_sc.sample(success, size);
      lr_open = 0;
    end
    if (kind == KIND_LR) begin
      lr_open  = 1;
      lr_line  = pa >> 6;
      lr_cycle = done;
    end
  endfunction

  function automatic void sample_atomic_flush(mem_kind_e kind, bit at_head, bit refused);
    cov_atomic_flush.sample(kind == KIND_LR ? ATOMIC_LR : kind == KIND_SC ? ATOMIC_SC : ATOMIC_AMO,
                            refused ? FLUSH_REFUSED : at_head ? FLUSH_AT_HEAD : FLUSH_BEFORE_HEAD);
  endfunction

  function automatic void sample_commit_sweep(bit amo, int offset);
    cov_commit.sample(amo, offset);
  endfunction

  function automatic void sample_pf_fill(bit load_waiting);
    cov_prefetch.sample(load_waiting ? PF_FILL_LOAD_WAITING : PF_FILL);
  endfunction

  function automatic void sample_pf_use();
    cov_prefetch.sample(PF_USE);
  endfunction

  function automatic void sample_pf_enable_fell();
    cov_prefetch.sample(PF_ENABLE_FELL_IN_FLIGHT);
  endfunction

  function automatic void sample_pf_mode_change();
    cov_prefetch.sample(PF_MODE_CHANGE_IN_FLIGHT);
  endfunction

  function automatic void sample_pf_reset();
    cov_prefetch.sample(PF_RESET_IN_FLIGHT);
  endfunction

  function automatic void sample_pf_burst();
    cov_prefetch.sample(PF_BURST_AT_BUDGET);
  endfunction

  function automatic void note_store(longint unsigned pa);
    store_line_cycle[pa>>6] = now;
  endfunction

endmodule
