// Drain order and store-half accounting of the write-combine buffer
//
// Every port of this harness is a free choice. The harness presents committed
// stores the way the store queue does, plays the line pipe and the miss unit,
// and follows every accepted store half into its write-combine entry. It checks
// that same-line stores are written in program order, that every half is
// written exactly once, and that a half never merges into an entry older than
// the youngest live entry of its line. For releases it checks that no entry
// holding a release, or a store after one, is written while a half older than
// that release is unwritten, and that nothing at or after a release merges
// into an entry that holds a half older than it.
module sp_store_drain_formal
  import sp_lsu_pkg::*;
#(
    parameter int unsigned WC_ENTRIES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fresh committed stores, used whenever the store queue has nothing held
    input drain_store_t [1:0] i_fresh,
    input logic [LINE_OFF_W-1:0] i_watch,

    // Line pipe
    input logic                        i_dc_ready,
    input logic                        i_rsp_req,
    input logic          [WC_ID_W-1:0] i_rsp_entry,
    input drain_result_e               i_rsp_result,
    input way_t                        i_rsp_way,
    input logic                        i_done_req,
    input logic          [WC_ID_W-1:0] i_done_entry,

    // Miss unit
    input logic                i_own_ack,
    input fb_id_t              i_own_fb_id,
    input logic   [FB_MAX-1:0] i_fb_busy
);

  localparam int unsigned E = WC_ENTRIES;
  localparam int unsigned HALVES = 4;

  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = i_rst_n && started_r;

  //--------------------------------------------------------------------
  // Store queue side: a presented store stays until it is taken
  //--------------------------------------------------------------------

  drain_store_t [1:0] held_r;
  drain_store_t [1:0] store;
  logic         [1:0] store_ready;
  drain_slot_t  [1:0] store_slot;

  always_comb begin
    store[0] = held_r[0].valid ? held_r[0] : i_fresh[0];
    store[1] = held_r[1].valid ? held_r[1] : i_fresh[1];
    store[1].valid = store[1].valid && store[0].valid;
    for (int unsigned k = 0; k < 2; k++) begin
      store[k].valid = store[k].valid && rst_n;
      if (!store[k].split) store[k].mask1 = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= '0;
      if (!store_ready[0]) begin
        held_r[0] <= store[0];
        held_r[1] <= store[1];
      end else if (!store_ready[1]) begin
        held_r[0] <= store[1];
      end
    end
  end

  //--------------------------------------------------------------------
  // Device under test
  //--------------------------------------------------------------------

  drain_req_t dc_req;
  drain_rsp_t dc_rsp;
  logic done_valid;
  wc_id_t done_id;
  own_req_t own_req;
  logic own_ack;
  logic [WC_MAX-1:0] wc_done;

  sp_store_drain #(
      .WC_ENTRIES(E)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_store        (store),
      .o_store_ready  (store_ready),
      .o_store_slot   (store_slot),
      .o_dc_req       (dc_req),
      .i_dc_ready     (i_dc_ready),
      .i_dc_rsp       (dc_rsp),
      .i_dc_done_valid(done_valid),
      .i_dc_done_id   (done_id),
      .o_own_req      (own_req),
      .i_own_ack      (own_ack),
      .i_own_fb_id    (i_own_fb_id),
      .i_fb_busy      (i_fb_busy),
      .o_wc_done      (wc_done)
  );

  //--------------------------------------------------------------------
  // Shadow of every write-combine entry
  //--------------------------------------------------------------------

  // older_r[a][b]: entry a holds a half older than some half of entry b.
  // after_r[a][b]: entry a was allocated after entry b.
  // fenced_r[b]: entry b holds a half older than a release already taken.
  // pred_r[a][b]: entry a holds a half at or after a release that entry b
  // holds an older half of, so a may only be written after b.
  typedef struct packed {
    logic       live;
    logic       release_entry;
    logic       inflight;
    logic       written;
    logic       late;
    line_addr_t line;
    line_mask_t mask;
    logic [7:0] watch_data;
  } entry_t;

  entry_t [E-1:0] shadow_r;
  entry_t [E-1:0] shadow_nxt;
  logic [E-1:0][E-1:0] older_r;
  logic [E-1:0][E-1:0] older_nxt;
  logic [E-1:0][E-1:0] after_r;
  logic [E-1:0][E-1:0] after_nxt;
  logic [E-1:0] fenced_r;
  logic [E-1:0] fenced_nxt;
  logic [E-1:0][E-1:0] pred_r;
  logic [E-1:0][E-1:0] pred_nxt;

  // Data is followed for one byte of the line, chosen freely in reset and
  // then fixed, so that the proof need not carry two copies of every line
  logic [LINE_OFF_W-1:0] watch_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) watch_r <= i_watch;
  end

  // Line pipe and miss unit: answers only for requests they hold
  logic accept;
  logic [WC_ID_W-1:0] accept_entry;

  assign accept = rst_n && dc_req.valid && i_dc_ready;
  assign accept_entry = dc_req.wc_id;

  always_comb begin
    dc_rsp = '0;
    dc_rsp.valid = rst_n && i_rsp_req && i_rsp_entry < WC_ID_W'(E) &&
        shadow_r[i_rsp_entry].inflight;
    dc_rsp.wc_id = i_rsp_entry;
    dc_rsp.result = i_rsp_result;
    dc_rsp.way = i_rsp_way;
  end

  assign done_valid = rst_n && i_done_req && i_done_entry < WC_ID_W'(E) &&
      shadow_r[i_done_entry].written;
  assign done_id = i_done_entry;
  assign own_ack = i_own_ack && own_req.valid;

  // Store halves in program order
  logic       [HALVES-1:0]      half_take;
  line_addr_t [HALVES-1:0]      half_line;
  logic       [HALVES-1:0][2:0] half_word;
  byte_mask_t [HALVES-1:0]      half_mask;
  xdata_t     [HALVES-1:0]      half_data;
  wc_id_t     [HALVES-1:0]      half_target;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      half_take[2*k] = store[k].valid && store_ready[k];
      half_take[2*k+1] = store[k].valid && store_ready[k] && store[k].split;
      half_line[2*k] = store[k].word_addr0[WORD_ADDR_W-1:3];
      half_line[2*k+1] = store[k].word_addr1[WORD_ADDR_W-1:3];
      half_word[2*k] = store[k].word_addr0[2:0];
      half_word[2*k+1] = store[k].word_addr1[2:0];
      half_mask[2*k] = store[k].mask0;
      half_mask[2*k+1] = store[k].mask1;
      half_data[2*k] = store[k].data0;
      half_data[2*k+1] = store[k].data1;
      half_target[2*k] = store_slot[k].wc0;
      half_target[2*k+1] = store_slot[k].wc1;
    end
  end

  // Checks made while the halves are placed
  logic [HALVES-1:0] slot_ok;
  logic [HALVES-1:0] merge_line_ok;
  logic [HALVES-1:0] merge_youngest_ok;
  logic [HALVES-1:0] merge_open_ok;
  logic [HALVES-1:0] merge_release_ok;

  always_comb begin
    for (int unsigned i = 0; i < E; i++) shadow_nxt[i] = shadow_r[i];
    older_nxt = older_r;
    after_nxt = after_r;
    fenced_nxt = fenced_r;
    pred_nxt = pred_r;
    slot_ok = '1;
    merge_line_ok = '1;
    merge_youngest_ok = '1;
    merge_open_ok = '1;
    merge_release_ok = '1;

    // Line pipe events on the state before this cycle's halves
    if (dc_rsp.valid) begin
      shadow_nxt[dc_rsp.wc_id].inflight = 1'b0;
      if (dc_rsp.result == DRAIN_WRITTEN) shadow_nxt[dc_rsp.wc_id].written = 1'b1;
    end
    if (done_valid) begin
      shadow_nxt[done_id] = '0;
      fenced_nxt[done_id] = 1'b0;
      for (int unsigned i = 0; i < E; i++) begin
        older_nxt[i][done_id] = 1'b0;
        older_nxt[done_id][i] = 1'b0;
        after_nxt[i][done_id] = 1'b0;
        after_nxt[done_id][i] = 1'b0;
        pred_nxt[i][done_id]  = 1'b0;
        pred_nxt[done_id][i]  = 1'b0;
      end
    end
    if (accept) begin
      shadow_nxt[accept_entry].inflight = 1'b1;
      shadow_nxt[accept_entry].late = 1'b0;
    end

    for (int unsigned q = 0; q < HALVES; q++) begin
      // A release orders every half placed before it
      if (rst_n && half_take[q] && q % 2 == 0 && store[q/2].release_store) begin
        for (int unsigned f = 0; f < E; f++) begin
          if (shadow_nxt[f].live) fenced_nxt[f] = 1'b1;
        end
      end

      if (rst_n && half_take[q]) begin
        logic [WC_ID_W-1:0] t;
        t = half_target[q];
        slot_ok[q] = t < WC_ID_W'(E);
        if (slot_ok[q]) begin
          if (shadow_nxt[t].live) begin
            // Merge
            merge_line_ok[q] = shadow_nxt[t].line == half_line[q];
            merge_open_ok[q] = !shadow_nxt[t].written;
            merge_release_ok[q] = !fenced_nxt[t];
            for (int unsigned f = 0; f < E; f++) begin
              if (f != int'(t) && shadow_nxt[f].live && shadow_nxt[f].line == half_line[q] &&
                  after_nxt[f][t]) begin
                merge_youngest_ok[q] = 1'b0;
              end
            end
          end else begin
            // Allocation
            shadow_nxt[t] = '0;
            shadow_nxt[t].live = 1'b1;
            shadow_nxt[t].release_entry = store[q/2].release_store;
            shadow_nxt[t].line = half_line[q];
            fenced_nxt[t] = 1'b0;
            for (int unsigned f = 0; f < E; f++) begin
              older_nxt[t][f] = 1'b0;
              older_nxt[f][t] = 1'b0;
              after_nxt[f][t] = 1'b0;
              after_nxt[t][f] = f != int'(t) && shadow_nxt[f].live;
              pred_nxt[t][f]  = 1'b0;
              pred_nxt[f][t]  = 1'b0;
            end
          end

          for (int unsigned f = 0; f < E; f++) begin
            if (f != int'(t) && fenced_nxt[f]) pred_nxt[t][f] = 1'b1;
          end

          // Bytes after the request was taken by the line pipe are not in it
          if (shadow_nxt[t].inflight || (accept && accept_entry == t)) shadow_nxt[t].late = 1'b1;

          for (int unsigned b = 0; b < WORD_BYTES; b++) begin
            if (half_mask[q][b]) begin
              shadow_nxt[t].mask[8*half_word[q]+b] = 1'b1;
              if ({half_word[q], 3'(b)} == watch_r) begin
                shadow_nxt[t].watch_data = half_data[q][8*b+:8];
              end
            end
          end

          // Every other live entry now holds a half older than this one
          for (int unsigned f = 0; f < E; f++) begin
            if (f != int'(t) && shadow_nxt[f].live) older_nxt[f][t] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < E; i++) shadow_r[i] <= '0;
      older_r  <= '0;
      after_r  <= '0;
      fenced_r <= '0;
      pred_r   <= '0;
    end else begin
      for (int unsigned i = 0; i < E; i++) shadow_r[i] <= shadow_nxt[i];
      older_r  <= older_nxt;
      after_r  <= after_nxt;
      fenced_r <= fenced_nxt;
      pred_r   <= pred_nxt;
    end
  end

  //--------------------------------------------------------------------
  // Checks on the line pipe side
  //--------------------------------------------------------------------

  entry_t requested;
  entry_t answered;
  logic   request_ok;
  logic   written_in_order;
  logic   written_complete;
  logic   done_ok;

  assign requested = shadow_r[accept_entry];
  assign answered = shadow_r[dc_rsp.wc_id];

  // A request carries exactly the bytes its entry holds, once, and the
  // youngest data of the watched byte
  assign request_ok = accept_entry < WC_ID_W'(E) && requested.live && !requested.written &&
      !requested.inflight && dc_req.line == requested.line && dc_req.mask == requested.mask &&
      (!requested.mask[watch_r] || dc_req.data[8*watch_r+:8] == requested.watch_data);

  // Written: no half merged after the request was taken, and no other entry of
  // the line still holds an older half
  always_comb begin
    written_in_order = 1'b1;
    for (int unsigned f = 0; f < E; f++) begin
      if (f != int'(dc_rsp.wc_id) && shadow_r[f].live && !shadow_r[f].written &&
          shadow_r[f].line == answered.line && older_r[f][dc_rsp.wc_id]) begin
        written_in_order = 1'b0;
      end
    end
  end

  assign written_complete = !answered.late;

  // Written: no half older than a release this entry follows is unwritten
  logic written_after_release;

  always_comb begin
    written_after_release = 1'b1;
    for (int unsigned f = 0; f < E; f++) begin
      if (f != int'(dc_rsp.wc_id) && pred_r[dc_rsp.wc_id][f] && shadow_r[f].live &&
          !shadow_r[f].written) begin
        written_after_release = 1'b0;
      end
    end
  end

  // The store queue hears of a drained entry exactly when the line pipe says so
  always_comb begin
    done_ok = 1'b1;
    for (int unsigned w = 0; w < WC_MAX; w++) begin
      if (wc_done[w] != (done_valid && done_id == WC_ID_W'(w))) done_ok = 1'b0;
    end
  end

  //--------------------------------------------------------------------
  // Properties for the formal tool: clocked, one expression each
  //--------------------------------------------------------------------

  logic written_now;
  logic own_seen_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) own_seen_r <= 1'b0;
    else if (own_ack) own_seen_r <= 1'b1;
  end

  assign written_now = dc_rsp.valid && dc_rsp.result == DRAIN_WRITTEN;

  p_slot_in_range :
  assert property (@(posedge i_clk) !rst_n || slot_ok == '1);
  p_merge_same_line :
  assert property (@(posedge i_clk) !rst_n || merge_line_ok == '1);
  p_merge_youngest :
  assert property (@(posedge i_clk) !rst_n || merge_youngest_ok == '1);
  p_merge_not_written :
  assert property (@(posedge i_clk) !rst_n || merge_open_ok == '1);
  p_merge_not_before_release :
  assert property (@(posedge i_clk) !rst_n || merge_release_ok == '1);
  p_written_after_release :
  assert property (@(posedge i_clk) !written_now || written_after_release);
  p_request_exact :
  assert property (@(posedge i_clk) !accept || request_ok);
  p_written_in_order :
  assert property (@(posedge i_clk) !written_now || written_in_order);
  p_written_complete :
  assert property (@(posedge i_clk) !written_now || written_complete);
  p_wc_done :
  assert property (@(posedge i_clk) !rst_n || done_ok);

  // Every entry the buffer holds matches its shadow. These are the induction
  // invariants of the order proof and read the buffer's own registers.
  for (genvar a = 0; a < E; a++) begin : g_entry_match
    entry_t model;
    logic [2:0] state;
    logic match_ok;
    logic order_ok;

    assign model = shadow_r[a];
    // Entry states by their encoding: free 0, open 1, closed 2, issue 3,
    // write 4, done 7
    assign state = 3'(u_dut.state_r[a]);

    assign match_ok = model.live == (state != 3'd0) &&
        model.inflight == (state == 3'd4) &&
        model.written == (state == 3'd7) &&
        !model.late &&
        (!model.live || (u_dut.line_r[a] == model.line && u_dut.mask_r[a] == model.mask &&
                         (!model.mask[watch_r] ||
                          u_dut.data_r[a][8*watch_r+:8] == model.watch_data))) &&
        ((state == 3'd3) == (u_dut.req_valid_r && int'(u_dut.req_id_r) == a)) &&
        (state inside {3'd1, 3'd2} || u_dut.wait_r[a] == '0) &&
        (!model.live || u_dut.release_r[a] == model.release_entry) &&
        (!model.live || !fenced_r[a] || state != 3'd1) &&
        (model.live || (!fenced_r[a] && pred_r[a] == '0));

    always_comb begin
      order_ok = !older_r[a][a] && !after_r[a][a] && !u_dut.older_r[a][a] && !pred_r[a][a];

      // An entry older than a release is waited for by a live release entry
      if (model.live && fenced_r[a]) begin
        logic held;
        held = 1'b0;
        for (int unsigned r = 0; r < E; r++) begin
          if (r != a && shadow_r[r].live && shadow_r[r].release_entry && u_dut.wait_r[r][a]) begin
            held = 1'b1;
          end
        end
        if (!held) order_ok = 1'b0;
      end

      for (int unsigned b = 0; b < E; b++) begin
        if (b != a) begin
          if (!model.live || !shadow_r[b].live) begin
            if (after_r[a][b] || older_r[a][b]) order_ok = 1'b0;
            if (model.live && (u_dut.older_r[a][b] || u_dut.wait_r[a][b])) order_ok = 1'b0;
          end else begin
            if (after_r[a][b] == after_r[b][a]) order_ok = 1'b0;
            if (pred_r[a][b] && !u_dut.wait_r[a][b]) order_ok = 1'b0;
            if (pred_r[a][b] && !fenced_r[b]) order_ok = 1'b0;
            if (u_dut.older_r[a][b] != after_r[a][b]) order_ok = 1'b0;
            if (u_dut.wait_r[a][b] && !u_dut.older_r[a][b]) order_ok = 1'b0;
            if (model.line == shadow_r[b].line) begin
              if (after_r[a][b] && !u_dut.wait_r[a][b]) order_ok = 1'b0;
              if (after_r[a][b] && older_r[a][b]) order_ok = 1'b0;
              if (u_dut.mergeable[a] && after_r[b][a]) order_ok = 1'b0;
            end
          end
        end
      end
    end

    p_entry_match :
    assert property (@(posedge i_clk) !rst_n || match_ok);
    p_entry_order :
    assert property (@(posedge i_clk) !rst_n || order_ok);
  end

  c_two_same_line :
  cover property (@(posedge i_clk) written_now && shadow_r[0].live && shadow_r[1].live &&
      shadow_r[0].line == shadow_r[1].line);
  c_merge :
  cover property (@(posedge i_clk) half_take[0] && shadow_r[half_target[0]].live);
  c_write_after_ownership :
  cover property (@(posedge i_clk) written_now && own_seen_r);
  c_release_held :
  cover property (@(posedge i_clk) half_take[0] && !store[0].release_store && |(fenced_r));
  c_release_written :
  cover property (@(posedge i_clk) written_now && answered.release_entry);

  //--------------------------------------------------------------------
  // The same properties as concurrent assertions for the simulators
  //--------------------------------------------------------------------

`ifndef SYNTHESIS
  a_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!rst_n) half_take != '0 |-> slot_ok == '1);
  a_merge_same_line :
  assert property (@(posedge i_clk) disable iff (!rst_n) half_take != '0 |-> merge_line_ok == '1);
  a_merge_youngest :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      half_take != '0 |-> merge_youngest_ok == '1);
  a_merge_not_written :
  assert property (@(posedge i_clk) disable iff (!rst_n) half_take != '0 |-> merge_open_ok == '1);
  a_merge_not_before_release :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      half_take != '0 |-> merge_release_ok == '1);
  a_written_after_release :
  assert property (@(posedge i_clk) disable iff (!rst_n) written_now |-> written_after_release);
  a_request_exact :
  assert property (@(posedge i_clk) disable iff (!rst_n) accept |-> request_ok);
  a_written_in_order :
  assert property (@(posedge i_clk) disable iff (!rst_n) written_now |-> written_in_order);
  a_written_complete :
  assert property (@(posedge i_clk) disable iff (!rst_n) written_now |-> written_complete);
  a_wc_done :
  assert property (@(posedge i_clk) disable iff (!rst_n) done_valid |-> done_ok);
  a_wc_done_quiet :
  assert property (@(posedge i_clk) disable iff (!rst_n) !done_valid |-> wc_done == '0);
`endif

endmodule
