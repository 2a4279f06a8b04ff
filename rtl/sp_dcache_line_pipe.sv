// Line pipe of the data cache, the only writer of tags, state and data
//
// P0 takes an install, then a snoop, then an atomic, then a drain, and
// refuses an install whose set, or another op whose line, is still busy in P1
// to P4 or in a bank queue. P1 reads the tag copy, a dirty victim or the
// whole line of a snoop or an atomic, P2 compares tags and resolves the
// drain's bank queue entries, P3 answers the drain and presents the victim,
// and P4 writes state, tags and data and answers the snoop or the atomic.
// Drain data goes into the bank queues at P0 and never travels down the pipe.
module sp_dcache_line_pipe
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SETS = 256,
    parameter int unsigned WAYS = 4,
    parameter int unsigned HOLD_CYCLES = 64,
    parameter int unsigned DRAIN_HOLDS = 2,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned WAY_BITS = $clog2(WAYS),
    localparam int unsigned TAG_BITS = LINE_ADDR_W - SET_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Installs from the miss unit
    input  install_req_t              i_install,
    output logic                      o_install_ready,
    output logic                      o_install_done_valid,
    output fb_id_t                    o_install_done_id,
    output logic         [ FB_ID_W:0] o_install_now,
    output evict_t                    o_evict,
    input  pin_t         [FB_MAX-1:0] i_pin,

    // Drain writes from the write-combine buffer
    input  drain_req_t i_drain,
    output logic       o_drain_ready,
    output drain_rsp_t o_drain_rsp,
    output logic       o_drain_done_valid,
    output wc_id_t     o_drain_done_id,

    // Snoops from the miss unit, and the line under the atomic hold
    input  snoop_req_t i_snoop,
    output logic       o_snoop_ready,
    output snoop_rsp_t o_snoop_rsp,
    input  snp_hold_t  i_snp_hold,

    // LR, SC and AMO from the atomics unit
    input  atomic_req_t i_atomic,
    output logic        o_atomic_ready,
    input  logic        i_atomic_resv,
    input  logic        i_atomic_kill,
    output atomic_rsp_t o_atomic_rsp,

    // Line whose state a snoop or an eviction changes
    output line_mark_t o_mark,

    // State flops
    output logic  [SET_BITS-1:0] o_p0_set,
    input  mesi_e [    WAYS-1:0] i_p0_state,
    input  logic  [    WAYS-2:0] i_p0_plru,
    output logic  [SET_BITS-1:0] o_p2_set,
    input  mesi_e [    WAYS-1:0] i_p2_state,
    output logic                 o_state_wr_valid,
    output logic  [SET_BITS-1:0] o_state_wr_set,
    output logic  [WAY_BITS-1:0] o_state_wr_way,
    output mesi_e                o_state_wr_state,

    // Line-pipe tag copy read, and tag writes to every copy
    output logic                              o_tag_rd_en,
    output logic [SET_BITS-1:0]               o_tag_rd_set,
    input  logic [    WAYS-1:0][TAG_BITS-1:0] i_tag_rdata,
    output logic                              o_tag_wr_valid,
    output logic [SET_BITS-1:0]               o_tag_wr_set,
    output logic [WAY_BITS-1:0]               o_tag_wr_way,
    output logic [TAG_BITS-1:0]               o_tag_wr_tag,

    // Whole-line data access
    output logic                                o_line_rd_valid,
    output logic                                o_line_rd_all,
    output logic       [SET_BITS-1:0]           o_line_rd_set,
    output logic       [WAY_BITS-1:0]           o_line_rd_way,
    input  xdata_t     [   BANKS-1:0][WAYS-1:0] i_bank_rdata,
    output logic                                o_line_wr_valid,
    output logic       [   BANKS-1:0]           o_line_wr_banks,
    output logic                                o_line_busy,
    output logic       [SET_BITS-1:0]           o_line_wr_set,
    output logic       [WAY_BITS-1:0]           o_line_wr_way,
    output line_data_t                          o_line_wr_data,

    // Bank queues
    output logic       [   BANKS-1:0] o_bq_alloc_valid,
    output line_addr_t                o_bq_alloc_line,
    output wc_id_t                    o_bq_alloc_wc,
    output line_mask_t                o_bq_alloc_mask,
    output line_data_t                o_bq_alloc_data,
    input  logic       [   BANKS-1:0] i_bq_free,
    output logic       [SET_BITS-1:0] o_bq_install_set,
    input  logic       [   BANKS-1:0] i_bq_install_match,
    output line_addr_t                o_bq_drain_line,
    input  logic       [   BANKS-1:0] i_bq_drain_match,
    output line_addr_t                o_bq_snoop_line,
    input  logic       [   BANKS-1:0] i_bq_snoop_match,
    output line_addr_t                o_bq_atomic_line,
    input  logic       [   BANKS-1:0] i_bq_atomic_match,
    output logic                      o_bq_resolve_valid,
    output wc_id_t                    o_bq_resolve_wc,
    output logic                      o_bq_resolve_confirm,
    output logic       [WAY_BITS-1:0] o_bq_resolve_way,
    output logic       [   BANKS-1:0] o_bq_urgent,
    input  logic       [   BANKS-1:0] i_bq_wrote_valid,
    input  wc_id_t     [   BANKS-1:0] i_bq_wrote_wc,

    // Replacement touch
    output logic                o_touch_valid,
    output logic [SET_BITS-1:0] o_touch_set,
    output logic [WAY_BITS-1:0] o_touch_way
);

  localparam int unsigned SLOTS = 2;

  typedef struct packed {
    logic                valid;
    logic                install;
    logic                snoop;
    logic                atomic;
    logic                invalidate;
    logic                hit;
    mesi_e               old_state;
    logic [TAG_BITS-1:0] victim_tag;
    logic [SET_BITS-1:0] set;
    logic [TAG_BITS-1:0] tag;
    logic [WAY_BITS-1:0] way;
    logic                upgrade;
    logic                hold;
    logic                victim_valid;
    logic                victim_dirty;
    logic                line_write;
    mesi_e               new_state;
    fb_id_t              fb_id;
    logic                slot;
    wc_id_t              wc;
    drain_result_e       result;
  } stage_t;

  stage_t                                  p1_r;
  stage_t                                  p1_nxt;
  stage_t                                  p2_r;
  stage_t                                  p3_r;
  stage_t                                  p3_nxt;
  // The victim and drain fields are done with by P4
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                                  p4_r;
  /* verilator lint_on UNUSEDSIGNAL */

  logic       [   SLOTS-1:0]               slot_busy_r;
  logic       [   SLOTS-1:0]               slot_busy_nxt;
  line_data_t [   SLOTS-1:0]               slot_data_r;

  logic       [  WC_MAX-1:0]               upin_valid;
  logic       [  WC_MAX-1:0][SET_BITS-1:0] upin_set;
  logic       [  WC_MAX-1:0][WAY_BITS-1:0] upin_way;
  logic       [  WC_MAX-1:0]               wc_busy;

  logic       [   BANKS-1:0]               urgent_r;
  logic       [   BANKS-1:0]               urgent_nxt;
  evict_t                                  evict_r;
  evict_t                                  evict_nxt;
  logic                                    install_done_valid_r;
  fb_id_t                                  install_done_id_r;

  // P0 install
  logic       [SET_BITS-1:0]               install_set;
  logic       [TAG_BITS-1:0]               install_tag;
  logic       [    WAYS-1:0]               pinned;
  logic       [WAY_BITS-1:0]               victim_way;
  logic                                    victim_found;
  logic       [   SLOTS-1:0]               slot_pick;
  logic                                    slot_free;
  logic                                    install_set_busy;
  logic                                    install_can;
  logic                                    take_install;

  // P0 drain
  logic       [SET_BITS-1:0]               drain_set;
  logic       [TAG_BITS-1:0]               drain_tag;
  logic       [   BANKS-1:0]               drain_banks;
  logic                                    drain_line_busy;
  logic                                    drain_room;
  logic                                    drain_behind_install;
  logic                                    drain_behind_snoop;
  logic                                    drain_can;
  logic                                    take_drain;

  // P0 snoop
  logic       [SET_BITS-1:0]               snoop_set;
  logic       [TAG_BITS-1:0]               snoop_tag;
  logic                                    snoop_line_busy;
  logic                                    snoop_held;
  logic                                    snoop_can;
  logic                                    take_snoop;

  // P0 atomic
  line_addr_t                              atomic_line;
  logic       [SET_BITS-1:0]               atomic_set;
  logic       [TAG_BITS-1:0]               atomic_tag;
  logic                                    atomic_line_busy;
  logic                                    atomic_in_pipe;
  logic                                    atomic_can;
  logic                                    take_atomic;
  logic       [    WAYS-1:0]               atomic_pinned;

  // P0 held ops and drain holds
  logic                                    atomic_base;
  logic                                    atomic_first;
  logic                                    drain_base;
  logic                                    drain_first;
  logic                                    held_first;
  logic       [SET_BITS-1:0]               held_set;
  logic                                    snoop_drain_held;
  logic                                    drain_held;
  logic       [    WAYS-1:0]               hold_pinned;

  logic                                    bubble;
  logic       [         3:0]               stage_valid;
  logic       [         3:0]               stage_install;
  logic                                    p1_drain;
  logic       [         3:0][SET_BITS-1:0] stage_set;
  logic       [         3:0][TAG_BITS-1:0] stage_tag;

  // P2 lookup
  logic       [    WAYS-1:0]               p2_hit_ways;
  logic                                    p2_hit;
  logic       [WAY_BITS-1:0]               p2_hit_way;
  mesi_e                                   p2_hit_state;
  logic                                    p2_drain;
  logic                                    p3_drain;
  logic                                    p4_drain;
  line_data_t                              snoop_data_r;
  logic                                    snoop_change;
  logic                                    p4_written;
  logic                                    p2_atomic;
  logic                                    p3_atomic;
  logic                                    p4_atomic;
  logic                                    atomic_p2_write;
  logic                                    atomic_write;
  logic       [   BANKS-1:0]               atomic_write_banks;
  xdata_t                                  atomic_write_word;

  function automatic logic [WAY_BITS-1:0] way_index(logic [WAYS-1:0] onehot);
    logic [WAY_BITS-1:0] result;
    result = '0;
    for (int w = 0; w < int'(WAYS); w++) begin
      if (onehot[w]) begin
        result = WAY_BITS'(w);
      end
    end
    return result;
  endfunction

  // Ops in P1 read the line-pipe tag copy, which a line write in P4 also
  // needs, so P0 takes nothing while P3 holds a line write.
  assign bubble = p3_r.valid && p3_r.line_write;

  // Install victim
  assign install_set = i_install.line[SET_BITS-1:0];
  assign install_tag = i_install.line[LINE_ADDR_W-1:SET_BITS];
  assign o_p0_set    = install_set;

  sp_dcache_lp_victim #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_victim (
      .i_install   (i_install),
      .i_state     (i_p0_state),
      .i_plru      (i_p0_plru),
      .i_pin       (i_pin),
      .i_upin_valid(upin_valid),
      .i_upin_set  (upin_set),
      .i_upin_way  (upin_way),
      .i_atomic_pin(atomic_pinned | hold_pinned),
      .o_way       (victim_way),
      .o_found     (victim_found),
      .o_pinned    (pinned)
  );

  sp_prio_pick #(
      .N(SLOTS)
  ) u_slot_pick (
      .i_req  (~slot_busy_r),
      .o_grant(slot_pick),
      .o_valid(slot_free)
  );

  assign o_bq_install_set = install_set;
  assign o_bq_drain_line  = i_drain.line;
  assign o_bq_snoop_line  = i_snoop.line;
  assign o_bq_atomic_line = atomic_line;

  // An install conflicts with anything in its set, because its victim can
  // be any line there. Drains of different lines in one set do not meet.
  assign stage_valid      = {p4_r.valid, p3_r.valid, p2_r.valid, p1_r.valid};
  assign stage_install    = {p4_r.install, p3_r.install, p2_r.install, p1_r.install};
  assign stage_set        = {p4_r.set, p3_r.set, p2_r.set, p1_r.set};
  assign stage_tag        = {p4_r.tag, p3_r.tag, p2_r.tag, p1_r.tag};

  always_comb begin
    install_set_busy = i_bq_install_match != '0;
    drain_line_busy  = i_bq_drain_match != '0;
    snoop_line_busy  = i_bq_snoop_match != '0;
    atomic_line_busy = i_bq_atomic_match != '0;
    for (int s = 0; s < 4; s++) begin
      if (stage_valid[s] && stage_set[s] == install_set) begin
        install_set_busy = 1'b1;
      end
      if (stage_valid[s] && stage_set[s] == drain_set
          && (stage_install[s] || stage_tag[s] == drain_tag)) begin
        drain_line_busy = 1'b1;
      end
      if (stage_valid[s] && stage_set[s] == snoop_set
          && (stage_install[s] || stage_tag[s] == snoop_tag)) begin
        snoop_line_busy = 1'b1;
      end
      if (stage_valid[s] && stage_set[s] == atomic_set
          && (stage_install[s] || stage_tag[s] == atomic_tag)) begin
        atomic_line_busy = 1'b1;
      end
    end
  end

  // Held ops first. While a hold waits on an op that is ready at P0, the op
  // goes ahead of snoops and of installs to other sets, because the snoop to
  // its line waits for it anyway.
  assign atomic_line = i_atomic.word_addr[WORD_ADDR_W-1:BANK_W];
  assign atomic_set = atomic_line[SET_BITS-1:0];
  assign atomic_tag = atomic_line[LINE_ADDR_W-1:SET_BITS];
  assign atomic_in_pipe = (p1_r.valid && p1_r.atomic) || p2_atomic || p3_atomic || p4_atomic;
  assign atomic_base = i_rst_n && !bubble && !atomic_line_busy && !atomic_in_pipe;
  assign atomic_first = i_atomic.valid && atomic_base && i_snp_hold.valid
      && i_snp_hold.line == atomic_line;

  assign drain_set = i_drain.line[SET_BITS-1:0];
  assign drain_tag = i_drain.line[LINE_ADDR_W-1:SET_BITS];

  for (genvar b = 0; b < BANKS; b++) begin : g_drain_banks
    assign drain_banks[b] = i_drain.mask[b*WORD_BYTES+:WORD_BYTES] != '0;
  end

  assign drain_room = (drain_banks & ~i_bq_free) == '0;

  // A drain stays out of the set of an install that waits on that set, so
  // that a stream of drains cannot keep the install out. An install that
  // waits on pins does not hold drains back, because a drain retry can be
  // what releases the pin.
  assign drain_behind_install = i_install.valid && install_set == drain_set && install_set_busy;
  assign drain_base = i_rst_n && !bubble && !drain_line_busy && drain_room && !drain_behind_install;
  assign drain_first = i_drain.valid && drain_base && drain_held && !atomic_first;

  assign held_first = atomic_first || drain_first;
  assign held_set = atomic_first ? atomic_set : drain_set;

  assign install_can = i_rst_n && !bubble && slot_free && !install_set_busy
      && (i_install.upgrade || victim_found) && !(held_first && held_set != install_set);
  assign take_install = i_install.valid && install_can;
  assign o_install_ready = install_can;

  // P0 snoop. A snoop to a held line is not taken and blocks nothing, so the
  // op that holds the line can still pass.
  assign snoop_set = i_snoop.line[SET_BITS-1:0];
  assign snoop_tag = i_snoop.line[LINE_ADDR_W-1:SET_BITS];
  assign snoop_held = (i_snp_hold.valid && i_snp_hold.line == i_snoop.line) || snoop_drain_held;

  assign snoop_can = i_rst_n && !bubble && !snoop_line_busy && !snoop_held && !take_install
      && !held_first;
  assign take_snoop = i_snoop.valid && snoop_can;
  assign o_snoop_ready = snoop_can;

  // P0 atomic. One atomic is in the pipe at a time, because its request is
  // kept in one register until P4.
  assign atomic_can = atomic_base && !take_install && !take_snoop && !drain_first;
  assign take_atomic = i_atomic.valid && atomic_can;
  assign o_atomic_ready = take_atomic;

  // Likewise a drain keeps out of the line of a snoop that waits on it,
  // unless a hold keeps the snoop out
  assign drain_behind_snoop = i_snoop.valid && !snoop_held && i_snoop.line == i_drain.line;

  assign drain_can = drain_base && !drain_behind_snoop && !take_install && !take_snoop
      && !take_atomic;
  assign take_drain = i_drain.valid && drain_can;
  assign o_drain_ready = drain_can;

  // Bank queue allocation
  assign o_bq_alloc_valid = take_drain ? drain_banks : '0;
  assign o_bq_alloc_line = i_drain.line;
  assign o_bq_alloc_wc = i_drain.wc_id;
  assign o_bq_alloc_mask = i_drain.mask;
  assign o_bq_alloc_data = i_drain.data;

  // A refused op pushes the queues that hold its set, or that lack room
  always_comb begin
    for (int b = 0; b < int'(BANKS); b++) begin
      urgent_nxt[b] = (i_install.valid && !take_install && i_bq_install_match[b])
          || (i_snoop.valid && !take_snoop && !snoop_held && i_bq_snoop_match[b])
          || (i_atomic.valid && !take_atomic && i_bq_atomic_match[b])
          || (i_drain.valid && !take_drain
              && (i_bq_drain_match[b] || (drain_banks[b] && !i_bq_free[b])));
    end
  end

  assign o_bq_urgent = urgent_r;

  // P1 entry
  always_comb begin
    p1_nxt = '0;
    if (take_install) begin
      p1_nxt.valid        = 1'b1;
      p1_nxt.install      = 1'b1;
      p1_nxt.set          = install_set;
      p1_nxt.tag          = install_tag;
      p1_nxt.way          = victim_way;
      p1_nxt.upgrade      = i_install.upgrade;
      p1_nxt.hold         = i_install.hold;
      p1_nxt.victim_valid = !i_install.upgrade && i_p0_state[victim_way] != MESI_I;
      p1_nxt.victim_dirty = !i_install.upgrade && i_p0_state[victim_way] == MESI_M;
      p1_nxt.line_write   = !i_install.upgrade || i_install.has_data;
      p1_nxt.new_state    = i_install.state;
      p1_nxt.fb_id        = i_install.fb_id;
      p1_nxt.slot         = slot_pick[1];
    end else if (take_snoop) begin
      p1_nxt.valid      = 1'b1;
      p1_nxt.snoop      = 1'b1;
      p1_nxt.invalidate = i_snoop.invalidate;
      p1_nxt.set        = snoop_set;
      p1_nxt.tag        = snoop_tag;
    end else if (take_atomic) begin
      p1_nxt.valid  = 1'b1;
      p1_nxt.atomic = 1'b1;
      p1_nxt.set    = atomic_set;
      p1_nxt.tag    = atomic_tag;
    end else if (take_drain) begin
      p1_nxt.valid = 1'b1;
      p1_nxt.set   = drain_set;
      p1_nxt.tag   = drain_tag;
      p1_nxt.wc    = i_drain.wc_id;
    end
  end

  // P1 reads
  assign o_tag_rd_en     = p1_r.valid;
  assign o_tag_rd_set    = p1_r.set;
  assign o_line_rd_valid = p1_r.valid && (p1_r.victim_dirty || p1_r.snoop || p1_r.atomic);
  assign o_line_rd_all   = p1_r.snoop || p1_r.atomic;
  assign o_line_rd_set   = p1_r.set;
  assign o_line_rd_way   = p1_r.way;

  // P2 tag compare
  assign o_p2_set        = p2_r.set;

  for (genvar w = 0; w < WAYS; w++) begin : g_compare
    assign p2_hit_ways[w] = i_p2_state[w] != MESI_I && i_tag_rdata[w] == p2_r.tag;
  end

  assign p2_hit       = p2_hit_ways != '0;
  assign p2_hit_way   = way_index(p2_hit_ways);
  assign p2_hit_state = i_p2_state[p2_hit_way];

  assign p1_drain     = p1_r.valid && !p1_r.install && !p1_r.snoop && !p1_r.atomic;
  assign p2_drain     = p2_r.valid && !p2_r.install && !p2_r.snoop && !p2_r.atomic;
  assign p3_drain     = p3_r.valid && !p3_r.install && !p3_r.snoop && !p3_r.atomic;
  assign p4_drain     = p4_r.valid && !p4_r.install && !p4_r.snoop && !p4_r.atomic;
  assign p2_atomic    = p2_r.valid && p2_r.atomic;
  assign p3_atomic    = p3_r.valid && p3_r.atomic;
  assign p4_atomic    = p4_r.valid && p4_r.atomic;

  always_comb begin
    p3_nxt = p2_r;
    if (p2_r.install) begin
      p3_nxt.victim_tag = i_tag_rdata[p2_r.way];
    end
    if (p2_r.snoop) begin
      p3_nxt.way       = p2_hit_way;
      p3_nxt.hit       = p2_hit;
      p3_nxt.old_state = p2_hit ? p2_hit_state : MESI_I;
      if (p2_r.invalidate || !p2_hit) begin
        p3_nxt.new_state = MESI_I;
      end else begin
        p3_nxt.new_state = MESI_S;
      end
    end
    if (p2_atomic) begin
      p3_nxt.way        = p2_hit_way;
      p3_nxt.hit        = p2_hit;
      p3_nxt.line_write = atomic_p2_write;
      p3_nxt.new_state  = MESI_M;
    end
    if (p2_drain) begin
      p3_nxt.way = p2_hit_way;
      if (!p2_hit) begin
        p3_nxt.result = DRAIN_NEED_GETM;
      end else if (p2_hit_state == MESI_S) begin
        p3_nxt.result = DRAIN_NEED_UPGRADE;
      end else begin
        p3_nxt.result = DRAIN_WRITTEN;
      end
    end
  end

  assign o_bq_resolve_valid   = p2_drain;
  assign o_bq_resolve_wc      = p2_r.wc;
  assign o_bq_resolve_confirm = p3_nxt.result == DRAIN_WRITTEN;
  assign o_bq_resolve_way     = p2_hit_way;

  // P2 victim capture, presented in P3
  always_comb begin
    evict_nxt = '0;
    if (p2_r.valid && p2_r.victim_valid) begin
      evict_nxt.valid = 1'b1;
      evict_nxt.line  = {i_tag_rdata[p2_r.way], p2_r.set};
      evict_nxt.dirty = p2_r.victim_dirty;
      for (int b = 0; b < int'(BANKS); b++) begin
        evict_nxt.data[b*XLEN+:XLEN] = p2_r.victim_dirty ? i_bank_rdata[b][p2_r.way] : '0;
      end
    end
  end

  assign o_evict = evict_r;

  // P2 snoop data, kept until the answer in P4. The miss unit has one snoop
  // in the pipe at a time.
  always_ff @(posedge i_clk) begin
    if (p2_r.valid && p2_r.snoop) begin
      for (int b = 0; b < int'(BANKS); b++) begin
        snoop_data_r[b*XLEN+:XLEN] <= i_bank_rdata[b][p2_hit_way];
      end
    end
  end

  // P4 snoop answer and marks
  assign snoop_change = p4_r.valid && p4_r.snoop && p4_r.hit && p4_r.new_state != p4_r.old_state;
  assign p4_written = p4_drain && p4_r.result == DRAIN_WRITTEN;

  assign o_snoop_rsp.valid = p4_r.valid && p4_r.snoop;
  assign o_snoop_rsp.hit = p4_r.hit;
  assign o_snoop_rsp.dirty = p4_r.hit && p4_r.old_state == MESI_M;
  assign o_snoop_rsp.data = snoop_data_r;

  always_comb begin
    o_mark = '0;
    if (snoop_change) begin
      o_mark.valid = 1'b1;
      o_mark.line  = {p4_r.tag, p4_r.set};
    end else if (p4_r.valid && p4_r.install && p4_r.victim_valid) begin
      o_mark.valid = 1'b1;
      o_mark.line  = {p4_r.victim_tag, p4_r.set};
    end
  end

  // P4 writes. An atomic writes its one bank word and no tag.
  assign o_state_wr_valid = (p4_r.valid && p4_r.install) || snoop_change || p4_written
      || atomic_write;
  assign o_state_wr_set = p4_r.set;
  assign o_state_wr_way = p4_r.way;
  assign o_state_wr_state = (p4_r.install || p4_r.snoop) ? p4_r.new_state : MESI_M;

  assign o_touch_valid = (p4_r.valid && p4_r.install) || p4_written || atomic_write;
  assign o_touch_set = p4_r.set;
  assign o_touch_way = p4_r.way;

  assign o_tag_wr_valid = p4_r.valid && p4_r.line_write && !p4_r.atomic;
  assign o_tag_wr_set = p4_r.set;
  assign o_tag_wr_way = p4_r.way;
  assign o_tag_wr_tag = p4_r.tag;

  assign o_line_wr_valid = (p4_r.valid && p4_r.line_write && !p4_r.atomic) || atomic_write;

  // The banks are taken whether or not a kill stops the atomic's write, so
  // that the kill reaches only the write enables and not the load grants
  assign o_line_busy = o_line_rd_valid || (p4_r.valid && p4_r.line_write);
  assign o_line_wr_banks = p4_r.atomic ? atomic_write_banks : '1;
  assign o_line_wr_set = p4_r.set;
  assign o_line_wr_way = p4_r.way;
  assign o_line_wr_data = p4_r.atomic ? {BANKS{atomic_write_word}} : slot_data_r[p4_r.slot];

  // Drains answer from P3, a cycle ahead of their state write, so that the
  // write-combine entry frees early. Nothing can meet the line before P4.
  assign o_drain_rsp.valid = p3_drain;
  assign o_drain_rsp.wc_id = p3_r.wc;
  assign o_drain_rsp.result = p3_r.result;
  assign o_drain_rsp.way = way_t'(p3_r.way);

  assign o_install_done_valid = install_done_valid_r;
  assign o_install_done_id = install_done_id_r;
  assign o_install_now = {p4_r.valid && p4_r.install, p4_r.fb_id};

  // Atomics
  sp_dcache_lp_atomic #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_atomic (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_atomic      (i_atomic),
      .i_take        (take_atomic),
      .i_p2_valid    (p2_atomic),
      .i_p2_hit      (p2_hit),
      .i_p2_state    (p2_hit_state),
      .i_p2_way      (p2_hit_way),
      .i_bank_rdata  (i_bank_rdata),
      .i_resv        (i_atomic_resv),
      .o_p2_write    (atomic_p2_write),
      .i_p3_valid    (p3_atomic),
      .i_p4_valid    (p4_atomic),
      .i_p4_hit      (p4_r.hit),
      .i_p4_set      (p4_r.set),
      .i_p4_way      (p4_r.way),
      .i_kill        (i_atomic_kill),
      .o_write       (atomic_write),
      .o_write_banks (atomic_write_banks),
      .o_write_word  (atomic_write_word),
      .o_rsp         (o_atomic_rsp),
      .i_install_done(p4_r.valid && p4_r.install),
      .i_install_line({p4_r.tag, p4_r.set}),
      .i_install_way (p4_r.way),
      .i_victim_set  (install_set),
      .i_hold        (i_snp_hold),
      .o_pinned      (atomic_pinned)
  );

  // Drain holds
  sp_dcache_lp_hold #(
      .SETS       (SETS),
      .WAYS       (WAYS),
      .ENTRIES    (DRAIN_HOLDS),
      .HOLD_CYCLES(HOLD_CYCLES)
  ) u_hold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_install_valid(p4_r.valid && p4_r.install),
      .i_install_hold (p4_r.hold),
      .i_install_state(p4_r.new_state),
      .i_install_line ({p4_r.tag, p4_r.set}),
      .i_install_way  (p4_r.way),
      .i_written_valid(p4_written),
      .i_written_line ({p4_r.tag, p4_r.set}),
      .i_mark         (o_mark),
      .i_snoop_line   (i_snoop.line),
      .o_snoop_held   (snoop_drain_held),
      .i_drain_line   (i_drain.line),
      .o_drain_held   (drain_held),
      .i_victim_set   (install_set),
      .o_pinned       (hold_pinned)
  );

  // Install data slots
  always_comb begin
    slot_busy_nxt = slot_busy_r;
    if (p4_r.valid && p4_r.install) begin
      slot_busy_nxt[p4_r.slot] = 1'b0;
    end
    if (take_install) begin
      slot_busy_nxt = slot_busy_nxt | slot_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (take_install && slot_pick[s]) begin
        slot_data_r[s] <= i_install.data;
      end
    end
  end

  // Drain completion and upgrade pins
  sp_dcache_lp_drain_done #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_drain_done (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_take_valid     (take_drain),
      .i_take_wc        (i_drain.wc_id),
      .i_take_banks     (drain_banks),
      .i_resolve_valid  (o_bq_resolve_valid),
      .i_resolve_wc     (o_bq_resolve_wc),
      .i_resolve_confirm(o_bq_resolve_confirm),
      .i_wrote_valid    (i_bq_wrote_valid),
      .i_wrote_wc       (i_bq_wrote_wc),
      .i_rsp            (o_drain_rsp),
      .i_rsp_set        (p3_r.set),
      .o_done_valid     (o_drain_done_valid),
      .o_done_id        (o_drain_done_id),
      .o_upin_valid     (upin_valid),
      .o_upin_set       (upin_set),
      .o_upin_way       (upin_way),
      .o_busy           (wc_busy)
  );

  // Pipe registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_r                 <= '0;
      p2_r                 <= '0;
      p3_r                 <= '0;
      p4_r                 <= '0;
      slot_busy_r          <= '0;
      urgent_r             <= '0;
      evict_r              <= '0;
      install_done_valid_r <= 1'b0;
      install_done_id_r    <= '0;
    end else begin
      p1_r                 <= p1_nxt;
      p2_r                 <= p1_r;
      p3_r                 <= p3_nxt;
      p4_r                 <= p3_r;
      slot_busy_r          <= slot_busy_nxt;
      urgent_r             <= urgent_nxt;
      evict_r              <= evict_nxt;
      install_done_valid_r <= p4_r.valid && p4_r.install;
      install_done_id_r    <= p4_r.fb_id;
    end
  end

