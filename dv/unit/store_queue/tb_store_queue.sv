// Store queue unit testbench against its own model of stores by serial number

// Testbench helpers take whole integers and structs and use part of them
// verilator lint_off UNUSEDSIGNAL
module tb_store_queue;
  import sp_lsu_pkg::*;

  parameter int unsigned SQ_ENTRIES = 56;
  parameter int unsigned LD_PIPES = 2;
  parameter int unsigned RANDOM_CYCLES = 20000;

  localparam int unsigned WC_IDS = 8;
  localparam longint POOL_BASE = 64'h2_0000;
  localparam int POOL_WORDS = 5;
  localparam int WATCHDOG_CYCLES = 200000;

  //--------------------------------------------------------------------
  // DUT
  //--------------------------------------------------------------------

  logic clk;
  logic rst_n;
  sq_alloc_t [DISP_SLOTS-1:0] alloc;
  logic flush_valid;
  age_t flush_age;
  age_t retire_age;
  sq_pos_t head;
  logic flush_hit;
  sq_pos_t flush_tail;
  logic [SQ_IDX_W-1:0] rd_idx;
  mem_size_e rd_size;
  mem_kind_e rd_kind;
  age_t rd_age;
  sq_addr_t addr;
  logic addr_done_valid;
  logic [SQ_IDX_W-1:0] addr_done_idx;
  logic std_valid;
  logic std_ready;
  logic [SQ_IDX_W-1:0] std_idx;
  xdata_t std_data;
  fwd_req_t [LD_PIPES-1:0] fwd_req;
  logic [LD_PIPES-1:0] fwd_hit;
  fwd_rsp_t [LD_PIPES-1:0] fwd_rsp;
  cmpl_t bar_cmpl;
  cmpl_t [1:0] cmpl;
  logic [SQ_IDX_W:0] uncommitted;
  logic [SQ_IDX_W:0] undrained;
  logic [SQ_IDX_W:0] commit_cnt;
  logic [SQ_IDX_W:0] drain_cnt;
  drain_store_t [1:0] drain_store;
  logic [1:0] drain_ready;
  drain_slot_t [1:0] drain_slot;
  logic [WC_MAX-1:0] wc_done;
  logic [SQ_MAX-1:0] data_valid;
  logic [SQ_MAX-1:0] addr_valid;
  atomic_head_t atomic_head;
  atomic_done_t atomic_done;
  atomic_done_t atomic_read;
  logic [SQ_IDX_W:0] reads_open;
  logic read_done;

  sp_store_queue #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .LQ_ENTRIES(72),
      .LD_PIPES  (LD_PIPES)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_alloc          (alloc),
      .i_flush_valid    (flush_valid),
      .i_flush_age      (flush_age),
      .i_retire_age     (retire_age),
      .o_head           (head),
      .o_flush_hit      (flush_hit),
      .o_flush_tail     (flush_tail),
      .i_rd_idx         (rd_idx),
      .o_rd_size        (rd_size),
      .o_rd_kind        (rd_kind),
      .o_rd_age         (rd_age),
      .i_addr           (addr),
      .i_addr_done_valid(addr_done_valid),
      .i_addr_done_idx  (addr_done_idx),
      .i_std_valid      (std_valid),
      .o_std_ready      (std_ready),
      .i_std_sq_idx     (std_idx),
      .i_std_data       (std_data),
      .i_fwd_req        (fwd_req),
      .o_fwd_hit        (fwd_hit),
      .o_fwd_rsp        (fwd_rsp),
      .i_bar_cmpl       (bar_cmpl),
      .o_cmpl           (cmpl),
      .o_uncommitted    (uncommitted),
      .o_undrained      (undrained),
      .o_commit_cnt     (commit_cnt),
      .o_drain_cnt      (drain_cnt),
      .o_reads_open     (reads_open),
      .o_read_done      (read_done),
      .o_atomic_head    (atomic_head),
      .i_atomic_done    (atomic_done),
      .i_atomic_read    (atomic_read),
      .o_resv_flush     (),
      .o_drain_store    (drain_store),
      .i_drain_ready    (drain_ready),
      .i_drain_slot     (drain_slot),
      .i_wc_done        (wc_done),
      .o_data_valid     (data_valid),
      .o_addr_valid     (addr_valid)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  //--------------------------------------------------------------------
  // Model: every store by serial number, cycle stamps for each event
  //--------------------------------------------------------------------

  typedef struct {
    int         age;
    bit         atomic;
    mem_kind_e  kind;
    ord_class_e ord;
    amo_op_e    amo_op;
    rd_t        rd;
    lq_pos_t    lq_pos;
    bit         release_store;
    mem_size_e  size;
    int         offset;
    bit         split;
    longint     word0;
    longint     word1;
    bit [7:0]   mask0;
    bit [7:0]   mask1;
    bit [63:0]  data;
    int         alloc_cycle;
    int         addr0_cycle;
    int         addr1_cycle;
    int         fault_cycle;
    cause_e     cause;
    longint     tval;
    int         data_cycle;
    int         done_cycle;
    int         cmpl_cycle;
    int         retire_cycle;
    int         hand_cycle;
    int         wc0;
    int         wc1;
    int         drain0_cycle;
    int         drain1_cycle;
    int         perform_cycle;
    int         atomic_done_due;
    int         atomic_done_cycle;
  } store_t;

  store_t st[int];
  int cycle;
  int errors;
  int head_serial;
  int tail_serial;
  int retire_serial;
  int hand_serial;
  int next_age;
  int forwarded_bytes;
  int waited_loads;
  int held_loads;
  int checked_loads;
  int completions;
  int fence_completions;
  int counted_commits;
  int counted_drains;
  int counted_reads;
  int atomic_heads_checked;
  int atomics_done;
  int atomics_flushed;

  // Fence completions handed in, by cycle, expected in the first slot one
  // cycle later
  int fence_age[int];

  // Halves handed to each write-combine id and not yet reported done
  int wc_pending_serial[WC_IDS][$];
  int wc_pending_half[WC_IDS][$];

  // Forwarding checks in flight, per pipe, by the cycle of stage 2
  typedef struct {
    int        s2_cycle;
    int        serial;
    longint    word;
    bit [7:0]  mask;
    bit        hit;
    bit [7:0]  fwd_mask;
    bit [63:0] fwd_data;
    bit        wait_data;
    bit [63:0] wait_set;
    bit        wait_atomic;
    bit [63:0] atomic_set;
    bit        any_store;
    int        src_oldest;
    string     tag;
  } load_check_t;

  load_check_t pending[LD_PIPES][$];

  function automatic sq_pos_t pos_of(int serial);
    sq_pos_t pos;
    pos.idx  = SQ_IDX_W'(serial % SQ_ENTRIES);
    pos.wrap = ((serial / SQ_ENTRIES) % 2) != 0;
    return pos;
  endfunction

  function automatic int idx_of(int serial);
    return serial % SQ_ENTRIES;
  endfunction

  function automatic bit seen(int stamp, int now);
    return stamp >= 0 && stamp < now;
  endfunction

  function automatic bit seen_by(int stamp, int now);
    return stamp >= 0 && stamp <= now;
  endfunction

  // Byte of a store in a lane of one of its halves
  function automatic bit [7:0] lane_byte(int serial, int half, int lane);
    int index;
    index = half * 8 + lane - st[serial].offset;
    return st[serial].data[8*index+:8];
  endfunction

  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  //--------------------------------------------------------------------
  // Driving
  //--------------------------------------------------------------------

  int alloc_count;

  task automatic clear_inputs();
    alloc = '0;
    alloc_count = 0;
    flush_first_now = -1;
    flush_valid = 1'b0;
    flush_age = '0;
    addr = '0;
    addr_done_valid = 1'b0;
    addr_done_idx = '0;
    std_valid = 1'b0;
    std_idx = '0;
    std_data = '0;
    fwd_req = '0;
    drain_ready = '0;
    drain_slot = '0;
    wc_done = '0;
    rd_idx = '0;
    bar_cmpl = '0;
    atomic_done = '0;
    atomic_read = '0;
  endtask

  function automatic int retire_age_now();
    if (retire_serial < tail_serial) return st[retire_serial].age;
    return next_age;
  endfunction

  // New store at the tail; returns its serial
  function automatic int new_store(mem_size_e size, longint word, int offset, bit [63:0] data,
                                   bit atomic, bit release_store, bit far_second,
                                   mem_kind_e atomic_kind = KIND_AMO);
    int serial;
    bit [15:0] mask;
    store_t s;
    serial = tail_serial;
    s.age = next_age;
    next_age = (next_age + 1 + $urandom_range(0, 2)) % 512;
    s.atomic = atomic;
    s.kind = atomic ? atomic_kind : KIND_STORE;
    s.ord = release_store ? ORD_REL_SC : ORD_NONE;
    if (atomic) s.ord = ord_class_e'($urandom_range(0, 5));
    s.amo_op = amo_op_e'($urandom_range(0, 8));
    s.rd = rd_t'($urandom());
    s.lq_pos = lq_pos_t'($urandom());
    s.release_store = s.ord inside {ORD_REL_PC, ORD_REL_SC, ORD_ACQ_REL};
    s.size = size;
    s.offset = offset;
    mask = 16'((1 << (1 << size)) - 1) << offset;
    s.mask0 = mask[7:0];
    s.mask1 = mask[15:8];
    s.split = mask[15:8] != 0;
    s.word0 = word;
    s.word1 = far_second ? POOL_BASE + 64'h100 : word + 1;
    s.data = data;
    s.alloc_cycle = cycle;
    s.addr0_cycle = -1;
    s.addr1_cycle = -1;
    s.fault_cycle = -1;
    s.cause = CAUSE_ST_PAGE;
    s.tval = 0;
    s.data_cycle = -1;
    s.done_cycle = -1;
    s.cmpl_cycle = -1;
    s.retire_cycle = -1;
    s.hand_cycle = -1;
    s.wc0 = 0;
    s.wc1 = 0;
    s.drain0_cycle = -1;
    s.drain1_cycle = -1;
    s.perform_cycle = -1;
    s.atomic_done_due = -1;
    s.atomic_done_cycle = -1;
    st[serial] = s;
    alloc[alloc_count].valid = 1'b1;
    alloc[alloc_count].pos = pos_of(serial);
    alloc[alloc_count].age = age_t'(s.age);
    alloc[alloc_count].kind = s.kind;
    alloc[alloc_count].size = size;
    alloc[alloc_count].ord = s.ord;
    alloc[alloc_count].amo_op = s.amo_op;
    alloc[alloc_count].rd = s.rd;
    alloc[alloc_count].lq_pos = s.lq_pos;
    alloc_count++;
    tail_serial++;
    return serial;
  endfunction

  task automatic drive_addr(int serial, int half, bit fault);
    addr.valid = 1'b1;
    addr.sq_idx = SQ_IDX_W'(idx_of(serial));
    addr.half = half != 0;
    addr.split = st[serial].split;
    addr.word_addr = word_addr_t'(half != 0 ? st[serial].word1 : st[serial].word0);
    addr.mask = half != 0 ? st[serial].mask1 : st[serial].mask0;
    addr.va = half != 0 ? va_t'(st[serial].word1 * 8) :
        va_t'(st[serial].word0 * 8 + longint'(st[serial].offset));
    addr.fault = fault;
    addr.cause = CAUSE_ST_PAGE;
    if (fault) begin
      st[serial].fault_cycle = cycle;
      st[serial].tval = longint'(addr.va);
    end else if (half != 0) begin
      st[serial].addr1_cycle = cycle;
    end else begin
      st[serial].addr0_cycle = cycle;
    end
  endtask

  task automatic drive_data(int serial);
    std_valid = 1'b1;
    std_idx = SQ_IDX_W'(idx_of(serial));
    std_data = st[serial].data;
    st[serial].data_cycle = cycle;
  endtask

  task automatic drive_done(int serial);
    addr_done_valid = 1'b1;
    addr_done_idx = SQ_IDX_W'(idx_of(serial));
    st[serial].done_cycle = cycle;
  endtask

  function automatic bit addr_complete(int serial, int now);
    if (seen(st[serial].fault_cycle, now)) return 1'b1;
    return seen(
        st[serial].addr0_cycle, now
    ) && (!st[serial].split || seen(
        st[serial].addr1_cycle, now
    ));
  endfunction

  // Expected forwarding result for a load half seen in stage 2 this cycle
  task automatic issue_load(int pipe, int serial, longint word, bit [7:0] mask, string tag);
    load_check_t c;
    int oldest;
    c.s2_cycle = cycle;
    c.serial = serial;
    c.word = word;
    c.mask = mask;
    c.tag = tag;
    c.hit = 0;
    c.fwd_mask = 0;
    c.fwd_data = 0;
    c.wait_data = 0;
    c.wait_atomic = 0;
    c.atomic_set = 0;
    c.any_store = 0;
    c.wait_set = 0;
    oldest = -1;
    for (int b = 0; b < 8; b++) begin
      int writer;
      int half;
      if (!mask[b]) continue;
      writer = -1;
      half   = 0;
      for (int s = serial - 1; s >= head_serial && s >= serial - int'(SQ_ENTRIES); s--) begin
        if (!st.exists(s) || !seen(st[s].alloc_cycle, cycle)) continue;
        if (seen(st[s].fault_cycle, cycle)) continue;
        if (seen(
                st[s].addr0_cycle, cycle
            ) && st[s].word0 == word && st[s].mask0[b] && !seen(
                st[s].drain0_cycle, cycle
            )) begin
          writer = s;
          half   = 0;
          break;
        end
        if (seen(
                st[s].addr1_cycle, cycle
            ) && st[s].word1 == word && st[s].mask1[b] && !seen(
                st[s].drain1_cycle, cycle
            )) begin
          writer = s;
          half   = 1;
          break;
        end
      end
      if (writer < 0) continue;
      c.hit = 1;
      c.any_store = 1;
      if (st[writer].atomic) begin
        c.wait_atomic = 1;
        c.atomic_set[idx_of(writer)] = 1'b1;
      end else if (seen_by(
              st[writer].data_cycle, cycle
          ) && seen_by(
              st[writer].addr0_cycle, cycle
          )) begin
        c.fwd_mask[b] = 1;
        c.fwd_data[8*b+:8] = lane_byte(writer, half, b);
        if (oldest < 0 || writer < oldest) oldest = writer;
      end else begin
        c.wait_data = 1;
        c.wait_set[idx_of(writer)] = 1'b1;
      end
    end
    c.src_oldest = oldest;
    fwd_req[pipe].valid = 1'b1;
    fwd_req[pipe].sq_pos = pos_of(serial);
    fwd_req[pipe].word_addr = word_addr_t'(word);
    fwd_req[pipe].mask = mask;
    pending[pipe].push_back(c);
  endtask

  //--------------------------------------------------------------------
  // Checks of the outputs in the current cycle
  //--------------------------------------------------------------------

  task automatic check_forwarding();
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      foreach (pending[p][i]) begin
        load_check_t c;
        c = pending[p][i];
        if (c.s2_cycle == cycle - 1 && fwd_hit[p] !== c.hit) begin
          fail($sformatf("%s pipe %0d: hit %0b, expected %0b", c.tag, p, fwd_hit[p], c.hit));
        end
      end
      while (pending[p].size() > 0 && pending[p][0].s2_cycle == cycle - 2) begin
        load_check_t c;
        fwd_rsp_t r;
        c = pending[p].pop_front();
        r = fwd_rsp[p];
        checked_loads++;
        if (r.fwd_mask !== c.fwd_mask) begin
          fail($sformatf("%s pipe %0d: fwd_mask %b, expected %b", c.tag, p, r.fwd_mask, c.fwd_mask
               ));
        end
        for (int b = 0; b < 8; b++) begin
          if (c.fwd_mask[b] && r.fwd_data[8*b+:8] !== c.fwd_data[8*b+:8]) begin
            fail($sformatf(
                 "%s pipe %0d: byte %0d is %h, expected %h",
                 c.tag,
                 p,
                 b,
                 r.fwd_data[8*b+:8],
                 c.fwd_data[8*b+:8]
                 ));
          end
        end
        forwarded_bytes += $countones(c.fwd_mask);
        if (r.wait_data !== c.wait_data) begin
          fail($sformatf(
               "%s pipe %0d: wait_data %0b, expected %0b", c.tag, p, r.wait_data, c.wait_data));
        end else if (c.wait_data && !c.wait_atomic) begin
          bit found;
          waited_loads++;
          found = c.wait_set[r.wait_idx];
          if (!found)
            fail($sformatf(
                 "%s pipe %0d: waits on entry %0d, not a missing writer", c.tag, p, r.wait_idx));
        end
        if (r.wait_atomic !== c.wait_atomic) begin
          fail($sformatf(
               "%s pipe %0d: wait_atomic %0b, expected %0b", c.tag, p, r.wait_atomic, c.wait_atomic
               ));
        end
        if (c.wait_atomic) begin
          held_loads++;
          if (!c.atomic_set[r.wait_idx]) begin
            fail($sformatf(
                 "%s pipe %0d: waits on entry %0d, not an atomic it overlaps", c.tag, p, r.wait_idx
                 ));
          end
        end
        if (r.any_store !== c.any_store) begin
          fail($sformatf(
               "%s pipe %0d: any_store %0b, expected %0b", c.tag, p, r.any_store, c.any_store));
        end
        if (c.src_oldest >= 0 && r.src_oldest !== pos_of(c.src_oldest)) begin
          fail($sformatf(
               "%s pipe %0d: src_oldest %0d/%0d, expected %0d/%0d",
               c.tag,
               p,
               r.src_oldest.wrap,
               r.src_oldest.idx,
               pos_of(
                   c.src_oldest
               ).wrap,
               pos_of(
                   c.src_oldest
               ).idx
               ));
        end
      end
    end
  endtask

  task automatic check_completions();
    bit fence_due;
    fence_due = fence_age.exists(cycle - 1);
    if (fence_due) begin
      if (!cmpl[0].valid || int'(cmpl[0].age) != fence_age[cycle-1] || cmpl[0].fault) begin
        fail($sformatf("fence completion age %0d not in the first slot", fence_age[cycle-1]));
      end else begin
        fence_completions++;
      end
    end
    for (int k = 0; k < 2; k++) begin
      int match;
      if (!cmpl[k].valid || (k == 0 && fence_due)) continue;
      match = -1;
      for (int s = retire_serial; s < tail_serial; s++) begin
        if (st[s].cmpl_cycle < 0 && !st[s].atomic && age_t'(st[s].age) == cmpl[k].age && seen(
                st[s].alloc_cycle, cycle
            )) begin
          match = s;
        end
      end
      if (match < 0) begin
        fail($sformatf("completion of age %0d matches no waiting store", cmpl[k].age));
        continue;
      end
      completions++;
      st[match].cmpl_cycle = cycle;
      if (!seen(st[match].done_cycle, cycle)) fail("completion before the address search");
      if (cmpl[k].fault !== seen(st[match].fault_cycle, cycle)) fail("completion fault flag");
      if (!cmpl[k].fault && !seen(st[match].data_cycle, cycle)) begin
        fail("completion before the data");
      end
      if (cmpl[k].fault && longint'(cmpl[k].tval) != st[match].tval) fail("completion tval");
    end
  endtask

  task automatic check_drain();
    for (int k = 0; k < 2; k++) begin
      int s;
      bit expect_valid;
      s = hand_serial + k;
      expect_valid = s < tail_serial && seen(st[s].retire_cycle, cycle) && !st[s].atomic &&
          (k == 0 || drain_store[0].valid);
      if (drain_store[k].valid !== expect_valid) begin
        fail($sformatf(
             "drain slot %0d valid %0b, expected %0b", k, drain_store[k].valid, expect_valid));
        continue;
      end
      if (!expect_valid) continue;
      if (int'(drain_store[k].sq_idx) != idx_of(s)) fail("drain index");
      if (drain_store[k].release_store !== st[s].release_store) fail("drain release flag");
      if (drain_store[k].split !== st[s].split) fail("drain split flag");
      if (longint'(drain_store[k].word_addr0) != st[s].word0) fail("drain word 0");
      if (drain_store[k].mask0 !== st[s].mask0) fail("drain mask 0");
      if (st[s].split && longint'(drain_store[k].word_addr1) != st[s].word1) begin
        fail("drain word 1");
      end
      if (st[s].split && drain_store[k].mask1 !== st[s].mask1) fail("drain mask 1");
      for (int b = 0; b < 8; b++) begin
        if (st[s].mask0[b] && drain_store[k].data0[8*b+:8] !== lane_byte(s, 0, b)) begin
          fail($sformatf("drain data 0 byte %0d", b));
        end
        if (st[s].mask1[b] && drain_store[k].data1[8*b+:8] !== lane_byte(s, 1, b)) begin
          fail($sformatf("drain data 1 byte %0d", b));
        end
      end
    end
  endtask

  // Unwrap the registered head near the model's last value, checking that
  // it passed only stores that had drained
  task automatic sync_head();
    int dut_head;
    dut_head = -1;
    for (int n = 0; n <= int'(SQ_ENTRIES); n++) begin
      if (pos_of(head_serial + n) == head) begin
        dut_head = head_serial + n;
        break;
      end
    end
    if (dut_head < 0 || dut_head > tail_serial) begin
      fail("head moved outside the queue");
      return;
    end
    for (int s = head_serial; s < dut_head; s++) begin
      if (st[s].atomic) begin
        if (!seen(st[s].atomic_done_cycle, cycle)) begin
          fail($sformatf("head passed atomic %0d before its done", s));
        end
        continue;
      end
      if (!seen(
              st[s].hand_cycle, cycle
          ) || !seen(
              st[s].drain0_cycle, cycle - 1
          ) || (st[s].split && !seen(
              st[s].drain1_cycle, cycle - 1
          ))) begin
        fail($sformatf(
             "head passed store %0d before it drained (hand %0d, drain %0d/%0d, split %0b, wc %0d/%0d)",
             s,
             st[s].hand_cycle,
             st[s].drain0_cycle,
             st[s].drain1_cycle,
             st[s].split,
             st[s].wc0,
             st[s].wc1
             ));
      end
    end
    head_serial = dut_head;
    if (hand_serial < head_serial) fail("head passed the drain pointer");
  endtask

  // Totals for the barrier counters, from the model's stamps. The event
  // counts are those of this cycle, the totals those of the cycle's start.
  function automatic bit drained_by(int serial, int now);
    if (st[serial].atomic) return seen_by(st[serial].atomic_done_cycle, now);
    return seen_by(
        st[serial].drain0_cycle, now
    ) && (!st[serial].split || seen_by(
        st[serial].drain1_cycle, now
    ));
  endfunction

  // An atomic commits at its done or when the retire pointer passes it
  function automatic bit committed_by(int serial, int now);
    return seen_by(st[serial].retire_cycle, now) ||
        (st[serial].atomic && seen_by(st[serial].atomic_done_cycle, now));
  endfunction

  task automatic check_counts();
    int exp_uncommitted;
    int exp_undrained;
    int exp_commits;
    int exp_drains;
    int exp_reads;
    int exp_read_done;
    exp_reads = 0;
    exp_read_done = 0;
    exp_uncommitted = 0;
    exp_undrained = 0;
    exp_commits = 0;
    exp_drains = 0;
    for (int s = head_serial; s < tail_serial; s++) begin
      if (!seen(st[s].alloc_cycle, cycle)) continue;
      if (!committed_by(s, cycle - 1)) exp_uncommitted++;
      if (!drained_by(s, cycle - 1)) exp_undrained++;
      if (committed_by(s, cycle) && !committed_by(s, cycle - 1)) exp_commits++;
      if (drained_by(s, cycle) && !drained_by(s, cycle - 1)) exp_drains++;
      if (st[s].atomic && st[s].kind != KIND_SC && !seen(st[s].perform_cycle, cycle)) exp_reads++;
      if (st[s].atomic && st[s].kind != KIND_SC && st[s].perform_cycle == cycle) exp_read_done++;
    end
    if (int'(reads_open) != exp_reads) begin
      fail($sformatf("open LR and AMO reads %0d, expected %0d", reads_open, exp_reads));
    end
    if (int'(read_done) != exp_read_done) begin
      fail($sformatf("LR and AMO reads done %0d, expected %0d", read_done, exp_read_done));
    end
    counted_reads += exp_read_done;
    if (int'(uncommitted) != exp_uncommitted) begin
      fail($sformatf("uncommitted total %0d, expected %0d", uncommitted, exp_uncommitted));
    end
    if (int'(undrained) != exp_undrained) begin
      fail($sformatf("undrained total %0d, expected %0d", undrained, exp_undrained));
    end
    if (int'(commit_cnt) != exp_commits) begin
      fail($sformatf("commits %0d, expected %0d", commit_cnt, exp_commits));
    end
    if (int'(drain_cnt) != exp_drains) begin
      fail($sformatf("drains %0d, expected %0d", drain_cnt, exp_drains));
    end
    counted_commits += exp_commits;
    counted_drains += exp_drains;
  endtask

  // What the atomics unit needs before it may perform the op
  function automatic bit atomic_ready(int serial, int now);
    if (!seen(st[serial].done_cycle, now)) return 1'b0;
    if (seen(st[serial].fault_cycle, now)) return 1'b1;
    return seen(
        st[serial].addr0_cycle, now
    ) && (st[serial].kind == KIND_LR || seen(
        st[serial].data_cycle, now
    ));
  endfunction

  task automatic check_atomic_head();
    int s;
    bit expect_valid;
    s = head_serial;
    expect_valid = s < tail_serial && st[s].atomic && seen(st[s].alloc_cycle, cycle);
    if (atomic_head.valid !== expect_valid) begin
      fail($sformatf("atomic head valid %0b, expected %0b", atomic_head.valid, expect_valid));
      return;
    end
    if (!expect_valid) return;
    atomic_heads_checked++;
    if (atomic_head.ready !== atomic_ready(s, cycle)) begin
      fail($sformatf(
           "atomic head ready %0b, expected %0b", atomic_head.ready, atomic_ready(s, cycle)));
    end
    if (int'(atomic_head.sq_idx) != idx_of(
            s
        ) || atomic_head.kind !== st[s].kind || atomic_head.amo_op !== st[s].amo_op ||
            atomic_head.size !== st[s].size || atomic_head.ord !== st[s].ord ||
            int'(atomic_head.age) != st[s].age || atomic_head.rd !== st[s].rd ||
            atomic_head.lq_pos !== st[s].lq_pos) begin
      fail($sformatf("atomic head fields of store %0d", s));
    end
    if (!atomic_ready(s, cycle)) return;
    if (atomic_head.fault !== seen(st[s].fault_cycle, cycle)) fail("atomic head fault flag");
    if (atomic_head.fault) begin
      if (longint'(atomic_head.tval) != st[s].tval || atomic_head.cause !== st[s].cause) begin
        fail("atomic head fault report");
      end
      return;
    end
    if (longint'(atomic_head.word_addr) != st[s].word0 || atomic_head.mask !== st[s].mask0) begin
      fail("atomic head address");
    end
    if (st[s].kind != KIND_LR) begin
      for (int b = 0; b < 8; b++) begin
        if (st[s].mask0[b] && atomic_head.data[8*b+:8] !== lane_byte(s, 0, b)) begin
          fail($sformatf("atomic head data byte %0d", b));
        end
      end
    end
  endtask

  task automatic check_levels();
    bit [SQ_MAX-1:0] expect_data;
    bit [SQ_MAX-1:0] expect_addr;
    expect_data = '1;
    expect_addr = '1;
    for (int s = head_serial; s < tail_serial; s++) begin
      if (seen(st[s].alloc_cycle, cycle)) begin
        expect_data[idx_of(s)] = seen(st[s].fault_cycle, cycle) ||
            (seen(st[s].data_cycle, cycle) && seen(st[s].addr0_cycle, cycle));
        expect_addr[idx_of(s)] = addr_complete(s, cycle);
      end
    end
    if (data_valid !== expect_data)
      fail($sformatf("data levels %h, expected %h", data_valid, expect_data));
    if (addr_valid !== expect_addr)
      fail($sformatf("address levels %h, expected %h", addr_valid, expect_addr));
  endtask

  //--------------------------------------------------------------------
  // Model updates after the checks
  //--------------------------------------------------------------------

  task automatic apply_drain_and_done();
    int taken;
    taken = 0;
    for (int k = 0; k < 2; k++) begin
      if (drain_store[k].valid && drain_ready[k] && (k == 0 || taken == 1)) begin
        int s;
        s = hand_serial + k;
        st[s].hand_cycle = cycle;
        st[s].wc0 = int'(drain_slot[k].wc0);
        st[s].wc1 = int'(drain_slot[k].wc1);
        wc_pending_serial[st[s].wc0].push_back(s);
        wc_pending_half[st[s].wc0].push_back(0);
        if (st[s].split) begin
          wc_pending_serial[st[s].wc1].push_back(s);
          wc_pending_half[st[s].wc1].push_back(1);
        end
        taken++;
      end
    end
    for (int w = 0; w < int'(WC_IDS); w++) begin
      if (!wc_done[w]) continue;
      for (int i = wc_pending_serial[w].size() - 1; i >= 0; i--) begin
        int s;
        s = wc_pending_serial[w][i];
        if (st[s].hand_cycle >= cycle) continue;
        if (wc_pending_half[w][i] == 0) st[s].drain0_cycle = cycle;
        else st[s].drain1_cycle = cycle;
        wc_pending_serial[w].delete(i);
        wc_pending_half[w].delete(i);
      end
    end
    hand_serial += taken;
    if (hand_serial < tail_serial && st[hand_serial].atomic &&
        st[hand_serial].atomic_done_cycle == cycle) begin
      hand_serial++;
      atomics_done++;
    end
  endtask

  // Flush at the age of a store, or at the next age; checks the roll-back
  task automatic drive_flush(int first);
    flush_valid = 1'b1;
    flush_age   = age_t'(first < tail_serial ? st[first].age : next_age);
  endtask

  task automatic apply_flush(int first);
    bit expect_hit;
    expect_hit = first < tail_serial;
    for (int s = first; s < tail_serial; s++) begin
      if (!seen(st[s].alloc_cycle, cycle)) expect_hit = 0;
    end
    if (flush_hit !== expect_hit) fail("flush hit");
    if (expect_hit && flush_tail !== pos_of(first)) begin
      fail($sformatf(
           "flush tail %0d/%0d, expected %0d/%0d",
           flush_tail.wrap,
           flush_tail.idx,
           pos_of(
               first
           ).wrap,
           pos_of(
               first
           ).idx
           ));
    end
    if (first < tail_serial) begin
      next_age = st[first].age;
      for (int s = first; s < tail_serial; s++) begin
        if (st[s].atomic && seen(st[s].alloc_cycle, cycle)) atomics_flushed++;
        st.delete(s);
      end
      tail_serial = first;
    end
  endtask

  // Checks and model updates run once a cycle at the falling edge, after the
  // stimulus of the cycle has settled; the stimulus only waits for the clock
  int flush_first_now;
  bit checker_on;

  initial begin
    forever begin
      @(negedge clk);
      if (!checker_on) continue;
      check_forwarding();
      check_completions();
      check_drain();
      sync_head();
      check_atomic_head();
      check_levels();
      check_read_port();
      apply_drain_and_done();
      check_counts();
      if (flush_first_now >= 0) apply_flush(flush_first_now);
      retire_age = age_t'(retire_age_now());
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic check_read_port();
    if (rd_idx < SQ_IDX_W'(SQ_ENTRIES)) begin
      for (int s = head_serial; s < tail_serial; s++) begin
        if (idx_of(s) == int'(rd_idx) && seen(st[s].alloc_cycle, cycle)) begin
          if (rd_age !== age_t'(st[s].age) || rd_size !== st[s].size ||
              rd_kind !== st[s].kind) begin
            fail("read port");
          end
        end
      end
    end
  endtask

  task automatic step(int flush_first = -1);
    flush_first_now = flush_first;
    @(posedge clk);
    #1;
    clear_inputs();
  endtask

  // Retire up to n completed stores in order
  task automatic retire(int n);
    for (int i = 0; i < n && retire_serial < tail_serial; i++) begin
      int s;
      s = retire_serial;
      if (st[s].atomic) begin
        if (!seen(st[s].perform_cycle, cycle)) break;
      end else if (!seen(st[s].cmpl_cycle, cycle) || seen(st[s].fault_cycle, cycle + 1)) begin
        break;
      end
      st[s].retire_cycle = cycle;
      retire_serial++;
    end
    retire_age = age_t'(retire_age_now());
  endtask

  //--------------------------------------------------------------------
  // Directed cases
  //--------------------------------------------------------------------

  function automatic bit [63:0] pattern(int tag);
    bit [63:0] value;
    for (int b = 0; b < 8; b++) value[8*b+:8] = 8'((tag << 4) | b);
    return value;
  endfunction

  // Give a store both address halves and its data over a few cycles
  task automatic resolve(int serial, bit with_data);
    drive_addr(serial, 0, 0);
    step();
    if (st[serial].split) begin
      drive_addr(serial, 1, 0);
      step();
    end
    if (with_data) begin
      drive_data(serial);
      step();
    end
  endtask

  task automatic quiet(int n);
    for (int i = 0; i < n; i++) step();
  endtask

  // Expect one response, computed by hand
  task automatic expect_rsp(bit [7:0] exp_mask, bit [63:0] exp_data, bit exp_wait, int exp_wait_idx,
                            string tag);
    int n;
    n = pending[0].size();
    if (n == 0) $fatal(1, "%s: nothing pending", tag);
    if (pending[0][n-1].fwd_mask !== exp_mask || pending[0][n-1].wait_data !== exp_wait) begin
      fail($sformatf(
           "%s: model disagrees with the hand result (mask %b)", tag, pending[0][n-1].fwd_mask));
    end
    for (int b = 0; b < 8; b++) begin
      if (exp_mask[b] && pending[0][n-1].fwd_data[8*b+:8] !== exp_data[8*b+:8]) begin
        fail($sformatf("%s: model byte %0d disagrees with the hand result", tag, b));
      end
    end
    if (exp_wait && pending[0][n-1].wait_set != (64'h1 << exp_wait_idx)) begin
      fail($sformatf("%s: model waits on the wrong store", tag));
    end
  endtask

  task automatic directed_three_stores();
    int a;
    int b;
    int c;
    longint w;
    w = POOL_BASE + 7;
    // Bytes 5..6 of word w, bytes 6..7 of w and 0..1 of w+1, bytes 1..2 of w+1
    a = new_store(SIZE_H, w, 5, pattern(1), 0, 0, 0);
    b = new_store(SIZE_W, w, 6, pattern(2), 0, 0, 0);
    c = new_store(SIZE_H, w + 1, 1, pattern(3), 0, 0, 0);
    step();
    resolve(a, 1);
    resolve(b, 1);
    resolve(c, 1);
    quiet(2);
    // Load of bytes 4..7 of w and 0..3 of w+1, one request per half
    issue_load(0, tail_serial, w, 8'hf0, "three-stores half 0");
    expect_rsp(8'he0, {8'h21, 8'h20, 8'h10, 40'h0}, 0, 0, "three-stores half 0");
    step();
    issue_load(0, tail_serial, w + 1, 8'h0f, "three-stores half 1");
    // Byte 0 from b (its byte 2), bytes 1..2 from c, byte 3 from the cache
    expect_rsp(8'h07, {40'h0, 8'h31, 8'h30, 8'h22}, 0, 0, "three-stores half 1");
    quiet(4);
  endtask

  task automatic directed_wait_right_store();
    int a;
    int b;
    int c;
    longint w;
    w = POOL_BASE + 2;
    a = new_store(SIZE_D, w, 0, pattern(4), 0, 0, 0);
    b = new_store(SIZE_H, w, 2, pattern(5), 0, 0, 0);
    c = new_store(SIZE_B, w, 6, pattern(6), 0, 0, 0);
    step();
    resolve(a, 1);
    resolve(b, 0);
    resolve(c, 1);
    quiet(2);
    issue_load(0, tail_serial, w, 8'hff, "wait-right-store");
    expect_rsp(8'hf3, {8'h47, 8'h60, 8'h45, 8'h44, 16'h0, 8'h41, 8'h40}, 1, idx_of(b),
               "wait-right-store");
    quiet(3);
    // Data arriving in the load's stage 2 cycle is forwarded
    drive_data(b);
    issue_load(0, tail_serial, w, 8'h0c, "data-in-stage-2");
    expect_rsp(8'h0c, {32'h0, 8'h51, 8'h50, 16'h0}, 0, 0, "data-in-stage-2");
    quiet(4);
  endtask

  task automatic directed_atomic();
    int a;
    int b;
    longint w;
    w = POOL_BASE + 3;
    a = new_store(SIZE_W, w, 0, pattern(7), 1, 0, 0);
    b = new_store(SIZE_B, w, 0, pattern(8), 0, 0, 0);
    step();
    resolve(a, 1);
    resolve(b, 1);
    quiet(2);
    // Byte 0 comes from the younger plain store, bytes 1..3 hold on the AMO
    issue_load(0, tail_serial, w, 8'h0f, "atomic");
    expect_rsp(8'h01, {56'h0, 8'h80}, 0, 0, "atomic");
    if (!pending[0][pending[0].size()-1].wait_atomic) fail("atomic: model misses the hold");
    quiet(4);
  endtask

  // LR, SC and AMO behind a plain store: none completes or is offered to the
  // drain, each waits at the head until its done, and the three orders of
  // done and retire all free the entry. A fourth op is flushed at the head.
  task automatic expect_head(int serial, bit ready, string tag);
    if (head_serial != serial || atomic_head.valid !== 1'b1 || atomic_head.ready !== ready ||
        int'(atomic_head.sq_idx) != idx_of(
            serial
        )) begin
      fail($sformatf(
           "%s: head %0d, atomic valid %0b ready %0b, expected store %0d ready %0b",
           tag,
           head_serial,
           atomic_head.valid,
           atomic_head.ready,
           serial,
           ready
           ));
    end
  endtask

  task automatic finish_atomic(int serial, int retire_offset, string tag);
    expect_head(serial, 1, tag);
    st[serial].perform_cycle = cycle;
    atomic_read.valid = st[serial].kind != KIND_SC;
    atomic_read.sq_idx = SQ_IDX_W'(idx_of(serial));
    step();
    if (retire_offset <= 0) retire(1);
    if (retire_offset < 0) step();
    atomic_done.valid = 1'b1;
    atomic_done.sq_idx = SQ_IDX_W'(idx_of(serial));
    st[serial].atomic_done_cycle = cycle;
    if (retire_offset == 0) retire(0);
    if (retire_offset > 0) begin
      step();
      retire(1);
    end
    step();
    step();
    if (head_serial != serial + 1) fail($sformatf("%s: head did not move past the op", tag));
    if (atomic_head.valid && int'(atomic_head.sq_idx) == idx_of(serial)) begin
      fail($sformatf("%s: op still shown at the head", tag));
    end
  endtask

  task automatic directed_atomic_head();
    int plain;
    int lr;
    int sc;
    int amo;
    int gone;
    longint w;
    w = POOL_BASE + 4;
    plain = new_store(SIZE_D, w, 0, pattern(11), 0, 0, 0);
    lr = new_store(SIZE_W, w, 4, '0, 1, 0, 0, KIND_LR);
    sc = new_store(SIZE_D, w + 1, 0, pattern(12), 1, 0, 0, KIND_SC);
    amo = new_store(SIZE_W, w, 0, pattern(13), 1, 0, 0, KIND_AMO);
    step();
    if (atomic_head.valid) fail("atomic head shown behind a plain store");

    // The AMO's data comes before its address and is moved into its lane then
    drive_data(amo);
    step();
    resolve(plain, 1);
    resolve(lr, 0);
    resolve(sc, 0);
    resolve(amo, 0);
    drive_done(plain);
    step();
    drive_done(lr);
    step();
    drive_done(amo);
    step();
    quiet(2);
    retire(1);
    step();
    drain_ready = 2'b11;
    drain_slot  = '0;
    step();
    wc_done[0] = 1'b1;
    step();
    step();
    quiet(2);

    // The SC is not ready before its search and its data
    expect_head(lr, 1, "LR");
    finish_atomic(lr, -1, "LR retired before done");
    expect_head(sc, 0, "SC without search");
    drive_done(sc);
    step();
    step();
    expect_head(sc, 0, "SC without data");
    drive_data(sc);
    step();
    step();
    finish_atomic(sc, 0, "SC retired with its done");
    finish_atomic(amo, 1, "AMO retired after its done");
    if (head_serial != tail_serial) fail("atomic head: queue not empty");

    // An op at the head is removed by a flush at its age
    gone = new_store(SIZE_D, w, 0, pattern(14), 1, 0, 0, KIND_AMO);
    step();
    resolve(gone, 1);
    drive_done(gone);
    step();
    step();
    expect_head(gone, 1, "flushed AMO");
    drive_flush(gone);
    step(gone);
    step();
    if (atomic_head.valid) fail("flushed AMO still at the head");
    if (uncommitted != 0 || undrained != 0) fail("flushed AMO still counted");

    // A misaligned op comes with a fault from the address pipe
    gone = new_store(SIZE_W, w, 2, '0, 1, 0, 0, KIND_LR);
    step();
    drive_addr(gone, 0, 1);
    step();
    drive_done(gone);
    step();
    step();
    expect_head(gone, 1, "faulting LR");
    if (!atomic_head.fault) fail("faulting LR: no fault at the head");
    drive_flush(gone);
    step(gone);
    quiet(2);
  endtask

  // A crossing store drains its second half with a younger store of that
  // word while its first half is still waiting for its own entry
  task automatic directed_half_drained();
    int x;
    int y;
    longint w;
    w = POOL_BASE + 1;
    x = new_store(SIZE_D, w, 4, pattern(9), 0, 0, 0);
    y = new_store(SIZE_B, w + 1, 1, pattern(10), 0, 0, 0);
    step();
    resolve(x, 1);
    resolve(y, 1);
    drive_done(x);
    step();
    drive_done(y);
    step();
    quiet(3);
    retire(2);
    step();
    step();
    // Hand both over: x half 0 to entry 1, x half 1 and y to entry 2
    if (!drain_store[0].valid || !drain_store[1].valid) fail("half-drained: nothing to drain");
    drain_ready = 2'b11;
    drain_slot[0].wc0 = 3'd1;
    drain_slot[0].wc1 = 3'd2;
    drain_slot[1].wc0 = 3'd2;
    drain_slot[1].wc1 = 3'd2;
    step();
    wc_done[2] = 1'b1;
    step();
    // Byte 1 of w+1 is in the cache now: neither x nor y may supply it
    issue_load(0, tail_serial, w + 1, 8'h03, "half-drained second word");
    expect_rsp(8'h00, 64'h0, 0, 0, "half-drained second word");
    step();
    issue_load(0, tail_serial, w, 8'hf0, "half-drained first word");
    expect_rsp(8'hf0, {8'h93, 8'h92, 8'h91, 8'h90, 32'h0}, 0, 0, "half-drained first word");
    step();
    wc_done[1] = 1'b1;
    quiet(4);
  endtask

  //--------------------------------------------------------------------
  // Random traffic
  //--------------------------------------------------------------------

  function automatic int pick_store(int want);
    // want: 0 address half, 1 data, 2 done; returns a serial or -1
    int found[$];
    for (int s = retire_serial; s < tail_serial; s++) begin
      if (!seen(st[s].alloc_cycle, cycle)) continue;
      case (want)
        0: begin
          if (st[s].fault_cycle >= 0) continue;
          if (st[s].addr0_cycle < 0 || (st[s].split && st[s].addr1_cycle < 0)) found.push_back(s);
        end
        1: if (st[s].data_cycle < 0 && st[s].kind != KIND_LR) found.push_back(s);
        default: begin
          if (st[s].done_cycle < 0 && addr_complete(s, cycle)) found.push_back(s);
        end
      endcase
    end
    if (found.size() == 0) return -1;
    return found[$urandom_range(0, found.size()-1)];
  endfunction

  // Atomics unit stand-in: performs the head op once the retire pointer is on
  // it, then reports done one to four cycles later. A faulting op is flushed.
  task automatic atomic_unit(inout int flush_first);
    int s;
    s = head_serial;
    if (s >= tail_serial || !st[s].atomic || !seen(st[s].alloc_cycle, cycle)) return;
    if (st[s].atomic_done_due == cycle) begin
      atomic_done.valid = 1'b1;
      atomic_done.sq_idx = SQ_IDX_W'(idx_of(s));
      st[s].atomic_done_cycle = cycle;
      return;
    end
    if (st[s].perform_cycle >= 0 || retire_serial != s || !atomic_ready(s, cycle)) return;
    // A flush at or older than the op cancels it, so it does not perform now
    if (flush_first >= 0 && flush_first <= s) return;
    if (seen(st[s].fault_cycle, cycle)) begin
      if (flush_first < 0) begin
        flush_first = s;
        drive_flush(s);
      end
    end else if ($urandom_range(0, 2) == 0) begin
      st[s].perform_cycle   = cycle;
      st[s].atomic_done_due = cycle + $urandom_range(1, 4);
      atomic_read.valid     = st[s].kind != KIND_SC;
      atomic_read.sq_idx    = SQ_IDX_W'(idx_of(s));
    end
  endtask

  task automatic random_cycle(bit allow_new, bit allow_flush);
    int s;
    int flush_first;
    flush_first = -1;
    sync_head();

    // Flush: at a store not yet retired, or at a faulting store at the head
    if (retire_serial < tail_serial && seen(
            st[retire_serial].fault_cycle, cycle
        ) && seen(
            st[retire_serial].cmpl_cycle, cycle
        )) begin
      flush_first = retire_serial;
    end else if (allow_flush && $urandom_range(0, 199) == 0) begin
      flush_first = $urandom_range(retire_serial, tail_serial);
      // An atomic that has performed is past its commit point
      if (flush_first < tail_serial && st[flush_first].perform_cycle >= 0) flush_first++;
    end
    if (flush_first >= 0) drive_flush(flush_first);
    atomic_unit(flush_first);

    // Allocation
    if (allow_new && flush_first < 0) begin
      int n;
      n = $urandom_range(0, 2);
      for (int i = 0; i < n && tail_serial - head_serial < int'(SQ_ENTRIES); i++) begin
        mem_size_e size;
        int offset;
        bit [63:0] data;
        bit atomic;
        atomic = $urandom_range(0, 40) == 0;
        size   = mem_size_e'($urandom_range(0, 3));
        offset = $urandom_range(0, 7);
        data   = {$urandom(), $urandom()};
        if (atomic) begin
          size   = $urandom_range(0, 1) != 0 ? SIZE_D : SIZE_W;
          offset = size == SIZE_W ? 4 * $urandom_range(0, 1) : 0;
        end
        void'(new_store(
            size,
            POOL_BASE + longint'($urandom_range(
                0, POOL_WORDS - 1
            )),
            offset,
            data,
            atomic,
            $urandom_range(
                0, 7
            ) == 0,
            $urandom_range(
                0, 15
            ) == 0,
            mem_kind_e'($urandom_range(
                2, 4))
        ));
      end
    end

    // Address halves, usually in order
    if ($urandom_range(0, 3) != 0) begin
      s = pick_store(0);
      if (s >= 0) begin
        int half;
        half = (st[s].addr0_cycle < 0) ? 0 : 1;
        if (st[s].split && st[s].addr0_cycle < 0 && st[s].addr1_cycle < 0 && $urandom_range(
                0, 7
            ) == 0) begin
          half = 1;
        end
        if (half == 1 && st[s].addr1_cycle >= 0) half = 0;
        drive_addr(s, half, $urandom_range(0, 150) == 0);
      end
    end

    if ($urandom_range(0, 2) != 0) begin
      s = pick_store(1);
      if (s >= 0) drive_data(s);
    end

    if ($urandom_range(0, 2) != 0) begin
      s = pick_store(2);
      if (s >= 0) drive_done(s);
    end

    if (flush_first < 0) retire($urandom_range(0, 3));

    // Drain side
    drain_ready[0] = $urandom_range(0, 3) != 0;
    drain_ready[1] = drain_ready[0] && $urandom_range(0, 1) != 0;
    for (int k = 0; k < 2; k++) begin
      drain_slot[k].wc0 = wc_id_t'($urandom_range(0, WC_IDS - 1));
      drain_slot[k].wc1 = $urandom_range(0, 1) != 0 ? drain_slot[k].wc0 :
          wc_id_t'($urandom_range(0, WC_IDS - 1));
    end
    for (int w = 0; w < int'(WC_IDS); w++) wc_done[w] = $urandom_range(0, 5) == 0;

    // Loads at any position between the head and the tail
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      if ($urandom_range(0, 3) != 0) begin
        bit [7:0] mask;
        mask = 8'($urandom_range(1, 255));
        issue_load(p, $urandom_range(head_serial, tail_serial), POOL_BASE + longint'($urandom_range(
                   0, POOL_WORDS - 1)) + ($urandom_range(0, 15) == 0 ? 64'h100 : 64'h0), mask,
                   "random");
      end
    end

    // A fence completion now and then, at an age no live store has
    if ($urandom_range(0, 15) == 0) begin
      fence_age[cycle] = (next_age + 300) % 512;
      bar_cmpl.valid = 1'b1;
      bar_cmpl.age = age_t'(fence_age[cycle]);
    end

    rd_idx = SQ_IDX_W'($urandom_range(0, SQ_ENTRIES - 1));
    step(flush_first);
  endtask

  // Reset in mid-traffic: everything is forgotten, and a load that looks
  // in the first cycle after reset finds no store
  task automatic reset_in_traffic();
    checker_on = 1'b0;
    clear_inputs();
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    if (std_ready !== 1'b0 || cmpl[0].valid || cmpl[1].valid) fail("outputs live in reset");
    st.delete();
    for (int p = 0; p < int'(LD_PIPES); p++) pending[p].delete();
    for (int w = 0; w < int'(WC_IDS); w++) begin
      wc_pending_serial[w].delete();
      wc_pending_half[w].delete();
    end
    head_serial   = 0;
    tail_serial   = 0;
    retire_serial = 0;
    hand_serial   = 0;
    fence_age.delete();
    retire_age = age_t'(next_age);
    rst_n = 1'b1;
    #1;
    if (std_ready !== 1'b0) fail("data port ready in the first cycle after a reset");
    checker_on = 1'b1;
    issue_load(0, 0, POOL_BASE, 8'hff, "first cycle after reset");
    step();
    if (std_ready !== 1'b1) fail("data port not ready in the second cycle after a reset");
  endtask

  // The data port's ready comes from a register, so a reset holds it up
  // until the edge that samples it, and a one-cycle reset still keeps it low
  // in the cycle after it
  task automatic ready_registered();
    rst_n = 1'b0;
    #1;
    if (std_ready !== 1'b1) fail("data port ready fell before the edge that samples reset");
    @(posedge clk);
    #1;
    if (std_ready !== 1'b0) fail("data port ready after the edge that samples reset");
    rst_n = 1'b1;
    #1;
    if (std_ready !== 1'b0) fail("data port ready in the first cycle after a one-cycle reset");
    @(posedge clk);
    #1;
    if (std_ready !== 1'b1) fail("data port not ready in the second cycle after a one-cycle reset");
  endtask

  //--------------------------------------------------------------------
  // Test sequence
  //--------------------------------------------------------------------

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    head_serial = 0;
    tail_serial = 0;
    retire_serial = 0;
    hand_serial = 0;
    next_age = 0;
    forwarded_bytes = 0;
    waited_loads = 0;
    held_loads = 0;
    checked_loads = 0;
    completions = 0;
    fence_completions = 0;
    counted_commits = 0;
    counted_drains = 0;
    counted_reads = 0;
    atomic_heads_checked = 0;
    atomics_done = 0;
    atomics_flushed = 0;
    checker_on = 1'b0;
    clear_inputs();
    retire_age = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    #1;
    if (std_ready !== 1'b0) fail("data port ready in the first cycle after reset");
    @(posedge clk);
    #1;
    if (std_ready !== 1'b1) fail("data port not ready in the second cycle after reset");
    ready_registered();
    checker_on = 1'b1;

    directed_atomic_head();
    directed_half_drained();
    directed_three_stores();
    directed_wait_right_store();
    directed_atomic();

    for (int i = 0; i < int'(RANDOM_CYCLES); i++) begin
      if (i == int'(RANDOM_CYCLES) / 2) reset_in_traffic();
      random_cycle(1, 1);
    end

    // Fill the queue and load at the tail: the head store is one full lap
    // older than the load and shares its index
    begin
      int s;
      int tries;
      tries = 0;
      do begin
        random_cycle(1, 0);
        s = head_serial;
        tries++;
      end while (tries < 5000 && !(tail_serial - head_serial == int'(SQ_ENTRIES) &&
                                   st[s].fault_cycle < 0 && st[s].hand_cycle < 0));
      if (tries >= 5000) fail("full queue: never reached");
      if (st[s].addr0_cycle < 0) begin
        drive_addr(s, 0, 0);
        step();
      end
      issue_load(0, tail_serial, st[s].word0, st[s].mask0, "full queue");
      if (!pending[0][pending[0].size()-1].any_store) fail("full queue: no older writer");
      step();
    end

    // Quiesce: finish every store, retire and drain all of them
    for (int i = 0; i < 4000 && head_serial < tail_serial; i++) random_cycle(0, 0);
    quiet(4);
    if (head_serial != tail_serial)
      fail($sformatf("%0d stores never drained", tail_serial - head_serial));
    $display(
        "tb_store_queue: %0d cycles, %0d loads checked, %0d bytes forwarded, %0d waits, %0d atomic holds, %0d completions",
        cycle, checked_loads, forwarded_bytes, waited_loads, held_loads, completions);
    $display(
        "tb_store_queue: %0d fence completions merged, %0d commits, %0d drains and %0d LR and AMO reads counted",
        fence_completions, counted_commits, counted_drains, counted_reads);
    $display("tb_store_queue: %0d atomic head cycles checked, %0d atomics done, %0d flushed",
             atomic_heads_checked, atomics_done, atomics_flushed);
    if (checked_loads < 1000 || forwarded_bytes < 1000 || waited_loads < 50 || held_loads < 5 ||
        fence_completions < 100 || counted_commits < 1000 || counted_drains < 1000 ||
        counted_reads < 20 ||
        atomic_heads_checked < 200 || atomics_done < 50 || atomics_flushed < 3) begin
      fail("random traffic too thin to mean anything");
    end
    if (errors != 0) $fatal(1, "tb_store_queue: %0d errors", errors);
    $display("tb_store_queue: PASS");
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
