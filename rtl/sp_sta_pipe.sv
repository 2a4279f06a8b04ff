// Store-address pipe, one half of a store per stage.
//
// Stage 0 adds and splits, stage 1 translates, stage 2 writes the physical
// word address and byte mask into the store queue, and stage 3 sends the half
// to the load queue's violation search. A store that misses the TLB parks in
// one of two retry slots until its walk is done, and the core waits meanwhile.
// Two slots are enough because only the store behind the missing one can
// already be in the pipe. LR, SC and AMO take the same path without a split,
// and LR looks up load permissions and reports load faults.
module sp_sta_pipe
  import sp_lsu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Core issue
    input  logic                  i_issue_valid,
    output logic                  o_issue_ready,
    input  logic   [SQ_IDX_W-1:0] i_issue_sq_idx,
    input  xdata_t                i_issue_base,
    input  logic   [        11:0] i_issue_offset,

    // Store queue read
    output logic      [SQ_IDX_W-1:0] o_sq_rd_idx,
    input  mem_size_e                i_sq_rd_size,
    input  mem_kind_e                i_sq_rd_kind,
    input  age_t                     i_sq_rd_age,
    input  sq_pos_t                  i_sq_head,

    // Flush and translation control
    input logic        i_flush_valid,
    input age_t        i_flush_age,
    // The TLB uses the rest of the translation control
    /* verilator lint_off UNUSEDSIGNAL */
    input xlate_ctrl_t i_xlate,
    /* verilator lint_on UNUSEDSIGNAL */

    // Translation
    output tlb_req_t                 o_tlb_req,
    input  tlb_rsp_t                 i_tlb_rsp,
    input  logic     [PTW_SLOTS-1:0] i_tlb_miss_busy,

    // Store queue and load queue
    output sq_addr_t                    o_sq_addr,
    output viol_search_t                o_viol_search,
    output logic                        o_done_valid,
    output logic         [SQ_IDX_W-1:0] o_done_idx
);

  localparam int unsigned RETRY_SLOTS = 2;

  // One half of a store as it moves down the pipe
  typedef struct packed {
    sq_pos_t    pos;
    age_t       age;
    mem_kind_e  kind;
    mem_size_e  size;
    xdata_t     addr;
    logic [2:0] offset;
    logic       split;
    logic       half;
    byte_mask_t mask;
  } op_t;

  // Result of stage 1
  typedef struct packed {
    logic       fault;
    cause_e     cause;
    logic       last;
    word_addr_t word_addr;
  } xlate_t;

  // What stage 2 keeps of a half
  typedef struct packed {
    sq_pos_t    pos;
    age_t       age;
    va_t        va;
    logic       split;
    logic       half;
    byte_mask_t mask;
    xlate_t     xlate;
  } write_t;

  // What stage 3 keeps of a half
  typedef struct packed {
    sq_pos_t    pos;
    age_t       age;
    byte_mask_t mask;
    logic       fault;
    logic       last;
    word_addr_t word_addr;
  } search_t;

  function automatic logic flushed(logic flush_valid, age_t flush_age, age_t age);
    return flush_valid && !age_older(age, flush_age);
  endfunction

  logic xlate_on;

  assign xlate_on = i_xlate.en && (i_xlate.priv != PRIV_M);

  //--------------------------------------------------------------------
  // Stage 0
  //--------------------------------------------------------------------

  logic                      ready_r;
  logic                      ready_nxt;
  logic                      half1_valid_r;
  logic                      half1_valid_nxt;
  op_t                       half1_r;
  logic    [RETRY_SLOTS-1:0] retry_valid_r;
  logic    [RETRY_SLOTS-1:0] retry_valid_nxt;
  op_t     [RETRY_SLOTS-1:0] retry_op_r;
  logic    [RETRY_SLOTS-1:0] retry_full_r;
  ptw_id_t [RETRY_SLOTS-1:0] retry_miss_id_r;
  logic    [RETRY_SLOTS-1:0] retry_awake;
  logic                      retry_pick;

  logic                      s0_half1;
  logic                      s0_retry;
  logic                      s0_core;
  logic                      s0_valid;
  logic                      s0_kill;
  logic                      s0_drop;
  op_t                       s0_op;
  xdata_t                    core_addr;
  logic                      core_wrap;
  logic    [           15:0] s0_mask;

  // A slot wakes when its walk is done, or when any walk slot is free
  always_comb begin
    for (int i = 0; i < RETRY_SLOTS; i++) begin
      if (retry_full_r[i]) begin
        retry_awake[i] = retry_valid_r[i] && !(&i_tlb_miss_busy);
      end else begin
        retry_awake[i] = retry_valid_r[i] && !i_tlb_miss_busy[retry_miss_id_r[i]];
      end
    end
  end

  assign retry_pick = !retry_awake[0];

  // Source select: second half, then a retry, then the core
  assign s0_half1 = half1_valid_r;
  assign s0_retry = !half1_valid_r && |retry_awake;
  assign s0_core = i_issue_valid && ready_r;
  assign s0_valid = s0_half1 || s0_retry || s0_core;

  assign o_issue_ready = ready_r;
  assign o_sq_rd_idx = i_issue_sq_idx;

  // The wrap bit of the queue position comes from the head, because every
  // store that can be issued lies between the head and the tail.
  assign core_addr = i_issue_base + {{(XLEN - 12) {i_issue_offset[11]}}, i_issue_offset};
  assign core_wrap = (i_issue_sq_idx >= i_sq_head.idx) ? i_sq_head.wrap : !i_sq_head.wrap;

  always_comb begin
    s0_op = half1_r;
    if (s0_half1) begin
      s0_op.addr = {half1_r.addr[XLEN-1:3] + 1'b1, 3'b000};
      s0_op.half = 1'b1;
    end else if (s0_retry) begin
      s0_op = retry_op_r[retry_pick];
    end else begin
      s0_op.pos    = '{wrap: core_wrap, idx: i_issue_sq_idx};
      s0_op.age    = i_sq_rd_age;
      s0_op.kind   = i_sq_rd_kind;
      s0_op.size   = i_sq_rd_size;
      s0_op.addr   = core_addr;
      s0_op.offset = core_addr[2:0];
      s0_op.half   = 1'b0;
    end

    // Split at the 8-byte boundary. A misaligned atomic faults whole in stage 1.
    s0_mask     = access_mask(s0_op.offset, s0_op.size);
    s0_op.split = |s0_mask[15:8] && s0_op.kind == KIND_STORE;
    s0_op.mask  = s0_op.half ? s0_mask[15:8] : s0_mask[7:0];
  end

  assign s0_kill = flushed(i_flush_valid, i_flush_age, s0_op.age);
  assign half1_valid_nxt = s0_valid && !s0_kill && s0_op.split && !s0_op.half;

  //--------------------------------------------------------------------
  // Stage 1
  //--------------------------------------------------------------------

  logic   s1_valid_r;
  op_t    s1_r;
  logic   s1_kill;
  logic   s1_range_ok;
  logic   [2:0] s1_align_mask;
  logic   s1_misaligned;
  logic   s1_load_perm;
  logic   s1_wait;
  logic   s1_park;
  xlate_t s1_xlate;

  assign s1_kill = flushed(i_flush_valid, i_flush_age, s1_r.age);

  // Address range: canonical with translation, 40 bits without
  assign s1_range_ok = xlate_on ? (&s1_r.addr[XLEN-1:VA_W-1] || ~|s1_r.addr[XLEN-1:VA_W-1])
                                : ~|s1_r.addr[XLEN-1:PA_W];

  // LR, SC and AMO must be naturally aligned
  assign s1_align_mask = 3'(size_bytes(s1_r.size) - 4'd1);
  assign s1_misaligned = s1_r.kind != KIND_STORE && |(s1_r.offset & s1_align_mask);
  assign s1_load_perm = s1_r.kind == KIND_LR;

  assign o_tlb_req.valid = s1_valid_r && !s1_kill && s1_range_ok && !s1_misaligned;
  assign o_tlb_req.va = s1_r.addr[VA_W-1:0];
  assign o_tlb_req.store = !s1_load_perm;

  always_comb begin
    s1_xlate.fault = s1_misaligned || !s1_range_ok || i_tlb_rsp.fault;
    if (s1_misaligned) begin
      s1_xlate.cause = s1_load_perm ? CAUSE_LD_MISALIGNED : CAUSE_ST_MISALIGNED;
    end else if (!s1_range_ok) begin
      if (s1_load_perm) begin
        s1_xlate.cause = xlate_on ? CAUSE_LD_PAGE : CAUSE_LD_ACCESS;
      end else begin
        s1_xlate.cause = xlate_on ? CAUSE_ST_PAGE : CAUSE_ST_ACCESS;
      end
    end else begin
      s1_xlate.cause = i_tlb_rsp.cause;
    end
    s1_xlate.last = !s1_r.split || s1_r.half || s1_xlate.fault;
    s1_xlate.word_addr = xlate_on ? {i_tlb_rsp.ppn, s1_r.addr[PAGE_OFF_W-1:3]}
                                  : s1_r.addr[PA_W-1:3];
  end

  // Anything short of a hit or a fault parks the half in a retry slot
  assign s1_wait = !s1_xlate.fault && !(i_tlb_rsp.hit && !i_tlb_rsp.miss && !i_tlb_rsp.miss_full);
  assign s1_park = s1_valid_r && !s1_kill && s1_wait;

  // A faulting or parked half 0 takes its half 1 out of stage 0. A parked
  // store later comes back whole.
  assign s0_drop = s0_half1 && s1_valid_r && !s1_r.half && (s1_wait || s1_xlate.fault);

  //--------------------------------------------------------------------
  // Retry slots
  //--------------------------------------------------------------------

  logic park_slot;
  logic park_found;

  always_comb begin
    for (int i = 0; i < RETRY_SLOTS; i++) begin
      retry_valid_nxt[i] = retry_valid_r[i] && !(s0_retry && retry_pick == 1'(i)) &&
          !flushed(i_flush_valid, i_flush_age, retry_op_r[i].age);
    end
    park_found = !(&retry_valid_nxt);
    park_slot  = retry_valid_nxt[0];
    if (s1_park) begin
      retry_valid_nxt[park_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_park) begin
      retry_op_r[park_slot]      <= s1_r;
      retry_full_r[park_slot]    <= !i_tlb_rsp.miss || i_tlb_rsp.miss_full;
      retry_miss_id_r[park_slot] <= i_tlb_rsp.miss_id;
    end
  end

  // The core may issue only into an empty pipe front with no parked store
  assign ready_nxt = !half1_valid_nxt && !(|retry_valid_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r       <= 1'b0;
      half1_valid_r <= 1'b0;
      retry_valid_r <= '0;
    end else begin
      ready_r       <= ready_nxt;
      half1_valid_r <= half1_valid_nxt;
      retry_valid_r <= retry_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (half1_valid_nxt) begin
      half1_r <= s0_op;
    end
  end

  //--------------------------------------------------------------------
  // Stage 2
  //--------------------------------------------------------------------

  logic   s2_valid_r;
  write_t s2_r;
  logic   s2_kill;

  assign s2_kill = flushed(i_flush_valid, i_flush_age, s2_r.age);

  // Store-queue write
  assign o_sq_addr.valid = s2_valid_r && !s2_kill;
  assign o_sq_addr.sq_idx = s2_r.pos.idx;
  assign o_sq_addr.half = s2_r.half;
  assign o_sq_addr.split = s2_r.split;
  assign o_sq_addr.word_addr = s2_r.xlate.word_addr;
  assign o_sq_addr.mask = s2_r.mask;
  assign o_sq_addr.fault = s2_r.xlate.fault;
  assign o_sq_addr.cause = s2_r.xlate.cause;
  assign o_sq_addr.va = s2_r.va;

  //--------------------------------------------------------------------
  // Stage 3
  //--------------------------------------------------------------------

  logic    s3_valid_r;
  search_t s3_r;
  logic    s3_kill;

  assign s3_kill = flushed(i_flush_valid, i_flush_age, s3_r.age);

  // Violation search, the cycle after the store queue took the address
  assign o_viol_search.valid = s3_valid_r && !s3_kill && !s3_r.fault;
  assign o_viol_search.sq_pos = s3_r.pos;
  assign o_viol_search.word_addr = s3_r.word_addr;
  assign o_viol_search.mask = s3_r.mask;
  assign o_viol_search.last = s3_r.last;

  assign o_done_valid = s3_valid_r && !s3_kill && s3_r.last;
  assign o_done_idx = s3_r.pos.idx;

  //--------------------------------------------------------------------
  // Stage registers
  //--------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid && !s0_kill && !s0_drop;
      s2_valid_r <= s1_valid_r && !s1_kill && !s1_wait;
      s3_valid_r <= s2_valid_r && !s2_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r <= s0_op;
    s2_r <= '{
        pos: s1_r.pos,
        age: s1_r.age,
        va: s1_r.addr[VA_W-1:0],
        split: s1_r.split,
        half: s1_r.half,
        mask: s1_r.mask,
        xlate: s1_xlate
    };
    s3_r <= '{
        pos: s2_r.pos,
        age: s2_r.age,
        mask: s2_r.mask,
        fault: s2_r.xlate.fault,
        last: s2_r.xlate.last,
        word_addr: s2_r.xlate.word_addr
    };
  end

  //--------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------

`ifndef SYNTHESIS
  // A parked store always finds a free slot
  a_retry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_park |-> park_found);

  // The core never issues while the front of the pipe is taken
  a_issue_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r |-> (!half1_valid_r && retry_valid_r == '0));

  // Half 1 follows its own half 0
  a_half1_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      half1_valid_r |-> (s1_valid_r && !s1_r.half && s1_r.pos == half1_r.pos));

  // Only plain stores split
  a_atomic_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r && s1_r.kind != KIND_STORE
      |-> !s1_r.split);

  // Every search follows a store-queue write of its half
  a_search_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_viol_search.valid |-> $past(
      o_sq_addr.valid && !s2_r.xlate.fault
  ));
`endif

endmodule
