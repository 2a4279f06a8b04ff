// Saltpan-LSU shared types, widths and compare functions
package sp_lsu_pkg;

  // Fixed widths
  localparam int unsigned XLEN = 64;
  localparam int unsigned VA_W = 39;
  localparam int unsigned PA_W = 40;
  localparam int unsigned AGE_W = 9;
  localparam int unsigned RD_W = 8;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned PAGE_OFF_W = 12;
  localparam int unsigned VPN_W = VA_W - PAGE_OFF_W;
  localparam int unsigned PPN_W = PA_W - PAGE_OFF_W;
  localparam int unsigned CAUSE_W = 4;

  // Line, bank and word geometry
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFF_W = 6;
  localparam int unsigned LINE_W = 512;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned LINE_ADDR_W = PA_W - LINE_OFF_W;
  localparam int unsigned WORD_ADDR_W = PA_W - 3;

  // Largest legal sizes; every type below is sized for these
  localparam int unsigned DISP_SLOTS = 4;
  localparam int unsigned LD_PIPES_MAX = 2;
  localparam int unsigned LQ_MAX = 96;
  localparam int unsigned LQ_IDX_W = 7;
  localparam int unsigned SQ_MAX = 64;
  localparam int unsigned SQ_IDX_W = 6;
  localparam int unsigned FB_MAX = 16;
  localparam int unsigned FB_ID_W = 4;
  localparam int unsigned WC_MAX = 8;
  localparam int unsigned WC_ID_W = 3;
  localparam int unsigned WB_MAX = 4;
  localparam int unsigned WB_ID_W = 2;
  localparam int unsigned WAYS_MAX = 8;
  localparam int unsigned WAY_W = 3;
  localparam int unsigned SET_W = 9;
  localparam int unsigned TAG_W = 29;
  localparam int unsigned BAR_MAX = 8;
  localparam int unsigned BAR_CNT_W = 4;

  // Translation
  localparam int unsigned TLB_ENTRIES = 48;
  localparam int unsigned PTW_SLOTS = 4;
  localparam int unsigned PTW_ID_W = 2;

  // L2 channels
  localparam int unsigned L2_ID_W = 5;
  localparam int unsigned SNP_ID_W = 4;

  typedef logic [AGE_W-1:0] age_t;
  typedef logic [VA_W-1:0] va_t;
  typedef logic [PA_W-1:0] pa_t;
  // A load's address as the load queue keeps it for replays: the virtual
  // address, or with translation off the 40-bit physical address
  typedef logic [PA_W-1:0] ld_addr_t;
  typedef logic [XLEN-1:0] xdata_t;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [WORD_BYTES-1:0] byte_mask_t;
  typedef logic [LINE_W-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [RD_W-1:0] rd_t;
  typedef logic [FB_ID_W-1:0] fb_id_t;
  typedef logic [WC_ID_W-1:0] wc_id_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [PTW_ID_W-1:0] ptw_id_t;

  // Queue positions carry a wrap bit, so relative order works for any
  // queue size up to the largest legal one.
  typedef struct packed {
    logic                wrap;
    logic [LQ_IDX_W-1:0] idx;
  } lq_pos_t;

  typedef struct packed {
    logic                wrap;
    logic [SQ_IDX_W-1:0] idx;
  } sq_pos_t;

  // Micro-op fields
  typedef enum logic [2:0] {
    KIND_LOAD  = 3'd0,
    KIND_STORE = 3'd1,
    KIND_LR    = 3'd2,
    KIND_SC    = 3'd3,
    KIND_AMO   = 3'd4,
    KIND_FENCE = 3'd5
  } mem_kind_e;

  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } mem_size_e;

  typedef enum logic [2:0] {
    ORD_NONE    = 3'd0,
    ORD_ACQ_PC  = 3'd1,
    ORD_ACQ_SC  = 3'd2,
    ORD_REL_PC  = 3'd3,
    ORD_REL_SC  = 3'd4,
    ORD_ACQ_REL = 3'd5
  } ord_class_e;

  typedef struct packed {
    logic r;
    logic w;
  } rw_set_t;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_op_e;

  // Exception causes, numbered as in the RISC-V privileged specification
  typedef enum logic [CAUSE_W-1:0] {
    CAUSE_LD_MISALIGNED = 4'd4,
    CAUSE_LD_ACCESS     = 4'd5,
    CAUSE_ST_MISALIGNED = 4'd6,
    CAUSE_ST_ACCESS     = 4'd7,
    CAUSE_LD_PAGE       = 4'd13,
    CAUSE_ST_PAGE       = 4'd15
  } cause_e;

  // Dispatch slot payload
  typedef struct packed {
    mem_kind_e  kind;
    mem_size_e  size;
    logic       sign;
    ord_class_e ord;
    rw_set_t    pred;
    rw_set_t    succ;
    amo_op_e    amo_op;
    age_t       age;
    rd_t        rd;
    va_t        pc;
  } disp_op_t;

  // Translation control and TLB maintenance
  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  typedef struct packed {
    logic              en;
    logic [ASID_W-1:0] asid;
    priv_e             priv;
    logic              sum;
    logic              mxr;
  } xlate_ctrl_t;

  typedef enum logic [1:0] {
    TLBI_ALL       = 2'd0,
    TLBI_ASID      = 2'd1,
    TLBI_ADDR      = 2'd2,
    TLBI_ADDR_ASID = 2'd3
  } tlbi_kind_e;

  typedef enum logic [1:0] {
    PAGE_4K = 2'd0,
    PAGE_2M = 2'd1,
    PAGE_1G = 2'd2
  } page_size_e;

  // PTE permission bits as the walker returns them
  typedef struct packed {
    logic d;
    logic a;
    logic g;
    logic u;
    logic x;
    logic w;
    logic r;
    logic v;
  } pte_perm_t;

  // MESI state of a line
  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } mesi_e;

  // L2 channel opcodes
  typedef enum logic [1:0] {
    L2_GETS    = 2'd0,
    L2_GETM    = 2'd1,
    L2_UPGRADE = 2'd2,
    L2_PUTM    = 2'd3
  } l2_req_op_e;

  typedef enum logic [1:0] {
    L2_DATA        = 2'd0,
    L2_UPGRADE_ACK = 2'd1,
    L2_PUT_ACK     = 2'd2
  } l2_rsp_op_e;

  typedef enum logic {
    L2_SNP_SHARED = 1'b0,
    L2_SNP_UNIQUE = 1'b1
  } l2_snp_op_e;

  typedef enum logic [1:0] {
    L2_COMP_ACK       = 2'd0,
    L2_SNOOP_ACK      = 2'd1,
    L2_SNOOP_ACK_DATA = 2'd2
  } l2_ack_op_e;

  //--------------------------------------------------------------------
  // Unit-to-unit payloads
  //--------------------------------------------------------------------

  // Fields a load keeps from dispatch, read by the load pipe
  // Hash of a load's PC that the load queue keeps for the prefetcher's
  // training
  localparam int unsigned PC_HASH_W = 12;
  typedef logic [PC_HASH_W-1:0] pc_hash_t;

  function automatic pc_hash_t pc_hash(va_t pc);
    return pc[PC_HASH_W-1:0] ^ pc[2*PC_HASH_W-1:PC_HASH_W] ^ pc[3*PC_HASH_W-1:2*PC_HASH_W]
        ^ PC_HASH_W'(pc[VA_W-1:3*PC_HASH_W]);
  endfunction

  typedef struct packed {
    age_t       age;
    mem_kind_e  kind;
    mem_size_e  size;
    logic       sign;
    ord_class_e ord;
    rd_t        rd;
    sq_pos_t    sq_pos;
    pc_hash_t   pc_hash;
  } lq_static_t;

  // Dispatch to load queue, one per slot. An RCsc acquire load records the
  // youngest older RCsc release store; it does not issue until the store
  // queue head has passed that position.
  typedef struct packed {
    logic       valid;
    lq_pos_t    pos;
    lq_static_t info;
    va_t        pc;
    logic       rel_wait;
    sq_pos_t    rel_pos;
  } lq_alloc_t;

  // Dispatch to store queue, one per slot
  typedef struct packed {
    logic       valid;
    sq_pos_t    pos;
    age_t       age;
    mem_kind_e  kind;
    mem_size_e  size;
    ord_class_e ord;
    amo_op_e    amo_op;
    rd_t        rd;
    lq_pos_t    lq_pos;
    va_t        pc;
  } sq_alloc_t;

  // Load queue replay candidate for one pipe
  typedef struct packed {
    logic                valid;
    logic [LQ_IDX_W-1:0] lq_idx;
    ld_addr_t            va;
    lq_static_t          info;
  } lq_replay_t;

  // Load pipe stage 2 write into the load queue, one per half
  typedef struct packed {
    logic                valid;
    logic [LQ_IDX_W-1:0] lq_idx;
    logic                half;
    logic                split;
    ld_addr_t            va;
    word_addr_t          word_addr;
    byte_mask_t          mask;
  } lq_exec_t;

  // Why a load went back to the queue
  typedef enum logic [3:0] {
    WAIT_NONE     = 4'd0,
    WAIT_TLB_MISS = 4'd1,
    WAIT_TLB_FULL = 4'd2,
    WAIT_FILL     = 4'd3,
    WAIT_FB_FULL  = 4'd4,
    WAIT_ST_DATA  = 4'd5,
    WAIT_ST_ADDR  = 4'd6,
    WAIT_ATOMIC   = 4'd7,
    WAIT_RELEASE  = 4'd8
  } wait_e;

  typedef enum logic [1:0] {
    OUT_DONE  = 2'd0,
    OUT_SLEEP = 2'd1,
    OUT_FAULT = 2'd2
  } ld_outcome_e;

  // Load pipe stage 4 report, one per load per pipe per cycle
  typedef struct packed {
    logic                valid;
    logic [LQ_IDX_W-1:0] lq_idx;
    ld_outcome_e         outcome;
    wait_e               reason;
    logic [SQ_IDX_W-1:0] wait_id;
    logic                src_cache;
    sq_pos_t             src_oldest;
    logic                marked;
  } lq_report_t;

  // Store-queue forwarding search, stage 2 request
  typedef struct packed {
    logic       valid;
    sq_pos_t    sq_pos;
    word_addr_t word_addr;
    byte_mask_t mask;
  } fwd_req_t;

  // Forwarding result, stage 4
  typedef struct packed {
    byte_mask_t          fwd_mask;
    xdata_t              fwd_data;
    logic                wait_data;
    logic                wait_atomic;
    logic [SQ_IDX_W-1:0] wait_idx;
    logic                any_store;
    sq_pos_t             src_oldest;
  } fwd_rsp_t;

  // Store-address pipe stage 2 write into the store queue, one per half
  typedef struct packed {
    logic                valid;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic                half;
    logic                split;
    word_addr_t          word_addr;
    byte_mask_t          mask;
    logic                fault;
    cause_e              cause;
    va_t                 va;
  } sq_addr_t;

  // Store-address pipe stage 3 violation search, one per half
  typedef struct packed {
    logic       valid;
    sq_pos_t    sq_pos;
    word_addr_t word_addr;
    byte_mask_t mask;
    logic       last;
  } viol_search_t;

  // DTLB lookup, stage 1
  // A probe is a prefetch: it may start a walk only while two walk slots are
  // free, and its walk reports nothing
  typedef struct packed {
    logic valid;
    va_t  va;
    logic store;
    logic probe;
  } tlb_req_t;

  typedef struct packed {
    logic    hit;
    logic [PPN_W-1:0] ppn;
    logic    fault;
    cause_e  cause;
    logic    miss;
    logic    miss_full;
    ptw_id_t miss_id;
  } tlb_rsp_t;

  // Committed store handed to the drain, aligned to its words
  typedef struct packed {
    logic                valid;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic                release_store;
    logic                split;
    word_addr_t          word_addr0;
    byte_mask_t          mask0;
    xdata_t              data0;
    word_addr_t          word_addr1;
    byte_mask_t          mask1;
    xdata_t              data1;
  } drain_store_t;

  // Which write-combine entry took each half of a store
  typedef struct packed {
    wc_id_t wc0;
    wc_id_t wc1;
  } drain_slot_t;

  // Line-pipe requests
  typedef struct packed {
    logic       valid;
    fb_id_t     fb_id;
    line_addr_t line;
    mesi_e      state;
    logic       upgrade;
    logic       has_data;
    logic       hold;
    way_t       way;
    logic       prefetch;
    line_data_t data;
  } install_req_t;

  typedef struct packed {
    logic       valid;
    wc_id_t     wc_id;
    line_addr_t line;
    line_mask_t mask;
    line_data_t data;
  } drain_req_t;

  typedef enum logic [1:0] {
    DRAIN_WRITTEN      = 2'd0,
    DRAIN_NEED_GETM    = 2'd1,
    DRAIN_NEED_UPGRADE = 2'd2
  } drain_result_e;

  typedef struct packed {
    logic          valid;
    wc_id_t        wc_id;
    drain_result_e result;
    way_t          way;
  } drain_rsp_t;

  // Dirty or clean victim leaving the cache
  typedef struct packed {
    logic       valid;
    line_addr_t line;
    logic       dirty;
    line_data_t data;
  } evict_t;

  // Ownership request from the drain to the miss unit
  typedef struct packed {
    logic       valid;
    line_addr_t line;
    logic       upgrade;
    way_t       way;
  } own_req_t;

  // Lines a fill buffer pins against victim selection
  typedef struct packed {
    logic valid;
    set_t set;
    way_t way;
  } pin_t;

  // Line of the load at the load queue's head, one per half, while that load
  // has its physical address and has not written back
  typedef struct packed {
    logic       valid;
    line_addr_t line;
  } head_pin_t;

  // Load pipe stage 1 to the data cache
  // A probe reads the tag copy only, takes no bank and never counts as a
  // demand use of a prefetched line
  // head: the load is the load queue's oldest, whose bank request wins a
  // clash between the two pipes
  typedef struct packed {
    logic              valid;
    set_t              set;
    logic [BANK_W-1:0] bank;
    logic [VA_W-1:3]   va_word;
    logic              probe;
    logic              head;
  } dc_ld_req_t;

  // pf_first: a demand hit on a line that a prefetch brought in, the first
  // since its install
  typedef struct packed {
    logic   hit;
    way_t   way;
    mesi_e  state;
    xdata_t data;
    logic   pf_first;
  } dc_ld_rsp_t;

  // Miss request from load pipe stage 3
  // A prefetch allocates only within the prefetch budget, merges into
  // nothing and ends on a write-back buffer match. A demand that is not the
  // head load leaves the last free buffer while the head waits for one.
  typedef struct packed {
    logic       valid;
    line_addr_t line;
    logic       prefetch;
    logic       head;
  } ld_miss_req_t;

  typedef struct packed {
    logic   ack;
    logic   full;
    logic   installed;
    fb_id_t fb_id;
    logic   wb_match;
    logic   pf_merge;
  } ld_miss_rsp_t;

  // Completion report to the core
  typedef struct packed {
    logic   valid;
    age_t   age;
    logic   fault;
    cause_e cause;
    va_t    tval;
  } cmpl_t;

  //--------------------------------------------------------------------
  // Snoop marks, ordering and dependence prediction
  //--------------------------------------------------------------------

  // Line whose state a snoop or an eviction changed, in the line pipe's P4
  // cycle. Performed loads and loads in load-pipe stages 2 to 4 that read
  // this line are marked.
  typedef struct packed {
    logic       valid;
    line_addr_t line;
  } line_mark_t;

  // Line under the atomic hold window. A snoop to it waits outside the line
  // pipe until the hold ends.
  typedef struct packed {
    logic       valid;
    line_addr_t line;
  } snp_hold_t;

  // Re-execution search: every performed, marked load at or younger than pos
  // re-executes
  typedef struct packed {
    logic    valid;
    lq_pos_t pos;
  } reexec_req_t;

  // A load that performs for the first time (data writeback or fault)
  typedef struct packed {
    logic    valid;
    lq_pos_t pos;
  } ld_perf_t;

  // Fence from dispatch to the barrier table. The positions are the queue
  // tails the fence saw, so older loads and stores are those before them.
  typedef struct packed {
    logic    valid;
    age_t    age;
    rw_set_t pred;
    rw_set_t succ;
    lq_pos_t lq_pos;
    sq_pos_t sq_pos;
  } bar_alloc_t;

  // Predicted store dependence of a dispatched load, one per dispatch slot
  typedef struct packed {
    logic    valid;
    sq_pos_t pos;
  } mdp_dep_t;

  // Predictor training on a violation found by a store's address search
  typedef struct packed {
    logic                valid;
    va_t                 load_pc;
    logic [SQ_IDX_W-1:0] store_idx;
  } mdp_train_t;

  //--------------------------------------------------------------------
  // Snoop path, miss unit to data cache
  //--------------------------------------------------------------------

  // Snoop handed to the line pipe. SnpUnique sets invalidate. Queued is
  // high while the offered snoop waits, with or without an answer slot, and
  // valid only once it has a slot.
  typedef struct packed {
    logic       valid;
    logic       queued;
    line_addr_t line;
    logic       invalidate;
  } snoop_req_t;

  // Line-pipe answer in P4: whether the line was held, and its data when it
  // was dirty
  typedef struct packed {
    logic       valid;
    logic       hit;
    logic       dirty;
    line_data_t data;
  } snoop_rsp_t;

  //--------------------------------------------------------------------
  // Load pipes to load queue
  //--------------------------------------------------------------------

  // Load on a pipe's writeback port, for the perform events and the
  // same-address and acquire searches. The line is that of the half that
  // finished last, and the first line that of half 0, which differs from it
  // only for a load that crosses a line.
  typedef struct packed {
    logic                valid;
    logic                fault;
    logic [LQ_IDX_W-1:0] lq_idx;
    age_t                age;
    line_addr_t          line;
    logic                split;
    logic                acquire;
    line_addr_t          first_line;
  } lq_wb_t;

  //--------------------------------------------------------------------
  // Exclusives and atomics
  //--------------------------------------------------------------------

  // The store-queue head entry when it is an LR, SC or AMO. ready is set once
  // the op could have completed as a store: address known and searched, data
  // present for SC and AMO, or a fault recorded.
  typedef struct packed {
    logic                valid;
    logic                ready;
    logic [SQ_IDX_W-1:0] sq_idx;
    mem_kind_e           kind;
    amo_op_e             amo_op;
    mem_size_e           size;
    ord_class_e          ord;
    age_t                age;
    rd_t                 rd;
    lq_pos_t             lq_pos;
    logic                fault;
    cause_e              cause;
    va_t                 tval;
    word_addr_t          word_addr;
    byte_mask_t          mask;
    xdata_t              data;
  } atomic_head_t;

  // The atomics unit is done with the head entry, which the store queue
  // then frees as committed and drained
  typedef struct packed {
    logic                valid;
    logic [SQ_IDX_W-1:0] sq_idx;
  } atomic_done_t;

  // Atomic pass through the line pipe. data is the SC value or the AMO
  // operand, aligned to its word as the store queue keeps it.
  typedef struct packed {
    logic       valid;
    mem_kind_e  kind;
    amo_op_e    amo_op;
    mem_size_e  size;
    word_addr_t word_addr;
    byte_mask_t mask;
    xdata_t     data;
  } atomic_req_t;

  typedef enum logic [1:0] {
    ATOMIC_DONE         = 2'd0,
    ATOMIC_NEED_GETM    = 2'd1,
    ATOMIC_NEED_UPGRADE = 2'd2,
    ATOMIC_SC_FAIL      = 2'd3
  } atomic_result_e;

  // Line-pipe answer in P4. old_data is the whole 8-byte word before the op.
  // killed says that a flush cancelled the op and nothing was written.
  typedef struct packed {
    logic           valid;
    atomic_result_e result;
    logic           killed;
    way_t           way;
    xdata_t         old_data;
  } atomic_rsp_t;

  // Result of an LR, SC or AMO for load pipe 0's writeback port
  typedef struct packed {
    logic   valid;
    age_t   age;
    rd_t    rd;
    xdata_t data;
    logic   fault;
    cause_e cause;
    va_t    tval;
  } atomic_wb_t;

  //--------------------------------------------------------------------
  // Stride prefetcher
  //--------------------------------------------------------------------

  localparam int unsigned PF_ENTRIES_MAX = 32;
  localparam int unsigned PF_QUEUE_MAX = 8;
  localparam int unsigned PF_QIDX_W = 3;
  localparam int unsigned PF_EPOCH_W = 4;

  typedef logic [VA_W-1:LINE_OFF_W] va_line_t;
  typedef logic [PF_EPOCH_W-1:0] pf_epoch_t;

  // A load leaving load stage 3 with a TLB hit and no fault. miss is set
  // when it allocated or merged into a fill buffer.
  typedef struct packed {
    logic     valid;
    pc_hash_t pc_hash;
    va_t      va;
    age_t     age;
    logic     miss;
  } pf_train_t;

  // Probe offered to load stage 0
  typedef struct packed {
    logic                 valid;
    va_line_t             line;
    logic [PF_QIDX_W-1:0] qidx;
    pf_epoch_t            epoch;
  } pf_probe_t;

  // How a probe ended. PF_DONE frees its queue entry, whatever the reason
  // (L1 hit, fill-buffer or write-back match, permission failure, fill
  // buffer allocated). PF_RETRY sends it again (tag port lost, budget spent,
  // TLB miss with no walk). PF_WALK waits for walk walk_id to end.
  typedef enum logic [1:0] {
    PF_DONE  = 2'd0,
    PF_RETRY = 2'd1,
    PF_WALK  = 2'd2
  } pf_result_e;

  typedef struct packed {
    logic                 valid;
    logic [PF_QIDX_W-1:0] qidx;
    pf_epoch_t            epoch;
    pf_result_e           result;
    ptw_id_t              walk_id;
    logic                 alloc;
  } pf_done_t;

  // A walk that ended, from the DTLB
  typedef struct packed {
    logic    valid;
    ptw_id_t id;
    logic    fault;
  } walk_end_t;

  //--------------------------------------------------------------------
  // Age and position compares
  //--------------------------------------------------------------------

  // a is strictly older than b
  function automatic logic age_older(age_t a, age_t b);
    if (a[AGE_W-1] == b[AGE_W-1]) return a[AGE_W-2:0] < b[AGE_W-2:0];
    return a[AGE_W-2:0] > b[AGE_W-2:0];
  endfunction

  // With the wrap bits different, an equal index means a is a whole lap
  // behind b: a store at the head against a load that was dispatched while
  // the queue was full.
  function automatic logic lq_older(lq_pos_t a, lq_pos_t b);
    if (a.wrap == b.wrap) return a.idx < b.idx;
    return a.idx >= b.idx;
  endfunction

  function automatic logic sq_older(sq_pos_t a, sq_pos_t b);
    if (a.wrap == b.wrap) return a.idx < b.idx;
    return a.idx >= b.idx;
  endfunction

  // Advance a queue position by n over a queue of size entries
  function automatic lq_pos_t lq_add(lq_pos_t p, int unsigned n, int unsigned size);
    lq_pos_t r;
    int unsigned sum;
    sum = int'(p.idx) + n;
    r.wrap = p.wrap;
    if (sum >= size) begin
      sum = sum - size;
      r.wrap = ~p.wrap;
    end
    r.idx = LQ_IDX_W'(sum);
    return r;
  endfunction

  function automatic sq_pos_t sq_add(sq_pos_t p, int unsigned n, int unsigned size);
    sq_pos_t r;
    int unsigned sum;
    sum = int'(p.idx) + n;
    r.wrap = p.wrap;
    if (sum >= size) begin
      sum = sum - size;
      r.wrap = ~p.wrap;
    end
    r.idx = SQ_IDX_W'(sum);
    return r;
  endfunction

  // Byte count of an access
  function automatic logic [3:0] size_bytes(mem_size_e s);
    return 4'd1 << s;
  endfunction

  // Bytes an access touches within its first and second 8-byte word
  function automatic logic [15:0] access_mask(logic [2:0] offset, mem_size_e s);
    logic [15:0] base;
    case (s)
      SIZE_B:  base = 16'h0001;
      SIZE_H:  base = 16'h0003;
      SIZE_W:  base = 16'h000f;
      default: base = 16'h00ff;
    endcase
    return base << offset;
  endfunction

endpackage
