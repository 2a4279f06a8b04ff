// Line pipe of the data cache, the only writer of tags, state and data
//
// P0 takes a held op that is ready, then an install or a snoop, then an
// atomic, then a drain, and refuses an install whose set, or another op whose
// line, is still busy in P1 to P4 or in a bank queue. P1 reads the tag copy,
// a dirty victim or the whole line of an atomic, P2 compares tags and
// resolves the drain's bank queue entries, P3 answers the drain, presents the
// victim and reads the line of a snoop that hit it in M, and P4 writes state,
// tags and data and answers the snoop or the atomic. Drain data goes into the
// bank queues at P0 and never travels down the pipe.
module sp_dcache_line_pipe
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SETS = 256,
    parameter int unsigned WAYS = 4,
    parameter int unsigned HOLD_CYCLES = 64,
    parameter int unsigned SNOOP_ENTRIES = 4,
    parameter int unsigned FILL_BUFFERS = 16,
    localparam int unsigned DRAIN_HOLDS = (SNOOP_ENTRIES > 2) ? 2 : 1,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned WAY_BITS = $clog2(WAYS),
    localparam int unsigned TAG_BITS = LINE_ADDR_W - SET_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Installs from the miss unit
    input  install_req_t              i_install,
    output logic                      o_install_ready,
    output logic                      o_install_no_way,
    output logic                      o_install_done_valid,
    output fb_id_t                    o_install_done_id,
    output logic         [ FB_ID_W:0] o_install_now,
    output evict_t                    o_evict,
    input  pin_t         [FB_MAX-1:0] i_pin,
    input  head_pin_t    [       1:0] i_head_pin,

    // Drain writes from the write-combine buffer, and whether the miss unit
    // took the ownership request of the drain's answer
    input  drain_req_t i_drain,
    output logic       o_drain_ready,
    output drain_rsp_t o_drain_rsp,
    output logic       o_drain_done_valid,
    output wc_id_t     o_drain_done_id,
    input  logic       i_drain_own_ack,
    output logic       o_drain_own_refuse,

    // Snoops from the miss unit, and the line under the atomic hold
    input  snoop_req_t                   i_snoop,
    output logic                         o_snoop_ready,
    output snoop_rsp_t                   o_snoop_rsp,
    input  snp_hold_t                    i_snp_hold,
    output snp_hold_t  [DRAIN_HOLDS-1:0] o_drain_holds,

    // LR, SC and AMO from the atomics unit, and likewise its ownership
    // request
    input  atomic_req_t i_atomic,
    output logic        o_atomic_ready,
    input  logic        i_atomic_resv,
    input  logic        i_atomic_kill,
    output atomic_rsp_t o_atomic_rsp,
    input  logic        i_atomic_own_ack,
    output logic        o_atomic_own_refuse,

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
    output logic                 o_state_wr_pf_valid,
    output logic                 o_state_wr_pf,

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
    output logic       [                 1:0]   o_line_wr_soon,
    input  logic                                i_head_split_wait,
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
    logic                prefetch;
    logic                victim_valid;
    logic                victim_dirty;
    logic                line_write;
    mesi_e               new_state;
    fb_id_t              fb_id;
    logic                slot;
    wc_id_t              wc;
    drain_result_e       result;
    logic                crowded;
  } stage_t;

  stage_t                                  p1_r;
  stage_t                                  p1_nxt;
  stage_t                                  p2_r;
  stage_t                                  p2_nxt;
  stage_t                                  p3_r;
  stage_t                                  p3_nxt;
  // The victim and drain fields are done with by P4
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                                  p4_r;
  stage_t                                  p4_nxt;
  /* verilator lint_on UNUSEDSIGNAL */

  logic       [   SLOTS-1:0]               slot_busy_r;
  logic       [   SLOTS-1:0]               slot_busy_nxt;
  line_data_t [   SLOTS-1:0]               slot_data_r;
  line_data_t [   SLOTS-1:0]               slot_data_nxt;

  logic       [  WC_MAX-1:0]               upin_valid;
  logic       [  WC_MAX-1:0][SET_BITS-1:0] upin_set;
  logic       [  WC_MAX-1:0][WAY_BITS-1:0] upin_way;
  logic       [  WC_MAX-1:0]               wc_busy;

  logic       [   BANKS-1:0]               urgent_r;
  logic       [   BANKS-1:0]               urgent_nxt;
  logic                                    install_done_valid_r;
  logic                                    install_done_valid_nxt;
  fb_id_t                                  install_done_id_r;
  fb_id_t                                  install_done_id_nxt;

  // P0 install
  logic       [SET_BITS-1:0]               install_set;
  logic       [TAG_BITS-1:0]               install_tag;
  logic       [    WAYS-1:0]               pinned;
  logic       [WAY_BITS-1:0]               victim_way;
  logic                                    victim_found;
  logic       [   SLOTS-1:0]               slot_pick;
  logic                                    slot_free;
  logic                                    take_install;

  // P0 drain
  logic       [SET_BITS-1:0]               drain_set;
  logic       [TAG_BITS-1:0]               drain_tag;
  logic       [   BANKS-1:0]               drain_banks;
  logic                                    take_drain;

  // P0 snoop
  logic       [SET_BITS-1:0]               snoop_set;
  logic       [TAG_BITS-1:0]               snoop_tag;
  logic                                    take_snoop;

  // P0 atomic
  line_addr_t                              atomic_line;
  logic       [SET_BITS-1:0]               atomic_set;
  logic       [TAG_BITS-1:0]               atomic_tag;
  logic                                    atomic_in_pipe;
  logic                                    take_atomic;
  logic       [    WAYS-1:0]               atomic_pinned;
  logic                                    atomic_upin_valid;
  logic       [SET_BITS-1:0]               atomic_upin_set;
  logic       [WAY_BITS-1:0]               atomic_upin_way;
  logic                                    atomic_need_upgrade;
  logic                                    atomic_own_ack;

  // P2 ownership pins
  logic       [    WAYS-1:0]               own_pins;
  logic       [    WAYS-1:0]               own_open;
  logic                                    drain_own_ack;

  // P0 drain holds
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
  logic                                    p1_read;
  logic                                    p3_snoop_read;
  logic                                    install_reads;
  logic                                    snoop_change;
  logic                                    p4_written;
  logic                                    p2_atomic;
  logic                                    p3_atomic;
  logic                                    p4_atomic;
  logic                                    atomic_p2_write;
  logic                                    atomic_write;
  logic       [   BANKS-1:0]               atomic_write_banks;
  xdata_t                                  atomic_write_word;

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
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_install       (i_install),
      .i_state         (i_p0_state),
      .i_plru          (i_p0_plru),
      .i_pin           (i_pin),
      .i_upin_valid    (upin_valid),
      .i_upin_set      (upin_set),
      .i_upin_way      (upin_way),
      .i_atomic_pin    (atomic_pinned | hold_pinned),
      .i_head_pin      (i_head_pin),
      .i_tag_wr_valid  (o_tag_wr_valid),
      .i_tag_wr_set    (o_tag_wr_set),
      .i_tag_wr_way    (o_tag_wr_way),
      .i_tag_wr_tag    (o_tag_wr_tag),
      .i_state_wr_valid(o_state_wr_valid),
      .i_state_wr_set  (o_state_wr_set),
      .i_state_wr_way  (o_state_wr_way),
      .i_state_wr_state(o_state_wr_state),
      .o_way           (victim_way),
      .o_found         (victim_found),
      .o_pinned        (pinned)
  );

  // No open way for the offered install
  assign o_install_no_way = !i_install.upgrade && !victim_found;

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

  assign stage_valid      = {p4_r.valid, p3_r.valid, p2_r.valid, p1_r.valid};
  assign stage_install    = {p4_r.install, p3_r.install, p2_r.install, p1_r.install};
  assign stage_set        = {p4_r.set, p3_r.set, p2_r.set, p1_r.set};
  assign stage_tag        = {p4_r.tag, p3_r.tag, p2_r.tag, p1_r.tag};

  assign atomic_line      = i_atomic.word_addr[WORD_ADDR_W-1:BANK_W];
  assign atomic_set       = atomic_line[SET_BITS-1:0];
  assign atomic_tag       = atomic_line[LINE_ADDR_W-1:SET_BITS];
  assign atomic_in_pipe   = (p1_r.valid && p1_r.atomic) || p2_atomic || p3_atomic || p4_atomic;
  assign drain_set        = i_drain.line[SET_BITS-1:0];
  assign drain_tag        = i_drain.line[LINE_ADDR_W-1:SET_BITS];
  assign snoop_set        = i_snoop.line[SET_BITS-1:0];
  assign snoop_tag        = i_snoop.line[LINE_ADDR_W-1:SET_BITS];

  // P0 choice
  // An install reads in P1 when its victim is dirty
  assign install_reads = !i_install.upgrade && i_p0_state[victim_way] == MESI_M;

  sp_dcache_lp_select #(
      .SETS         (SETS),
      .FILL_BUFFERS (FILL_BUFFERS),
      .SNOOP_ENTRIES(SNOOP_ENTRIES)
  ) u_select (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_install         (i_install),
      .i_drain           (i_drain),
      .i_snoop           (i_snoop),
      .i_atomic          (i_atomic),
      .i_snp_hold        (i_snp_hold),
      .i_snoop_drain_held(snoop_drain_held),
      .i_drain_held      (drain_held),
      .i_stage_valid     (stage_valid),
      .i_stage_install   (stage_install),
      .i_stage_set       (stage_set),
      .i_stage_tag       (stage_tag),
      .i_bubble          (bubble),
      .i_slot_free       (slot_free),
      .i_victim_found    (victim_found),
      .i_install_reads   (install_reads),
      .i_p1_writes       (p1_r.valid && (p1_r.line_write || p1_r.atomic)),
      .i_p2_writes       (p2_r.valid && (p2_r.line_write || p2_r.atomic)),
      .i_p2_snoop        (p2_r.valid && p2_r.snoop),
      .i_head_split_wait (i_head_split_wait),
      .i_atomic_in_pipe  (atomic_in_pipe),
      .i_bq_install_match(i_bq_install_match),
      .i_bq_drain_match  (i_bq_drain_match),
      .i_bq_snoop_match  (i_bq_snoop_match),
      .i_bq_atomic_match (i_bq_atomic_match),
      .i_bq_free         (i_bq_free),
      .o_install_ready   (o_install_ready),
      .o_snoop_ready     (o_snoop_ready),
      .o_atomic_ready    (o_atomic_ready),
      .o_drain_ready     (o_drain_ready),
      .o_take_install    (take_install),
      .o_take_snoop      (take_snoop),
      .o_take_atomic     (take_atomic),
      .o_take_drain      (take_drain),
      .o_drain_banks     (drain_banks),
      .o_urgent          (urgent_nxt)
  );

  // Bank queue allocation
  assign o_bq_alloc_valid = take_drain ? drain_banks : '0;
  assign o_bq_alloc_line = i_drain.line;
  assign o_bq_alloc_wc = i_drain.wc_id;
  assign o_bq_alloc_mask = i_drain.mask;
  assign o_bq_alloc_data = i_drain.data;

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
      p1_nxt.prefetch     = i_install.prefetch;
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

  // P1 reads, and the P3 read of a snoop that hit a dirty line. A snoop of
  // a line that is not dirty takes no bank, so a stream of such snoops
  // leaves the banks to the loads. P0 keeps the two reads apart.
  assign o_tag_rd_en     = p1_r.valid;
  assign o_tag_rd_set    = p1_r.set;
  assign p1_read         = p1_r.valid && (p1_r.victim_dirty || p1_r.atomic);
  assign p3_snoop_read   = p3_r.valid && p3_r.snoop && p3_r.hit && p3_r.old_state == MESI_M;
  assign o_line_rd_valid = p1_read || p3_snoop_read;
  assign o_line_rd_all   = !p3_snoop_read && p1_r.atomic;
  assign o_line_rd_set   = p3_snoop_read ? p3_r.set : p1_r.set;
  assign o_line_rd_way   = p3_snoop_read ? p3_r.way : p1_r.way;

  // P2 state read
  assign o_p2_set        = p2_r.set;

  // Kind of op in each stage
  assign p1_drain        = p1_r.valid && !p1_r.install && !p1_r.snoop && !p1_r.atomic;
  assign p2_drain        = p2_r.valid && !p2_r.install && !p2_r.snoop && !p2_r.atomic;
  assign p3_drain        = p3_r.valid && !p3_r.install && !p3_r.snoop && !p3_r.atomic;
  assign p4_drain        = p4_r.valid && !p4_r.install && !p4_r.snoop && !p4_r.atomic;
  assign p2_atomic       = p2_r.valid && p2_r.atomic;
  assign p3_atomic       = p3_r.valid && p3_r.atomic;
  assign p4_atomic       = p4_r.valid && p4_r.atomic;

  // P2 lookup, and the fields it hands to P3
  logic          [TAG_BITS-1:0] p3_victim_tag;
  logic          [WAY_BITS-1:0] p3_way;
  logic                         p3_hit;
  mesi_e                        p3_old_state;
  mesi_e                        p3_new_state;
  logic                         p3_line_write;
  drain_result_e                p3_result;

  sp_dcache_lp_lookup #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_lookup (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (p2_r.valid),
      .i_install     (p2_r.install),
      .i_snoop       (p2_r.snoop),
      .i_atomic      (p2_r.atomic),
      .i_invalidate  (p2_r.invalidate),
      .i_set         (p2_r.set),
      .i_tag         (p2_r.tag),
      .i_way         (p2_r.way),
      .i_victim_valid(p2_r.victim_valid),
      .i_victim_dirty(p2_r.victim_dirty),
      .i_line_write  (p2_r.line_write),
      .i_new_state   (p2_r.new_state),
      .i_atomic_write(atomic_p2_write),
      .i_state       (i_p2_state),
      .i_tag_rdata   (i_tag_rdata),
      .i_bank_rdata  (i_bank_rdata),
      .o_hit_ways    (p2_hit_ways),
      .o_hit         (p2_hit),
      .o_hit_way     (p2_hit_way),
      .o_hit_state   (p2_hit_state),
      .o_victim_tag  (p3_victim_tag),
      .o_way         (p3_way),
      .o_op_hit      (p3_hit),
      .o_old_state   (p3_old_state),
      .o_new_state   (p3_new_state),
      .o_line_write  (p3_line_write),
      .o_result      (p3_result),
      .o_evict       (o_evict)
  );

  // Ownership pins of the set at P2. Every Upgrade pins its way until its
  // install, and an install that finds every way of its set pinned by these
  // would wait on Upgrades that can wait at the L2 behind our own missing
  // CompAck. So a drain or atomic whose Upgrade would take the last open way
  // of its set is refused here, and it comes back as if the miss unit had
  // refused it. Pins are taken from the registers, and the answers due before
  // or with this op's own count as pins whether or not they are taken: the
  // drain in P3, and the atomic in P3 or P4. A drain counts the atomic ahead
  // of it but not the other way round, so two answers in one cycle never
  // refuse each other.
  always_comb begin
    own_pins = '0;
    for (int c = 0; c < int'(WC_MAX); c++) begin
      if (upin_valid[c] && upin_set[c] == p2_r.set) begin
        own_pins[upin_way[c]] = 1'b1;
      end
    end
    for (int f = 0; f < int'(FB_MAX); f++) begin
      if (i_pin[f].valid && i_pin[f].set[SET_BITS-1:0] == p2_r.set) begin
        own_pins[i_pin[f].way[WAY_BITS-1:0]] = 1'b1;
      end
    end
    if (atomic_upin_valid && atomic_upin_set == p2_r.set) begin
      own_pins[atomic_upin_way] = 1'b1;
    end
    if (p3_drain && p3_r.result == DRAIN_NEED_UPGRADE && p3_r.set == p2_r.set) begin
      own_pins[p3_r.way] = 1'b1;
    end
    if (p2_drain && (p3_atomic || p4_atomic) && atomic_need_upgrade) begin
      if (p3_atomic && p3_r.set == p2_r.set) begin
        own_pins[p3_r.way] = 1'b1;
      end
      if (p4_atomic && p4_r.set == p2_r.set) begin
        own_pins[p4_r.way] = 1'b1;
      end
    end
  end

  assign own_open = ~own_pins;

  always_comb begin
    p3_nxt            = p2_r;
    p3_nxt.crowded    = (own_open & (own_open - 1'b1)) == '0;
    p3_nxt.victim_tag = p3_victim_tag;
    p3_nxt.way        = p3_way;
    p3_nxt.hit        = p3_hit;
    p3_nxt.old_state  = p3_old_state;
    p3_nxt.new_state  = p3_new_state;
    p3_nxt.line_write = p3_line_write;
    p3_nxt.result     = p3_result;
  end

  assign o_bq_resolve_valid = p2_drain;
  assign o_bq_resolve_wc = p2_r.wc;
  assign o_bq_resolve_confirm = p3_nxt.result == DRAIN_WRITTEN;
  assign o_bq_resolve_way = p2_hit_way;

  // P4 snoop answer and marks
  assign snoop_change = p4_r.valid && p4_r.snoop && p4_r.hit && p4_r.new_state != p4_r.old_state;
  assign p4_written = p4_drain && p4_r.result == DRAIN_WRITTEN;

  assign o_snoop_rsp.valid = p4_r.valid && p4_r.snoop;
  assign o_snoop_rsp.hit = p4_r.hit;
  assign o_snoop_rsp.dirty = p4_r.hit && p4_r.old_state == MESI_M;
  for (genvar b = 0; b < BANKS; b++) begin : g_snoop_data
    assign o_snoop_rsp.data[b*XLEN+:XLEN] = i_bank_rdata[b][p4_r.way];
  end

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

  // The prefetched bit is written by an install of a new line, and cleared
  // by a snoop that invalidates. An Upgrade keeps the line, and its bit.
  assign o_state_wr_pf_valid = (p4_r.valid && p4_r.install && !p4_r.upgrade)
      || (snoop_change && p4_r.new_state == MESI_I);
  assign o_state_wr_pf = p4_r.install && p4_r.prefetch;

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

  // Whole-line writes in P4 one and two cycles ahead, for the load pipes.
  // An atomic in P2 has not decided yet, so it counts.
  assign o_line_wr_soon[0] = p3_r.valid && p3_r.line_write;
  assign o_line_wr_soon[1] = p2_r.valid && (p2_r.line_write || p2_r.atomic);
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

  assign o_drain_own_refuse = p3_drain && p3_r.result == DRAIN_NEED_UPGRADE && p3_r.crowded;
  assign o_atomic_own_refuse = p4_atomic && atomic_need_upgrade && p4_r.crowded;
  assign drain_own_ack = i_drain_own_ack && !o_drain_own_refuse;
  assign atomic_own_ack = i_atomic_own_ack && !o_atomic_own_refuse;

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
      .i_own_ack     (atomic_own_ack),
      .i_install_done(p4_r.valid && p4_r.install),
      .i_install_line({p4_r.tag, p4_r.set}),
      .i_install_way (p4_r.way),
      .i_victim_set  (install_set),
      .i_hold        (i_snp_hold),
      .o_pinned      (atomic_pinned),
      .o_upin_valid  (atomic_upin_valid),
      .o_upin_set    (atomic_upin_set),
      .o_upin_way    (atomic_upin_way),
      .o_need_upgrade(atomic_need_upgrade)
  );

  // Drain holds, within one hold less than the snoop queue has entries
  sp_dcache_lp_hold #(
      .SETS       (SETS),
      .WAYS       (WAYS),
      .ENTRIES    (DRAIN_HOLDS),
      .LIMIT      (SNOOP_ENTRIES - 1),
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
      .i_atomic_hold  (i_snp_hold.valid),
      .i_snoop_line   (i_snoop.line),
      .o_snoop_held   (snoop_drain_held),
      .i_drain_line   (i_drain.line),
      .o_drain_held   (drain_held),
      .i_victim_set   (install_set),
      .o_pinned       (hold_pinned),
      .o_holds        (o_drain_holds)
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

  always_comb begin
    slot_data_nxt = slot_data_r;
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (take_install && slot_pick[s]) begin
        slot_data_nxt[s] = i_install.data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    slot_data_r <= slot_data_nxt;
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
      .i_own_ack        (drain_own_ack),
      .o_done_valid     (o_drain_done_valid),
      .o_done_id        (o_drain_done_id),
      .o_upin_valid     (upin_valid),
      .o_upin_set       (upin_set),
      .o_upin_way       (upin_way),
      .o_busy           (wc_busy)
  );

  // Pipe registers
  assign p2_nxt                 = p1_r;
  assign p4_nxt                 = p3_r;
  assign install_done_valid_nxt = p4_r.valid && p4_r.install;
  assign install_done_id_nxt    = p4_r.fb_id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_r                 <= '0;
      p2_r                 <= '0;
      p3_r                 <= '0;
      p4_r                 <= '0;
      slot_busy_r          <= '0;
      urgent_r             <= '0;
      install_done_valid_r <= 1'b0;
      install_done_id_r    <= '0;
    end else begin
      p1_r                 <= p1_nxt;
      p2_r                 <= p2_nxt;
      p3_r                 <= p3_nxt;
      p4_r                 <= p4_nxt;
      slot_busy_r          <= slot_busy_nxt;
      urgent_r             <= urgent_nxt;
      install_done_valid_r <= install_done_valid_nxt;
      install_done_id_r    <= install_done_id_nxt;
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

  // Snoops in P1 to P4 are to different lines
  logic [3:0] stage_snoop;

  assign stage_snoop = {p4_r.snoop, p3_r.snoop, p2_r.snoop, p1_r.snoop} & stage_valid;

  for (genvar s = 0; s < 4; s++) begin : g_snoop_stage
    for (genvar t = s + 1; t < 4; t++) begin : g_pair
      a_one_snoop_per_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          stage_snoop[s] && stage_snoop[t] |->
          stage_set[s] != stage_set[t] || stage_tag[s] != stage_tag[t]);
    end
  end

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

  a_one_line_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p1_read && p3_snoop_read));

  // The snoop's data comes from its own read in the cycle before
  a_snoop_data_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_snoop_rsp.valid && o_snoop_rsp.dirty |-> $past(p3_snoop_read));

  // Every P4 line write was announced
  a_write_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_line_wr_valid |-> $past(o_line_wr_soon[0]) && $past(o_line_wr_soon[1], 2));

  a_atomic_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_atomic.valid && !o_atomic_ready |=> i_atomic.valid && $stable(
      i_atomic.word_addr
  ));

  // An atomic never meets a queued write of its line, and its write finds
  // nothing else on the banks
  a_atomic_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_atomic |-> i_bq_atomic_match == '0);

  // No set has every way pinned by ownership requests
  localparam int unsigned PIN_SOURCES = WC_MAX + FB_MAX + 1;

  logic [PIN_SOURCES-1:0]               pin_source_valid;
  logic [PIN_SOURCES-1:0][SET_BITS-1:0] pin_source_set;
  logic [PIN_SOURCES-1:0][WAY_BITS-1:0] pin_source_way;
  logic [PIN_SOURCES-1:0]               pin_set_full;

  always_comb begin
    for (int c = 0; c < int'(WC_MAX); c++) begin
      pin_source_valid[c] = upin_valid[c];
      pin_source_set[c]   = upin_set[c];
      pin_source_way[c]   = upin_way[c];
    end
    for (int f = 0; f < int'(FB_MAX); f++) begin
      pin_source_valid[WC_MAX+f] = i_pin[f].valid;
      pin_source_set[WC_MAX+f]   = i_pin[f].set[SET_BITS-1:0];
      pin_source_way[WC_MAX+f]   = i_pin[f].way[WAY_BITS-1:0];
    end
    pin_source_valid[PIN_SOURCES-1] = atomic_upin_valid;
    pin_source_set[PIN_SOURCES-1]   = atomic_upin_set;
    pin_source_way[PIN_SOURCES-1]   = atomic_upin_way;
    for (int k = 0; k < int'(PIN_SOURCES); k++) begin
      logic [WAYS-1:0] set_pins;
      set_pins = '0;
      for (int j = 0; j < int'(PIN_SOURCES); j++) begin
        if (pin_source_valid[j] && pin_source_set[j] == pin_source_set[k]) begin
          set_pins[pin_source_way[j]] = 1'b1;
        end
      end
      pin_set_full[k] = pin_source_valid[k] && set_pins == '1;
    end
  end

  a_set_never_pinned_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pin_set_full == '0);

  a_atomic_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      atomic_write |-> !o_line_rd_valid && !o_tag_rd_en);

`endif

endmodule
