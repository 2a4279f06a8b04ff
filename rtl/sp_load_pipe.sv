// Load pipe from issue to writeback in five stages.
//
// Stage 0 picks a load-queue replay, the second half of a split access or the
// core's issue, stage 1 translates and asks for a data bank, and stage 2 reads
// the cache and searches the store queue. Plain hits write back from stage 3,
// and stage 4 merges forwarded bytes, joins split halves and reports to the
// load queue. The pipe never stalls, so an op that cannot finish goes back to
// the load queue. Pipe 0 also writes back the atomics unit's results, and
// starts nothing new while one waits, so the writeback register frees soon.
// A prefetch probe takes stage 0 only when nothing else wants it, looks up the
// TLB and the tag copy, may ask the miss unit for its line in stage 3 and ends
// there, with no load-queue event and no writeback.
module sp_load_pipe
  import sp_lsu_pkg::*;
#(
    parameter int unsigned PIPE_ID    = 0,
    parameter int unsigned LQ_ENTRIES = 72,
    parameter int unsigned L1_KIB     = 64,
    parameter int unsigned L1_WAYS    = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Core issue
    input  logic                  i_issue_valid,
    output logic                  o_issue_ready,
    input  logic   [LQ_IDX_W-1:0] i_issue_lq_idx,
    input  xdata_t                i_issue_base,
    input  logic   [        11:0] i_issue_offset,

    // Load queue read and replay
    output logic       [LQ_IDX_W-1:0] o_lq_rd_idx,
    input  lq_static_t                i_lq_rd_info,
    input  wait_e                     i_lq_rd_hold,
    input  lq_replay_t                i_replay,
    input  logic                      i_replay_nxt_valid,
    output logic                      o_replay_take,
    output logic                      o_issue_valid_s0,
    output logic       [LQ_IDX_W-1:0] o_issue_idx_s0,

    // Prefetch probes and training
    input  pf_probe_t i_probe,
    output logic      o_probe_take,
    input  pf_epoch_t i_pf_epoch,
    input  logic      i_pf_drop,
    output pf_done_t  o_probe_done,
    output pf_train_t o_train,
    output logic      o_pf_use,

    // Flush and translation control
    input logic        i_flush_valid,
    input age_t        i_flush_age,
    // The TLB uses the rest of the translation control
    /* verilator lint_off UNUSEDSIGNAL */
    input xlate_ctrl_t i_xlate,
    /* verilator lint_on UNUSEDSIGNAL */

    // Translation
    output tlb_req_t o_tlb_req,
    input  tlb_rsp_t i_tlb_rsp,

    // Load queue head, and whether stage 1 holds it
    input  logic [LQ_IDX_W-1:0] i_head_idx,
    output logic                o_tlb_head,

    // Data cache, and its whole-line writes one and two cycles ahead
    output dc_ld_req_t       o_dc_req,
    input  logic             i_dc_grant,
    input  logic       [1:0] i_line_wr_soon,
    output logic             o_head_split_wait,
    output logic       o_dc_s2_valid,
    output tag_t       o_dc_s2_tag,
    // Way and state of a hit matter only to the line pipe
    /* verilator lint_off UNUSEDSIGNAL */
    input  dc_ld_rsp_t i_dc_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Store-queue forwarding
    output fwd_req_t o_fwd_req,
    input  logic     i_fwd_hit,
    input  fwd_rsp_t i_fwd_rsp,

    // Misses
    output ld_miss_req_t o_miss_req,
    input  ld_miss_rsp_t i_miss_rsp,

    // Snoop and eviction marks
    input line_mark_t i_mark,

    // Load queue updates
    output lq_exec_t   o_exec,
    output lq_report_t o_report,
    output lq_wb_t     o_lq_wb,

    // Atomics unit result, taken by pipe 0 only
    input  atomic_wb_t i_atomic_wb,
    output logic       o_atomic_wb_ack,

    // Writeback
    output logic                  o_wb_valid,
    output logic   [LQ_IDX_W-1:0] o_wb_lq_idx,
    output age_t                  o_wb_age,
    output rd_t                   o_wb_rd,
    output xdata_t                o_wb_data,
    output logic                  o_wb_fault,
    output cause_e                o_wb_cause,
    output va_t                   o_wb_tval
);

  localparam int unsigned SETS = L1_KIB * 1024 / LINE_BYTES / L1_WAYS;
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned TAG_LSB = LINE_OFF_W + SET_BITS;
  localparam int unsigned LQ_VA_W = $bits(o_exec.va);

  // One half of a load as it moves down the pipe
  typedef struct packed {
    logic [LQ_IDX_W-1:0] lq_idx;
    lq_static_t          info;
    xdata_t              addr;
    pa_t                 load_addr;
    logic                split;
    logic                half;
    byte_mask_t          mask;
    wait_e               hold;
    logic                probe;
    logic                drop;
    logic [PF_QIDX_W-1:0] qidx;
    pf_epoch_t           epoch;
  } op_t;

  // Translation and bank grant, from stage 1
  typedef struct packed {
    logic    ok;
    logic    fault;
    cause_e  cause;
    logic    tlb_miss;
    ptw_id_t miss_id;
    logic    granted;
  } status_t;

  typedef struct packed {
    status_t    status;
    word_addr_t word_addr;
  } xlate_t;

  // Cache read, from stage 2
  typedef struct packed {
    logic   hit;
    logic   pf_first;
    xdata_t data;
  } cache_t;

  // Forwarding and miss answers, from stage 3
  typedef struct packed {
    logic         fwd_hit;
    logic         wrote;
    ld_miss_rsp_t miss;
  } late_t;

  function automatic logic flushed(logic flush_valid, age_t flush_age, age_t age);
    return flush_valid && !age_older(age, flush_age);
  endfunction

  logic xlate_on;

  assign xlate_on = i_xlate.en && (i_xlate.priv != PRIV_M);

  //--------------------------------------------------------------------
  // Stage 0
  //--------------------------------------------------------------------

  logic                  ready_r;
  logic                  ready_nxt;
  logic                  half1_valid_r;
  logic                  half1_valid_nxt;
  op_t                   half1_r;
  op_t                   half1_nxt;

  logic                  s0_half1;
  logic                  s0_replay;
  logic                  s0_core;
  logic                  s0_probe;
  logic                  s0_load;
  logic                  s0_kill;
  op_t                   s0_op;
  op_t                   s0_half1_op;
  logic       [XLEN-4:0] s0_next_word;
  byte_mask_t            s0_mask1;
  xdata_t                replay_base;
  xdata_t                probe_addr;
  op_t                   probe_op;
  xdata_t                core_addr;
  logic       [XLEN-4:0] core_next_word;
  logic                  core_split;
  byte_mask_t            core_mask0;
  byte_mask_t            core_mask1;
  xdata_t                replay_addr;
  logic       [XLEN-4:0] replay_next_word;
  logic                  replay_split;
  byte_mask_t            replay_mask0;
  byte_mask_t            replay_mask1;

  // An atomic writeback waits for a free writeback register. While it is
  // offered, no replay starts and issue ready goes low, so the stages in
  // flight drain. We test the request, not its acknowledge, because the
  // acknowledge depends on stage 4's late outcome.
  atomic_wb_t            atomic_wb;
  logic                  atomic_wait;
  logic                  head_defer;
  logic                  head_split_wait_r;

  assign atomic_wb   = (PIPE_ID == 0) ? i_atomic_wb : '0;
  assign atomic_wait = atomic_wb.valid;

  // The atomics unit still offers a result in the cycle of a flush that
  // removes its op (an LR that has performed), so the writeback register
  // drops it here, as it does the stages' own writebacks.
  atomic_wb_t atomic_wb_live;

  always_comb begin
    atomic_wb_live       = atomic_wb;
    atomic_wb_live.valid = atomic_wb.valid && !flushed(i_flush_valid, i_flush_age, atomic_wb.age);
  end

  // The head load does not enter stage 1 when a whole-line write will take
  // the banks in the cycle of its bank request, or of its second half's.
  // Installs can come without end and in step with its replays, and each
  // such refusal would cost it a whole replay.
  assign head_defer = i_replay.lq_idx == i_head_idx
      && (i_line_wr_soon[0] || (replay_split && i_line_wr_soon[1]));

  // A split head that waited asks the line pipe to space its writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_split_wait_r <= 1'b0;
    end else begin
      head_split_wait_r <= i_replay.valid && !half1_valid_r && !atomic_wait && head_defer
          && replay_split;
    end
  end

  assign o_head_split_wait = head_split_wait_r;

  // Source select: second half, then replay, then the core, then a probe.
  // The probe's choice uses the same registered ready as the core's issue,
  // so it never takes a slot that a load could have had.
  assign s0_half1 = half1_valid_r;
  assign s0_replay = !half1_valid_r && i_replay.valid && !atomic_wait && !head_defer;
  assign s0_core = i_issue_valid && ready_r;
  assign s0_probe = i_probe.valid && !half1_valid_r && !i_replay.valid && !s0_core;
  assign s0_load = s0_half1 || s0_replay || s0_core;
  assign o_probe_take = s0_probe;

  assign o_issue_ready = ready_r;
  assign o_replay_take = s0_replay;
  assign o_lq_rd_idx = i_issue_lq_idx;
  assign o_issue_valid_s0 = s0_core;
  assign o_issue_idx_s0 = i_issue_lq_idx;

  // Without translation a replay takes the address as the load queue kept
  // it. If the queue keeps only 39 bits, bit 39 reads as zero.
  assign replay_base = xlate_on ? {{(XLEN - VA_W) {i_replay.va[VA_W-1]}}, i_replay.va[VA_W-1:0]}
                                : XLEN'(i_replay.va);

  // Addresses and split, for the core and for a replay
  sp_agen u_core_agen (
      .i_base     (i_issue_base),
      .i_offset   (i_issue_offset),
      .i_size     (i_lq_rd_info.size),
      .o_addr     (core_addr),
      .o_next_word(core_next_word),
      .o_split    (core_split),
      .o_mask0    (core_mask0),
      .o_mask1    (core_mask1)
  );

  sp_agen u_replay_agen (
      .i_base     (replay_base),
      .i_offset   (12'd0),
      .i_size     (i_replay.info.size),
      .o_addr     (replay_addr),
      .o_next_word(replay_next_word),
      .o_split    (replay_split),
      .o_mask0    (replay_mask0),
      .o_mask1    (replay_mask1)
  );

  always_comb begin
    s0_op = half1_r;
    s0_next_word = '0;
    s0_mask1 = '0;
    if (s0_half1) begin
      s0_op = half1_r;
    end else if (s0_replay) begin
      s0_op.lq_idx    = i_replay.lq_idx;
      s0_op.info      = i_replay.info;
      s0_op.addr      = replay_addr;
      s0_op.load_addr = PA_W'(replay_addr);
      s0_op.split     = replay_split;
      s0_op.half      = 1'b0;
      s0_op.mask      = replay_mask0;
      s0_op.hold      = WAIT_NONE;
      s0_op.probe     = 1'b0;
      s0_op.drop      = 1'b0;
      s0_op.qidx      = '0;
      s0_op.epoch     = '0;
      s0_next_word    = replay_next_word;
      s0_mask1        = replay_mask1;
    end else begin
      s0_op.lq_idx    = i_issue_lq_idx;
      s0_op.info      = i_lq_rd_info;
      s0_op.addr      = core_addr;
      s0_op.load_addr = core_addr[PA_W-1:0];
      s0_op.split     = core_split;
      s0_op.half      = 1'b0;
      s0_op.mask      = core_mask0;
      s0_op.hold      = i_lq_rd_hold;
      s0_op.probe     = 1'b0;
      s0_op.drop      = 1'b0;
      s0_op.qidx      = '0;
      s0_op.epoch     = '0;
      s0_next_word    = core_next_word;
      s0_mask1        = core_mask1;
    end
  end

  // The second half starts from a register and needs no adder of its own
  always_comb begin
    s0_half1_op      = s0_op;
    s0_half1_op.addr = {s0_next_word, 3'b000};
    s0_half1_op.half = 1'b1;
    s0_half1_op.mask = s0_mask1;
  end

  assign s0_kill = flushed(i_flush_valid, i_flush_age, s0_op.info.age);
  assign half1_valid_nxt = s0_load && !s0_kill && s0_op.split && !s0_op.half;

  // A probe needs no adder and joins behind the loads' select, so the core's
  // issue valid reaches only the last mux before stage 1. A flush never
  // removes a probe.
  assign probe_addr = xlate_on ? {{(XLEN - VA_W) {i_probe.line[VA_W-1]}}, i_probe.line, LINE_OFF_W'(0)}
                               : XLEN'({i_probe.line, LINE_OFF_W'(0)});

  always_comb begin
    probe_op           = '0;
    probe_op.addr      = probe_addr;
    probe_op.load_addr = PA_W'(probe_addr);
    probe_op.mask      = 8'h01;
    probe_op.hold      = WAIT_NONE;
    probe_op.probe     = 1'b1;
    probe_op.qidx      = i_probe.qidx;
    probe_op.epoch     = i_probe.epoch;
  end
  assign ready_nxt = !i_replay_nxt_valid && !half1_valid_nxt && !atomic_wait;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r       <= 1'b0;
      half1_valid_r <= 1'b0;
    end else begin
      ready_r       <= ready_nxt;
      half1_valid_r <= half1_valid_nxt;
    end
  end

  always_comb begin
    half1_nxt = half1_r;
    if (half1_valid_nxt) begin
      half1_nxt = s0_half1_op;
    end
  end

  always_ff @(posedge i_clk) begin
    half1_r <= half1_nxt;
  end

  //--------------------------------------------------------------------
  // Stage 1
  //--------------------------------------------------------------------

  logic       s1_valid_r;
  op_t        s1_r;
  logic       s1_kill;
  logic       s1_drop;
  logic       s1_range_ok;
  word_addr_t s1_word_addr;
  xlate_t     s1_xlate;

  assign s1_kill = flushed(i_flush_valid, i_flush_age, s1_r.info.age) && !s1_r.probe;

  // A probe of an old epoch, or one met by a mode change or a disable, goes on
  // to stage 3 only to report its end, and starts no walk and no miss
  assign s1_drop = s1_r.probe && (s1_r.epoch != i_pf_epoch || i_pf_drop);

  // Address range: canonical with translation, 40 bits without
  assign s1_range_ok = xlate_on ? (&s1_r.addr[XLEN-1:VA_W-1] || ~|s1_r.addr[XLEN-1:VA_W-1])
                                : ~|s1_r.addr[XLEN-1:PA_W];

  // Translation
  assign o_tlb_req.valid = s1_valid_r && !s1_kill && !s1_drop && s1_range_ok;
  assign o_tlb_req.va = s1_r.addr[VA_W-1:0];
  assign o_tlb_req.store = 1'b0;
  assign o_tlb_req.probe = s1_r.probe;
  assign o_tlb_head = !s1_r.probe && s1_r.lq_idx == i_head_idx;

  assign s1_word_addr = xlate_on ? {i_tlb_rsp.ppn, s1_r.addr[PAGE_OFF_W-1:3]} : s1_r.addr[PA_W-1:3];

  // Bank request, set index from the translated address
  assign o_dc_req.valid = s1_valid_r && s1_range_ok;
  assign o_dc_req.set = SET_W'(s1_word_addr[LINE_OFF_W-3+:SET_BITS]);
  assign o_dc_req.bank = s1_r.addr[LINE_OFF_W-1:3];
  assign o_dc_req.va_word = s1_r.addr[VA_W-1:3];
  assign o_dc_req.probe = s1_r.probe;
  assign o_dc_req.head = o_tlb_head;

  always_comb begin
    s1_xlate.status.fault = !s1_range_ok || i_tlb_rsp.fault;
    if (!s1_range_ok) begin
      s1_xlate.status.cause = xlate_on ? CAUSE_LD_PAGE : CAUSE_LD_ACCESS;
    end else begin
      s1_xlate.status.cause = i_tlb_rsp.cause;
    end
    s1_xlate.status.tlb_miss = !s1_xlate.status.fault && i_tlb_rsp.miss && !i_tlb_rsp.miss_full;
    s1_xlate.status.ok = !s1_xlate.status.fault && i_tlb_rsp.hit && !i_tlb_rsp.miss &&
                         !i_tlb_rsp.miss_full;
    s1_xlate.status.miss_id = i_tlb_rsp.miss_id;
    s1_xlate.status.granted = i_dc_grant;
    s1_xlate.word_addr = s1_word_addr;
  end

  //--------------------------------------------------------------------
  // Stage 2
  //--------------------------------------------------------------------

  logic   s2_valid_r;
  op_t    s2_r;
  xlate_t s2_xlate_r;
  logic   s2_kill;
  logic   s2_read;
  logic   s2_mark;
  line_addr_t s2_line;
  cache_t s2_cache;

  assign s2_kill = flushed(i_flush_valid, i_flush_age, s2_r.info.age) && !s2_r.probe;
  assign s2_read = s2_xlate_r.status.ok && s2_xlate_r.status.granted;

  // Tag compare in the cache
  assign o_dc_s2_valid = s2_valid_r && s2_read;
  assign o_dc_s2_tag = tag_t'(s2_xlate_r.word_addr[WORD_ADDR_W-1:TAG_LSB-3]);

  assign s2_cache.hit = i_dc_rsp.hit && s2_read;
  assign s2_cache.pf_first = i_dc_rsp.pf_first && s2_read && !s2_r.probe;
  assign s2_cache.data = i_dc_rsp.data;

  // Store-queue search
  assign o_fwd_req.valid = s2_valid_r && !s2_kill && !s2_r.probe && s2_xlate_r.status.ok;
  assign o_fwd_req.sq_pos = s2_r.info.sq_pos;
  assign o_fwd_req.word_addr = s2_xlate_r.word_addr;
  assign o_fwd_req.mask = s2_r.mask;

  // A half without a physical address is recorded with an empty mask so that
  // no violation search can match it. So is a held load, which will sleep.
  assign o_exec.valid = s2_valid_r && !s2_kill && !s2_r.probe;
  assign o_exec.lq_idx = s2_r.lq_idx;
  assign o_exec.half = s2_r.half;
  assign o_exec.split = s2_r.split;
  assign o_exec.va = LQ_VA_W'(s2_r.load_addr);
  assign o_exec.word_addr = s2_xlate_r.word_addr;
  assign o_exec.mask = s2_xlate_r.status.ok && s2_r.hold == WAIT_NONE ? s2_r.mask : '0;

  assign s2_line = s2_xlate_r.word_addr[WORD_ADDR_W-1:LINE_OFF_W-3];

  // A mark in this cycle changes the state after our tag compare
  assign s2_mark = i_mark.valid && i_mark.line == s2_line;

  //--------------------------------------------------------------------
  // Stage 3
  //--------------------------------------------------------------------

  logic   s3_valid_r;
  op_t    s3_r;
  xlate_t s3_xlate_r;
  cache_t s3_cache_r;
  logic   s3_kill;
  logic   s3_drop;
  logic   s3_miss;
  logic   s3_marked_r;
  logic   s3_mark;
  line_addr_t s3_line;
  logic   s3_fwd_hit;
  logic   s3_plain;
  logic   s3_wb;
  late_t  s3_late;
  logic   s4_wb;

  assign s3_kill = flushed(i_flush_valid, i_flush_age, s3_r.info.age) && !s3_r.probe;
  assign s3_drop = s3_r.probe && (s3_r.drop || s3_r.epoch != i_pf_epoch || i_pf_drop);
  assign s3_fwd_hit = i_fwd_hit && s3_xlate_r.status.ok;
  assign s3_line = s3_xlate_r.word_addr[WORD_ADDR_W-1:LINE_OFF_W-3];
  assign s3_mark = s3_marked_r || (i_mark.valid && i_mark.line == s3_line);

  // Miss request, also when stores may cover every byte
  assign o_miss_req.valid = s3_valid_r && !s3_kill && !s3_drop && s3_xlate_r.status.ok &&
                            s3_xlate_r.status.granted && !s3_cache_r.hit &&
                            s3_r.hold == WAIT_NONE;
  assign o_miss_req.line = s3_xlate_r.word_addr[WORD_ADDR_W-1:LINE_OFF_W-3];
  assign o_miss_req.prefetch = s3_r.probe;
  assign o_miss_req.head = !s3_r.probe && s3_r.lq_idx == i_head_idx;

  assign s3_miss = o_miss_req.valid && i_miss_rsp.ack;

  // How a probe ended. It never reaches stage 4.
  always_comb begin
    o_probe_done = '0;
    o_probe_done.valid = s3_valid_r && s3_r.probe;
    o_probe_done.qidx = s3_r.qidx;
    o_probe_done.epoch = s3_r.epoch;
    o_probe_done.walk_id = s3_xlate_r.status.miss_id;
    if (s3_drop || s3_xlate_r.status.fault) begin
      o_probe_done.result = PF_DONE;
    end else if (s3_xlate_r.status.tlb_miss) begin
      o_probe_done.result = PF_WALK;
    end else if (!s3_xlate_r.status.ok || !s3_xlate_r.status.granted) begin
      o_probe_done.result = PF_RETRY;
    end else if (s3_cache_r.hit || i_miss_rsp.ack || i_miss_rsp.wb_match) begin
      o_probe_done.result = PF_DONE;
      o_probe_done.alloc = s3_miss;
    end else begin
      o_probe_done.result = PF_RETRY;
    end
  end

  // Training: demand loads with a translation, once per load
  always_comb begin
    o_train = '0;
    o_train.valid = s3_valid_r && !s3_kill && !s3_r.probe && s3_r.info.kind == KIND_LOAD &&
                    !s3_r.half && s3_xlate_r.status.ok;
    o_train.pc_hash = s3_r.info.pc_hash;
    o_train.va = s3_r.addr[VA_W-1:0];
    o_train.age = s3_r.info.age;
    o_train.miss = s3_miss;
  end

  // First demand use of a prefetched line
  assign o_pf_use = s3_valid_r && !s3_r.probe &&
                    (s3_cache_r.pf_first || (o_miss_req.valid && i_miss_rsp.pf_merge));

  assign s3_late.fwd_hit = s3_fwd_hit;
  assign s3_late.wrote = s3_wb;
  assign s3_late.miss = i_miss_rsp;

  //--------------------------------------------------------------------
  // Stage 4
  //--------------------------------------------------------------------

  logic                       s4_valid_r;
  // Probes end in stage 3, so the probe fields and the first-use bit are
  // left unread here
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                        s4_r;
  cache_t                     s4_cache_r;
  /* verilator lint_on UNUSEDSIGNAL */
  line_addr_t                 s4_line_r;
  logic                       s4_marked_r;
  logic                       s4_mark;
  status_t                    s4_status_r;
  late_t                      s4_late_r;
  logic                       s4_kill;
  logic                       s4_last;
  ld_outcome_e                s4_half_outcome;
  xdata_t                     s4_half_data;
  cause_e                     s4_half_cause;
  va_t                        s4_half_tval;
  xdata_t                     s4_word0;
  ld_outcome_e                s4_outcome;
  wait_e                      s4_reason;
  logic        [SQ_IDX_W-1:0] s4_wait_id;
  cause_e                     s4_cause;
  va_t                        s4_tval;
  logic                       s4_src_cache;
  sq_pos_t                    s4_src_oldest;
  logic                       s4_report_marked;
  xdata_t                     s4_data;

  assign s4_kill = flushed(i_flush_valid, i_flush_age, s4_r.info.age);
  assign s4_mark = s4_marked_r || (i_mark.valid && i_mark.line == s4_line_r);
  assign s4_last = !s4_r.split || s4_r.half;

  sp_load_pipe_result #(
      .PIPE_ID(PIPE_ID)
  ) u_result (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (s4_valid_r && !s4_kill),
      .i_split       (s4_r.split),
      .i_half        (s4_r.half),
      .i_lq_idx      (s4_r.lq_idx),
      .i_mask        (s4_r.mask),
      .i_hold        (s4_r.hold),
      .i_va          (s4_r.addr[VA_W-1:0]),
      .i_line        (s4_line_r),
      .i_marked      (s4_mark),
      .i_mark        (i_mark),
      .i_ok          (s4_status_r.ok),
      .i_fault       (s4_status_r.fault),
      .i_cause       (s4_status_r.cause),
      .i_tlb_miss    (s4_status_r.tlb_miss),
      .i_miss_id     (s4_status_r.miss_id),
      .i_granted     (s4_status_r.granted),
      .i_cache_hit   (s4_cache_r.hit),
      .i_cache_data  (s4_cache_r.data),
      .i_fwd_hit     (s4_late_r.fwd_hit),
      .i_fwd_rsp     (i_fwd_rsp),
      .i_miss        (s4_late_r.miss),
      .o_half_outcome(s4_half_outcome),
      .o_half_data   (s4_half_data),
      .o_half_cause  (s4_half_cause),
      .o_half_tval   (s4_half_tval),
      .o_word0       (s4_word0),
      .o_outcome     (s4_outcome),
      .o_reason      (s4_reason),
      .o_wait_id     (s4_wait_id),
      .o_cause       (s4_cause),
      .o_tval        (s4_tval),
      .o_src_cache   (s4_src_cache),
      .o_src_oldest  (s4_src_oldest),
      .o_marked      (s4_report_marked)
  );

  sp_load_pipe_align u_s4_align (
      .i_word0 (s4_word0),
      .i_word1 (s4_half_data),
      .i_offset(s4_r.load_addr[2:0]),
      .i_size  (s4_r.info.size),
      .i_sign  (s4_r.info.sign),
      .o_data  (s4_data)
  );

  assign s4_wb = s4_valid_r && !s4_kill && s4_last && !s4_late_r.wrote && (s4_outcome != OUT_SLEEP);

  // Report, one per load
  assign o_report.valid = s4_valid_r && !s4_kill && s4_last;
  assign o_report.lq_idx = s4_r.lq_idx;
  assign o_report.outcome = s4_outcome;
  assign o_report.reason = s4_reason;
  assign o_report.wait_id = s4_wait_id;
  assign o_report.src_cache = s4_src_cache;
  assign o_report.src_oldest = s4_src_oldest;
  assign o_report.marked = s4_report_marked;

  //--------------------------------------------------------------------
  // Stage registers
  //--------------------------------------------------------------------

  logic       s1_valid_nxt;
  logic       s2_valid_nxt;
  logic       s3_valid_nxt;
  logic       s4_valid_nxt;
  op_t        s1_nxt;
  op_t        s2_nxt;
  xlate_t     s2_xlate_nxt;
  op_t        s3_nxt;
  xlate_t     s3_xlate_nxt;
  cache_t     s3_cache_nxt;
  logic       s3_marked_nxt;
  op_t        s4_nxt;
  status_t    s4_status_nxt;
  cache_t     s4_cache_nxt;
  late_t      s4_late_nxt;
  line_addr_t s4_line_nxt;
  logic       s4_marked_nxt;

  always_comb begin
    s1_valid_nxt  = (s0_load && !s0_kill) || s0_probe;
    s2_valid_nxt  = s1_valid_r && !s1_kill;
    s3_valid_nxt  = s2_valid_r && !s2_kill;
    s4_valid_nxt  = s3_valid_r && !s3_kill && !s3_r.probe;
    s1_nxt        = s0_probe ? probe_op : s0_op;
    s2_nxt        = s1_r;
    s2_nxt.drop   = s1_drop;
    s2_xlate_nxt  = s1_xlate;
    s3_nxt        = s2_r;
    s3_xlate_nxt  = s2_xlate_r;
    s3_cache_nxt  = s2_cache;
    s3_marked_nxt = s2_mark;
    s4_nxt        = s3_r;
    s4_status_nxt = s3_xlate_r.status;
    s4_cache_nxt  = s3_cache_r;
    s4_late_nxt   = s3_late;
    s4_line_nxt   = s3_line;
    s4_marked_nxt = s3_mark;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s1_valid_nxt;
      s2_valid_r <= s2_valid_nxt;
      s3_valid_r <= s3_valid_nxt;
      s4_valid_r <= s4_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r        <= s1_nxt;
    s2_r        <= s2_nxt;
    s2_xlate_r  <= s2_xlate_nxt;
    s3_r        <= s3_nxt;
    s3_xlate_r  <= s3_xlate_nxt;
    s3_cache_r  <= s3_cache_nxt;
    s3_marked_r <= s3_marked_nxt;
    s4_r        <= s4_nxt;
    s4_status_r <= s4_status_nxt;
    s4_cache_r  <= s4_cache_nxt;
    s4_late_r   <= s4_late_nxt;
    s4_line_r   <= s4_line_nxt;
    s4_marked_r <= s4_marked_nxt;
  end

  //--------------------------------------------------------------------
  // Writeback
  //--------------------------------------------------------------------

  // A hit without forwarding, or a fault, can finish in stage 3
  assign s3_plain = s3_xlate_r.status.fault ||
                    (s3_cache_r.hit && !s3_fwd_hit && s3_r.hold == WAIT_NONE);

  sp_load_pipe_wb u_wb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_s3_valid     (s3_valid_r && !s3_kill && !s3_r.probe),
      .i_s3_plain     (s3_plain),
      .i_s3_split     (s3_r.split),
      .i_s3_half      (s3_r.half),
      .i_s3_lq_idx    (s3_r.lq_idx),
      .i_s3_info      (s3_r.info),
      .i_s3_offset    (s3_r.load_addr[2:0]),
      .i_s3_cache_data(s3_cache_r.data),
      .i_s3_fault     (s3_xlate_r.status.fault),
      .i_s3_cause     (s3_xlate_r.status.cause),
      .i_s3_tval      (s3_r.addr[VA_W-1:0]),
      .i_s3_line      (s3_line),
      .o_s3_wb        (s3_wb),
      .i_h0_outcome   (s4_half_outcome),
      .i_h0_data      (s4_half_data),
      .i_h0_cause     (s4_half_cause),
      .i_h0_tval      (s4_half_tval),
      .i_s4_wb        (s4_wb),
      .i_s4_lq_idx    (s4_r.lq_idx),
      .i_s4_info      (s4_r.info),
      .i_s4_data      (s4_data),
      .i_s4_fault     (s4_outcome == OUT_FAULT),
      .i_s4_cause     (s4_cause),
      .i_s4_tval      (s4_tval),
      .i_s4_line      (s4_line_r),
      .i_s4_split     (s4_r.split),
      .i_atomic_wb    (atomic_wb_live),
      .o_atomic_wb_ack(o_atomic_wb_ack),
      .o_lq_wb        (o_lq_wb),
      .o_wb_valid     (o_wb_valid),
      .o_wb_lq_idx    (o_wb_lq_idx),
      .o_wb_age       (o_wb_age),
      .o_wb_rd        (o_wb_rd),
      .o_wb_data      (o_wb_data),
      .o_wb_fault     (o_wb_fault),
      .o_wb_cause     (o_wb_cause),
      .o_wb_tval      (o_wb_tval)
  );

  //--------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------

