// Snoop queue of the miss unit
//
// Snoops from the L2 wait here until the line pipe takes them. Each cycle we
// pick the oldest entry whose line has no hold and no older entry of the same
// line, and present it from a register in the next cycle. An entry whose line
// is held stays parked and lets the others pass. An entry frees when the line
// pipe takes its snoop, so the queue only limits the snoops not yet issued.
module sp_miss_unit_snoop_queue
  import sp_lsu_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned HOLDS   = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rst_done,

    // L2 snoop
    input  logic                      i_l2_snp_valid,
    output logic                      o_l2_snp_ready,
    input  l2_snp_op_e                i_l2_snp_op,
    input  line_addr_t                i_l2_snp_line,
    input  logic       [SNP_ID_W-1:0] i_l2_snp_id,

    // Lines under a hold
    input snp_hold_t [HOLDS-1:0] i_holds,

    // Line pipe
    input  logic                      i_room,
    output snoop_req_t                o_snoop,
    input  logic                      i_snoop_ready,
    output logic                      o_take,
    output logic       [SNP_ID_W-1:0] o_take_id
);

  typedef logic [ENTRIES-1:0] entry_vec_t;

  entry_vec_t                             valid_r;
  entry_vec_t                             valid_nxt;
  line_addr_t [ENTRIES-1:0]               line_r;
  line_addr_t [ENTRIES-1:0]               line_nxt;
  logic       [ENTRIES-1:0]               unique_r;
  logic       [ENTRIES-1:0]               unique_nxt;
  logic       [ENTRIES-1:0][SNP_ID_W-1:0] id_r;
  logic       [ENTRIES-1:0][SNP_ID_W-1:0] id_nxt;
  entry_vec_t [ENTRIES-1:0]               older_r;
  entry_vec_t [ENTRIES-1:0]               older_nxt;
  entry_vec_t [ENTRIES-1:0]               same_line_r;
  entry_vec_t [ENTRIES-1:0]               same_line_nxt;
  entry_vec_t                             select_r;
  logic                                   select_valid_r;
  logic                                   select_valid_nxt;

  entry_vec_t                             insert;
  logic                                   insert_valid;
  logic                                   arrive;
  entry_vec_t                             taken;
  entry_vec_t                             parked;
  entry_vec_t                             ready;
  entry_vec_t                             ready_after;
  entry_vec_t                             oldest;
  entry_vec_t                             oldest_after;
  entry_vec_t                             select_nxt;

  // Arrivals
  assign o_l2_snp_ready = i_rst_done && !(&valid_r);
  assign arrive = i_l2_snp_valid && o_l2_snp_ready;

  sp_prio_pick #(
      .N(ENTRIES)
  ) u_insert (
      .i_req  (~valid_r),
      .o_grant(insert),
      .o_valid(insert_valid)
  );

  // Presented entry
  always_comb begin
    o_snoop   = '0;
    o_take_id = '0;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if (select_r[e]) begin
        o_snoop.line       = line_r[e];
        o_snoop.invalidate = unique_r[e];
        o_take_id          = id_r[e];
      end
    end
    o_snoop.queued = select_valid_r;
    o_snoop.valid  = select_valid_r && i_room;
  end

  assign o_take = o_snoop.valid && i_snoop_ready;
  assign taken  = o_take ? select_r : '0;

  // Next pick: the oldest entry that is not parked and waits on no older
  // entry of its line. We pick both with and without the presented entry, so
  // that the line pipe's ready only steers the last mux.
  always_comb begin
    for (int e = 0; e < int'(ENTRIES); e++) begin
      parked[e] = 1'b0;
      for (int h = 0; h < int'(HOLDS); h++) begin
        if (i_holds[h].valid && i_holds[h].line == line_r[e]) begin
          parked[e] = 1'b1;
        end
      end
    end
    ready = valid_r & ~parked;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if ((same_line_r[e] & valid_r) != '0) begin
        ready[e] = 1'b0;
      end
    end
    ready_after = ready & ~select_r;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      oldest[e]       = ready[e] && (ready & older_r[e]) == '0;
      oldest_after[e] = ready_after[e] && (ready_after & older_r[e]) == '0;
    end
  end

  assign select_nxt = o_take ? oldest_after : oldest;

  // Entries
  always_comb begin
    valid_nxt        = (valid_r & ~taken) | (arrive ? insert : '0);
    select_valid_nxt = select_nxt != '0;
    older_nxt        = older_r;
    same_line_nxt    = same_line_r;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      older_nxt[e]     = older_r[e] & ~taken;
      same_line_nxt[e] = same_line_r[e] & ~taken;
      if (arrive && insert[e]) begin
        older_nxt[e] = valid_r & ~taken;
        for (int f = 0; f < int'(ENTRIES); f++) begin
          same_line_nxt[e][f] = valid_r[f] && !taken[f] && line_r[f] == i_l2_snp_line;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r        <= '0;
      select_r       <= '0;
      select_valid_r <= 1'b0;
      older_r        <= '0;
      same_line_r    <= '0;
    end else begin
      valid_r        <= valid_nxt;
      select_r       <= select_nxt;
      select_valid_r <= select_valid_nxt;
      older_r        <= older_nxt;
      same_line_r    <= same_line_nxt;
    end
  end

  always_comb begin
    line_nxt   = line_r;
    unique_nxt = unique_r;
    id_nxt     = id_r;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if (arrive && insert[e]) begin
        line_nxt[e]   = i_l2_snp_line;
        unique_nxt[e] = i_l2_snp_op == L2_SNP_UNIQUE;
        id_nxt[e]     = i_l2_snp_id;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    line_r   <= line_nxt;
    unique_r <= unique_nxt;
    id_r     <= id_nxt;
  end

`ifndef SYNTHESIS
  if (ENTRIES < 2 || ENTRIES > 8) begin : g_bad_entries
    $error("sp_miss_unit_snoop_queue: ENTRIES %0d is outside 2 to 8", ENTRIES);
  end

  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_l2_snp_ready && !o_snoop.valid);

  a_ready_after_reset :
  assert property (@(posedge i_clk) !i_rst_done |-> !o_l2_snp_ready);

  a_insert_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arrive |-> insert_valid);

  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      select_r
  ) && select_valid_r == (select_r != '0));

  // The presented entry is still queued, and a parked or same-line-waiting
  // entry is never presented
  a_select_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (select_r & ~valid_r) == '0);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_line_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        select_r[e] |-> (same_line_r[e] & valid_r) == '0);

    for (genvar f = 0; f < ENTRIES; f++) begin : g_pair
      if (e != f) begin : g_other
        a_age_order :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            valid_r[e] && valid_r[f] |-> older_r[e][f] != older_r[f][e]);
      end
    end
  end
`endif

endmodule
