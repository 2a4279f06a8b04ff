// Store queue: address and data halves of every store from dispatch to drain.
//
// Entries are written at the dispatch position, get up to two word addresses
// from the store-address pipe and their data from the store-data port, and
// complete once the violation search of their last half is done. Retired
// entries are committed, handed in order to the store drain, and keep
// forwarding per half until the write-combine entry holding that half reports
// its bytes readable in the data array. Data is kept rotated into word lanes,
// so the two halves of a crossing store share one 64-bit register. An LR, SC
// or AMO never completes and is never handed over: it waits at the head for
// the atomics unit, whose done frees it as committed and drained.
module sp_store_queue
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SQ_ENTRIES = 56,
    // verilator lint_off UNUSEDPARAM
    // Unused here because the load queue keeps load positions, kept so that
    // both queues take one parameter set
    parameter int unsigned LQ_ENTRIES = 72,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned LD_PIPES   = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation, flush and commit
    input  sq_alloc_t [DISP_SLOTS-1:0] i_alloc,
    input  logic                       i_flush_valid,
    input  age_t                       i_flush_age,
    input  age_t                       i_retire_age,
    output sq_pos_t                    o_head,
    output logic                       o_flush_hit,
    output sq_pos_t                    o_flush_tail,

    // Store-address pipe
    input  logic      [SQ_IDX_W-1:0] i_rd_idx,
    output mem_size_e                o_rd_size,
    output mem_kind_e                o_rd_kind,
    output age_t                     o_rd_age,
    input  sq_addr_t                 i_addr,
    input  logic                     i_addr_done_valid,
    input  logic      [SQ_IDX_W-1:0] i_addr_done_idx,

    // Store data
    input  logic                  i_std_valid,
    output logic                  o_std_ready,
    input  logic   [SQ_IDX_W-1:0] i_std_sq_idx,
    input  xdata_t                i_std_data,

    // Forwarding
    input  fwd_req_t [LD_PIPES-1:0] i_fwd_req,
    output logic     [LD_PIPES-1:0] o_fwd_hit,
    output fwd_rsp_t [LD_PIPES-1:0] o_fwd_rsp,

    // Completion, with a fence's ahead of the stores'
    input  cmpl_t       i_bar_cmpl,
    output cmpl_t [1:0] o_cmpl,

    // Totals for the barrier counters
    output logic [SQ_IDX_W:0] o_uncommitted,
    output logic [SQ_IDX_W:0] o_undrained,
    output logic [SQ_IDX_W:0] o_commit_cnt,
    output logic [SQ_IDX_W:0] o_drain_cnt,
    output logic [SQ_IDX_W:0] o_reads_open,
    output logic              o_read_done,

    // Exclusives and atomics at the head
    output atomic_head_t o_atomic_head,
    input  atomic_done_t i_atomic_done,
    input  atomic_done_t i_atomic_read,
    output logic         o_resv_flush,

    // Drain
    output drain_store_t [       1:0] o_drain_store,
    input  logic         [       1:0] i_drain_ready,
    input  drain_slot_t  [       1:0] i_drain_slot,
    input  logic         [WC_MAX-1:0] i_wc_done,

    // Wake-up levels
    output logic [SQ_MAX-1:0] o_data_valid,
    output logic [SQ_MAX-1:0] o_addr_valid
);

  localparam int unsigned IDX_W = $clog2(SQ_ENTRIES);

  typedef logic [SQ_ENTRIES-1:0] entry_vec_t;

  // Control state of an entry, reset
  typedef struct packed {
    logic valid;
    logic committed;
    logic addr0;
    logic addr1;
    logic split;
    logic fault;
    logic offset_known;
    logic data_known;
    logic addr_done;
    logic cmpl_sent;
    logic handed;
    logic drained0;
    logic drained1;
    logic read_open;
  } entry_ctrl_t;

  // Payload of an entry, meaningful only under its control bits
  typedef struct packed {
    logic       wrap;
    age_t       age;
    mem_kind_e  kind;
    logic       atomic;
    mem_size_e  size;
    ord_class_e ord;
    amo_op_e    amo_op;
    rd_t        rd;
    lq_pos_t    lq_pos;
    logic       release_store;
    word_addr_t word0;
    byte_mask_t mask0;
    word_addr_t word1;
    byte_mask_t mask1;
    logic [2:0] offset;
    cause_e     cause;
    va_t        tval;
    wc_id_t     wc0;
    wc_id_t     wc1;
  } entry_info_t;

  // Queue indices are sized for the largest queue, their upper bits are zero
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [IDX_W-1:0] entry_index(logic [SQ_IDX_W-1:0] index);
    return index[IDX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [SQ_IDX_W-1:0] queue_index(logic [IDX_W-1:0] entry);
    logic [SQ_IDX_W-1:0] index;
    index = '0;
    index[IDX_W-1:0] = entry;
    return index;
  endfunction

  entry_ctrl_t ctrl_r        [SQ_ENTRIES];
  entry_info_t info_r        [SQ_ENTRIES];
  xdata_t      data_r        [SQ_ENTRIES];

  //--------------------------------------------------------------------
  // Ready and pointers
  //--------------------------------------------------------------------

  logic        std_ready_r;
  logic        std_ready_nxt;
  sq_pos_t     head;

  // Ready rises in the second cycle after reset
  assign std_ready_nxt = 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      std_ready_r <= 1'b0;
    end else begin
      std_ready_r <= std_ready_nxt;
    end
  end

  assign o_std_ready = std_ready_r;

  //--------------------------------------------------------------------
  // Entry events
  //--------------------------------------------------------------------

  entry_vec_t alloc_hit;
  entry_vec_t kill;
  entry_vec_t commit_now;
  entry_vec_t addr_hit;
  entry_vec_t std_hit;
  entry_vec_t done_hit;
  entry_vec_t atomic_done_hit;
  entry_vec_t read_done_hit;
  entry_vec_t cmpl_pick;
  entry_vec_t hand_now;
  entry_vec_t free_now;
  entry_vec_t drained_now;
  wc_id_t [SQ_ENTRIES-1:0] hand_wc0;
  wc_id_t [SQ_ENTRIES-1:0] hand_wc1;
  sq_alloc_t alloc_sel[SQ_ENTRIES];

  always_comb begin
    alloc_hit = '0;
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      alloc_sel[i] = '0;
      for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
        if (i_alloc[k].valid && i_alloc[k].pos.idx == SQ_IDX_W'(i)) begin
          alloc_hit[i] = 1'b1;
          alloc_sel[i] = i_alloc[k];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      logic uncommitted;
      uncommitted = ctrl_r[i].valid && !ctrl_r[i].committed;
      kill[i] = i_flush_valid && uncommitted && !age_older(info_r[i].age, i_flush_age);

      // A flush in the cycle of the done wins, and the entry goes with the flush
      atomic_done_hit[i] = i_atomic_done.valid && i_atomic_done.sq_idx == SQ_IDX_W'(i) &&
          ctrl_r[i].valid && !kill[i];
      read_done_hit[i] = i_atomic_read.valid && i_atomic_read.sq_idx == SQ_IDX_W'(i) &&
          ctrl_r[i].valid && ctrl_r[i].read_open && !kill[i];

      // The retire pointer can pass an atomic before its done arrives
      commit_now[i] = uncommitted && (age_older(info_r[i].age, i_retire_age) || atomic_done_hit[i]);
      addr_hit[i] = i_addr.valid && i_addr.sq_idx == SQ_IDX_W'(i) && ctrl_r[i].valid;
      std_hit[i] = i_std_valid && o_std_ready && i_std_sq_idx == SQ_IDX_W'(i) && ctrl_r[i].valid;
      done_hit[i] = i_addr_done_valid && i_addr_done_idx == SQ_IDX_W'(i) && ctrl_r[i].valid;
    end
  end

  // Flush of the LR or SC at the retire pointer, which clears the reservation.
  // One that has faulted leaves it alone, because it never reached the cache.
  always_comb begin
    o_resv_flush = 1'b0;
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      if (kill[i] && info_r[i].kind inside {KIND_LR, KIND_SC} && !ctrl_r[i].fault &&
          info_r[i].age == i_retire_age) begin
        o_resv_flush = 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------
  // Data path: one rotator for the data port and one for a late offset
  //--------------------------------------------------------------------

  logic [2:0] addr_offset;
  logic std_offset_known;
  xdata_t std_rotated;
  xdata_t stored_rotated;
  logic [IDX_W-1:0] addr_entry;
  logic [IDX_W-1:0] std_entry;
  entry_vec_t offset_known_now;
  logic [SQ_ENTRIES-1:0][2:0] offset_now;

  assign addr_entry = entry_index(i_addr.sq_idx);
  assign std_entry  = entry_index(i_std_sq_idx);

  always_comb begin
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      offset_known_now[i] = ctrl_r[i].offset_known;
      offset_now[i] = info_r[i].offset;
    end
  end

  sp_store_queue_data #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_data (
      .i_addr_first      (i_addr.valid && !i_addr.half && !i_addr.fault),
      .i_addr_entry      (addr_entry),
      .i_addr_mask       (i_addr.mask),
      .o_addr_offset     (addr_offset),
      .o_stored_rotated  (stored_rotated),
      .i_std_entry       (std_entry),
      .i_std_data        (i_std_data),
      .o_std_offset_known(std_offset_known),
      .o_std_rotated     (std_rotated),
      .i_offset_known    (offset_known_now),
      .i_offset          (offset_now),
      .i_data            (data_r)
  );

  //--------------------------------------------------------------------
  // Drain hand-over and head
  //--------------------------------------------------------------------

  logic [1:0][IDX_W-1:0] drain_entry;
  logic [1:0] drain_cand;
  entry_vec_t valid_now;
  entry_vec_t committed_now;
  entry_vec_t handed_now;
  entry_vec_t atomic_now;
  entry_vec_t drained_all;
  entry_vec_t wrap_now;
  entry_vec_t read_open_now;

  always_comb begin
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      valid_now[i] = ctrl_r[i].valid;
      committed_now[i] = ctrl_r[i].committed;
      handed_now[i] = ctrl_r[i].handed;
      atomic_now[i] = info_r[i].atomic;
      drained_all[i] = ctrl_r[i].drained0 && (ctrl_r[i].drained1 || !ctrl_r[i].split);
      wrap_now[i] = info_r[i].wrap;
      read_open_now[i] = ctrl_r[i].valid && ctrl_r[i].read_open;
    end
  end

  sp_store_queue_head #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_head (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (valid_now),
      .i_committed  (committed_now),
      .i_handed     (handed_now),
      .i_atomic     (atomic_now),
      .i_drained    (drained_all),
      .i_atomic_done(atomic_done_hit),
      .o_drain_entry(drain_entry),
      .o_drain_cand (drain_cand),
      .i_drain_ready(i_drain_ready),
      .i_drain_slot (i_drain_slot),
      .o_hand_now   (hand_now),
      .o_hand_wc0   (hand_wc0),
      .o_hand_wc1   (hand_wc1),
      .o_free_now   (free_now),
      .o_head       (head),
      .i_kill       (kill),
      .i_wrap       (wrap_now),
      .o_flush_hit  (o_flush_hit),
      .o_flush_tail (o_flush_tail)
  );

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      logic [IDX_W-1:0] entry;
      entry = drain_entry[k];
      o_drain_store[k].valid = drain_cand[k];
      o_drain_store[k].sq_idx = queue_index(entry);
      o_drain_store[k].release_store = info_r[entry].release_store;
      o_drain_store[k].split = ctrl_r[entry].split;
      o_drain_store[k].word_addr0 = info_r[entry].word0;
      o_drain_store[k].mask0 = info_r[entry].mask0;
      o_drain_store[k].data0 = data_r[entry];
      o_drain_store[k].word_addr1 = info_r[entry].word1;
      o_drain_store[k].mask1 = ctrl_r[entry].split ? info_r[entry].mask1 : '0;
      o_drain_store[k].data1 = data_r[entry];
    end
  end

  assign o_head = head;

  //--------------------------------------------------------------------
  // Completion, two a cycle
  //--------------------------------------------------------------------

  entry_vec_t cmpl_ready;
  entry_vec_t fault_vec;
  age_t age_vec[SQ_ENTRIES];
  cause_e cause_vec[SQ_ENTRIES];
  va_t tval_vec[SQ_ENTRIES];

  always_comb begin
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      cmpl_ready[i] = ctrl_r[i].valid && ctrl_r[i].addr_done && !ctrl_r[i].cmpl_sent &&
          (ctrl_r[i].data_known || ctrl_r[i].fault) && !kill[i] && !info_r[i].atomic;
      fault_vec[i] = ctrl_r[i].fault;
      age_vec[i] = info_r[i].age;
      cause_vec[i] = info_r[i].cause;
      tval_vec[i] = info_r[i].tval;
    end
  end

  sp_store_queue_cmpl #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_cmpl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_ready   (cmpl_ready),
      .i_age     (age_vec),
      .i_fault   (fault_vec),
      .i_cause   (cause_vec),
      .i_tval    (tval_vec),
      .i_bar_cmpl(i_bar_cmpl),
      .o_pick    (cmpl_pick),
      .o_cmpl    (o_cmpl)
  );

  //--------------------------------------------------------------------
  // Entry registers
  //--------------------------------------------------------------------

  for (genvar i = 0; i < SQ_ENTRIES; i++) begin : g_entry
    entry_ctrl_t ctrl_nxt;
    entry_info_t info_nxt;
    xdata_t data_nxt;
    logic first_half;
    logic second_half;

    assign first_half  = addr_hit[i] && !i_addr.half;
    assign second_half = addr_hit[i] && i_addr.half;

    always_comb begin
      ctrl_nxt = ctrl_r[i];
      info_nxt = info_r[i];
      data_nxt = data_r[i];

      // Allocation, where the bits of the old occupant must not leak through
      if (alloc_hit[i]) begin
        ctrl_nxt = '0;
        ctrl_nxt.valid = 1'b1;
        ctrl_nxt.read_open = alloc_sel[i].kind inside {KIND_LR, KIND_AMO};
        info_nxt.wrap = alloc_sel[i].pos.wrap;
        info_nxt.age = alloc_sel[i].age;
        info_nxt.kind = alloc_sel[i].kind;
        info_nxt.atomic = alloc_sel[i].kind inside {KIND_LR, KIND_SC, KIND_AMO};
        info_nxt.size = alloc_sel[i].size;
        info_nxt.ord = alloc_sel[i].ord;
        info_nxt.amo_op = alloc_sel[i].amo_op;
        info_nxt.rd = alloc_sel[i].rd;
        info_nxt.lq_pos = alloc_sel[i].lq_pos;
        info_nxt.release_store = alloc_sel[i].ord inside {ORD_REL_PC, ORD_REL_SC, ORD_ACQ_REL};
      end else begin
        // Address halves
        if (addr_hit[i] && i_addr.fault) begin
          ctrl_nxt.fault = 1'b1;
          info_nxt.cause = i_addr.cause;
          info_nxt.tval  = i_addr.va;
        end else if (first_half) begin
          ctrl_nxt.addr0 = 1'b1;
          ctrl_nxt.split = i_addr.split;
          ctrl_nxt.offset_known = 1'b1;
          info_nxt.word0 = i_addr.word_addr;
          info_nxt.mask0 = i_addr.mask;
          info_nxt.offset = addr_offset;
          if (ctrl_r[i].data_known && !ctrl_r[i].offset_known) data_nxt = stored_rotated;
        end else if (second_half) begin
          ctrl_nxt.addr1 = 1'b1;
          ctrl_nxt.split = 1'b1;
          info_nxt.word1 = i_addr.word_addr;
          info_nxt.mask1 = i_addr.mask;
        end

        // Data
        if (std_hit[i]) begin
          ctrl_nxt.data_known = 1'b1;
          data_nxt = std_offset_known ? std_rotated : i_std_data;
        end

        if (done_hit[i]) ctrl_nxt.addr_done = 1'b1;
        if (cmpl_pick[i]) ctrl_nxt.cmpl_sent = 1'b1;
        if (commit_now[i]) ctrl_nxt.committed = 1'b1;
        if (read_done_hit[i]) ctrl_nxt.read_open = 1'b0;

        // Hand-over and drain of each half
        if (hand_now[i]) begin
          ctrl_nxt.handed = 1'b1;
          info_nxt.wc0 = hand_wc0[i];
          info_nxt.wc1 = hand_wc1[i];
        end
        if (ctrl_r[i].handed && i_wc_done[info_r[i].wc0]) ctrl_nxt.drained0 = 1'b1;
        if (ctrl_r[i].handed && ctrl_r[i].split && i_wc_done[info_r[i].wc1]) begin
          ctrl_nxt.drained1 = 1'b1;
        end
      end

      if (kill[i] || free_now[i]) ctrl_nxt.valid = 1'b0;
    end

    assign drained_now[i] = atomic_done_hit[i] || (ctrl_r[i].valid && ctrl_r[i].handed &&
        !(ctrl_r[i].drained0 && (ctrl_r[i].drained1 || !ctrl_r[i].split)) &&
        ctrl_nxt.drained0 && (ctrl_nxt.drained1 || !ctrl_r[i].split));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ctrl_r[i] <= '0;
      end else begin
        ctrl_r[i] <= ctrl_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      info_r[i] <= info_nxt;
      data_r[i] <= data_nxt;
    end
  end

  //--------------------------------------------------------------------
  // Atomic at the head
  //--------------------------------------------------------------------

  logic [IDX_W-1:0] head_entry;
  // An atomic uses only some of an entry's fields
  // verilator lint_off UNUSEDSIGNAL
  entry_ctrl_t head_ctrl;
  entry_info_t head_info;
  // verilator lint_on UNUSEDSIGNAL

  assign head_entry = entry_index(head.idx);
  assign head_ctrl  = ctrl_r[head_entry];
  assign head_info  = info_r[head_entry];

  always_comb begin
    o_atomic_head.valid = head_ctrl.valid && head_info.atomic;
    o_atomic_head.ready = head_ctrl.addr_done && (head_ctrl.fault ||
        (head_ctrl.addr0 && (head_info.kind == KIND_LR || head_ctrl.data_known)));
    o_atomic_head.sq_idx = head.idx;
    o_atomic_head.kind = head_info.kind;
    o_atomic_head.amo_op = head_info.amo_op;
    o_atomic_head.size = head_info.size;
    o_atomic_head.ord = head_info.ord;
    o_atomic_head.age = head_info.age;
    o_atomic_head.rd = head_info.rd;
    o_atomic_head.lq_pos = head_info.lq_pos;
    o_atomic_head.fault = head_ctrl.fault;
    o_atomic_head.cause = head_info.cause;
    o_atomic_head.tval = head_info.tval;
    o_atomic_head.word_addr = head_info.word0;
    o_atomic_head.mask = head_info.mask0;
    o_atomic_head.data = data_r[head_entry];
  end

  //--------------------------------------------------------------------
  // Totals
  //--------------------------------------------------------------------

  sp_store_queue_count #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_count (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc         (i_alloc),
      .i_kill          (kill),
      .i_commit        (commit_now),
      .i_drained       (drained_now),
      .i_read_done     (read_done_hit),
      .i_read_open     (read_open_now),
      .i_is_uncommitted(valid_now & ~committed_now),
      .i_is_undrained  (valid_now & ~(handed_now & drained_all)),
      .o_uncommitted   (o_uncommitted),
      .o_undrained     (o_undrained),
      .o_commit_cnt    (o_commit_cnt),
      .o_drain_cnt     (o_drain_cnt),
      .o_reads_open    (o_reads_open),
      .o_read_done     (o_read_done)
  );

  //--------------------------------------------------------------------
  // Reads and levels
  //--------------------------------------------------------------------

  logic [IDX_W-1:0] rd_entry;

  assign rd_entry  = entry_index(i_rd_idx);
  assign o_rd_size = info_r[rd_entry].size;
  assign o_rd_kind = info_r[rd_entry].kind;
  assign o_rd_age  = info_r[rd_entry].age;

  always_comb begin
    o_data_valid = '1;
    o_addr_valid = '1;
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      o_data_valid[i] = !ctrl_r[i].valid || ctrl_r[i].fault ||
          (ctrl_r[i].data_known && ctrl_r[i].offset_known);
      o_addr_valid[i] = !ctrl_r[i].valid || ctrl_r[i].fault ||
          (ctrl_r[i].addr0 && (ctrl_r[i].addr1 || !ctrl_r[i].split));
    end
  end

  //--------------------------------------------------------------------
  // Forwarding
  //--------------------------------------------------------------------

  entry_vec_t fwd_valid;
  entry_vec_t fwd_wrap;
  entry_vec_t fwd_atomic;
  entry_vec_t fwd_live0;
  entry_vec_t fwd_live1;
  entry_vec_t fwd_ready;
  word_addr_t fwd_word0  [SQ_ENTRIES];
  word_addr_t fwd_word1  [SQ_ENTRIES];
  byte_mask_t fwd_mask0  [SQ_ENTRIES];
  byte_mask_t fwd_mask1  [SQ_ENTRIES];

  // A faulting store is flushed before it retires, so it never forwards
  always_comb begin
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      fwd_valid[i]  = ctrl_r[i].valid && !ctrl_r[i].fault;
      fwd_wrap[i]   = info_r[i].wrap;
      fwd_atomic[i] = info_r[i].atomic;
      fwd_live0[i]  = ctrl_r[i].addr0 && !ctrl_r[i].drained0;
      fwd_live1[i]  = ctrl_r[i].addr1 && !ctrl_r[i].drained1;
      fwd_ready[i]  = ctrl_r[i].data_known && ctrl_r[i].offset_known;
      fwd_word0[i]  = info_r[i].word0;
      fwd_word1[i]  = info_r[i].word1;
      fwd_mask0[i]  = info_r[i].mask0;
      fwd_mask1[i]  = info_r[i].mask1;
    end
  end

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_fwd
    sp_store_queue_fwd #(
        .SQ_ENTRIES(SQ_ENTRIES)
    ) u_fwd (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (fwd_valid),
        .i_wrap      (fwd_wrap),
        .i_atomic    (fwd_atomic),
        .i_live0     (fwd_live0),
        .i_word0     (fwd_word0),
        .i_mask0     (fwd_mask0),
        .i_live1     (fwd_live1),
        .i_word1     (fwd_word1),
        .i_mask1     (fwd_mask1),
        .i_data_ready(fwd_ready),
        .i_data      (data_r),
        .i_req       (i_fwd_req[p]),
        .o_hit       (o_fwd_hit[p]),
        .o_rsp       (o_fwd_rsp[p])
    );
  end

  //--------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------

