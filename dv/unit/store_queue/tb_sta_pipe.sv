// Store-address pipe: LR, SC and AMO permissions, alignment faults and causes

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
      .i_flush_valid  (1'b0),
      .i_flush_age    ('0),
      .o_tlb_req      (tlb_req),
      .i_tlb_rsp      (tlb_rsp),
      .i_tlb_miss_busy('0),
      .o_sq_addr      (sq_addr),
      .o_viol_search  (viol_search),
      .o_done_valid   (done_valid),
      .o_done_idx     (done_idx)
  );

  // Every lookup hits, with the physical page equal to the virtual one
  always_comb begin
    tlb_rsp = '0;
    tlb_rsp.hit = 1'b1;
    tlb_rsp.ppn = PPN_W'(tlb_req.va[VA_W-1:PAGE_OFF_W]);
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
    rd_kind = kind;
    rd_size = size;
    rd_age = age_t'(cases);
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

  initial begin
    errors = 0;
    cases = 0;
    issue_valid = 1'b0;
    issue_idx = '0;
    issue_base = '0;
    rd_kind = KIND_STORE;
    rd_size = SIZE_D;
    rd_age = '0;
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

    $display("tb_sta_pipe: %0d cases", cases);
    if (errors != 0) $fatal(1, "tb_sta_pipe: %0d errors", errors);
    $display("tb_sta_pipe: PASS");
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
