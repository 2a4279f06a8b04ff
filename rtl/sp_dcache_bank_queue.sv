// Write queue of one data bank, with the parked reads of partial words
//
// A drain puts one entry in the queue of every bank it touches as it leaves
// P0. A partial word first reads its bank word and merges its bytes in, then
// the full word is written in a cycle when no load uses the bank. The queue
// goes ahead of loads when it is full, when an op at P0 waits on one of its
// lines, or after WAIT_LIMIT cycles without the bank.
module sp_dcache_bank_queue
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SETS = 256,
    parameter int unsigned WAYS = 4,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WAIT_LIMIT = 15,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned WAY_BITS = $clog2(WAYS),
    localparam int unsigned TAG_BITS = LINE_ADDR_W - SET_BITS,
    localparam int unsigned IDX_W = $clog2(DEPTH),
    localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation from P0
    input  logic       i_alloc_valid,
    input  line_addr_t i_alloc_line,
    input  wc_id_t     i_alloc_wc,
    input  byte_mask_t i_alloc_mask,
    input  xdata_t     i_alloc_data,
    output logic       o_free,

    // P0 hazard checks: an install's set, the line of a drain, a snoop or an
    // atomic
    input  logic       [SET_BITS-1:0] i_install_set,
    output logic                      o_install_match,
    input  line_addr_t                i_drain_line,
    output logic                      o_drain_match,
    input  line_addr_t                i_snoop_line,
    output logic                      o_snoop_match,
    input  line_addr_t                i_atomic_line,
    output logic                      o_atomic_match,

    // Resolve at P2
    input logic                  i_resolve_valid,
    input wc_id_t                i_resolve_wc,
    input logic                  i_resolve_confirm,
    input logic   [WAY_BITS-1:0] i_resolve_way,

    // Bank access
    input  logic                  i_urgent,
    output logic                  o_want,
    output logic                  o_forced,
    output logic                  o_op_write,
    output logic                  o_op_way_known,
    output logic   [SET_BITS-1:0] o_op_set,
    output logic   [WAY_BITS-1:0] o_op_way,
    output xdata_t                o_op_wdata,
    input  logic                  i_grant,
    input  xdata_t [    WAYS-1:0] i_rdata,

    // Written words, for drain completion
    output logic   o_wrote_valid,
    output wc_id_t o_wrote_wc,

    output logic o_empty
);

  typedef struct packed {
    logic                valid;
    logic                resolved;
    logic                need_read;
    logic [TAG_BITS-1:0] tag;
    logic [SET_BITS-1:0] set;
    logic [WAY_BITS-1:0] way;
    wc_id_t              wc;
    byte_mask_t          mask;
    xdata_t              data;
  } entry_t;

  entry_t [   DEPTH-1:0] entry_r;
  entry_t [   DEPTH-1:0] entry_nxt;

  logic   [  WAIT_W-1:0] wait_r;
  logic   [  WAIT_W-1:0] wait_nxt;
  logic                  return_valid_r;
  logic                  return_valid_nxt;
  logic   [   IDX_W-1:0] return_idx_r;
  logic   [   IDX_W-1:0] return_idx_nxt;

  logic   [   DEPTH-1:0] free_vec;
  logic   [   DEPTH-1:0] read_ready;
  logic   [   DEPTH-1:0] write_ready;
  logic   [   DEPTH-1:0] alloc_pick;
  logic   [   DEPTH-1:0] read_pick;
  logic   [   DEPTH-1:0] write_pick;
  logic   [   DEPTH-1:0] op_pick;
  logic   [   IDX_W-1:0] op_idx;
  logic                  full;
  logic   [WAY_BITS-1:0] return_way;
  xdata_t                return_word;

  // Merge new bytes over an old word
  function automatic xdata_t merge_bytes(xdata_t old_word, xdata_t new_word, byte_mask_t mask);
    xdata_t result;
    for (int i = 0; i < int'(WORD_BYTES); i++) begin
      result[8*i+:8] = mask[i] ? new_word[8*i+:8] : old_word[8*i+:8];
    end
    return result;
  endfunction

  // Entry status
  for (genvar i = 0; i < DEPTH; i++) begin : g_status
    logic returning;

    assign returning = return_valid_r && (return_idx_r == IDX_W'(i));
    assign free_vec[i] = !entry_r[i].valid;
    assign read_ready[i] = entry_r[i].valid && entry_r[i].need_read && !returning;
    assign write_ready[i] = entry_r[i].valid && entry_r[i].resolved && !entry_r[i].need_read;
  end

  assign full    = free_vec == '0;
  assign o_free  = !full;
  assign o_empty = free_vec == '1;

  always_comb begin
    o_install_match = 1'b0;
    o_drain_match   = 1'b0;
    o_snoop_match   = 1'b0;
    o_atomic_match  = 1'b0;
    for (int i = 0; i < int'(DEPTH); i++) begin
      if (entry_r[i].valid && entry_r[i].set == i_install_set) begin
        o_install_match = 1'b1;
      end
      if (entry_r[i].valid && {entry_r[i].tag, entry_r[i].set} == i_drain_line) begin
        o_drain_match = 1'b1;
      end
      if (entry_r[i].valid && {entry_r[i].tag, entry_r[i].set} == i_snoop_line) begin
        o_snoop_match = 1'b1;
      end
      if (entry_r[i].valid && {entry_r[i].tag, entry_r[i].set} == i_atomic_line) begin
        o_atomic_match = 1'b1;
      end
    end
  end

  // Pick: reads first, so parked words become writable early
  sp_prio_pick #(
      .N(DEPTH)
  ) u_alloc_pick (
      .i_req  (free_vec),
      .o_grant(alloc_pick),
      .o_valid()
  );

  sp_prio_pick #(
      .N(DEPTH)
  ) u_read_pick (
      .i_req  (read_ready),
      .o_grant(read_pick),
      .o_valid()
  );

  sp_prio_pick #(
      .N(DEPTH)
  ) u_write_pick (
      .i_req  (write_ready),
      .o_grant(write_pick),
      .o_valid()
  );

  assign op_pick = (read_ready != '0) ? read_pick : write_pick;

  always_comb begin
    op_idx = '0;
    for (int i = 0; i < int'(DEPTH); i++) begin
      if (op_pick[i]) begin
        op_idx = IDX_W'(i);
      end
    end
  end

  assign o_want = (read_ready | write_ready) != '0;
  assign o_forced = o_want && (full || i_urgent || wait_r == WAIT_W'(WAIT_LIMIT));
  assign o_op_write = read_ready == '0;
  assign o_op_way_known = entry_r[op_idx].resolved;
  assign o_op_set = entry_r[op_idx].set;
  assign o_op_way = entry_r[op_idx].way;
  assign o_op_wdata = entry_r[op_idx].data;

  assign o_wrote_valid = i_grant && o_op_write;
  assign o_wrote_wc = entry_r[op_idx].wc;

  // Read data returns one cycle after the read. An entry that was still
  // unresolved then belongs to the drain at P2, which supplies the way.
  assign return_way = entry_r[return_idx_r].resolved ? entry_r[return_idx_r].way : i_resolve_way;
  assign return_word = i_rdata[return_way];

  // Entry updates
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic returning;
    logic writing;
    logic resolving;
    logic allocating;

    assign returning = return_valid_r && return_idx_r == IDX_W'(i) && entry_r[i].valid
        && entry_r[i].need_read;
    assign writing = i_grant && o_op_write && op_pick[i];
    assign resolving = i_resolve_valid && entry_r[i].valid && !entry_r[i].resolved
        && entry_r[i].wc == i_resolve_wc;
    assign allocating = i_alloc_valid && alloc_pick[i];

    always_comb begin
      entry_nxt[i] = entry_r[i];
      if (returning) begin
        entry_nxt[i].need_read = 1'b0;
        entry_nxt[i].mask      = '1;
        entry_nxt[i].data      = merge_bytes(return_word, entry_r[i].data, entry_r[i].mask);
      end
      if (writing) begin
        entry_nxt[i].valid = 1'b0;
      end
      if (resolving) begin
        entry_nxt[i].resolved = 1'b1;
        entry_nxt[i].way      = i_resolve_way;
        if (!i_resolve_confirm) begin
          entry_nxt[i].valid = 1'b0;
        end
      end
      if (allocating) begin
        entry_nxt[i].valid     = 1'b1;
        entry_nxt[i].resolved  = 1'b0;
        entry_nxt[i].need_read = i_alloc_mask != '1;
        entry_nxt[i].tag       = i_alloc_line[LINE_ADDR_W-1:SET_BITS];
        entry_nxt[i].set       = i_alloc_line[SET_BITS-1:0];
        entry_nxt[i].way       = '0;
        entry_nxt[i].wc        = i_alloc_wc;
        entry_nxt[i].mask      = i_alloc_mask;
        entry_nxt[i].data      = i_alloc_data;
      end
    end
  end

  // Cycles the queue has wanted the bank without getting it
  always_comb begin
    wait_nxt = wait_r;
    if (i_grant || !o_want) begin
      wait_nxt = '0;
    end else if (wait_r != WAIT_W'(WAIT_LIMIT)) begin
      wait_nxt = wait_r + 1'b1;
    end
  end

  // Bank read in flight
  assign return_valid_nxt = i_grant && !o_op_write;
  assign return_idx_nxt   = op_idx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r         <= '0;
      entry_r        <= '0;
      return_valid_r <= 1'b0;
      return_idx_r   <= '0;
    end else begin
      wait_r         <= wait_nxt;
      entry_r        <= entry_nxt;
      return_valid_r <= return_valid_nxt;
      return_idx_r   <= return_idx_nxt;
    end
  end

`ifndef SYNTHESIS
  a_alloc_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> o_free);

  a_grant_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_want);

  // An unresolved word read in the previous cycle needs its drain at P2 now
  a_return_resolves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      return_valid_r && entry_r[return_idx_r].valid && !entry_r[return_idx_r].resolved
      |-> i_resolve_valid && i_resolve_wc == entry_r[return_idx_r].wc);

  // One unresolved entry per drain
  for (genvar i = 0; i < DEPTH; i++) begin : g_unique
    for (genvar j = i + 1; j < DEPTH; j++) begin : g_pair
      a_one_entry_per_drain :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(entry_r[i].valid && entry_r[j].valid && !entry_r[i].resolved
            && !entry_r[j].resolved && entry_r[i].wc == entry_r[j].wc));
    end
  end
`endif

endmodule
