// L1 data cache: tag copies, data banks, state flops and bank arbitration
//
// A line is eight 8-byte banks, and each bank holds every way, so a load
// reads one word per way and picks the hit way in its stage 2. The tags are
// kept once per load pipe and once for the line pipe. In every bank the
// line pipe's whole-line accesses come first, then a bank queue that must
// drain, then the loads, then the bank queue's ordinary reads and writes.
// A probe of the prefetcher reads its pipe's tag copy and no bank, so only
// the line pipe's whole-line ops refuse it.
module sp_dcache
  import sp_lsu_pkg::*;
#(
    parameter int unsigned L1_KIB = 64,
    parameter int unsigned L1_WAYS = 4,
    parameter int unsigned LD_PIPES = 2,
    parameter int unsigned HOLD_CYCLES = 64,
    parameter int unsigned SNOOP_ENTRIES = 4,
    parameter int unsigned FILL_BUFFERS = 16,
    localparam int unsigned DRAIN_HOLDS = (SNOOP_ENTRIES > 2) ? 2 : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Load pipes
    input  dc_ld_req_t [LD_PIPES-1:0] i_ld_req,
    output logic       [LD_PIPES-1:0] o_ld_grant,
    input  logic       [LD_PIPES-1:0] i_ld_s2_valid,
    input  tag_t       [LD_PIPES-1:0] i_ld_s2_tag,
    output dc_ld_rsp_t [LD_PIPES-1:0] o_ld_rsp,
    output logic       [         1:0] o_line_wr_soon,
    input  logic                      i_head_split_wait,

    // Installs and victims
    input  install_req_t              i_install,
    output logic                      o_install_ready,
    output logic                      o_install_no_way,
    output logic                      o_install_done_valid,
    output fb_id_t                    o_install_done_id,
    output logic         [ FB_ID_W:0] o_install_now,
    output evict_t                    o_evict,
    input  pin_t         [FB_MAX-1:0] i_pin,
    input  head_pin_t    [       1:0] i_head_pin,

    // Drain writes
    input  drain_req_t i_drain,
    output logic       o_drain_ready,
    output drain_rsp_t o_drain_rsp,
    output logic       o_drain_done_valid,
    output wc_id_t     o_drain_done_id,
    input  logic       i_drain_own_ack,
    output logic       o_drain_own_refuse,

    // Snoops
    input  snoop_req_t                   i_snoop,
    output logic                         o_snoop_ready,
    output snoop_rsp_t                   o_snoop_rsp,
    input  snp_hold_t                    i_snp_hold,
    output snp_hold_t  [DRAIN_HOLDS-1:0] o_drain_holds,

    // LR, SC and AMO
    input  atomic_req_t i_atomic,
    output logic        o_atomic_ready,
    input  logic        i_atomic_resv,
    input  logic        i_atomic_kill,
    output atomic_rsp_t o_atomic_rsp,
    input  logic        i_atomic_own_ack,
    output logic        o_atomic_own_refuse,

    // Snoop and eviction marks
    output line_mark_t o_mark
);

  localparam int unsigned SETS = L1_KIB * 1024 / LINE_BYTES / L1_WAYS;
  localparam int unsigned WAYS = L1_WAYS;
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned WAY_BITS = $clog2(WAYS);
  localparam int unsigned TAG_BITS = LINE_ADDR_W - SET_BITS;
  localparam int unsigned TAG_COPIES = LD_PIPES + 1;
  localparam int unsigned LP_COPY = LD_PIPES;
  localparam int unsigned QUEUE_DEPTH = 4;

  // State read ports: one per load pipe, then P0 and P2 of the line pipe
  localparam int unsigned RD_PORTS = LD_PIPES + 2;
  localparam int unsigned RD_P0 = LD_PIPES;
  localparam int unsigned RD_P2 = LD_PIPES + 1;
  localparam int unsigned TOUCH_PORTS = LD_PIPES + 1;

  // State flops
  logic       [   RD_PORTS-1:0][SET_BITS-1:0]               rd_set;
  mesi_e      [   RD_PORTS-1:0][    WAYS-1:0]               rd_state;
  logic       [   RD_PORTS-1:0][    WAYS-2:0]               rd_plru;
  logic       [   LD_PIPES-1:0][    WAYS-1:0]               rd_pf;
  logic                                                     state_wr_valid;
  logic       [   SET_BITS-1:0]                             state_wr_set;
  logic       [   WAY_BITS-1:0]                             state_wr_way;
  mesi_e                                                    state_wr_state;
  logic                                                     state_wr_pf_valid;
  logic                                                     state_wr_pf;
  logic       [TOUCH_PORTS-1:0]                             touch_valid;
  logic       [TOUCH_PORTS-1:0][SET_BITS-1:0]               touch_set;
  logic       [TOUCH_PORTS-1:0][WAY_BITS-1:0]               touch_way;

  // Tags
  logic       [ TAG_COPIES-1:0][    WAYS-1:0][TAG_BITS-1:0] tag_rdata;
  logic                                                     lp_tag_rd_en;
  logic       [   SET_BITS-1:0]                             lp_tag_rd_set;
  logic                                                     tag_wr_valid;
  logic       [   SET_BITS-1:0]                             tag_wr_set;
  logic       [   WAY_BITS-1:0]                             tag_wr_way;
  logic       [   TAG_BITS-1:0]                             tag_wr_tag;

  // Data banks
  xdata_t     [      BANKS-1:0][    WAYS-1:0]               bank_rdata;
  logic                                                     line_rd_valid;
  logic                                                     line_rd_all;
  logic       [   SET_BITS-1:0]                             line_rd_set;
  logic       [   WAY_BITS-1:0]                             line_rd_way;
  logic                                                     line_wr_valid;
  logic       [      BANKS-1:0]                             line_wr_banks;
  logic       [   SET_BITS-1:0]                             line_wr_set;
  logic       [   WAY_BITS-1:0]                             line_wr_way;
  line_data_t                                               line_wr_data;
  logic                                                     line_busy;
  logic                                                     ld_clash;
  logic                                                     ld_head1;

  // Bank queues
  logic       [      BANKS-1:0]                             bq_alloc_valid;
  line_addr_t                                               bq_alloc_line;
  wc_id_t                                                   bq_alloc_wc;
  line_mask_t                                               bq_alloc_mask;
  line_data_t                                               bq_alloc_data;
  logic       [      BANKS-1:0]                             bq_free;
  logic       [   SET_BITS-1:0]                             bq_install_set;
  logic       [      BANKS-1:0]                             bq_install_match;
  line_addr_t                                               bq_drain_line;
  logic       [      BANKS-1:0]                             bq_drain_match;
  line_addr_t                                               bq_snoop_line;
  logic       [      BANKS-1:0]                             bq_snoop_match;
  line_addr_t                                               bq_atomic_line;
  logic       [      BANKS-1:0]                             bq_atomic_match;
  logic                                                     bq_resolve_valid;
  wc_id_t                                                   bq_resolve_wc;
  logic                                                     bq_resolve_confirm;
  logic       [   WAY_BITS-1:0]                             bq_resolve_way;
  logic       [      BANKS-1:0]                             bq_urgent;
  logic       [      BANKS-1:0]                             bq_want;
  logic       [      BANKS-1:0]                             bq_forced;
  logic       [      BANKS-1:0]                             bq_op_write;
  logic       [      BANKS-1:0]                             bq_op_way_known;
  logic       [      BANKS-1:0][SET_BITS-1:0]               bq_op_set;
  logic       [      BANKS-1:0][WAY_BITS-1:0]               bq_op_way;
  xdata_t     [      BANKS-1:0]                             bq_op_wdata;
  logic       [      BANKS-1:0]                             bq_grant;
  logic       [      BANKS-1:0]                             bq_wrote_valid;
  wc_id_t     [      BANKS-1:0]                             bq_wrote_wc;
  logic       [      BANKS-1:0]                             bq_empty;

  // Load pipes
  logic       [   LD_PIPES-1:0][SET_BITS-1:0]               ld_set;
  logic       [   LD_PIPES-1:0][  BANK_W-1:0]               ld_bank;
  logic       [   LD_PIPES-1:0]                             ld_bank_grant;
  logic       [      BANKS-1:0]                             ld_use;
  logic       [      BANKS-1:0][SET_BITS-1:0]               ld_bank_set;
  logic       [   LD_PIPES-1:0][SET_BITS-1:0]               s2_set_r;
  logic       [   LD_PIPES-1:0][SET_BITS-1:0]               s2_set_nxt;
  logic       [   LD_PIPES-1:0][  BANK_W-1:0]               s2_bank_r;
  logic       [   LD_PIPES-1:0][  BANK_W-1:0]               s2_bank_nxt;
  logic       [   LD_PIPES-1:0]                             s2_probe_r;
  logic       [   LD_PIPES-1:0]                             s2_probe_nxt;
  logic       [   LD_PIPES-1:0]                             ld_hit;
  logic       [   LD_PIPES-1:0][WAY_BITS-1:0]               ld_hit_way;
  logic       [   LD_PIPES-1:0]                             ld_pf_first;
  logic       [   LD_PIPES-1:0]                             pf_clear_r;
  logic       [   LD_PIPES-1:0]                             pf_clear_nxt;
  logic       [   LD_PIPES-1:0]                             hit_touch_r;
  logic       [   LD_PIPES-1:0]                             hit_touch_nxt;
  logic       [   LD_PIPES-1:0][SET_BITS-1:0]               hit_set_r;
  logic       [   LD_PIPES-1:0][SET_BITS-1:0]               hit_set_nxt;
  logic       [   LD_PIPES-1:0][WAY_BITS-1:0]               hit_way_r;
  logic       [   LD_PIPES-1:0][WAY_BITS-1:0]               hit_way_nxt;

  //--------------------------------------------------------------------
  // Bank arbitration
  //--------------------------------------------------------------------


  for (genvar p = 0; p < LD_PIPES; p++) begin : g_ld_req
    assign ld_set[p]  = i_ld_req[p].set[SET_BITS-1:0];
    assign ld_bank[p] = i_ld_req[p].bank;
  end

  // Pipe 1 shares pipe 0's read when both want the same word. The sets are
  // compared as well as the virtual words, because a load that a flush
  // removes in stage 1 skips its TLB lookup and still asks for its bank, so
  // its set can differ from that of a live load to the same virtual word.
  // Otherwise pipe 1 replays, unless it holds the load queue's head, which
  // must not lose its bank to younger loads for as long as they keep coming.
  // A probe is refused only while the line pipe has the arrays, so its
  // refusal tells the pipe that it lost its tag copy.
  if (LD_PIPES > 1) begin : g_clash
    assign ld_clash = i_ld_req[0].valid && !i_ld_req[0].probe
        && i_ld_req[1].valid && !i_ld_req[1].probe && ld_bank[0] == ld_bank[1]
        && (i_ld_req[0].va_word != i_ld_req[1].va_word || ld_set[0] != ld_set[1]);
    assign ld_head1 = i_ld_req[1].head;
  end else begin : g_no_clash
    assign ld_clash = 1'b0;
    assign ld_head1 = 1'b0;
  end

  always_comb begin
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      o_ld_grant[p] = i_ld_req[p].valid && !line_busy;
      if (!i_ld_req[p].probe) begin
        if (bq_forced[ld_bank[p]]) begin
          o_ld_grant[p] = 1'b0;
        end
        if (ld_clash && (p == 1) != ld_head1) begin
          o_ld_grant[p] = 1'b0;
        end
      end
    end
  end

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_bank_grant
    assign ld_bank_grant[p] = o_ld_grant[p] && !i_ld_req[p].probe;
  end

  always_comb begin
    ld_use      = '0;
    ld_bank_set = '0;
    for (int p = int'(LD_PIPES) - 1; p >= 0; p--) begin
      if (ld_bank_grant[p]) begin
        ld_use[ld_bank[p]]      = 1'b1;
        ld_bank_set[ld_bank[p]] = ld_set[p];
      end
    end
  end

  assign bq_grant = bq_want & ~ld_use & {BANKS{!line_busy}};

  //--------------------------------------------------------------------
  // Data banks
  //--------------------------------------------------------------------

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      logic                  load_read;
      logic                  queue_read;
      logic                  queue_write;
      logic                  line_read;
      logic                  line_write;
      logic                  enable;
      logic                  write;
      logic   [SET_BITS-1:0] addr;
      xdata_t                wdata;

      assign load_read = ld_use[b];
      assign queue_read = bq_grant[b] && !bq_op_write[b]
          && (!bq_op_way_known[b] || bq_op_way[b] == WAY_BITS'(w));
      assign queue_write = bq_grant[b] && bq_op_write[b] && bq_op_way[b] == WAY_BITS'(w);
      assign line_read = line_rd_valid && (line_rd_all || line_rd_way == WAY_BITS'(w));
      assign line_write = line_wr_valid && line_wr_banks[b] && line_wr_way == WAY_BITS'(w);

      assign enable = load_read || queue_read || queue_write || line_read || line_write;
      assign write = queue_write || line_write;

      always_comb begin
        if (line_write) begin
          addr = line_wr_set;
        end else if (line_read) begin
          addr = line_rd_set;
        end else if (load_read) begin
          addr = ld_bank_set[b];
        end else begin
          addr = bq_op_set[b];
        end
      end

      assign wdata = line_write ? line_wr_data[b*XLEN+:XLEN] : bq_op_wdata[b];

      sp_ram_1rw #(
          .DEPTH(SETS),
          .WIDTH(XLEN)
      ) u_data (
          .i_clk  (i_clk),
          .i_en   (enable),
          .i_we   (write),
          .i_addr (addr),
          .i_wdata(wdata),
          .o_rdata(bank_rdata[b][w])
      );
    end
  end

  //--------------------------------------------------------------------
  // Tag copies
  //--------------------------------------------------------------------

  for (genvar c = 0; c < TAG_COPIES; c++) begin : g_tags
    logic                read;
    logic [SET_BITS-1:0] read_set;

    if (c == LP_COPY) begin : g_line_pipe
      assign read     = lp_tag_rd_en;
      assign read_set = lp_tag_rd_set;
    end else begin : g_load
      assign read     = o_ld_grant[c];
      assign read_set = ld_set[c];
    end

    for (genvar w = 0; w < WAYS; w++) begin : g_way
      logic write;

      assign write = tag_wr_valid && tag_wr_way == WAY_BITS'(w);

      sp_ram_1rw #(
          .DEPTH(SETS),
          .WIDTH(TAG_BITS)
      ) u_tag (
          .i_clk  (i_clk),
          .i_en   (read || write),
          .i_we   (write),
          .i_addr (write ? tag_wr_set : read_set),
          .i_wdata(tag_wr_tag),
          .o_rdata(tag_rdata[c][w])
      );
    end
  end

  //--------------------------------------------------------------------
  // Load stage 2
  //--------------------------------------------------------------------

  // A probe hit is no use of the line, and touches neither the replacement
  // bits nor the prefetched bit. The clear of a first use is dropped when
  // the line pipe writes the bit of that way in the same cycle, because the
  // way then holds another line or none.
  always_comb begin
    s2_set_nxt    = s2_set_r;
    s2_bank_nxt   = s2_bank_r;
    s2_probe_nxt  = s2_probe_r;
    hit_touch_nxt = hit_touch_r;
    hit_set_nxt   = hit_set_r;
    hit_way_nxt   = hit_way_r;
    pf_clear_nxt  = pf_clear_r;
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      if (o_ld_grant[p]) begin
        s2_set_nxt[p]   = ld_set[p];
        s2_bank_nxt[p]  = ld_bank[p];
        s2_probe_nxt[p] = i_ld_req[p].probe;
      end
      hit_touch_nxt[p] = o_ld_rsp[p].hit && !s2_probe_r[p];
      hit_set_nxt[p] = s2_set_r[p];
      hit_way_nxt[p] = WAY_BITS'(o_ld_rsp[p].way);
      pf_clear_nxt[p]  = ld_pf_first[p] && !(state_wr_valid && state_wr_pf_valid
          && state_wr_set == s2_set_r[p] && state_wr_way == ld_hit_way[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_set_r    <= '0;
      s2_bank_r   <= '0;
      s2_probe_r  <= '0;
      hit_touch_r <= '0;
      hit_set_r   <= '0;
      hit_way_r   <= '0;
      pf_clear_r  <= '0;
    end else begin
      s2_set_r    <= s2_set_nxt;
      s2_bank_r   <= s2_bank_nxt;
      s2_probe_r  <= s2_probe_nxt;
      hit_touch_r <= hit_touch_nxt;
      hit_set_r   <= hit_set_nxt;
      hit_way_r   <= hit_way_nxt;
      pf_clear_r  <= pf_clear_nxt;
    end
  end

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_ld_rsp
    logic   [    WAYS-1:0] hit_ways;
    logic   [WAY_BITS-1:0] hit_way;
    xdata_t [    WAYS-1:0] bank_words;

    assign rd_set[p]  = s2_set_r[p];
    assign bank_words = bank_rdata[s2_bank_r[p]];

    for (genvar w = 0; w < WAYS; w++) begin : g_compare
      assign hit_ways[w] = rd_state[p][w] != MESI_I
          && tag_rdata[p][w] == i_ld_s2_tag[p][TAG_BITS-1:0];
    end

    always_comb begin
      hit_way = '0;
      for (int w = 0; w < int'(WAYS); w++) begin
        if (hit_ways[w]) begin
          hit_way = WAY_BITS'(w);
        end
      end
    end

    assign ld_hit[p]     = i_ld_s2_valid[p] && hit_ways != '0;
    assign ld_hit_way[p] = hit_way;

    always_comb begin
      o_ld_rsp[p]          = '0;
      o_ld_rsp[p].hit      = ld_hit[p];
      o_ld_rsp[p].way      = way_t'(hit_way);
      o_ld_rsp[p].state    = ld_hit[p] ? rd_state[p][hit_way] : MESI_I;
      o_ld_rsp[p].data     = bank_words[hit_way];
      o_ld_rsp[p].pf_first = ld_pf_first[p];
    end
  end

  // First demand use of a prefetched line. The bit is cleared a cycle after
  // the hit, so a clear still on its way counts as done, and of two hits on
  // one line in a cycle only the lower pipe's is the first.
  always_comb begin
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      ld_pf_first[p] = ld_hit[p] && !s2_probe_r[p] && rd_pf[p][ld_hit_way[p]];
      for (int q = 0; q < int'(LD_PIPES); q++) begin
        if (pf_clear_r[q] && hit_set_r[q] == s2_set_r[p] && hit_way_r[q] == ld_hit_way[p]) begin
          ld_pf_first[p] = 1'b0;
        end
        if (q < p && ld_pf_first[q] && s2_set_r[q] == s2_set_r[p]
            && ld_hit_way[q] == ld_hit_way[p]) begin
          ld_pf_first[p] = 1'b0;
        end
      end
    end
  end

  //--------------------------------------------------------------------
  // State, line pipe and bank queues
  //--------------------------------------------------------------------

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_touch
    assign touch_valid[p] = hit_touch_r[p];
    assign touch_set[p]   = hit_set_r[p];
    assign touch_way[p]   = hit_way_r[p];
  end

  sp_dcache_state #(
      .SETS       (SETS),
      .WAYS       (WAYS),
      .RD_PORTS   (RD_PORTS),
      .TOUCH_PORTS(TOUCH_PORTS),
      .PF_PORTS   (LD_PIPES)
  ) u_state (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_set        (rd_set),
      .o_rd_state      (rd_state),
      .o_rd_plru       (rd_plru),
      .o_rd_pf         (rd_pf),
      .i_wr_valid      (state_wr_valid),
      .i_wr_set        (state_wr_set),
      .i_wr_way        (state_wr_way),
      .i_wr_state      (state_wr_state),
      .i_wr_pf_valid   (state_wr_pf_valid),
      .i_wr_pf         (state_wr_pf),
      .i_touch_valid   (touch_valid),
      .i_touch_set     (touch_set),
      .i_touch_way     (touch_way),
      .i_pf_clear_valid(pf_clear_r),
      .i_pf_clear_set  (hit_set_r),
      .i_pf_clear_way  (hit_way_r)
  );

  sp_dcache_line_pipe #(
      .SETS         (SETS),
      .WAYS         (WAYS),
      .HOLD_CYCLES  (HOLD_CYCLES),
      .SNOOP_ENTRIES(SNOOP_ENTRIES),
      .FILL_BUFFERS (FILL_BUFFERS)
  ) u_line_pipe (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_install           (i_install),
      .o_install_ready     (o_install_ready),
      .o_install_no_way    (o_install_no_way),
      .o_install_done_valid(o_install_done_valid),
      .o_install_done_id   (o_install_done_id),
      .o_install_now       (o_install_now),
      .o_evict             (o_evict),
      .i_pin               (i_pin),
      .i_head_pin          (i_head_pin),
      .i_drain             (i_drain),
      .o_drain_ready       (o_drain_ready),
      .o_drain_rsp         (o_drain_rsp),
      .o_drain_done_valid  (o_drain_done_valid),
      .o_drain_done_id     (o_drain_done_id),
      .i_drain_own_ack     (i_drain_own_ack),
      .o_drain_own_refuse  (o_drain_own_refuse),
      .i_snoop             (i_snoop),
      .o_snoop_ready       (o_snoop_ready),
      .o_snoop_rsp         (o_snoop_rsp),
      .i_snp_hold          (i_snp_hold),
      .o_drain_holds       (o_drain_holds),
      .i_atomic            (i_atomic),
      .o_atomic_ready      (o_atomic_ready),
      .i_atomic_resv       (i_atomic_resv),
      .i_atomic_kill       (i_atomic_kill),
      .o_atomic_rsp        (o_atomic_rsp),
      .i_atomic_own_ack    (i_atomic_own_ack),
      .o_atomic_own_refuse (o_atomic_own_refuse),
      .o_mark              (o_mark),
      .o_p0_set            (rd_set[RD_P0]),
      .i_p0_state          (rd_state[RD_P0]),
      .i_p0_plru           (rd_plru[RD_P0]),
      .o_p2_set            (rd_set[RD_P2]),
      .i_p2_state          (rd_state[RD_P2]),
      .o_state_wr_valid    (state_wr_valid),
      .o_state_wr_set      (state_wr_set),
      .o_state_wr_way      (state_wr_way),
      .o_state_wr_state    (state_wr_state),
      .o_state_wr_pf_valid (state_wr_pf_valid),
      .o_state_wr_pf       (state_wr_pf),
      .o_tag_rd_en         (lp_tag_rd_en),
      .o_tag_rd_set        (lp_tag_rd_set),
      .i_tag_rdata         (tag_rdata[LP_COPY]),
      .o_tag_wr_valid      (tag_wr_valid),
      .o_tag_wr_set        (tag_wr_set),
      .o_tag_wr_way        (tag_wr_way),
      .o_tag_wr_tag        (tag_wr_tag),
      .o_line_rd_valid     (line_rd_valid),
      .o_line_rd_all       (line_rd_all),
      .o_line_rd_set       (line_rd_set),
      .o_line_rd_way       (line_rd_way),
      .i_bank_rdata        (bank_rdata),
      .o_line_wr_valid     (line_wr_valid),
      .o_line_wr_banks     (line_wr_banks),
      .o_line_busy         (line_busy),
      .o_line_wr_soon      (o_line_wr_soon),
      .i_head_split_wait   (i_head_split_wait),
      .o_line_wr_set       (line_wr_set),
      .o_line_wr_way       (line_wr_way),
      .o_line_wr_data      (line_wr_data),
      .o_bq_alloc_valid    (bq_alloc_valid),
      .o_bq_alloc_line     (bq_alloc_line),
      .o_bq_alloc_wc       (bq_alloc_wc),
      .o_bq_alloc_mask     (bq_alloc_mask),
      .o_bq_alloc_data     (bq_alloc_data),
      .i_bq_free           (bq_free),
      .o_bq_install_set    (bq_install_set),
      .i_bq_install_match  (bq_install_match),
      .o_bq_drain_line     (bq_drain_line),
      .i_bq_drain_match    (bq_drain_match),
      .o_bq_snoop_line     (bq_snoop_line),
      .i_bq_snoop_match    (bq_snoop_match),
      .o_bq_atomic_line    (bq_atomic_line),
      .i_bq_atomic_match   (bq_atomic_match),
      .o_bq_resolve_valid  (bq_resolve_valid),
      .o_bq_resolve_wc     (bq_resolve_wc),
      .o_bq_resolve_confirm(bq_resolve_confirm),
      .o_bq_resolve_way    (bq_resolve_way),
      .o_bq_urgent         (bq_urgent),
      .i_bq_wrote_valid    (bq_wrote_valid),
      .i_bq_wrote_wc       (bq_wrote_wc),
      .o_touch_valid       (touch_valid[LD_PIPES]),
      .o_touch_set         (touch_set[LD_PIPES]),
      .o_touch_way         (touch_way[LD_PIPES])
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_queue
    sp_dcache_bank_queue #(
        .SETS (SETS),
        .WAYS (WAYS),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_alloc_valid    (bq_alloc_valid[b]),
        .i_alloc_line     (bq_alloc_line),
        .i_alloc_wc       (bq_alloc_wc),
        .i_alloc_mask     (bq_alloc_mask[b*WORD_BYTES+:WORD_BYTES]),
        .i_alloc_data     (bq_alloc_data[b*XLEN+:XLEN]),
        .o_free           (bq_free[b]),
        .i_install_set    (bq_install_set),
        .o_install_match  (bq_install_match[b]),
        .i_drain_line     (bq_drain_line),
        .o_drain_match    (bq_drain_match[b]),
        .i_snoop_line     (bq_snoop_line),
        .o_snoop_match    (bq_snoop_match[b]),
        .i_atomic_line    (bq_atomic_line),
        .o_atomic_match   (bq_atomic_match[b]),
        .i_resolve_valid  (bq_resolve_valid),
        .i_resolve_wc     (bq_resolve_wc),
        .i_resolve_confirm(bq_resolve_confirm),
        .i_resolve_way    (bq_resolve_way),
        .i_urgent         (bq_urgent[b]),
        .o_want           (bq_want[b]),
        .o_forced         (bq_forced[b]),
        .o_op_write       (bq_op_write[b]),
        .o_op_way_known   (bq_op_way_known[b]),
        .o_op_set         (bq_op_set[b]),
        .o_op_way         (bq_op_way[b]),
        .o_op_wdata       (bq_op_wdata[b]),
        .i_grant          (bq_grant[b]),
        .i_rdata          (bank_rdata[b]),
        .o_wrote_valid    (bq_wrote_valid[b]),
        .o_wrote_wc       (bq_wrote_wc[b]),
        .o_empty          (bq_empty[b])
    );
  end

`ifndef SYNTHESIS
  // Elaboration checks
  if (SETS < 2 || (1 << SET_BITS) != SETS || SET_BITS > SET_W) begin : g_bad_sets
    $error("sp_dcache: %0d sets is not a legal geometry", SETS);
  end
  if (WAYS < 2 || WAYS > WAYS_MAX || (1 << WAY_BITS) != WAYS) begin : g_bad_ways
    $error("sp_dcache: L1_WAYS %0d must be a power of two from 2 to %0d", WAYS, WAYS_MAX);
  end

  // Loads on one bank share a word or one of them is refused
  if (LD_PIPES > 1) begin : g_two_pipes
    // A clash of the two pipes refuses the one without the head
    a_clash_head_wins :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ld_clash |-> !ld_bank_grant[ld_head1 ? 0 : 1]);

    a_shared_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ld_bank_grant[0] && ld_bank_grant[1] && ld_bank[0] == ld_bank[1]
        |-> i_ld_req[0].va_word == i_ld_req[1].va_word && ld_set[0] == ld_set[1]);

    // Two hits on one line in a cycle are never both its first use
    a_pf_first_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ld_pf_first[0] && ld_pf_first[1] |-> s2_set_r[0] != s2_set_r[1]
            || ld_hit_way[0] != ld_hit_way[1]);
  end

  // A probe takes no bank: its grant waits on the line pipe alone, and every
  // bank read of a load belongs to a granted demand load of that bank
  logic [BANKS-1:0] demand_banks;

  always_comb begin
    demand_banks = '0;
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      if (o_ld_grant[p] && !i_ld_req[p].probe) begin
        demand_banks[ld_bank[p]] = 1'b1;
      end
    end
  end

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_probe_check
    a_probe_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ld_req[p].valid && i_ld_req[p].probe |-> o_ld_grant[p] == !line_busy);

    // The first use is a demand hit of a line whose bit was set
    a_pf_first_demand :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ld_rsp[p].pf_first |-> o_ld_rsp[p].hit && !s2_probe_r[p]
            && rd_pf[p][WAY_BITS'(o_ld_rsp[p].way)]);
  end

  a_probe_no_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ld_use & ~demand_banks) == '0);

  // Nothing touches the banks while the line pipe has them all
  a_line_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_busy |-> o_ld_grant == '0 && bq_grant == '0);

  a_line_busy_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_rd_valid || line_wr_valid |-> line_busy);

  // One access per data RAM
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      a_data_one_access :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
          {
            g_bank[b].g_way[w].load_read,
            g_bank[b].g_way[w].queue_read,
            g_bank[b].g_way[w].queue_write,
            g_bank[b].g_way[w].line_read,
            g_bank[b].g_way[w].line_write
          }
      ));
    end
  end

  // One access per tag RAM
  for (genvar c = 0; c < TAG_COPIES; c++) begin : g_tags_check
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      a_tag_one_access :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(g_tags[c].read && g_tags[c].g_way[w].write));
    end
  end

  // At most one hit way
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_ld_rsp_check
    a_ld_hit_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ld_s2_valid[p] |-> $onehot0(
        g_ld_rsp[p].hit_ways
    ));
  end

  // Queues start empty
  a_queues_idle_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> bq_empty == '1);
`endif

endmodule
