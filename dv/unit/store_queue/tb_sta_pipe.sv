// Store-address pipe: LR, SC and AMO permissions, alignment faults and causes,
// and stores parked on TLB misses

// Testbench helpers take whole structs and use part of them
// verilator lint_off UNUSEDSIGNAL
module tb_sta_pipe;
  import sp_lsu_pkg::*;

  logic clk;
  logic rst_n;
  logic issue_valid;
  logic issue_ready;
  logic [SQ_IDX_W-1:0] issue_idx;
  xdata_t issue_base;
  mem_size_e rd_size;
  mem_kind_e rd_kind;
  age_t rd_age;
  xlate_ctrl_t xlate;
  tlb_req_t tlb_req;
  tlb_rsp_t tlb_rsp;
  sq_addr_t sq_addr;
  viol_search_t viol_search;
  logic done_valid;
  logic [SQ_IDX_W-1:0] done_idx;
  logic flush_valid;
  age_t flush_age;
  logic [PTW_SLOTS-1:0] walk_busy;
  logic [PTW_ID_W:0] walk_keep_load;
  logic [PTW_ID_W:0] walk_keep_store;

  // Store queue contents the pipe reads at issue
  mem_size_e st_size[SQ_MAX];
  mem_kind_e st_kind[SQ_MAX];
  age_t st_age[SQ_MAX];
  bit table_reads;

  always_comb begin
    if (table_reads) begin
      rd_size = st_size[issue_idx];
      rd_kind = st_kind[issue_idx];
      rd_age  = st_age[issue_idx];
    end else begin
      rd_size = op_size;
      rd_kind = op_kind;
      rd_age  = op_age;
    end
  end

  mem_size_e op_size;
  mem_kind_e op_kind;
  age_t op_age;

  sp_sta_pipe u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_issue_valid  (issue_valid),
      .o_issue_ready  (issue_ready),
      .i_issue_sq_idx (issue_idx),
      .i_issue_base   (issue_base),
      .i_issue_offset (12'd0),
      .o_sq_rd_idx    (),
      .i_sq_rd_size   (rd_size),
      .i_sq_rd_kind   (rd_kind),
      .i_sq_rd_age    (rd_age),
      .i_sq_head      ('0),
      .i_xlate        (xlate),
      .i_flush_valid  (flush_valid),
      .i_flush_age    (flush_age),
      .o_tlb_req      (tlb_req),
      .i_tlb_rsp      (tlb_rsp),
      .i_tlb_miss_busy(walk_busy),
      .o_walk_keep_load (walk_keep_load),
      .o_walk_keep_store(walk_keep_store),
      .o_sq_addr      (sq_addr),
      .o_viol_search  (viol_search),
      .o_done_valid   (done_valid),
      .o_done_idx     (done_idx)
  );

  // TLB. Without the walk model every lookup hits with the physical page
  // equal to the virtual one. With it, pages below 256 hit once mapped, and
  // a miss merges into a walk of its page or opens one of four walk slots,
  // while more slots are free than the pipe asks to keep.
  localparam longint unsigned PPN_STEP = 64'h300;

  bit model_on;
  bit mapped[256];
  logic [7:0] walk_vpn[PTW_SLOTS];
  int walks_started;
  int lookup_vpn;
  int merge_slot;
  int free_slot;
  int free_count;

  always_comb begin
    lookup_vpn = int'(tlb_req.va[PAGE_OFF_W+:8]);
    merge_slot = -1;
    free_slot  = -1;
    free_count = 0;
    for (int s = PTW_SLOTS - 1; s >= 0; s--) begin
      if (walk_busy[s] && walk_vpn[s] == 8'(lookup_vpn)) merge_slot = s;
      if (!walk_busy[s]) free_slot = s;
      if (!walk_busy[s]) free_count++;
    end
    tlb_rsp = '0;
    if (!model_on || !(xlate.en && xlate.priv != PRIV_M)) begin
      tlb_rsp.hit = 1'b1;
      tlb_rsp.ppn = PPN_W'(tlb_req.va[VA_W-1:PAGE_OFF_W]);
    end else if (tlb_req.valid) begin
      if (mapped[lookup_vpn]) begin
        tlb_rsp.hit = 1'b1;
        tlb_rsp.ppn = PPN_W'(longint'(lookup_vpn) + PPN_STEP);
      end else begin
        tlb_rsp.miss = 1'b1;
        if (merge_slot >= 0) begin
          tlb_rsp.miss_id = ptw_id_t'(merge_slot);
        end else if (free_slot >= 0 && free_count > int'(walk_keep_store)) begin
          tlb_rsp.miss_id = ptw_id_t'(free_slot);
        end else begin
          tlb_rsp.miss_full = 1'b1;
        end
      end
    end
  end

  int lookups_of[256];

  initial forever begin
    @(posedge clk);
    if (rst_n && model_on && tlb_req.valid) lookups_of[lookup_vpn]++;
    if (rst_n && model_on && tlb_req.valid && tlb_rsp.miss && !tlb_rsp.miss_full &&
        merge_slot < 0) begin
      walk_busy[tlb_rsp.miss_id] <= 1'b1;
      walk_vpn[tlb_rsp.miss_id]  <= 8'(lookup_vpn);
      walks_started++;
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int cases;

  task automatic fail(string message);
    errors++;
    $display("ERROR: %s", message);
  endtask

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Events of one op, collected while it goes down the pipe
  int writes;
  int searches;
  int dones;
  int lookups;
  bit lookup_store;
  sq_addr_t first_write;

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && sq_addr.valid) begin
        if (writes == 0) first_write = sq_addr;
        writes++;
      end
      if (rst_n && viol_search.valid) searches++;
      if (rst_n && done_valid) dones++;
      if (rst_n && tlb_req.valid) begin
        lookups++;
        lookup_store = tlb_req.store;
      end
    end
  end

  // Issue one op and check what the store queue and the TLB saw
  task automatic run_op(string tag, mem_kind_e kind, mem_size_e size, longint addr, bit want_fault,
                        cause_e want_cause, int want_writes);
    writes = 0;
    searches = 0;
    dones = 0;
    lookups = 0;
    while (!issue_ready) step();
    issue_valid = 1'b1;
    issue_idx = SQ_IDX_W'(5);
    issue_base = xdata_t'(addr);
    op_kind = kind;
    op_size = size;
    op_age = age_t'(cases);
    step();
    issue_valid = 1'b0;
    repeat (8) step();
    if (writes != want_writes)
      fail($sformatf("%s: %0d address writes, expected %0d", tag, writes, want_writes));
    if (dones != 1) fail($sformatf("%s: %0d search-done reports", tag, dones));
    if (first_write.fault !== want_fault) begin
      fail($sformatf("%s: fault %0b, expected %0b", tag, first_write.fault, want_fault));
    end
    if (want_fault) begin
      if (first_write.cause !== want_cause) begin
        fail($sformatf("%s: cause %0d, expected %0d", tag, first_write.cause, want_cause));
      end
      if (longint'(first_write.va) != (addr & ((64'd1 << VA_W) - 1)))
        fail($sformatf("%s: tval", tag));
      if (searches != 0) fail($sformatf("%s: a faulting op searched the load queue", tag));
    end else begin
      if (lookups != want_writes) fail($sformatf("%s: %0d lookups", tag, lookups));
      if (lookup_store !== (kind != KIND_LR)) begin
        fail($sformatf("%s: lookup with store %0b", tag, lookup_store));
      end
      if (first_write.split !== (want_writes == 2)) fail($sformatf("%s: split flag", tag));
      if (searches != want_writes) fail($sformatf("%s: %0d searches", tag, searches));
    end
    cases++;
  endtask

  //--------------------------------------------------------------------
  // Parking
  //--------------------------------------------------------------------

  int cycle;
  int st_writes[SQ_MAX][2];
  word_addr_t st_word[SQ_MAX][2];
  int st_dones[SQ_MAX];
  int st_done_cycle[SQ_MAX];
  int st_accept_cycle[SQ_MAX];

  initial forever begin
    @(posedge clk);
    cycle++;
    if (cycle > 200000) $fatal(1, "tb_sta_pipe: watchdog after %0d cycles, %0d cases done", cycle, cases);
  end

  initial forever begin
    @(negedge clk);
    if (rst_n && model_on && sq_addr.valid) begin
      st_writes[sq_addr.sq_idx][sq_addr.half]++;
      st_word[sq_addr.sq_idx][sq_addr.half] = sq_addr.word_addr;
      if (st_writes[sq_addr.sq_idx][sq_addr.half] > 1)
        fail($sformatf("store %0d half %0d written twice", sq_addr.sq_idx, sq_addr.half));
    end
    if (rst_n && model_on && done_valid) begin
      st_dones[done_idx]++;
      st_done_cycle[done_idx] = cycle;
      if (st_dones[done_idx] > 1) fail($sformatf("store %0d done twice", done_idx));
    end
  end

  function automatic longint unsigned page(int vpn);
    return longint'(vpn) << PAGE_OFF_W;
  endfunction

  function automatic word_addr_t phys_word(longint unsigned va);
    return word_addr_t'(((longint'(va >> PAGE_OFF_W) + PPN_STEP) << (PAGE_OFF_W - 3)) |
                        ((va & 64'hfff) >> 3));
  endfunction

  // Clears the events and walks of the last case
  task automatic park_begin(string tag);
    for (int i = 0; i < SQ_MAX; i++) begin
      st_writes[i][0] = 0;
      st_writes[i][1] = 0;
      st_dones[i] = 0;
      st_done_cycle[i] = -1;
      st_accept_cycle[i] = -1;
    end
    for (int v = 0; v < 256; v++) begin
      mapped[v] = v < 16;
      lookups_of[v] = 0;
    end
    walks_started = 0;
    $display("tb_sta_pipe: %s", tag);
  endtask

  // One store address from the core, waiting for ready
  task automatic issue(int idx, longint unsigned addr, mem_size_e size, int age);
    bit fire;
    st_size[idx] = size;
    st_kind[idx] = KIND_STORE;
    st_age[idx] = age_t'(age);
    issue_valid = 1'b1;
    issue_idx = SQ_IDX_W'(idx);
    issue_base = xdata_t'(addr);
    do begin
      fire = issue_ready;
      step();
    end while (!fire);
    st_accept_cycle[idx] = cycle;
    issue_valid = 1'b0;
  endtask

  function automatic int walk_of(int vpn);
    for (int s = 0; s < PTW_SLOTS; s++) begin
      if (walk_busy[s] && walk_vpn[s] == 8'(vpn)) return s;
    end
    return -1;
  endfunction

  // A walk ends with the page installed, or is discarded as an invalidation
  // does, so its waiters walk again
  task automatic end_walk(int vpn, bit install);
    int s = walk_of(vpn);
    if (s < 0) begin
      fail($sformatf("no walk of page %0d to end", vpn));
      return;
    end
    if (install) mapped[vpn] = 1'b1;
    walk_busy[s] = 1'b0;
    step();
  endtask

  task automatic flush(int age);
    flush_valid = 1'b1;
    flush_age = age_t'(age);
    step();
    flush_valid = 1'b0;
  endtask

  task automatic expect_done(string tag, int idx, longint unsigned addr, bit split);
    if (st_dones[idx] != 1) fail($sformatf("%s: store %0d done %0d times", tag, idx, st_dones[idx]));
    if (st_writes[idx][0] != 1)
      fail($sformatf("%s: store %0d half 0 written %0d times", tag, idx, st_writes[idx][0]));
    else if (st_word[idx][0] != phys_word(addr))
      fail($sformatf("%s: store %0d half 0 word 0x%0h, expected 0x%0h", tag, idx, st_word[idx][0],
                     phys_word(addr)));
    if (split && st_writes[idx][1] != 1)
      fail($sformatf("%s: store %0d half 1 written %0d times", tag, idx, st_writes[idx][1]));
    else if (split && st_word[idx][1] != phys_word((addr | 64'h7) + 1))
      fail($sformatf("%s: store %0d half 1 word 0x%0h", tag, idx, st_word[idx][1]));
    if (!split && st_writes[idx][1] != 0) fail($sformatf("%s: store %0d split", tag, idx));
  endtask

  task automatic expect_none(string tag, int idx);
    if (st_dones[idx] != 0 || st_writes[idx][0] != 0 || st_writes[idx][1] != 0)
      fail($sformatf("%s: store %0d wrote its address", tag, idx));
  endtask

  // Stores to mapped pages resolve while an older one waits for its walk
  task automatic park_pass();
    park_begin("stores pass a parked store");
    issue(1, page(40) + 8, SIZE_D, 10);
    for (int k = 0; k < 6; k++) issue(2 + k, page(k) + 8 * longint'(k), SIZE_D, 11 + k);
    for (int k = 0; k < 5; k++) begin
      if (st_accept_cycle[3+k] != st_accept_cycle[2+k] + 1)
        fail($sformatf("pass: store %0d taken in cycle %0d after %0d", 3 + k,
                       st_accept_cycle[3+k], st_accept_cycle[2+k]));
    end
    if (st_accept_cycle[2] > st_accept_cycle[1] + 2) fail("pass: the miss held the issue port");
    repeat (6) step();
    for (int k = 0; k < 6; k++) expect_done("pass", 2 + k, page(k) + 8 * longint'(k), 0);
    expect_none("pass before the walk", 1);
    repeat (100) step();
    expect_none("pass during the walk", 1);
    if (lookups_of[40] != 1)
      fail($sformatf("pass: %0d lookups of the missing page during its walk", lookups_of[40]));
    end_walk(40, 1);
    repeat (8) step();
    expect_done("pass", 1, page(40) + 8, 0);
    if (walks_started != 1) fail($sformatf("pass: %0d walks", walks_started));
    cases++;
  endtask

  // Four parked stores fill the slots, and a fifth that misses waits at the port
  task automatic park_full();
    park_begin("every slot parked and one more miss");
    for (int k = 0; k < PTW_SLOTS; k++) issue(1 + k, page(50 + k) + 16, SIZE_W, 20 + k);
    repeat (4) step();
    if (issue_ready) fail("full: issue ready with every slot parked");
    fork
      issue(9, page(60) + 24, SIZE_D, 30);
    join_none
    repeat (50) step();
    if (st_accept_cycle[9] >= 0) fail("full: fifth store taken with every slot parked");
    if (walks_started != PTW_SLOTS) fail($sformatf("full: %0d walks", walks_started));

    // The second walk ends first
    end_walk(51, 1);
    repeat (10) step();
    expect_done("full", 2, page(51) + 16, 0);
    for (int k = 0; k < PTW_SLOTS; k++) if (k != 1) expect_none("full", 1 + k);
    if (st_accept_cycle[9] < 0) fail("full: fifth store not taken after a slot freed");
    wait fork;
    repeat (4) step();
    expect_none("full, fifth parked", 9);
    end_walk(60, 1);
    end_walk(50, 1);
    end_walk(52, 1);
    end_walk(53, 1);
    repeat (12) step();
    for (int k = 0; k < PTW_SLOTS; k++) expect_done("full", 1 + k, page(50 + k) + 16, 0);
    expect_done("full", 9, page(60) + 24, 0);
    cases++;
  endtask

  // Walk slots all taken by others: the store waits for any walk to end
  task automatic park_no_walk();
    park_begin("no walk slot free");
    for (int s = 0; s < PTW_SLOTS; s++) begin
      walk_busy[s] = 1'b1;
      walk_vpn[s]  = 8'(200 + s);
    end
    issue(1, page(70), SIZE_D, 40);
    issue(2, page(3) + 8, SIZE_D, 41);
    repeat (20) step();
    expect_none("no walk", 1);
    expect_done("no walk", 2, page(3) + 8, 0);
    if (walks_started != 0) fail("no walk: a walk opened with every slot busy");
    end_walk(202, 0);
    repeat (10) step();
    if (walks_started != 1) fail($sformatf("no walk: %0d walks after a slot freed", walks_started));
    end_walk(70, 1);
    repeat (8) step();
    expect_done("no walk", 1, page(70), 0);
    for (int s = 0; s < PTW_SLOTS; s++) walk_busy[s] = 1'b0;
    step();
    cases++;
  endtask

  // A flush removes parked stores by age, and their slots take new stores
  task automatic park_flush();
    park_begin("flush of parked stores");
    issue(1, page(80), SIZE_D, 50);
    issue(2, page(81), SIZE_D, 51);
    issue(3, page(82), SIZE_D, 52);
    issue(4, page(83), SIZE_D, 53);
    repeat (6) step();
    flush(51);
    end_walk(80, 1);
    end_walk(81, 1);
    end_walk(82, 1);
    end_walk(83, 1);
    repeat (10) step();
    expect_done("flush", 1, page(80), 0);
    expect_none("flush", 2);
    expect_none("flush", 3);
    expect_none("flush", 4);
    park_begin("slots free after a flush");
    for (int k = 0; k < PTW_SLOTS; k++) issue(5 + k, page(90 + k), SIZE_D, 60 + k);
    repeat (6) step();
    if (issue_ready) fail("flush: issue ready with every slot parked again");
    for (int k = 0; k < PTW_SLOTS; k++) end_walk(90 + k, 1);
    repeat (10) step();
    for (int k = 0; k < PTW_SLOTS; k++) expect_done("flush", 5 + k, page(90 + k), 0);

    // A flush in the cycle a parked store comes back
    park_begin("flush as a parked store returns");
    issue(1, page(100), SIZE_D, 70);
    repeat (4) step();
    end_walk(100, 1);
    flush(70);
    repeat (10) step();
    expect_none("flush on return", 1);
    cases++;
  endtask

  // An invalidation discards the walk: the store walks again
  task automatic park_discard();
    park_begin("walk discarded under a parked store");
    issue(1, page(110) + 32, SIZE_D, 80);
    issue(2, page(111) + 32, SIZE_D, 81);
    repeat (6) step();
    end_walk(110, 0);
    repeat (8) step();
    expect_none("discard", 1);
    if (walks_started != 3) fail($sformatf("discard: %0d walks, expected 3", walks_started));
    if (walk_of(110) < 0) fail("discard: no new walk of the page");
    end_walk(110, 1);
    end_walk(111, 1);
    repeat (10) step();
    expect_done("discard", 1, page(110) + 32, 0);
    expect_done("discard", 2, page(111) + 32, 0);
    cases++;
  endtask

  // Split stores whose second or first half misses
  task automatic park_split();
    park_begin("split store, second half misses");
    mapped[121] = 1'b0;
    mapped[120] = 1'b1;
    issue(1, page(121) - 4, SIZE_D, 90);
    issue(2, page(2) + 8, SIZE_D, 91);
    repeat (10) step();
    if (st_writes[1][0] != 1 || st_writes[1][1] != 0 || st_dones[1] != 0)
      fail("split: first half not written alone during the walk");
    expect_done("split", 2, page(2) + 8, 0);
    end_walk(121, 1);
    repeat (10) step();
    expect_done("split", 1, page(121) - 4, 1);

    park_begin("split store, first half misses");
    mapped[130] = 1'b0;
    mapped[131] = 1'b1;
    issue(1, page(131) - 2, SIZE_W, 100);
    issue(2, page(2) + 16, SIZE_D, 101);
    repeat (10) step();
    expect_none("split first", 1);
    expect_done("split first", 2, page(2) + 16, 0);
    end_walk(130, 1);
    repeat (10) step();
    expect_done("split first", 1, page(131) - 2, 1);

    park_begin("split store, both halves miss");
    mapped[140] = 1'b0;
    mapped[141] = 1'b0;
    issue(1, page(141) - 1, SIZE_H, 110);
    repeat (8) step();
    end_walk(140, 1);
    repeat (8) step();
    if (st_writes[1][0] != 1 || st_dones[1] != 0) fail("split both: first half after its walk");
    end_walk(141, 1);
    repeat (8) step();
    expect_done("split both", 1, page(141) - 1, 1);
    cases++;
  endtask

  bit walks_on;

  // Ends some walks at random, a few of them discarded
  task automatic random_walks(int one_in);
    for (int v = 150; v < 160; v++) begin
      if (walk_of(v) >= 0 && $urandom_range(0, one_in - 1) == 0) end_walk(v, $urandom_range(0, 4) != 0);
    end
  endtask

  // A stream of stores over ten pages that miss at random
  task automatic park_random();
    int idx = 1;
    int age = 200;
    longint unsigned addr[SQ_MAX];
    bit split[SQ_MAX];
    park_begin("random stream");
    walks_on = 1'b1;
    fork
      while (walks_on) begin
        random_walks(8);
        step();
      end
    join_none
    for (int n = 0; n < 400; n++) begin
      int vpn = $urandom_range(0, 3) == 0 ? 150 + $urandom_range(0, 9) : $urandom_range(0, 15);
      mem_size_e size = mem_size_e'($urandom_range(0, 3));
      longint unsigned offset = longint'($urandom_range(0, 4088));
      int waited = 0;
      if ($urandom_range(0, 2) != 0) offset &= ~((64'd1 << size) - 1);

      // An index is reused once its last store is done
      while (st_accept_cycle[idx] >= 0 && st_dones[idx] == 0 && waited < 2000) begin
        step();
        waited++;
      end
      if (st_accept_cycle[idx] >= 0) expect_done("random", idx, addr[idx], split[idx]);
      st_writes[idx][0] = 0;
      st_writes[idx][1] = 0;
      st_dones[idx] = 0;
      addr[idx] = page(vpn) + offset;
      split[idx] = (offset % 8) + (64'd1 << size) > 8;
      issue(idx, addr[idx], size, age);
      age = (age + 1) % 512;
      if ($urandom_range(0, 40) == 0) for (int v = 150; v < 160; v++) mapped[v] = 1'b0;
      idx = idx % (SQ_MAX - 1) + 1;
    end
    repeat (300) step();
    walks_on = 1'b0;
    wait fork;
    for (int i = 1; i < SQ_MAX; i++) begin
      if (st_accept_cycle[i] >= 0) expect_done("random", i, addr[i], split[i]);
    end
    cases++;
  endtask

  initial begin
    errors = 0;
    cases = 0;
    issue_valid = 1'b0;
    issue_idx = '0;
    issue_base = '0;
    op_kind = KIND_STORE;
    op_size = SIZE_D;
    op_age = '0;
    table_reads = 1'b0;
    model_on = 1'b0;
    walk_busy = '0;
    flush_valid = 1'b0;
    flush_age = '0;
    xlate = '0;
    rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    step();
    // Aligned ops look up their own permission and never split
    run_op("LR word", KIND_LR, SIZE_W, 64'h1004, 0, CAUSE_LD_ACCESS, 1);
    run_op("LR doubleword", KIND_LR, SIZE_D, 64'h1008, 0, CAUSE_LD_ACCESS, 1);
    run_op("SC word", KIND_SC, SIZE_W, 64'h1004, 0, CAUSE_ST_ACCESS, 1);
    run_op("AMO doubleword", KIND_AMO, SIZE_D, 64'h1010, 0, CAUSE_ST_ACCESS, 1);
    run_op("store crossing", KIND_STORE, SIZE_D, 64'h1004, 0, CAUSE_ST_ACCESS, 2);

    // Misaligned ops fault whole, crossing an 8-byte boundary or not
    run_op("LR misaligned", KIND_LR, SIZE_W, 64'h1002, 1, CAUSE_LD_MISALIGNED, 1);
    run_op("LR crossing", KIND_LR, SIZE_D, 64'h1004, 1, CAUSE_LD_MISALIGNED, 1);
    run_op("SC misaligned", KIND_SC, SIZE_W, 64'h1001, 1, CAUSE_ST_MISALIGNED, 1);
    run_op("AMO crossing", KIND_AMO, SIZE_W, 64'h1006, 1, CAUSE_ST_MISALIGNED, 1);

    // Out-of-range addresses: access faults with translation off
    run_op("LR out of range", KIND_LR, SIZE_D, 64'h100_0000_0000, 1, CAUSE_LD_ACCESS, 1);
    run_op("SC out of range", KIND_SC, SIZE_D, 64'h100_0000_0000, 1, CAUSE_ST_ACCESS, 1);

    // and page faults with it on
    xlate.en   = 1'b1;
    xlate.priv = PRIV_S;
    run_op("LR not canonical", KIND_LR, SIZE_D, 64'h0000_0080_0000_0000, 1, CAUSE_LD_PAGE, 1);
    run_op("AMO not canonical", KIND_AMO, SIZE_D, 64'h0000_0080_0000_0000, 1, CAUSE_ST_PAGE, 1);
    run_op("LR translated", KIND_LR, SIZE_W, 64'h2000, 0, CAUSE_LD_PAGE, 1);

    // Parking, with the walk model and stores read from the queue table
    model_on = 1'b1;
    table_reads = 1'b1;
    park_pass();
    park_full();
    park_no_walk();
    park_flush();
    park_discard();
    park_split();
    park_random();

    $display("tb_sta_pipe: %0d cases", cases);
    if (errors != 0) $fatal(1, "tb_sta_pipe: %0d errors", errors);
    $display("tb_sta_pipe: PASS");
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
