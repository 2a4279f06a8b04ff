// Store drain testbench: release order and same-address order against a model of committed stores

// Testbench helpers take whole integers and structs and use part of them
// verilator lint_off UNUSEDSIGNAL
module tb_store_drain;
  import sp_lsu_pkg::*;

  parameter int unsigned WC_ENTRIES = 8;
  parameter int unsigned RANDOM_STORES = 6000;

  localparam int LINES = 4;
  localparam longint LINE_BASE = 64'h1000;
  localparam int WRITE_LATENCY = 3;
  localparam int DONE_LATENCY = 2;
  localparam int FILL_CYCLES = 40;
  localparam int WATCHDOG_CYCLES = 400000;

  //--------------------------------------------------------------------
  // DUT
  //--------------------------------------------------------------------

  logic clk;
  logic rst_n;
  drain_store_t [1:0] store;
  logic [1:0] store_ready;
  drain_slot_t [1:0] store_slot;
  drain_req_t dc_req;
  logic dc_ready;
  drain_rsp_t dc_rsp;
  logic done_valid;
  wc_id_t done_id;
  own_req_t own_req;
  logic own_ack;
  fb_id_t own_fb_id;
  logic [FB_MAX-1:0] fb_busy;
  logic [WC_MAX-1:0] wc_done;

  sp_store_drain #(
      .WC_ENTRIES(WC_ENTRIES)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_store        (store),
      .o_store_ready  (store_ready),
      .o_store_slot   (store_slot),
      .o_dc_req       (dc_req),
      .i_dc_ready     (dc_ready),
      .i_dc_rsp       (dc_rsp),
      .i_dc_done_valid(done_valid),
      .i_dc_done_id   (done_id),
      .o_own_req      (own_req),
      .i_own_ack      (own_ack),
      .i_own_fb_id    (own_fb_id),
      .i_fb_busy      (fb_busy),
      .o_wc_done      (wc_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  //--------------------------------------------------------------------
  // Model: committed stores in program order, lines and the line pipe
  //--------------------------------------------------------------------

  typedef struct {
    int        line;
    int        word;
    bit [7:0]  mask;
    bit [63:0] data;
    bit        release_store;
    int        take_cycle;
    int        wc;
    int        visible_cycle;
  } store_t;

  store_t st[$];
  int next_store;  // next store to present
  int cycle;
  int errors;

  // Lines: held in M, or absent until a fill finishes
  bit line_owned[LINES];
  int fill_end[FB_MAX];
  int fill_line[FB_MAX];

  // Stores in each write-combine entry since it was last freed
  int wc_stores[WC_MAX][$];
  bit wc_written[WC_MAX];

  // Line pipe: requests in flight with the cycle of their answer
  typedef struct {
    int         wc;
    int         answer_cycle;
    line_addr_t line;
    line_mask_t mask;
    line_data_t data;
  } flight_t;

  flight_t flight[$];
  int done_at[WC_MAX];

  // Last writer of every byte of every line, for same-address order
  int byte_writer[LINES][LINE_BYTES];

  int writes;
  int fills;
  int releases_written;
  int merged_into_release;

  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic line_addr_t line_addr(int line);
    return line_addr_t'((LINE_BASE >> LINE_OFF_W) + longint'(line));
  endfunction

  function automatic int line_index(line_addr_t line);
    return int'(line - line_addr_t'(LINE_BASE >> LINE_OFF_W));
  endfunction

  function automatic int add_store(int line, int word, bit [7:0] mask, bit release_store);
    store_t s;
    s.line = line;
    s.word = word;
    s.mask = mask;
    s.data = {$urandom(), $urandom()};
    s.release_store = release_store;
    s.take_cycle = -1;
    s.wc = -1;
    s.visible_cycle = -1;
    st.push_back(s);
    return st.size() - 1;
  endfunction

  //--------------------------------------------------------------------
  // Checks at the write point of an entry
  //--------------------------------------------------------------------

  task automatic check_write(int wc, line_addr_t line, line_mask_t mask, line_data_t data);
    line_mask_t expect_mask;
    int youngest[LINE_BYTES];
    int line_id;
    expect_mask = '0;
    line_id = line_index(line);
    foreach (youngest[b]) youngest[b] = -1;
    if (wc_written[wc]) fail($sformatf("entry %0d written twice", wc));
    wc_written[wc] = 1;
    foreach (wc_stores[wc][i]) begin
      int s;
      s = wc_stores[wc][i];
      if (st[s].line != line_id) fail($sformatf("store %0d in an entry of another line", s));
      for (int b = 0; b < 8; b++) begin
        if (st[s].mask[b]) begin
          expect_mask[8*st[s].word+b] = 1'b1;
          if (youngest[8*st[s].word+b] < s) youngest[8*st[s].word+b] = s;
        end
      end
    end
    if (mask !== expect_mask)
      fail($sformatf("entry %0d mask %h, expected %h", wc, mask, expect_mask));

    // Same address: the youngest store of each byte, never older than the last writer
    for (int b = 0; b < LINE_BYTES; b++) begin
      int s;
      s = youngest[b];
      if (s < 0) continue;
      if (data[8*b+:8] !== st[s].data[8*(b%8)+:8])
        fail($sformatf("entry %0d byte %0d data", wc, b));
      if (byte_writer[line_id][b] > s) begin
        fail($sformatf(
             "byte %0d of line %0d: store %0d written after younger store %0d",
             b,
             line_id,
             s,
             byte_writer[line_id][b]
             ));
      end
      byte_writer[line_id][b] = s;
    end

    // Release order: everything before the latest release at or before each
    // store of the entry is already visible
    foreach (wc_stores[wc][i]) begin
      int s;
      int rel;
      s   = wc_stores[wc][i];
      rel = -1;
      for (int r = s; r >= 0; r--) begin
        if (st[r].release_store) begin
          rel = r;
          break;
        end
      end
      for (int o = 0; o < rel; o++) begin
        if (st[o].visible_cycle < 0) begin
          fail($sformatf("store %0d written before store %0d, older than release %0d", s, o, rel));
        end
      end
      if (st[s].release_store) releases_written++;
      foreach (wc_stores[wc][j]) begin
        if (wc_stores[wc][j] == rel && rel != s) merged_into_release++;
      end
    end
    foreach (wc_stores[wc][i]) st[wc_stores[wc][i]].visible_cycle = cycle;
    writes++;
  endtask

  //--------------------------------------------------------------------
  // One cycle: drive after the rising edge, check and update at the falling edge
  //--------------------------------------------------------------------

  bit store_gap;
  int ready_percent;

  task automatic drive();
    store = '0;
    for (int k = 0; k < 2; k++) begin
      int s;
      s = next_store + k;
      if (s < st.size() && !store_gap && (k == 0 || store[0].valid)) begin
        store[k].valid = 1'b1;
        store[k].sq_idx = SQ_IDX_W'(s % SQ_MAX);
        store[k].release_store = st[s].release_store;
        store[k].split = 1'b0;
        store[k].word_addr0 = {line_addr(st[s].line), 3'(st[s].word)};
        store[k].mask0 = st[s].mask;
        store[k].data0 = st[s].data;
      end
    end
    dc_ready = $urandom_range(0, 99) < ready_percent;

    // Line pipe answers
    dc_rsp   = '0;
    if (flight.size() > 0 && flight[0].answer_cycle <= cycle) begin
      dc_rsp.valid = 1'b1;
      dc_rsp.wc_id = wc_id_t'(flight[0].wc);
      dc_rsp.result = line_owned[line_index(flight[0].line)] ? DRAIN_WRITTEN : DRAIN_NEED_GETM;
      dc_rsp.way = '0;
    end
    done_valid = 1'b0;
    done_id = '0;
    for (int w = 0; w < int'(WC_ENTRIES); w++) begin
      if (done_at[w] >= 0 && done_at[w] <= cycle) begin
        done_valid = 1'b1;
        done_id = wc_id_t'(w);
        break;
      end
    end

    // One fill buffer per missing line, acknowledged at once
    own_ack   = 1'b1;
    own_fb_id = '0;
    for (int f = 0; f < FB_MAX; f++) begin
      if (fill_end[f] < 0) begin
        own_fb_id = fb_id_t'(f);
        break;
      end
    end
    for (int f = 0; f < FB_MAX; f++) fb_busy[f] = fill_end[f] >= 0;
  endtask

  task automatic check_and_update();
    // Entries freed, which stores of this cycle may already take again
    if (done_valid) begin
      if (!wc_done[done_id]) fail("drained entry not reported");
      wc_stores[done_id].delete();
      wc_written[done_id] = 0;
      done_at[done_id] = -1;
    end
    if (!done_valid && wc_done != '0) fail("drained entry reported without an answer");

    // Stores taken
    for (int k = 0; k < 2; k++) begin
      if (store[k].valid && store_ready[k]) begin
        int s;
        int wc;
        s  = next_store;
        wc = int'(store_slot[k].wc0);
        if (wc >= int'(WC_ENTRIES)) fail("slot out of range");
        if (wc_written[wc] && wc_stores[wc].size() > 0) fail("merge into a written entry");
        st[s].take_cycle = cycle;
        st[s].wc = wc;
        wc_stores[wc].push_back(s);
        next_store++;
      end
    end
    if (store_ready[1] && !store_ready[0]) fail("second store taken without the first");

    // Answers of the line pipe
    if (dc_rsp.valid) begin
      flight_t f;
      f = flight.pop_front();
      if (dc_rsp.result == DRAIN_WRITTEN) begin
        check_write(f.wc, f.line, f.mask, f.data);
        done_at[f.wc] = cycle + DONE_LATENCY;
      end else begin
        if (!own_req.valid || own_req.line !== f.line || own_req.upgrade) fail("ownership request");
        if (fill_end[own_fb_id] < 0) begin
          fill_end[own_fb_id]  = cycle + FILL_CYCLES;
          fill_line[own_fb_id] = line_index(f.line);
          fills++;
        end
      end
    end else if (own_req.valid) begin
      fail("ownership request without an answer");
    end


    // Fills finish: the line is owned from the next cycle
    for (int f = 0; f < FB_MAX; f++) begin
      if (fill_end[f] >= 0 && fill_end[f] <= cycle) begin
        line_owned[fill_line[f]] = 1;
        fill_end[f] = -1;
      end
    end

    // Requests the line pipe takes
    if (dc_req.valid && dc_ready) begin
      flight_t f;
      f.wc = int'(dc_req.wc_id);
      f.answer_cycle = cycle + WRITE_LATENCY;
      f.line = dc_req.line;
      f.mask = dc_req.mask;
      f.data = dc_req.data;
      flight.push_back(f);
    end
  endtask

  task automatic tick();
    @(posedge clk);
    #1;
    drive();
    @(negedge clk);
    check_and_update();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  endtask

  // Run until every store presented so far is visible
  task automatic settle(int limit);
    int start;
    start = cycle;
    while (cycle - start < limit) begin
      bit all;
      all = next_store == st.size();
      foreach (st[s]) if (st[s].visible_cycle < 0) all = 0;
      if (all && flight.size() == 0) break;
      tick();
    end
    foreach (st[s]) begin
      if (st[s].visible_cycle < 0) fail($sformatf("store %0d never written", s));
    end
  endtask

  //--------------------------------------------------------------------
  // Directed cases
  //--------------------------------------------------------------------

  // An older store to an absent line, a release, and a younger store to a
  // line held in M: the younger store waits for the fill
  task automatic directed_miss_then_release();
    int older;
    int rel;
    int younger;
    line_owned[0] = 0;
    line_owned[1] = 1;
    line_owned[2] = 1;
    older = add_store(0, 0, 8'hff, 0);
    rel = add_store(2, 0, 8'h0f, 1);
    younger = add_store(1, 3, 8'hf0, 0);
    settle(2000);
    if (st[younger].visible_cycle <= st[older].visible_cycle) begin
      fail("younger store visible before the store missing in L1");
    end
    if (st[rel].visible_cycle <= st[older].visible_cycle) fail("release before its predecessor");
    $display("miss then release: older %0d, release %0d, younger %0d", st[older].visible_cycle,
             st[rel].visible_cycle, st[younger].visible_cycle);
  endtask

  // Stores beside a release merge into its entry, but the release does not
  // merge into the older entry of its line
  task automatic directed_merge_beside_release();
    int before_rel;
    int rel;
    int after_rel;
    int same_word;
    line_owned[3] = 1;
    store_gap = 1;
    before_rel = add_store(3, 0, 8'hff, 0);
    rel = add_store(3, 1, 8'hff, 1);
    after_rel = add_store(3, 2, 8'hff, 0);
    same_word = add_store(3, 0, 8'h0f, 0);
    tick();
    store_gap = 0;
    ready_percent = 0;
    for (int i = 0; i < 6; i++) tick();
    ready_percent = 100;
    settle(500);
    if (st[rel].wc == st[before_rel].wc) fail("release merged into an older entry");
    if (st[after_rel].wc != st[rel].wc) fail("store beside a release did not merge into its entry");
    if (st[same_word].visible_cycle <= st[before_rel].visible_cycle) fail("same word out of order");
  endtask

  // Same address on both sides of a release to another line
  task automatic directed_same_address_across_release();
    int first;
    int rel;
    int second;
    line_owned[0] = 0;
    line_owned[1] = 1;
    first = add_store(1, 5, 8'hff, 0);
    rel = add_store(0, 0, 8'h01, 1);
    second = add_store(1, 5, 8'h3c, 0);
    settle(2000);
    if (st[second].visible_cycle <= st[first].visible_cycle) fail("same address out of order");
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
    next_store = 0;
    writes = 0;
    fills = 0;
    releases_written = 0;
    merged_into_release = 0;
    store_gap = 0;
    ready_percent = 100;
    foreach (fill_end[f]) fill_end[f] = -1;
    foreach (done_at[w]) done_at[w] = -1;
    foreach (wc_written[w]) wc_written[w] = 0;
    foreach (byte_writer[l, b]) byte_writer[l][b] = -1;
    store = '0;
    dc_ready = 1'b0;
    dc_rsp = '0;
    done_valid = 1'b0;
    done_id = '0;
    own_ack = 1'b0;
    own_fb_id = '0;
    fb_busy = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    directed_miss_then_release();
    directed_merge_beside_release();
    directed_same_address_across_release();

    // Random: a few lines, some of them absent, one store in eight a release
    ready_percent = 70;
    for (int i = 0; i < int'(RANDOM_STORES); i++) begin
      int line;
      line = $urandom_range(0, LINES - 1);
      if ($urandom_range(0, 199) == 0) line_owned[line] = 0;
      void'(add_store(
          line, $urandom_range(0, 7), 8'($urandom_range(1, 255)), $urandom_range(0, 7) == 0
      ));
      if ($urandom_range(0, 2) == 0) tick();
      while (st.size() - next_store > 16) tick();
    end
    settle(20000);

    $display("tb_store_drain: %0d cycles, %0d stores, %0d entries written, %0d fills", cycle,
             st.size(), writes, fills);
    $display("tb_store_drain: %0d releases written, %0d stores merged into a release's entry",
             releases_written, merged_into_release);
    if (fills < 20 || releases_written < 200 || merged_into_release < 50) begin
      fail("traffic too thin to mean anything");
    end
    if (errors != 0) $fatal(1, "tb_store_drain: %0d errors", errors);
    $display("tb_store_drain: PASS");
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