`ifndef SYNTHESIS
  // Handshakes
  a_install_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_install.valid && !o_install_ready |=> i_install.valid);

  a_drain_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain.valid && !o_drain_ready |=> i_drain.valid);

  // One drain in flight per write-combine entry
  a_drain_wc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_drain |-> !wc_busy[i_drain.wc_id]
          && !(p1_drain && p1_r.wc == i_drain.wc_id)
          && !(p2_drain && p2_r.wc == i_drain.wc_id)
          && !(p3_drain && p3_r.wc == i_drain.wc_id));

  // An install victim is never pinned
  a_victim_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_install && !i_install.upgrade |-> !pinned[victim_way]);

  // An UpgradeAck finds its own line still in the given way. Only a snoop
  // can take the line away, and then the answer is Data, which may find
  // the pinned way invalid.
  a_upgrade_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_r.valid && p2_r.install && p2_r.upgrade
      |-> (i_p2_state[p2_r.way] != MESI_I && i_tag_rdata[p2_r.way] == p2_r.tag)
          || (p2_r.line_write && i_p2_state[p2_r.way] == MESI_I));

  a_snoop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snoop.valid && !o_snoop_ready |=> i_snoop.valid && $stable(
      i_snoop.line
  ));

  // A held snoop never enters the pipe
  a_held_snoop_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_snoop |-> !snoop_held);

  // One snoop in P1 to P4 at a time, as the miss unit sends them
  a_one_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_snoop |-> !(p1_r.valid && p1_r.snoop) && !(p2_r.valid && p2_r.snoop)
          && !(p3_r.valid && p3_r.snoop) && !(p4_r.valid && p4_r.snoop));

  // Snoops only lower a state, and never meet a queued write of their line
  a_snoop_lowers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      snoop_change |-> p4_r.new_state == MESI_I || p4_r.old_state inside {MESI_E, MESI_M});

  a_snoop_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_snoop |-> i_bq_snoop_match == '0);

  // A fill never brings in a line the cache already holds
  a_install_absent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_r.valid && p2_r.install && !p2_r.upgrade |-> p2_hit_ways == '0);

  // One line-pipe tag access and one whole-line access a cycle
  a_tag_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_tag_rd_en && o_tag_wr_valid));

  a_line_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_line_rd_valid && o_line_wr_valid));

  a_atomic_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_atomic.valid && !o_atomic_ready |=> i_atomic.valid && $stable(
      i_atomic.word_addr
  ));

  // An atomic never meets a queued write of its line, and its write finds
  // nothing else on the banks
  a_atomic_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_atomic |-> i_bq_atomic_match == '0);

  a_atomic_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      atomic_write |-> !o_line_rd_valid && !o_tag_rd_en);

  // Held ops go first, and a snoop never passes one
  a_held_atomic_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      atomic_first && !take_install |-> take_atomic);

  a_held_drain_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_first && !take_install |-> take_drain);

  a_snoop_not_past_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_snoop |-> !held_first);

  a_install_past_held_same_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_install && held_first |-> held_set == install_set);

  // A line is in one way at most
  a_hit_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_r.valid |-> $onehot0(p2_hit_ways));
`endif

endmodule