`ifndef SYNTHESIS
  // The replay candidate never shows up while the core may issue
  a_issue_or_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ready_r && i_replay.valid))
  else $error("load pipe %0d: a_issue_or_replay", PIPE_ID);

  // The second half never meets a core issue
  a_half1_blocks_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) half1_valid_r |-> !ready_r)
  else $error("load pipe %0d: a_half1_blocks_issue", PIPE_ID);

  // Load queue indices stay inside the queue
  a_issue_idx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_core |-> (32'(i_issue_lq_idx) < LQ_ENTRIES))
  else $error("load pipe %0d: a_issue_idx_range", PIPE_ID);

  a_replay_idx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_replay |-> (32'(i_replay.lq_idx) < LQ_ENTRIES))
  else $error("load pipe %0d: a_replay_idx_range", PIPE_ID);

  // Half 1 in stage 3 sees its own half 0 in stage 4
  a_half0_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s3_valid_r && s3_r.split && s3_r.half) |->
      (s4_valid_r && s4_r.split && !s4_r.half && s4_r.lq_idx == s3_r.lq_idx))
  else $error("load pipe %0d: a_half0_ahead", PIPE_ID);

  // A load written back from stage 3 reports a final outcome
  a_wrote_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_report.valid && s4_late_r.wrote) |-> (o_report.outcome != OUT_SLEEP))
  else $error("load pipe %0d: a_wrote_final", PIPE_ID);

  // The TLB answers every lookup
  a_tlb_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tlb_req.valid |-> (i_tlb_rsp.hit || i_tlb_rsp.fault || i_tlb_rsp.miss ||
                           i_tlb_rsp.miss_full))
  else $error("load pipe %0d: a_tlb_answers", PIPE_ID);

  // The miss unit answers every miss
  a_miss_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_miss_req.valid |-> (i_miss_rsp.ack || i_miss_rsp.full || i_miss_rsp.wb_match))
  else $error("load pipe %0d: a_miss_answers", PIPE_ID);

  // A probe takes stage 0 only when no other source wants it
  a_probe_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_probe |-> !s0_half1 && !s0_replay && !s0_core && !i_replay.valid)
  else $error("load pipe %0d: a_probe_alone", PIPE_ID);

  // A probe never writes the load queue, writes back or reports
  a_probe_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_exec.valid && s2_r.probe) && !(o_fwd_req.valid && s2_r.probe) &&
      !(s4_valid_r && s4_r.probe) && !(s3_wb && s3_r.probe))
  else $error("load pipe %0d: a_probe_silent", PIPE_ID);

  // One end per probe taken: every probe taken reaches stage 3 and reports
  a_probe_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_probe |=> ##1 (s2_valid_r && s2_r.probe) ##1 o_probe_done.valid)
  else $error("load pipe %0d: a_probe_done_once", PIPE_ID);

  a_probe_done_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_probe_done.valid |-> $past(s0_probe, 3))
  else $error("load pipe %0d: a_probe_done_taken", PIPE_ID);

  // A dropped probe asks for nothing
  a_probe_drop_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(s1_drop && o_tlb_req.valid) && !(s3_drop && o_miss_req.valid))
  else $error("load pipe %0d: a_probe_drop_quiet", PIPE_ID);

  // Probes and demand training never meet in one stage
  a_train_not_probe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_train.valid && o_probe_done.valid))
  else $error("load pipe %0d: a_train_not_probe", PIPE_ID);

  // The second half never comes from an adder
  a_half1_next_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      half1_valid_r |-> half1_r.addr[2:0] == 3'b000 && half1_r.half && half1_r.split)
  else $error("load pipe %0d: a_half1_next_word", PIPE_ID);
`endif

endmodule
