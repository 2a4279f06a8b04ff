// Forwarding select and hand-over order of the store queue against a shadow model
//
// Every port of this harness is a free choice. The harness turns those choices
// into legal store-queue traffic (it plays dispatch, the store-address pipe, the
// store-data port, the retire pointer, the store drain and one load pipe), keeps
// its own copy of every entry, and checks the queue's answers against it. The
// same module runs under the formal tool and, driven by random choices, in the
// simulator.
module sp_store_queue_formal
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SQ_ENTRIES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch
    input logic      [DISP_SLOTS-1:0] i_alloc_req,
    input mem_kind_e [DISP_SLOTS-1:0] i_alloc_kind,
    input mem_size_e [DISP_SLOTS-1:0] i_alloc_size,
    input logic      [DISP_SLOTS-1:0] i_alloc_release,

    // Flush and retire
    input logic             i_flush_req,
    input logic [AGE_W-1:0] i_flush_offset,
    input logic [      2:0] i_retire_step,

    // Store-address pipe
    input logic             i_addr_req,
    input logic       [1:0] i_addr_entry,
    input logic             i_addr_fault,
    input logic       [2:0] i_addr_offset,
    input word_addr_t       i_addr_word,
    input logic             i_done_req,
    input logic       [1:0] i_done_entry,

    // Store data
    input logic         i_std_req,
    input logic   [1:0] i_std_entry,
    input xdata_t       i_std_data,

    // Atomics unit
    input logic i_atomic_done_req,

    // Drain
    input logic        [       1:0] i_drain_ready,
    input drain_slot_t [       1:0] i_drain_slot,
    input logic        [WC_MAX-1:0] i_wc_done,

    // Load pipe stage 2
    input logic             i_load_req,
    input logic       [2:0] i_load_offset,
    input word_addr_t       i_load_word,
    input byte_mask_t       i_load_mask
);

  localparam int unsigned N = SQ_ENTRIES;
  localparam int unsigned IDX_W = $clog2(N);
  localparam int unsigned LIN_W = IDX_W + 1;

  // Reset for at least the first cycle
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = i_rst_n && started_r;

  //--------------------------------------------------------------------
  // Shadow entries
  //--------------------------------------------------------------------

  typedef struct packed {
    logic       valid;
    logic       committed;
    logic       wrap;
    age_t       age;
    logic       atomic;
    logic       lr;
    mem_size_e  size;
    logic       fault;
    logic       addr0;
    logic       addr1;
    logic       split;
    logic [2:0] offset;
    word_addr_t word0;
    byte_mask_t mask0;
    word_addr_t word1;
    byte_mask_t mask1;
    logic       data_known;
    xdata_t     data;
    logic       done;
    logic       completed;
    logic       handed;
    wc_id_t     wc0;
    wc_id_t     wc1;
    logic       drained0;
    logic       drained1;
    logic       read_open;
  } shadow_t;

  shadow_t shadow_r  [N];
  shadow_t shadow_nxt[N];
  sq_pos_t tail_r;
  sq_pos_t tail_nxt;
  age_t    next_age_r;
  age_t    next_age_nxt;
  age_t    retire_r;
  sq_pos_t drain_pos_r;
  sq_pos_t drain_pos_nxt;
  logic    flush_prev_r;

  // Position in a space of two laps, so that age differences are plain subtractions
  function automatic logic [LIN_W-1:0] linear(logic wrap, logic [IDX_W-1:0] index);
    return wrap ? LIN_W'(index) + LIN_W'(N) : LIN_W'(index);
  endfunction

  function automatic logic [LIN_W-1:0] distance(logic [LIN_W-1:0] from, logic [LIN_W-1:0] to);
    logic [LIN_W:0] diff;
    diff = {1'b0, to} + (LIN_W + 1)'(2 * N) - {1'b0, from};
    if (diff >= (LIN_W + 1)'(2 * N)) diff = diff - (LIN_W + 1)'(2 * N);
    return diff[LIN_W-1:0];
  endfunction

  function automatic logic [LIN_W-1:0] advance(logic [LIN_W-1:0] lin, int unsigned n);
    int unsigned sum;
    sum = int'(lin) + n;
    if (sum >= 2 * N) sum = sum - 2 * N;
    return LIN_W'(sum);
  endfunction

  function automatic sq_pos_t position(logic [LIN_W-1:0] lin);
    sq_pos_t pos;
    pos = '0;
    pos.wrap = (lin >= LIN_W'(N));
    pos.idx = SQ_IDX_W'(pos.wrap ? lin - LIN_W'(N) : lin);
    return pos;
  endfunction

  function automatic logic [LIN_W-1:0] pos_linear(sq_pos_t pos);
    return linear(pos.wrap, pos.idx[IDX_W-1:0]);
  endfunction

  function automatic xdata_t byte_bits(byte_mask_t mask);
    xdata_t bits;
    for (int unsigned b = 0; b < WORD_BYTES; b++) bits[8*b+:8] = {8{mask[b]}};
    return bits;
  endfunction

  // Lane L holds byte (L - offset) mod 8. The byte index has a 3-bit variable
  // of its own, because inside the part-select the difference would be taken
  // at 32 bits and not wrap.
  function automatic xdata_t lanes(xdata_t data, logic [2:0] offset);
    xdata_t rotated;
    logic [2:0] source;
    for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
      source = 3'(lane) - offset;
      rotated[8*lane+:8] = data[8*source+:8];
    end
    return rotated;
  endfunction

  //--------------------------------------------------------------------
  // Device under test
  //--------------------------------------------------------------------

  sq_alloc_t    [DISP_SLOTS-1:0] alloc;
  logic                          flush_valid;
  age_t                          flush_age;
  age_t                          retire_age;
  sq_pos_t                       head;
  logic                          flush_hit;
  sq_pos_t                       flush_tail;
  sq_addr_t                      addr;
  logic                          done_valid;
  logic         [  SQ_IDX_W-1:0] done_idx;
  logic                          std_valid;
  logic                          std_ready;
  logic         [  SQ_IDX_W-1:0] std_idx;
  fwd_req_t     [           0:0] fwd_req;
  logic         [           0:0] fwd_hit;
  fwd_rsp_t     [           0:0] fwd_rsp;
  cmpl_t        [           1:0] cmpl;
  drain_store_t [           1:0] drain_store;
  logic         [           1:0] drain_ready;
  logic         [    SQ_MAX-1:0] data_valid;
  logic         [    SQ_MAX-1:0] addr_valid;
  mem_size_e                     rd_size;
  mem_kind_e                     rd_kind;
  age_t                          rd_age;
  atomic_head_t                  atomic_head;
  atomic_done_t                  atomic_done;
  atomic_done_t                  atomic_read;

  sp_store_queue #(
      .SQ_ENTRIES(N),
      .LQ_ENTRIES(16),
      .LD_PIPES  (1)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_alloc          (alloc),
      .i_flush_valid    (flush_valid),
      .i_flush_age      (flush_age),
      .i_retire_age     (retire_age),
      .o_head           (head),
      .o_flush_hit      (flush_hit),
      .o_flush_tail     (flush_tail),
      .i_rd_idx         ('0),
      .o_rd_size        (rd_size),
      .o_rd_kind        (rd_kind),
      .o_rd_age         (rd_age),
      .i_addr           (addr),
      .i_addr_done_valid(done_valid),
      .i_addr_done_idx  (done_idx),
      .i_std_valid      (std_valid),
      .o_std_ready      (std_ready),
      .i_std_sq_idx     (std_idx),
      .i_std_data       (i_std_data),
      .i_fwd_req        (fwd_req),
      .o_fwd_hit        (fwd_hit),
      .o_fwd_rsp        (fwd_rsp),
      .i_bar_cmpl       ('0),
      .o_cmpl           (cmpl),
      .o_uncommitted    (),
      .o_undrained      (),
      .o_commit_cnt     (),
      .o_drain_cnt      (),
      .o_reads_open     (),
      .o_read_done      (),
      .o_atomic_head    (atomic_head),
      .i_atomic_done    (atomic_done),
      .i_atomic_read    (atomic_read),
      .o_resv_flush     (),
      .o_drain_store    (drain_store),
      .i_drain_ready    (drain_ready),
      .i_drain_slot     (i_drain_slot),
      .i_wc_done        (i_wc_done),
      .o_data_valid     (data_valid),
      .o_addr_valid     (addr_valid)
  );

  //--------------------------------------------------------------------
  // Legal stimulus
  //--------------------------------------------------------------------

  logic [LIN_W-1:0] head_lin;
  logic [LIN_W-1:0] tail_lin;
  logic [LIN_W-1:0] occupancy;
  age_t window;
  logic alloc_open;
  logic [DISP_SLOTS-1:0] alloc_take;

  assign head_lin = pos_linear(head);
  assign tail_lin = pos_linear(tail_r);
  assign occupancy = distance(head_lin, tail_lin);
  assign window = next_age_r - retire_r;

  // Atomics unit: done with an LR, SC or AMO at the head once it could have
  // completed, with the retire pointer moving past it in the same cycle so
  // that every age below the pointer stays committed
  shadow_t head_model;
  logic atomic_done_legal;

  assign head_model = shadow_r[head.idx[IDX_W-1:0]];
  assign atomic_done_legal = rst_n && i_atomic_done_req && head_model.valid &&
      head_model.atomic && !head_model.committed && head_model.age == retire_r &&
      head_model.done && !head_model.fault && head_model.addr0 &&
      (head_model.lr || head_model.data_known) && !head_model.read_open;

  always_comb begin
    atomic_done = '0;
    atomic_done.valid = atomic_done_legal;
    atomic_done.sq_idx = head.idx;
  end

  // The read of an LR or AMO ends in the first cycle the op could perform,
  // unless a flush removes it then
  logic atomic_read_legal;

  assign atomic_read_legal = rst_n && head_model.valid && head_model.atomic &&
      head_model.read_open && !head_model.committed && head_model.age == retire_r &&
      head_model.done && !head_model.fault && head_model.addr0 &&
      (head_model.lr || head_model.data_known) &&
      !(flush_valid && !age_older(head_model.age, flush_age));

  always_comb begin
    atomic_read = '0;
    atomic_read.valid = atomic_read_legal;
    atomic_read.sq_idx = head.idx;
  end

  // Retire pointer: only past completed stores without a fault
  age_t retire_try;
  logic retire_legal;

  assign retire_try = retire_r + AGE_W'(i_retire_step);

  always_comb begin
    retire_legal = AGE_W'(i_retire_step) <= window;
    for (int unsigned i = 0; i < N; i++) begin
      if (shadow_r[i].valid && !shadow_r[i].committed && age_older(
              shadow_r[i].age, retire_try
          ) && !(shadow_r[i].completed && !shadow_r[i].fault)) begin
        retire_legal = 1'b0;
      end
    end
  end

  assign retire_age = atomic_done_legal ? retire_r + 1'b1 :
      (rst_n && retire_legal) ? retire_try : retire_r;

  // Flush at an age between the retire pointer and the next dispatch
  assign flush_valid = rst_n && i_flush_req && (i_flush_offset <= next_age_r - retire_age);
  assign flush_age = retire_age + i_flush_offset;

  // Dispatch: slots packed from 0, never past the free entries, never in or
  // right after a flush
  assign alloc_open = rst_n && !flush_valid && !flush_prev_r;

  always_comb begin
    logic run;
    run = alloc_open;
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      run = run && i_alloc_req[k] && (LIN_W'(k) < LIN_W'(N) - occupancy);
      alloc_take[k] = run;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      alloc[k] = '0;
      alloc[k].valid = alloc_take[k];
      alloc[k].pos = position(advance(tail_lin, k));
      alloc[k].age = next_age_r + AGE_W'(k);
      alloc[k].kind = (i_alloc_kind[k] inside {KIND_LR, KIND_SC, KIND_AMO}) ?
          i_alloc_kind[k] : KIND_STORE;
      alloc[k].size = i_alloc_size[k];
      alloc[k].ord = i_alloc_release[k] ? ORD_REL_PC : ORD_NONE;
    end
  end

  // Address halves: the first, then the second of a crossing store, or a fault
  shadow_t addr_target;
  logic [15:0] addr_mask_first;
  logic [15:0] addr_mask_second;
  logic addr_legal;

  assign addr_target = shadow_r[i_addr_entry];
  assign addr_mask_first = access_mask(i_addr_offset, addr_target.size);
  assign addr_mask_second = access_mask(addr_target.offset, addr_target.size);
  assign addr_legal = rst_n && i_addr_req && addr_target.valid && !addr_target.committed &&
      !addr_target.fault && !(addr_target.addr0 && (!addr_target.split || addr_target.addr1));

  logic addr_fault;

  // The address pipe never splits an atomic: a misaligned one faults
  assign addr_fault = i_addr_fault ||
      (addr_target.atomic && !addr_target.addr0 && addr_mask_first[15:8] != '0);

  always_comb begin
    addr = '0;
    addr.valid = addr_legal;
    addr.sq_idx = SQ_IDX_W'(i_addr_entry);
    addr.word_addr = i_addr_word;
    if (addr_fault) begin
      addr.fault = 1'b1;
      addr.cause = CAUSE_ST_PAGE;
      addr.half  = addr_target.addr0;
      addr.split = addr_target.split;
    end else if (!addr_target.addr0) begin
      addr.half  = 1'b0;
      addr.mask  = addr_mask_first[7:0];
      addr.split = addr_mask_first[15:8] != '0;
    end else begin
      addr.half  = 1'b1;
      addr.mask  = addr_mask_second[15:8];
      addr.split = 1'b1;
    end
  end

  // Search done, a cycle or more after the last half
  shadow_t done_target;

  assign done_target = shadow_r[i_done_entry];
  assign done_valid = rst_n && i_done_req && done_target.valid && !done_target.committed &&
      !done_target.done &&
      (done_target.fault || (done_target.addr0 && (!done_target.split || done_target.addr1)));
  assign done_idx = SQ_IDX_W'(i_done_entry);

  // Store data, once per store
  shadow_t std_target;

  assign std_target = shadow_r[i_std_entry];
  assign std_valid = rst_n && i_std_req && std_ready && std_target.valid &&
      !std_target.committed && !std_target.data_known;
  assign std_idx = SQ_IDX_W'(i_std_entry);

  // Drain: the second store only with the first
  assign drain_ready[0] = i_drain_ready[0];
  assign drain_ready[1] = i_drain_ready[1] && i_drain_ready[0];

  // Load: a position between the queue head and the tail
  always_comb begin
    fwd_req[0] = '0;
    fwd_req[0].valid = rst_n && i_load_req && (LIN_W'(i_load_offset) <= occupancy);
    fwd_req[0].sq_pos = position(advance(head_lin, int'(i_load_offset)));
    fwd_req[0].word_addr = i_load_word;
    fwd_req[0].mask = i_load_mask;
  end

  //--------------------------------------------------------------------
  // Shadow update
  //--------------------------------------------------------------------

  logic [N-1:0] kill;
  logic [N-1:0] commit_now;
  logic [N-1:0] drain_cand;
  logic [N-1:0] hand_now;
  logic [N-1:0] hand_second;
  logic drain_cand0;
  logic drain_cand1;
  logic [IDX_W-1:0] drain_entry0;
  logic [IDX_W-1:0] drain_entry1;
  sq_pos_t drain_next;
  logic any_kill;
  logic [LIN_W-1:0] kill_oldest;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      logic uncommitted;
      uncommitted = shadow_r[i].valid && !shadow_r[i].committed;
      kill[i] = flush_valid && uncommitted && !age_older(shadow_r[i].age, flush_age);
      commit_now[i] = uncommitted && age_older(shadow_r[i].age, retire_age);
      drain_cand[i] = shadow_r[i].valid && shadow_r[i].committed && !shadow_r[i].handed;
    end
  end

  // Killed entries form the young end of the queue
  always_comb begin
    logic [LIN_W-1:0] best;
    any_kill = 1'b0;
    kill_oldest = '0;
    best = '0;
    for (int unsigned i = 0; i < N; i++) begin
      logic [LIN_W-1:0] from_tail;
      from_tail = distance(linear(shadow_r[i].wrap, IDX_W'(i)), tail_lin);
      if (kill[i] && from_tail > best) begin
        any_kill = 1'b1;
        best = from_tail;
        kill_oldest = linear(shadow_r[i].wrap, IDX_W'(i));
      end
    end
  end

  assign drain_entry0 = drain_pos_r.idx[IDX_W-1:0];
  assign drain_next   = position(advance(pos_linear(drain_pos_r), 1));
  assign drain_entry1 = drain_next.idx[IDX_W-1:0];
  assign drain_cand0  = drain_cand[drain_entry0];
  assign drain_cand1  = drain_cand0 && drain_cand[drain_entry1];

  always_comb begin
    hand_now = '0;
    hand_second = '0;
    if (drain_cand0 && drain_ready[0]) hand_now[drain_entry0] = 1'b1;
    if (drain_cand1 && drain_ready[1]) begin
      hand_now[drain_entry1] = 1'b1;
      hand_second[drain_entry1] = 1'b1;
    end
  end

  always_comb begin
    drain_pos_nxt = drain_pos_r;
    // The hand-over pointer waits at an atomic, which is done at the head
    if (atomic_done_legal && drain_pos_r.idx == head.idx) begin
      drain_pos_nxt = position(advance(pos_linear(drain_pos_r), 1));
    end else if (drain_cand1 && drain_ready[1])
      drain_pos_nxt = position(advance(pos_linear(drain_pos_r), 2));
    else if (drain_cand0 && drain_ready[0])
      drain_pos_nxt = position(advance(pos_linear(drain_pos_r), 1));
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      shadow_nxt[i] = shadow_r[i];

      if (addr_legal && i_addr_entry == IDX_W'(i)) begin
        if (addr_fault) begin
          shadow_nxt[i].fault = 1'b1;
        end else if (!shadow_r[i].addr0) begin
          shadow_nxt[i].addr0  = 1'b1;
          shadow_nxt[i].split  = addr_mask_first[15:8] != '0;
          shadow_nxt[i].offset = i_addr_offset;
          shadow_nxt[i].word0  = i_addr_word;
          shadow_nxt[i].mask0  = addr_mask_first[7:0];
        end else begin
          shadow_nxt[i].addr1 = 1'b1;
          shadow_nxt[i].word1 = i_addr_word;
          shadow_nxt[i].mask1 = addr_mask_second[15:8];
        end
      end

      if (done_valid && i_done_entry == IDX_W'(i)) shadow_nxt[i].done = 1'b1;

      if (std_valid && i_std_entry == IDX_W'(i)) begin
        shadow_nxt[i].data_known = 1'b1;
        shadow_nxt[i].data = i_std_data;
      end

      // A completion the shadow cannot explain is left to the completion check
      for (int unsigned k = 0; k < 2; k++) begin
        if (cmpl[k].valid && shadow_r[i].valid && !shadow_r[i].committed &&
            cmpl[k].age == shadow_r[i].age && shadow_r[i].done &&
            (shadow_r[i].data_known || shadow_r[i].fault)) begin
          shadow_nxt[i].completed = 1'b1;
        end
      end

      if (commit_now[i]) shadow_nxt[i].committed = 1'b1;

      if (atomic_read_legal && head.idx == SQ_IDX_W'(i)) shadow_nxt[i].read_open = 1'b0;

      // A finished atomic counts as handed over and drained
      if (atomic_done_legal && head.idx == SQ_IDX_W'(i)) begin
        shadow_nxt[i].handed   = 1'b1;
        shadow_nxt[i].drained0 = 1'b1;
      end

      if (hand_now[i]) begin
        shadow_nxt[i].handed = 1'b1;
        shadow_nxt[i].wc0 = hand_second[i] ? i_drain_slot[1].wc0 : i_drain_slot[0].wc0;
        shadow_nxt[i].wc1 = hand_second[i] ? i_drain_slot[1].wc1 : i_drain_slot[0].wc1;
      end
      if (shadow_r[i].handed && i_wc_done[shadow_r[i].wc0]) shadow_nxt[i].drained0 = 1'b1;
      if (shadow_r[i].handed && shadow_r[i].split && i_wc_done[shadow_r[i].wc1]) begin
        shadow_nxt[i].drained1 = 1'b1;
      end

      if (kill[i]) shadow_nxt[i].valid = 1'b0;

      for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
        if (alloc_take[k] && alloc[k].pos.idx == SQ_IDX_W'(i)) begin
          shadow_nxt[i] = '0;
          shadow_nxt[i].valid = 1'b1;
          shadow_nxt[i].wrap = alloc[k].pos.wrap;
          shadow_nxt[i].age = alloc[k].age;
          shadow_nxt[i].atomic = alloc[k].kind != KIND_STORE;
          shadow_nxt[i].lr = alloc[k].kind == KIND_LR;
          shadow_nxt[i].read_open = alloc[k].kind inside {KIND_LR, KIND_AMO};
          shadow_nxt[i].size = alloc[k].size;
        end
      end
    end
  end

  always_comb begin
    logic [2:0] count;
    count = '0;
    for (int unsigned k = 0; k < DISP_SLOTS; k++) count = count + 3'(alloc_take[k]);
    tail_nxt = position(advance(tail_lin, int'(count)));
    next_age_nxt = next_age_r + AGE_W'(count);
    if (flush_valid) begin
      next_age_nxt = flush_age;
      if (any_kill) tail_nxt = position(kill_oldest);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < N; i++) shadow_r[i] <= '0;
      tail_r       <= '0;
      next_age_r   <= '0;
      retire_r     <= '0;
      drain_pos_r  <= '0;
      flush_prev_r <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < N; i++) shadow_r[i] <= shadow_nxt[i];
      tail_r       <= tail_nxt;
      next_age_r   <= next_age_nxt;
      retire_r     <= retire_age;
      drain_pos_r  <= drain_pos_nxt;
      flush_prev_r <= flush_valid;
    end
  end

  //--------------------------------------------------------------------
  // Expected forwarding answer
  //--------------------------------------------------------------------

  // Stage 2: the youngest older live writer of every needed byte
  logic [WORD_BYTES-1:0] pick_valid;
  logic [WORD_BYTES-1:0][IDX_W-1:0] pick_entry;
  logic [WORD_BYTES-1:0][LIN_W-1:0] pick_distance;
  logic [LIN_W-1:0] load_lin;
  logic older_kill;

  assign load_lin = pos_linear(fwd_req[0].sq_pos);

  always_comb begin
    older_kill = 1'b0;
    pick_valid = '0;
    pick_entry = '0;
    pick_distance = '0;
    for (int unsigned i = 0; i < N; i++) begin
      logic [LIN_W-1:0] behind;
      logic older;
      behind = distance(linear(shadow_r[i].wrap, IDX_W'(i)), load_lin);
      older  = shadow_r[i].valid && behind != '0 && behind <= LIN_W'(N);
      if (older && kill[i]) older_kill = 1'b1;
      for (int unsigned b = 0; b < WORD_BYTES; b++) begin
        logic writes;
        writes = older && !shadow_r[i].fault && fwd_req[0].mask[b] &&
            ((shadow_r[i].addr0 && !shadow_r[i].drained0 && shadow_r[i].mask0[b] &&
              shadow_r[i].word0 == fwd_req[0].word_addr) ||
             (shadow_r[i].addr1 && !shadow_r[i].drained1 && shadow_r[i].mask1[b] &&
              shadow_r[i].word1 == fwd_req[0].word_addr));
        if (writes && (!pick_valid[b] || behind < pick_distance[b])) begin
          pick_valid[b] = 1'b1;
          pick_entry[b] = IDX_W'(i);
          pick_distance[b] = behind;
        end
      end
    end
  end

  typedef struct packed {
    logic                             live;
    logic                             check;
    sq_pos_t                          load_pos;
    logic [WORD_BYTES-1:0]            found;
    logic [WORD_BYTES-1:0][IDX_W-1:0] entry;
    logic [WORD_BYTES-1:0][LIN_W-1:0] behind;
  } stage3_t;

  typedef struct packed {
    logic                             check;
    logic [WORD_BYTES-1:0]            fwd;
    logic [WORD_BYTES-1:0]            waits;
    logic [WORD_BYTES-1:0]            hold;
    logic [WORD_BYTES-1:0][IDX_W-1:0] entry;
    logic [WORD_BYTES-1:0][LIN_W-1:0] behind;
    logic [WORD_BYTES-1:0]            wrap;
    xdata_t                           data;
  } stage4_t;

  stage3_t s3_r;
  stage4_t s4_nxt;
  stage4_t s4_r;
  logic    hit_check_r;

  // Stage 3: data and readiness of each chosen store, one cycle later
  always_comb begin
    s4_nxt = '0;
    s4_nxt.check = s3_r.check && rst_n;
    s4_nxt.entry = s3_r.entry;
    s4_nxt.behind = s3_r.behind;
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      shadow_t chosen;
      xdata_t  aligned;
      chosen = shadow_r[s3_r.entry[b]];
      aligned = lanes(chosen.data, chosen.offset);
      s4_nxt.fwd[b] = s3_r.found[b] && !chosen.atomic && chosen.data_known && chosen.addr0;
      s4_nxt.waits[b] = s3_r.found[b] && !chosen.atomic && !(chosen.data_known && chosen.addr0);
      s4_nxt.hold[b] = s3_r.found[b] && chosen.atomic;
      s4_nxt.wrap[b] = chosen.wrap;
      s4_nxt.data[8*b+:8] = aligned[8*b+:8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      s3_r        <= '0;
      s4_r        <= '0;
      hit_check_r <= 1'b0;
    end else begin
      s3_r.live     <= fwd_req[0].valid;
      s3_r.check    <= fwd_req[0].valid && !older_kill;
      s3_r.load_pos <= fwd_req[0].sq_pos;
      s3_r.found    <= pick_valid;
      s3_r.entry    <= pick_entry;
      s3_r.behind   <= pick_distance;
      s4_r          <= s4_nxt;
      hit_check_r   <= 1'b1;
    end
  end

  // Stage 4: oldest supplier and the store to wait on
  logic [LIN_W-1:0] oldest_dist;
  sq_pos_t oldest_pos;
  logic wait_match;
  logic hold_match;

  always_comb begin
    oldest_dist = '0;
    oldest_pos  = '0;
    wait_match  = 1'b0;
    hold_match  = 1'b0;
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      if (s4_r.fwd[b] && s4_r.behind[b] > oldest_dist) begin
        oldest_dist = s4_r.behind[b];
        oldest_pos = '0;
        oldest_pos.wrap = s4_r.wrap[b];
        oldest_pos.idx = SQ_IDX_W'(s4_r.entry[b]);
      end
      if (s4_r.waits[b] && fwd_rsp[0].wait_idx == SQ_IDX_W'(s4_r.entry[b])) wait_match = 1'b1;
      if (s4_r.hold[b] && fwd_rsp[0].wait_idx == SQ_IDX_W'(s4_r.entry[b])) hold_match = 1'b1;
    end
  end

  //--------------------------------------------------------------------
  // Expected hand-over, flush roll-back and levels
  //--------------------------------------------------------------------

  logic [  1:0] hand_match;
  logic [N-1:0] level_match;
  logic [N-1:0] alloc_safe;
  logic [  1:0] cmpl_match;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      shadow_t entry;
      logic cand;
      logic [IDX_W-1:0] index;
      xdata_t aligned;
      index = (k == 0) ? drain_entry0 : drain_entry1;
      cand = (k == 0) ? drain_cand0 : drain_cand1;
      entry = shadow_r[index];
      aligned = lanes(entry.data, entry.offset);
      hand_match[k] = (drain_store[k].valid == cand) && (!cand ||
          (drain_store[k].sq_idx == SQ_IDX_W'(index) && drain_store[k].split == entry.split &&
           drain_store[k].word_addr0 == entry.word0 && drain_store[k].mask0 == entry.mask0 &&
           drain_store[k].data0 == aligned &&
           (!entry.split || (drain_store[k].word_addr1 == entry.word1 &&
                             drain_store[k].mask1 == entry.mask1 &&
                             drain_store[k].data1 == aligned))));
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      shadow_t entry;
      entry = shadow_r[i];
      // A finished LR may have no data, and the queue has freed it
      level_match[i] =
          data_valid[i] == (!entry.valid || entry.fault || (entry.data_known && entry.addr0) ||
                            (entry.lr && entry.handed)) &&
          addr_valid[i] == (!entry.valid || entry.fault ||
                            (entry.addr0 && (!entry.split || entry.addr1)));
      alloc_safe[i] = !entry.valid ||
          (entry.handed && entry.drained0 && (entry.drained1 || !entry.split));
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      cmpl_match[k] = !cmpl[k].valid;
      for (int unsigned i = 0; i < N; i++) begin
        if (shadow_r[i].valid && !shadow_r[i].committed && !shadow_r[i].atomic &&
            shadow_r[i].age == cmpl[k].age &&
            shadow_r[i].done && (shadow_r[i].data_known || shadow_r[i].fault) &&
            cmpl[k].fault == shadow_r[i].fault) begin
          cmpl_match[k] = 1'b1;
        end
      end
    end
  end

  // The head entry as the atomics unit sees it
  logic atomic_head_expect;
  logic atomic_ready_expect;
  logic atomic_head_ok;

  assign atomic_head_expect = head_model.valid && head_model.atomic && !head_model.handed;
  assign atomic_ready_expect = head_model.done && (head_model.fault ||
      (head_model.addr0 && (head_model.lr || head_model.data_known)));
  assign atomic_head_ok = atomic_head.valid == atomic_head_expect && (!atomic_head_expect || (
      atomic_head.ready == atomic_ready_expect && atomic_head.sq_idx == head.idx &&
      atomic_head.age == head_model.age && atomic_head.fault == head_model.fault &&
      (!atomic_ready_expect || head_model.fault || (
       atomic_head.word_addr == head_model.word0 && atomic_head.mask == head_model.mask0 &&
       (head_model.lr || atomic_head.data == lanes(
      head_model.data, head_model.offset
  ))))));

  logic alloc_overwrites;
  logic flush_ok;

  assign flush_ok = flush_hit == any_kill && (!any_kill || flush_tail == position(kill_oldest));

  always_comb begin
    alloc_overwrites = 1'b0;
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      if (alloc_take[k] && !alloc_safe[alloc[k].pos.idx[IDX_W-1:0]]) alloc_overwrites = 1'b1;
    end
  end

  //--------------------------------------------------------------------
  // Properties for the formal tool: clocked, one expression each
  //--------------------------------------------------------------------

  logic check_rsp;
  logic handed_first;
  shadow_t first_source;

  assign first_source = shadow_r[s4_r.entry[0]];
  assign handed_first = first_source.handed;

  assign check_rsp = s4_r.check && rst_n;

  p_fwd_hit :
  assert property (@(posedge i_clk)
      !(hit_check_r && rst_n) || fwd_hit[0] == (s3_r.live && s3_r.found != '0));
  p_fwd_mask :
  assert property (@(posedge i_clk) !check_rsp || fwd_rsp[0].fwd_mask == s4_r.fwd);
  p_fwd_data :
  assert property (@(posedge i_clk) !check_rsp || ((fwd_rsp[0].fwd_data ^ s4_r.data) & byte_bits(
      s4_r.fwd
  )) == '0);
  p_wait_data :
  assert property (@(posedge i_clk) !check_rsp || fwd_rsp[0].wait_data == (s4_r.waits != '0));
  p_wait_idx :
  assert property (@(posedge i_clk)
      !check_rsp || (s4_r.hold != '0 ? hold_match : (!fwd_rsp[0].wait_data || wait_match)));
  p_wait_atomic :
  assert property (@(posedge i_clk) !check_rsp || fwd_rsp[0].wait_atomic == (s4_r.hold != '0));
  p_any_store :
  assert property (@(posedge i_clk)
      !check_rsp || fwd_rsp[0].any_store == ((s4_r.fwd | s4_r.waits | s4_r.hold) != '0));
  p_src_oldest :
  assert property (@(posedge i_clk)
      !check_rsp || s4_r.fwd == '0 || fwd_rsp[0].src_oldest == oldest_pos);
  p_hand_first :
  assert property (@(posedge i_clk) !rst_n || hand_match[0]);
  p_hand_second :
  assert property (@(posedge i_clk) !rst_n || hand_match[1]);
  p_alloc_free :
  assert property (@(posedge i_clk) !rst_n || !alloc_overwrites);
  p_flush_tail :
  assert property (@(posedge i_clk) !rst_n || flush_ok);
  p_levels :
  assert property (@(posedge i_clk) !rst_n || level_match == '1);
  p_cmpl :
  assert property (@(posedge i_clk) !rst_n || cmpl_match == '1);
  p_atomic_head :
  assert property (@(posedge i_clk) !rst_n || atomic_head_ok);

  // Every entry the queue holds matches its shadow. These are the induction
  // invariants of the forwarding proof and read the queue's own registers.
  for (genvar i = 0; i < N; i++) begin : g_entry_match
    shadow_t model;
    logic drained_all;
    logic valid_ok;
    logic ctrl_ok;
    logic info_ok;
    logic data_ok;

    assign model = shadow_r[i];
    assign drained_all = model.handed && model.drained0 && (model.drained1 || !model.split);
    assign valid_ok = (!u_dut.ctrl_r[i].valid || model.valid) &&
        (!model.valid || drained_all || u_dut.ctrl_r[i].valid) &&
        (!model.atomic || !model.handed || !u_dut.ctrl_r[i].valid);
    assign ctrl_ok = !u_dut.ctrl_r[i].valid || (
        u_dut.ctrl_r[i].committed == model.committed &&
        u_dut.ctrl_r[i].addr0 == model.addr0 &&
        u_dut.ctrl_r[i].addr1 == model.addr1 &&
        u_dut.ctrl_r[i].split == model.split &&
        u_dut.ctrl_r[i].fault == model.fault &&
        u_dut.ctrl_r[i].offset_known == model.addr0 &&
        u_dut.ctrl_r[i].data_known == model.data_known &&
        u_dut.ctrl_r[i].addr_done == model.done &&
        (u_dut.ctrl_r[i].cmpl_sent || !model.completed) &&
        u_dut.ctrl_r[i].handed == model.handed &&
        u_dut.ctrl_r[i].drained0 == model.drained0 &&
        u_dut.ctrl_r[i].drained1 == model.drained1 &&
        u_dut.ctrl_r[i].read_open == model.read_open);
    assign info_ok = !u_dut.ctrl_r[i].valid || (
        u_dut.info_r[i].wrap == model.wrap &&
        u_dut.info_r[i].age == model.age &&
        u_dut.info_r[i].size == model.size &&
        u_dut.info_r[i].kind == (model.atomic ? u_dut.info_r[i].kind : KIND_STORE) &&
        (u_dut.info_r[i].kind inside {KIND_LR, KIND_SC, KIND_AMO}) == model.atomic &&
        u_dut.info_r[i].atomic == model.atomic && (u_dut.info_r[i].kind == KIND_LR) == model.lr &&
        (!model.addr0 || (u_dut.info_r[i].word0 == model.word0 &&
                           u_dut.info_r[i].mask0 == model.mask0 &&
                           u_dut.info_r[i].offset == model.offset)) &&
        (!model.addr1 || (u_dut.info_r[i].word1 == model.word1 &&
                           u_dut.info_r[i].mask1 == model.mask1)) &&
        (!model.handed || (u_dut.info_r[i].wc0 == model.wc0 &&
                            u_dut.info_r[i].wc1 == model.wc1)));
    assign data_ok = !u_dut.ctrl_r[i].valid || !model.data_known ||
        u_dut.data_r[i] == (model.addr0 ? lanes(
        model.data, model.offset
    ) : model.data);

    // The shadow's own order of events
    logic model_ok;

    assign model_ok = (!model.addr1 || (model.addr0 && model.split)) &&
        (!model.done || model.fault || (model.addr0 && (!model.split || model.addr1))) &&
        (!model.completed || (model.done && (model.data_known || model.fault))) &&
        (!model.committed || (model.completed && !model.fault) || model.atomic) &&
        (!model.completed || !model.atomic) &&
        (!model.lr || model.atomic) &&
        (!model.atomic || (!model.split && model.committed == model.handed)) &&
        (!model.handed || model.committed) &&
        (!(model.drained0 || model.drained1) || model.handed);

    p_model_order :
    assert property (@(posedge i_clk) !rst_n || !model.valid || model_ok);
    // Uncommitted stores sit just below the tail in age order, and every
    // store still forwarding lies between the head and the tail
    logic [LIN_W-1:0] from_tail;
    logic [LIN_W-1:0] from_head;
    logic rtl_valid;

    assign rtl_valid = u_dut.ctrl_r[i].valid;
    assign from_tail = distance(linear(model.wrap, IDX_W'(i)), tail_lin);
    assign from_head = distance(head_lin, linear(model.wrap, IDX_W'(i)));

    p_model_age :
    assert property (@(posedge i_clk)
        !rst_n || !model.valid || model.committed ||
        (from_tail != '0 && age_t'(from_tail) == age_t'(next_age_r - model.age)));
    p_model_span :
    assert property (@(posedge i_clk)
        !rst_n || ((!model.valid || drained_all) && !rtl_valid) ||
        from_head < occupancy);
    p_entry_valid :
    assert property (@(posedge i_clk) !rst_n || valid_ok);
    p_entry_ctrl :
    assert property (@(posedge i_clk) !rst_n || ctrl_ok);
    p_entry_info :
    assert property (@(posedge i_clk) !rst_n || info_ok);
    p_entry_data :
    assert property (@(posedge i_clk) !rst_n || data_ok);
  end

  // Every age between the retire pointer and the next dispatch belongs to an
  // uncommitted store
  logic [LIN_W:0] uncommitted;

  always_comb begin
    uncommitted = '0;
    for (int unsigned i = 0; i < N; i++) begin
      uncommitted = uncommitted + (LIN_W + 1)'(shadow_r[i].valid && !shadow_r[i].committed);
    end
  end

  p_model_window :
  assert property (@(posedge i_clk)
      !rst_n || (window == age_t'(uncommitted) && occupancy <= LIN_W'(N)));
  p_model_pointers :
  assert property (@(posedge i_clk)
      !rst_n || (int'(tail_r.idx) < N && int'(drain_pos_r.idx) < N && int'(head.idx) < N));
  p_drain_pos :
  assert property (@(posedge i_clk) !rst_n || u_dut.u_head.drain_pos_r == drain_pos_r);

  // Reachability of the interesting answers
  c_fwd_three :
  cover property (@(posedge i_clk) check_rsp && $countones(
      s4_r.fwd
  ) >= 3 && s4_r.entry[0] != s4_r.entry[7] && s4_r.fwd[0] && s4_r.fwd[7]);
  c_wait :
  cover property (@(posedge i_clk) check_rsp && s4_r.waits != '0 && s4_r.fwd != '0);
  c_lap_behind :
  cover property (@(posedge i_clk) check_rsp && s4_r.fwd != '0 && s4_r.behind[0] == LIN_W'(N));
  c_handed_forward :
  cover property (@(posedge i_clk) check_rsp && s4_r.fwd[0] && handed_first);
  c_atomic_done_behind_store :
  cover property (@(posedge i_clk) atomic_done_legal && head_model.data_known && !head_model.lr &&
      occupancy > 1);
  c_hold :
  cover property (@(posedge i_clk) check_rsp && s4_r.hold != '0 && s4_r.fwd != '0);

  //--------------------------------------------------------------------
  // The same properties as concurrent assertions for the simulators
  //--------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [WORD_BYTES-1:0] load_found;
  assign load_found = pick_valid;

  a_fwd_hit :
  assert property (@(posedge i_clk) disable iff (!rst_n) fwd_req[0].valid |=> fwd_hit[0] == ($past(
      load_found
  ) != '0));
  a_fwd_mask :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      check_rsp |-> fwd_rsp[0].fwd_mask == s4_r.fwd);
  a_fwd_data :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      check_rsp |-> ((fwd_rsp[0].fwd_data ^ s4_r.data) & byte_bits(
      s4_r.fwd
  )) == '0);
  a_wait_data :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      check_rsp |-> fwd_rsp[0].wait_data == (s4_r.waits != '0));
  a_wait_idx :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      check_rsp |-> (s4_r.hold != '0 ? hold_match : (!fwd_rsp[0].wait_data || wait_match)));
  a_wait_atomic :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      check_rsp |-> fwd_rsp[0].wait_atomic == (s4_r.hold != '0));
  a_any_store :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      check_rsp |-> fwd_rsp[0].any_store == ((s4_r.fwd | s4_r.waits | s4_r.hold) != '0));
  a_src_oldest :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      check_rsp && s4_r.fwd != '0 |-> fwd_rsp[0].src_oldest == oldest_pos);
  a_hand_first :
  assert property (@(posedge i_clk) disable iff (!rst_n) hand_match[0]);
  a_hand_second :
  assert property (@(posedge i_clk) disable iff (!rst_n) drain_cand0 |-> hand_match[1]);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!rst_n) alloc_take != '0 |-> !alloc_overwrites);
  a_flush_tail :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      flush_valid |-> flush_hit == any_kill && (!any_kill || flush_tail == position(
      kill_oldest
  )));
  a_levels :
  assert property (@(posedge i_clk) disable iff (!rst_n) level_match == '1);
  a_cmpl :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      cmpl[0].valid || cmpl[1].valid |-> cmpl_match == '1);
  a_atomic_head :
  assert property (@(posedge i_clk) disable iff (!rst_n) atomic_head_ok);
`endif

endmodule
