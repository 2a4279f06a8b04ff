// Fill buffers and the L2 request node
//
// Load misses and the ownership requests of the drain and the atomics unit
// share the fill buffers, one buffer per line, so a second request on a line
// merges into the buffer that is already there. A buffer sends its Get or
// Upgrade, collects the two response beats in flops, hands the line to the
// line pipe and sends CompAck once the install is done. Dirty victims go to
// the write-back buffer, and a Get for a line that sits there waits in its
// fill buffer until the PutAck. Snoops wait in the snoop queue and go down
// the line pipe back to back. A line the cache no longer holds is answered
// from the write-back buffer or with SnoopAck. A buffer that a prefetch
// allocated carries a mark until a demand load merges into it or it frees,
// and installs its line as prefetched while the mark is still set.
module sp_miss_unit
  import sp_lsu_pkg::*;
#(
    parameter int unsigned FILL_BUFFERS  = 16,
    parameter int unsigned WB_ENTRIES    = 4,
    parameter int unsigned LD_PIPES      = 2,
    parameter int unsigned SNOOP_ENTRIES = 4,
    parameter int unsigned HOLDS         = 3,
    // Prefetch budget, by default the large build's, scaled to the buffers
    parameter int unsigned PF_FB_MAX     = FILL_BUFFERS / 2,
    parameter int unsigned PF_FB_FREE    = (FILL_BUFFERS >= 16) ? 2 : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Load misses from load stage 3, and the head load's wait for a buffer
    input  ld_miss_req_t [LD_PIPES-1:0] i_ld_miss,
    output ld_miss_rsp_t [LD_PIPES-1:0] o_ld_miss_rsp,
    input  logic                        i_head_fb_wait,

    // Ownership requests from the drain and the atomics unit
    input  own_req_t i_own_req,
    output logic     o_own_ack,
    output fb_id_t   o_own_fb_id,
    input  own_req_t i_atomic_own_req,
    output logic     o_atomic_own_ack,
    output fb_id_t   o_atomic_own_fb_id,

    // Line pipe
    output install_req_t o_install,
    input  logic         i_install_ready,
    input  logic         i_install_no_way,
    input  logic         i_install_done_valid,
    input  fb_id_t       i_install_done_id,
    input  evict_t       i_evict,

    // Snoops through the line pipe, and the lines under a hold
    output snoop_req_t             o_snoop,
    input  logic                   i_snoop_ready,
    input  snoop_rsp_t             i_snoop_rsp,
    input  snp_hold_t  [HOLDS-1:0] i_holds,

    // Levels for the load queue and the line pipe
    output logic [FB_MAX-1:0] o_fb_busy,
    output logic              o_fb_full,
    output logic              o_fb_spare,
    output pin_t [FB_MAX-1:0] o_pin,

    // L2 request
    output logic                     o_l2_req_valid,
    input  logic                     i_l2_req_ready,
    output l2_req_op_e               o_l2_req_op,
    output line_addr_t               o_l2_req_line,
    output logic       [L2_ID_W-1:0] o_l2_req_id,
    output beat_t                    o_l2_req_data,
    output logic                     o_l2_req_last,

    // L2 response
    input  logic                     i_l2_rsp_valid,
    output logic                     o_l2_rsp_ready,
    input  l2_rsp_op_e               i_l2_rsp_op,
    input  logic       [L2_ID_W-1:0] i_l2_rsp_id,
    input  mesi_e                    i_l2_rsp_state,
    input  beat_t                    i_l2_rsp_data,
    input  logic                     i_l2_rsp_last,

    // L2 snoop
    input  logic                      i_l2_snp_valid,
    output logic                      o_l2_snp_ready,
    input  l2_snp_op_e                i_l2_snp_op,
    input  line_addr_t                i_l2_snp_line,
    input  logic       [SNP_ID_W-1:0] i_l2_snp_id,

    // L2 acknowledge
    output logic                     o_l2_ack_valid,
    input  logic                     i_l2_ack_ready,
    output l2_ack_op_e               o_l2_ack_op,
    output logic       [L2_ID_W-1:0] o_l2_ack_id,
    output beat_t                    o_l2_ack_data,
    output logic                     o_l2_ack_last,

    // Prefetch fill sent
    output logic o_pf_fill
);

  localparam int unsigned FB_W = $clog2(FILL_BUFFERS);
  localparam int unsigned WB_W = (WB_ENTRIES > 1) ? $clog2(WB_ENTRIES) : 1;
  localparam int unsigned WB_COUNT_W = $clog2(WB_MAX + 1);
  localparam int unsigned FB_COUNT_W = $clog2(FILL_BUFFERS + 1);
  localparam int unsigned REQUESTERS = LD_PIPES + 2;
  localparam int unsigned ATOMIC = LD_PIPES + 1;

  // PutM ids sit above the fill buffer ids
  localparam logic [L2_ID_W-1:0] WB_ID_BASE = L2_ID_W'(FB_MAX);

  // A buffer without data yet (HOLD to WAIT) answers a snoop with SnoopAck.
  // One that has data is never snooped, because the L2 waits for its CompAck.
  typedef enum logic [3:0] {
    FB_FREE    = 4'd0,
    FB_HOLD    = 4'd1,
    FB_REQ     = 4'd2,
    FB_WAIT    = 4'd3,
    FB_HALF    = 4'd4,
    FB_READY   = 4'd5,
    FB_INSTALL = 4'd6,
    FB_ACK     = 4'd7
  } fb_state_e;

  typedef logic [FILL_BUFFERS-1:0] fb_vec_t;
  typedef logic [FB_W-1:0] fb_idx_t;

  // Reset status: readies stay low in reset and the cycle after
  logic rst_seen_r;
  logic rst_seen_nxt;

  assign rst_seen_nxt = 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rst_seen_r <= 1'b0;
    end else begin
      rst_seen_r <= rst_seen_nxt;
    end
  end

  // Fill buffer state
  fb_state_e  [FILL_BUFFERS-1:0] state_r;
  fb_state_e  [FILL_BUFFERS-1:0] state_nxt;
  line_addr_t [FILL_BUFFERS-1:0] line_r;
  line_addr_t [FILL_BUFFERS-1:0] line_nxt;
  l2_req_op_e [FILL_BUFFERS-1:0] op_r;
  l2_req_op_e [FILL_BUFFERS-1:0] op_nxt;
  way_t       [FILL_BUFFERS-1:0] way_r;
  way_t       [FILL_BUFFERS-1:0] way_nxt;
  mesi_e      [FILL_BUFFERS-1:0] grant_r;
  mesi_e      [FILL_BUFFERS-1:0] grant_nxt;
  logic       [FILL_BUFFERS-1:0] has_data_r;
  logic       [FILL_BUFFERS-1:0] has_data_nxt;
  logic       [FILL_BUFFERS-1:0] drain_own_r;
  logic       [FILL_BUFFERS-1:0] drain_own_nxt;
  logic       [FILL_BUFFERS-1:0] pf_mark_r;
  logic       [FILL_BUFFERS-1:0] pf_mark_nxt;
  line_data_t [FILL_BUFFERS-1:0] data_r;
  line_data_t [FILL_BUFFERS-1:0] data_nxt;

  // Write-back buffer
  logic       [  WB_ENTRIES-1:0] wb_held;
  line_addr_t [  WB_ENTRIES-1:0] wb_line;
  logic       [  WB_COUNT_W-1:0] wb_free_count;
  logic                          wb_put_valid;
  logic       [        WB_W-1:0] wb_put_id;
  logic                          wb_put_take;
  beat_t                         wb_rd_data;
  logic                          wb_put_ack;

  // Buffer classes
  fb_vec_t                       fb_live;
  fb_vec_t                       fb_busy;
  fb_vec_t                       fb_installed;
  fb_vec_t                       fb_free;
  fb_vec_t                       fb_wb_hold;
  fb_vec_t                       fb_pf_open;
  logic       [  FB_COUNT_W-1:0] installs_out;

  always_comb begin
    installs_out = '0;
    for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
      fb_live[f]      = state_r[f] != FB_FREE;
      fb_free[f]      = state_r[f] == FB_FREE;
      fb_busy[f]      = fb_live[f] && state_r[f] != FB_ACK;
      fb_installed[f] = state_r[f] == FB_ACK;
      installs_out    = installs_out + FB_COUNT_W'(state_r[f] == FB_INSTALL);

      // Once the install is under way, the line pipe takes the mark with the
      // line, and a demand's first hit reports the use
      fb_pf_open[f]   = pf_mark_r[f] && fb_busy[f] && state_r[f] != FB_INSTALL;

      fb_wb_hold[f]   = 1'b0;
      for (int unsigned w = 0; w < WB_ENTRIES; w++) begin
        fb_wb_hold[f] = fb_wb_hold[f] || (wb_held[w] && wb_line[w] == line_r[f]);
      end
    end
  end

  // Requesters: the load pipes, the drain, then the atomics unit
  logic       [REQUESTERS-1:0] alloc;
  fb_idx_t    [REQUESTERS-1:0] alloc_id;
  logic       [REQUESTERS-1:0] alloc_hold;
  line_addr_t [REQUESTERS-1:0] alloc_line;
  l2_req_op_e [REQUESTERS-1:0] alloc_op;
  way_t       [REQUESTERS-1:0] alloc_way;
  logic       [REQUESTERS-1:0] alloc_prefetch;
  fb_vec_t                     pf_clear;

  sp_miss_unit_alloc #(
      .FILL_BUFFERS(FILL_BUFFERS),
      .WB_ENTRIES  (WB_ENTRIES),
      .LD_PIPES    (LD_PIPES),
      .PF_FB_MAX   (PF_FB_MAX),
      .PF_FB_FREE  (PF_FB_FREE)
  ) u_alloc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ld_miss         (i_ld_miss),
      .o_ld_miss_rsp     (o_ld_miss_rsp),
      .i_own_req         (i_own_req),
      .o_own_ack         (o_own_ack),
      .o_own_fb_id       (o_own_fb_id),
      .i_atomic_own_req  (i_atomic_own_req),
      .o_atomic_own_ack  (o_atomic_own_ack),
      .o_atomic_own_fb_id(o_atomic_own_fb_id),
      .i_head_fb_wait    (i_head_fb_wait),
      .i_fb_live         (fb_live),
      .i_fb_free         (fb_free),
      .i_fb_installed    (fb_installed),
      .i_fb_line         (line_r),
      .i_fb_prefetch     (pf_mark_r),
      .i_fb_pf_open      (fb_pf_open),
      .i_wb_held         (wb_held),
      .i_wb_line         (wb_line),
      .i_evict_dirty     (i_evict.valid && i_evict.dirty),
      .i_evict_line      (i_evict.line),
      .o_alloc           (alloc),
      .o_alloc_id        (alloc_id),
      .o_alloc_hold      (alloc_hold),
      .o_alloc_line      (alloc_line),
      .o_alloc_op        (alloc_op),
      .o_alloc_way       (alloc_way),
      .o_alloc_prefetch  (alloc_prefetch),
      .o_pf_clear        (pf_clear)
  );

  // Request channel: one Get or one two-beat PutM at a time
  logic                    req_load;
  logic [  FILL_BUFFERS:0] req_cand;
  logic [  FILL_BUFFERS:0] req_grant;
  logic [        WB_W-1:0] req_wb;
  logic                    req_high;

  // The atomics unit's request goes ahead of the others, because the
  // retire pointer waits for it and its progress bound has no term for a
  // queue of younger loads' requests
  logic [FILL_BUFFERS-1:0] atomic_first_r;
  logic [FILL_BUFFERS-1:0] atomic_first_nxt;
  logic [FILL_BUFFERS-1:0] atomic_first_cand;

  always_comb begin
    atomic_first_nxt = atomic_first_r;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (alloc[r]) begin
        atomic_first_nxt[alloc_id[r]] = r == ATOMIC;
      end
    end
    if (req_load) begin
      atomic_first_nxt = atomic_first_nxt & ~req_grant[FILL_BUFFERS-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      atomic_first_r <= '0;
    end else begin
      atomic_first_r <= atomic_first_nxt;
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
      atomic_first_cand[f] = atomic_first_r[f] && state_r[f] == FB_REQ;
    end
    for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
      req_cand[f] = (atomic_first_cand != '0) ? atomic_first_cand[f] : state_r[f] == FB_REQ;
    end
    req_cand[FILL_BUFFERS] = wb_put_valid && atomic_first_cand == '0;
  end

  sp_miss_unit_req #(
      .FILL_BUFFERS(FILL_BUFFERS),
      .WB_ENTRIES  (WB_ENTRIES)
  ) u_req (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cand        (req_cand),
      .o_load        (req_load),
      .o_grant       (req_grant),
      .i_fb_op       (op_r),
      .i_fb_line     (line_r),
      .i_put_id      (wb_put_id),
      .i_wb_line     (wb_line),
      .o_rd_id       (req_wb),
      .o_rd_high     (req_high),
      .i_rd_data     (wb_rd_data),
      .o_l2_req_valid(o_l2_req_valid),
      .i_l2_req_ready(i_l2_req_ready),
      .o_l2_req_op   (o_l2_req_op),
      .o_l2_req_line (o_l2_req_line),
      .o_l2_req_id   (o_l2_req_id),
      .o_l2_req_data (o_l2_req_data),
      .o_l2_req_last (o_l2_req_last)
  );

  assign wb_put_take = req_load && req_grant[FILL_BUFFERS];

  // Response channel
  logic    rsp_take;
  logic    rsp_to_fb;
  fb_idx_t rsp_fb;

  assign o_l2_rsp_ready = rst_seen_r;
  assign rsp_take       = i_l2_rsp_valid && rst_seen_r;
  assign rsp_to_fb      = i_l2_rsp_id < L2_ID_W'(FB_MAX);
  assign rsp_fb         = FB_W'(i_l2_rsp_id);
  assign wb_put_ack     = rsp_take && i_l2_rsp_op == L2_PUT_ACK;

  // Install channel
  logic    inst_valid_r;
  fb_idx_t inst_fb_r;
  logic    inst_load;
  fb_vec_t inst_cand;
  fb_vec_t inst_grant;
  logic    inst_switch;

  always_comb begin
    for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
      inst_cand[f] = state_r[f] == FB_READY;
    end
  end

  sp_miss_unit_install #(
      .FILL_BUFFERS(FILL_BUFFERS)
  ) u_install (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ready         (inst_cand),
      .i_installs_out  (installs_out),
      .i_wb_free_count (wb_free_count),
      .i_line          (line_r),
      .i_grant         (grant_r),
      .i_op            (op_r),
      .i_has_data      (has_data_r),
      .i_drain_own     (drain_own_r),
      .i_prefetch      (pf_mark_r),
      .i_way           (way_r),
      .i_data          (data_r),
      .o_load          (inst_load),
      .o_grant         (inst_grant),
      .o_switch        (inst_switch),
      .o_valid         (inst_valid_r),
      .o_fb            (inst_fb_r),
      .o_install       (o_install),
      .i_install_ready (i_install_ready),
      .i_install_no_way(i_install_no_way)
  );

  // Snoops
  logic                      snp_answer_valid;
  logic                      snp_answer_next;
  logic                      snp_answer_data;
  logic       [SNP_ID_W-1:0] snp_answer_id;
  line_data_t                snp_answer_line;
  logic                      snp_done;
  logic                      wb_lookup_valid;
  line_addr_t                wb_lookup_line;
  logic                      wb_snoop_hit;
  line_data_t                wb_snoop_data;

  sp_miss_unit_snoop #(
      .SNOOP_ENTRIES(SNOOP_ENTRIES),
      .HOLDS        (HOLDS)
  ) u_snoop (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rst_done       (rst_seen_r),
      .i_l2_snp_valid   (i_l2_snp_valid),
      .o_l2_snp_ready   (o_l2_snp_ready),
      .i_l2_snp_op      (i_l2_snp_op),
      .i_l2_snp_line    (i_l2_snp_line),
      .i_l2_snp_id      (i_l2_snp_id),
      .o_snoop          (o_snoop),
      .i_snoop_ready    (i_snoop_ready),
      .i_snoop_rsp      (i_snoop_rsp),
      .i_holds          (i_holds),
      .o_wb_lookup_valid(wb_lookup_valid),
      .o_wb_lookup_line (wb_lookup_line),
      .i_wb_hit         (wb_snoop_hit),
      .i_wb_data        (wb_snoop_data),
      .o_answer_valid   (snp_answer_valid),
      .o_answer_next    (snp_answer_next),
      .o_answer_data    (snp_answer_data),
      .o_answer_id      (snp_answer_id),
      .o_answer_line    (snp_answer_line),
      .i_answer_done    (snp_done)
  );

  // Acknowledge channel: CompAck once the install is done, taking turns
  // with the snoop answers
  fb_vec_t ack_cand;
  fb_vec_t ack_sent;

  always_comb begin
    for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
      ack_cand[f] = state_r[f] == FB_ACK;
    end
  end

  sp_miss_unit_ack #(
      .FILL_BUFFERS(FILL_BUFFERS)
  ) u_ack (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_comp_ready  (ack_cand),
      .o_comp_sent   (ack_sent),
      .i_answer_valid(snp_answer_valid),
      .i_answer_next (snp_answer_next),
      .i_answer_data (snp_answer_data),
      .i_answer_id   (snp_answer_id),
      .i_answer_line (snp_answer_line),
      .o_answer_done (snp_done),
      .o_l2_ack_valid(o_l2_ack_valid),
      .i_l2_ack_ready(i_l2_ack_ready),
      .o_l2_ack_op   (o_l2_ack_op),
      .o_l2_ack_id   (o_l2_ack_id),
      .o_l2_ack_data (o_l2_ack_data),
      .o_l2_ack_last (o_l2_ack_last)
  );

  // Fill buffer states
  always_comb begin
    state_nxt = state_r;

    for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
      unique case (state_r[f])
        FB_HOLD: begin
          if (!fb_wb_hold[f]) begin
            state_nxt[f] = FB_REQ;
          end
        end
        FB_REQ: begin
          if (req_load && req_grant[f]) begin
            state_nxt[f] = FB_WAIT;
          end
        end
        FB_WAIT: begin
          if (rsp_take && rsp_to_fb && rsp_fb == FB_W'(f)) begin
            state_nxt[f] = (i_l2_rsp_op == L2_UPGRADE_ACK) ? FB_READY : FB_HALF;
          end
        end
        FB_HALF: begin
          if (rsp_take && rsp_to_fb && rsp_fb == FB_W'(f)) begin
            state_nxt[f] = FB_READY;
          end
        end
        FB_READY: begin
          if (inst_load && inst_grant[f]) begin
            state_nxt[f] = FB_INSTALL;
          end
        end
        FB_INSTALL: begin
          if (inst_switch && inst_fb_r == FB_W'(f)) begin
            state_nxt[f] = FB_READY;
          end else if (i_install_done_valid && i_install_done_id == FB_ID_W'(f)) begin
            state_nxt[f] = FB_ACK;
          end
        end
        FB_ACK: begin
          if (ack_sent[f]) begin
            state_nxt[f] = FB_FREE;
          end
        end
        FB_FREE: ;
      endcase
    end

    // New buffers
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (alloc[r]) begin
        state_nxt[alloc_id[r]] = alloc_hold[r] ? FB_HOLD : FB_REQ;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
        state_r[f] <= FB_FREE;
      end
    end else begin
      state_r <= state_nxt;
    end
  end

  // A buffer that the drain asked for, by allocation or merge, holds its
  // line after the install until the drain has written
  always_comb begin
    drain_own_nxt = drain_own_r;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (alloc[r]) begin
        drain_own_nxt[alloc_id[r]] = 1'b0;
      end
    end
    if (o_own_ack) begin
      drain_own_nxt[FB_W'(o_own_fb_id)] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_own_r <= '0;
    end else begin
      drain_own_r <= drain_own_nxt;
    end
  end

  // Prefetch marks: set by a prefetch's allocation, cleared by a demand
  // load's merge and when the buffer frees
  always_comb begin
    pf_mark_nxt = pf_mark_r & ~ack_sent;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (alloc[r]) begin
        pf_mark_nxt[alloc_id[r]] = alloc_prefetch[r];
      end
    end
    pf_mark_nxt = pf_mark_nxt & ~pf_clear;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_mark_r <= '0;
    end else begin
      pf_mark_r <= pf_mark_nxt;
    end
  end

  // A GetS of a marked buffer taken by the L2
  assign o_pf_fill = o_l2_req_valid && i_l2_req_ready && o_l2_req_op == L2_GETS &&
      pf_mark_r[FB_W'(o_l2_req_id)];

  // Buffer fields, meaningful only while the buffer is live
  always_comb begin
    grant_nxt    = grant_r;
    has_data_nxt = has_data_r;
    data_nxt     = data_r;
    way_nxt      = way_r;

    for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
      if (rsp_take && rsp_to_fb && rsp_fb == FB_W'(f)) begin
        grant_nxt[f]    = (i_l2_rsp_op == L2_UPGRADE_ACK) ? MESI_M : i_l2_rsp_state;
        has_data_nxt[f] = i_l2_rsp_op == L2_DATA;
        if (state_r[f] == FB_WAIT) begin
          data_nxt[f][BEAT_W-1:0] = i_l2_rsp_data;
        end else begin
          data_nxt[f][LINE_W-1:BEAT_W] = i_l2_rsp_data;
        end
      end
    end

    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (alloc[r]) begin
        way_nxt[alloc_id[r]] = alloc_way[r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    grant_r    <= grant_nxt;
    has_data_r <= has_data_nxt;
    data_r     <= data_nxt;
    way_r      <= way_nxt;
  end

  // The request channel shows buffer zero's line and opcode after reset, so
  // both are reset
  always_comb begin
    line_nxt = line_r;
    op_nxt   = op_r;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (alloc[r]) begin
        line_nxt[alloc_id[r]] = alloc_line[r];
        op_nxt[alloc_id[r]]   = alloc_op[r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
        line_r[f] <= '0;
        op_r[f]   <= L2_GETS;
      end
    end else begin
      line_r <= line_nxt;
      op_r   <= op_nxt;
    end
  end

  // Write-back buffer
  sp_miss_unit_wb #(
      .WB_ENTRIES(WB_ENTRIES)
  ) u_wb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_evict        (i_evict),
      .o_held         (wb_held),
      .o_line         (wb_line),
      .o_free_count   (wb_free_count),
      .o_put_valid    (wb_put_valid),
      .o_put_id       (wb_put_id),
      .i_put_take     (wb_put_take),
      .i_rd_id        (req_wb),
      .i_rd_high      (req_high),
      .o_rd_data      (wb_rd_data),
      .i_put_ack_valid(wb_put_ack),
      .i_put_ack_id   (i_l2_rsp_id[WB_W-1:0]),
      .i_snoop_valid  (wb_lookup_valid),
      .i_snoop_line   (wb_lookup_line),
      .o_snoop_hit    (wb_snoop_hit),
      .o_snoop_data   (wb_snoop_data)
  );

  // Levels and pins
  always_comb begin
    o_fb_busy = '0;
    o_pin     = '0;
    for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
      o_fb_busy[f]   = fb_busy[f];
      o_pin[f].valid = fb_busy[f] && op_r[f] == L2_UPGRADE;
      o_pin[f].set   = line_r[f][SET_W-1:0];
      o_pin[f].way   = way_r[f];
    end
  end

  // Buffers for loads: none while fewer than two are free, because loads
  // leave the last one to the drain and the atomics unit, and a spare one
  // for loads other than the head while three or more are free
  always_comb begin
    logic one_free;
    logic two_free;
    one_free   = 1'b0;
    two_free   = 1'b0;
    o_fb_spare = 1'b0;
    for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
      o_fb_spare = o_fb_spare || (two_free && fb_free[f]);
      two_free   = two_free || (one_free && fb_free[f]);
      one_free   = one_free || fb_free[f];
    end
    o_fb_full = !two_free;
  end

`ifndef SYNTHESIS
  if (FILL_BUFFERS < 4 || FILL_BUFFERS > FB_MAX) begin : g_bad_buffers
    $error("sp_miss_unit: FILL_BUFFERS %0d outside 4..%0d", FILL_BUFFERS, FB_MAX);
  end
  if (LD_PIPES < 1 || LD_PIPES > LD_PIPES_MAX) begin : g_bad_pipes
    $error("sp_miss_unit: LD_PIPES %0d outside 1..%0d", LD_PIPES, LD_PIPES_MAX);
  end
  if (PF_FB_MAX < 1 || PF_FB_MAX > FILL_BUFFERS - 1) begin : g_bad_pf_max
    $error("sp_miss_unit: PF_FB_MAX %0d outside 1..%0d", PF_FB_MAX, FILL_BUFFERS - 1);
  end
  if (PF_FB_FREE < 1 || PF_FB_FREE > FILL_BUFFERS - PF_FB_MAX) begin : g_bad_pf_free
    $error("sp_miss_unit: PF_FB_FREE %0d outside 1..%0d", PF_FB_FREE, FILL_BUFFERS - PF_FB_MAX);
  end

  // Reset: no transfer accepted or offered in reset and the cycle after
  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_l2_rsp_ready && !o_l2_snp_ready &&
      !o_l2_req_valid && !o_l2_ack_valid && !o_install.valid && !o_snoop.valid);

  // The L2 holds a snoop back while a fill for its line has data and no
  // CompAck yet
  for (genvar f = 0; f < FILL_BUFFERS; f++) begin : g_snoop_fill
    a_snoop_not_on_filled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_l2_snp_valid && o_l2_snp_ready && fb_live[f] && line_r[f] == i_l2_snp_line
        |-> state_r[f] inside {FB_HOLD, FB_REQ, FB_WAIT});
  end

  // No Get or Upgrade for a line in the write-back buffer
  a_no_get_in_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_l2_req_valid && o_l2_req_op != L2_PUTM |-> !fb_wb_hold[FB_W'(o_l2_req_id)]);

  // Responses match what a buffer waits for
  a_rsp_id_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take |-> (rsp_to_fb ? {1'b0, i_l2_rsp_id} < (L2_ID_W + 1)'(FILL_BUFFERS)
                             : i_l2_rsp_id - WB_ID_BASE < L2_ID_W'(WB_ENTRIES)));

  a_fill_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take && rsp_to_fb |-> i_l2_rsp_op != L2_PUT_ACK &&
      (state_r[rsp_fb] == FB_WAIT || (state_r[rsp_fb] == FB_HALF && i_l2_rsp_op == L2_DATA)));

  a_data_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take && rsp_to_fb && i_l2_rsp_op == L2_DATA |-> i_l2_rsp_last == (state_r[rsp_fb] == FB_HALF));

  a_upgrade_ack_for_upgrade :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take && rsp_to_fb && i_l2_rsp_op == L2_UPGRADE_ACK |-> op_r[rsp_fb] == L2_UPGRADE);

  a_grant_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take && rsp_to_fb && i_l2_rsp_op == L2_DATA |->
      (op_r[rsp_fb] == L2_GETS ? i_l2_rsp_state inside {MESI_S, MESI_E} : i_l2_rsp_state == MESI_M));

  a_put_ack_to_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take && !rsp_to_fb |-> i_l2_rsp_op == L2_PUT_ACK);

  a_install_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_install_done_valid |-> state_r[FB_W'(i_install_done_id)] == FB_INSTALL &&
      !(inst_valid_r && inst_fb_r == FB_W'(i_install_done_id)));

  // One buffer per line
  for (genvar i = 0; i < FILL_BUFFERS; i++) begin : g_unique
    for (genvar j = i + 1; j < FILL_BUFFERS; j++) begin : g_pair
      a_line_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(fb_live[i] && fb_live[j] && line_r[i] == line_r[j]));
    end
  end

  // Matchable for two cycles after the install
  for (genvar f = 0; f < FILL_BUFFERS; f++) begin : g_linger
    a_live_after_install :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_install_done_valid && i_install_done_id == FB_ID_W'(f) |=> fb_live[f] ##1 fb_live[f]);
  end

  // A freed buffer reads not busy before it can be taken again
  fb_vec_t fb_free_q_r;
  fb_vec_t fb_free_q_nxt;

  assign fb_free_q_nxt = fb_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fb_free_q_r <= '1;
    end else begin
      fb_free_q_r <= fb_free_q_nxt;
    end
  end

  for (genvar f = 0; f < FILL_BUFFERS; f++) begin : g_busy
    a_busy_from_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !fb_busy[f] ##1 fb_busy[f] |-> fb_free_q_r[f]);
  end

  // Prefetch budget
  int unsigned marked_count;
  int unsigned free_count;
  int unsigned alloc_count;
  logic        pf_alloc;

  always_comb begin
    marked_count = 0;
    free_count   = 0;
    alloc_count  = 0;
    pf_alloc     = 1'b0;
    for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
      marked_count += int'(pf_mark_r[f]);
      free_count += int'(fb_free[f]);
    end
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      alloc_count += int'(alloc[r]);
      pf_alloc = pf_alloc || (alloc[r] && alloc_prefetch[r]);
    end
  end

  // The atomics unit's request is loaded first
  a_atomic_request_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_load && atomic_first_cand != '0 |-> (req_grant[FILL_BUFFERS-1:0] & atomic_first_cand) != '0);

  a_pf_marked_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) marked_count <= PF_FB_MAX);

  a_pf_alloc_leaves_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pf_alloc |-> free_count >= alloc_count + PF_FB_FREE);

  // A mark appears only on a buffer that a prefetch takes from the free
  // ones, and only GetS buffers carry it
  for (genvar f = 0; f < FILL_BUFFERS; f++) begin : g_mark
    a_pf_mark_new_buffer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !pf_mark_r[f] && pf_mark_nxt[f] |-> fb_free[f]);

    a_pf_mark_gets :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pf_mark_r[f] |-> fb_live[f] && op_r[f] == L2_GETS);

    a_pf_mark_clear_cause :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pf_mark_r[f] && !pf_mark_nxt[f] |-> pf_clear[f] || ack_sent[f]);
  end
`endif

endmodule