`ifndef SYNTHESIS
  entry_vec_t data_known_vec;
  entry_vec_t cmpl_sent_vec;

  always_comb begin
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      data_known_vec[i] = ctrl_r[i].data_known;
      cmpl_sent_vec[i]  = ctrl_r[i].cmpl_sent;
    end
  end

  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc_hit & valid_now) == '0);
  a_no_alloc_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_valid |-> alloc_hit == '0);
  a_addr_to_live_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_addr.valid |-> int'(i_addr.sq_idx) < SQ_ENTRIES && valid_now[addr_entry]);
  a_addr_half_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_addr.valid && !i_addr.fault |->
      !(i_addr.half ? ctrl_r[addr_entry].addr1 : ctrl_r[addr_entry].addr0));
  a_data_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_std_valid && o_std_ready |->
      int'(i_std_sq_idx) < SQ_ENTRIES && valid_now[std_entry] && !data_known_vec[std_entry]);
  a_done_to_live_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_addr_done_valid |-> (done_hit != '0));
  a_commit_after_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (commit_now & ~cmpl_sent_vec & ~atomic_now) == '0);
  a_atomic_no_cmpl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cmpl_sent_vec & atomic_now) == '0);
  a_read_done_before_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_now & read_open_now) == '0);
  a_read_done_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_atomic_read.valid |-> read_done_hit[head_entry]);

  // Drain and head reads stay inside a queue that is not a power of two long
  a_drain_entry_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(drain_entry[0]) < SQ_ENTRIES && 32'(drain_entry[1]) < SQ_ENTRIES);

  a_head_entry_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(head.idx) < SQ_ENTRIES);
`endif

endmodule
