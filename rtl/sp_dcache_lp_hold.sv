// Install-to-write holds of lines that the drain fetched for ownership
//
// When a fill that the drain asked for installs in E or M, we open an entry
// for its line. Until the first drain write of that line passes P4, or the
// entry's counter runs out, a snoop to the line parks in the snoop queue, the
// held drain goes ahead of snoops at P0 and the line's way is never a victim.
// The node keeps at most LIMIT holds, the atomic hold included, so that a
// snoop to a line without a hold always finds a snoop-queue entry. With no
// room left an install opens no hold, and when the atomic hold opens on top of
// a full set of drain holds, the drain hold in the lowest entry ends early.
module sp_dcache_lp_hold
  import sp_lsu_pkg::*;
#(
    parameter  int unsigned SETS        = 256,
    parameter  int unsigned WAYS        = 4,
    parameter  int unsigned ENTRIES     = 2,
    parameter  int unsigned LIMIT       = 3,
    parameter  int unsigned HOLD_CYCLES = 64,
    localparam int unsigned SET_BITS    = $clog2(SETS),
    localparam int unsigned WAY_BITS    = $clog2(WAYS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Install at P4
    input logic                      i_install_valid,
    input logic                      i_install_hold,
    input mesi_e                     i_install_state,
    input line_addr_t                i_install_line,
    input logic       [WAY_BITS-1:0] i_install_way,

    // Drain write at P4, and a snoop or eviction that changes a line
    input logic       i_written_valid,
    input line_addr_t i_written_line,
    input line_mark_t i_mark,

    // Atomic hold, which counts against the limit
    input logic i_atomic_hold,

    // P0 lookups
    input  line_addr_t                i_snoop_line,
    output logic                      o_snoop_held,
    input  line_addr_t                i_drain_line,
    output logic                      o_drain_held,
    input  logic       [SET_BITS-1:0] i_victim_set,
    output logic       [    WAYS-1:0] o_pinned,

    // Held lines for the snoop queue
    output snp_hold_t [ENTRIES-1:0] o_holds
);

  localparam int unsigned CNT_W = $clog2(HOLD_CYCLES);
  localparam int unsigned OPEN_W = $clog2(ENTRIES + 2);

  typedef struct packed {
    logic                valid;
    line_addr_t          line;
    logic [WAY_BITS-1:0] way;
    logic [CNT_W-1:0]    count;
  } entry_t;

  entry_t [ENTRIES-1:0] entry_r;
  entry_t [ENTRIES-1:0] entry_nxt;
  logic   [ENTRIES-1:0] free;
  logic   [ENTRIES-1:0] pick;
  logic                 pick_valid;
  logic                 open;
  logic   [ENTRIES-1:0] used;
  logic   [ENTRIES-1:0] first_used;
  logic   [ OPEN_W-1:0] open_count;
  logic                 room;
  logic                 over;

  always_comb begin
    open_count = OPEN_W'(i_atomic_hold);
    for (int e = 0; e < int'(ENTRIES); e++) begin
      free[e]    = !entry_r[e].valid;
      used[e]    = entry_r[e].valid;
      open_count = open_count + OPEN_W'(entry_r[e].valid);
    end
  end

  assign room = int'(open_count) < int'(LIMIT);
  assign over = int'(open_count) > int'(LIMIT);

  sp_prio_pick #(
      .N(ENTRIES)
  ) u_first (
      .i_req  (used),
      .o_grant(first_used),
      .o_valid()
  );

  sp_prio_pick #(
      .N(ENTRIES)
  ) u_pick (
      .i_req  (free),
      .o_grant(pick),
      .o_valid(pick_valid)
  );

  assign open = i_install_valid && i_install_hold && pick_valid && room &&
      (i_install_state == MESI_E || i_install_state == MESI_M);

  always_comb begin
    entry_nxt = entry_r;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if (entry_r[e].valid) begin
        entry_nxt[e].count = entry_r[e].count + 1'b1;
        if (entry_r[e].count == CNT_W'(HOLD_CYCLES - 1)
            || (i_written_valid && i_written_line == entry_r[e].line)
            || (i_mark.valid && i_mark.line == entry_r[e].line)) begin
          entry_nxt[e].valid = 1'b0;
        end
        if (over && first_used[e]) begin
          entry_nxt[e].valid = 1'b0;
        end
      end
      if (open && pick[e]) begin
        entry_nxt[e].valid = 1'b1;
        entry_nxt[e].line  = i_install_line;
        entry_nxt[e].way   = i_install_way;
        entry_nxt[e].count = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= '0;
    end else begin
      entry_r <= entry_nxt;
    end
  end

  always_comb begin
    for (int e = 0; e < int'(ENTRIES); e++) begin
      o_holds[e].valid = entry_r[e].valid;
      o_holds[e].line  = entry_r[e].line;
    end
  end

  // Lookups
  always_comb begin
    o_snoop_held = 1'b0;
    o_drain_held = 1'b0;
    o_pinned     = '0;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if (entry_r[e].valid) begin
        if (entry_r[e].line == i_snoop_line) begin
          o_snoop_held = 1'b1;
        end
        if (entry_r[e].line == i_drain_line) begin
          o_drain_held = 1'b1;
        end
        if (entry_r[e].line[SET_BITS-1:0] == i_victim_set) begin
          o_pinned[entry_r[e].way] = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  if (LIMIT < 1 || ENTRIES > LIMIT) begin : g_bad_limit
    $error("sp_dcache_lp_hold: ENTRIES %0d and LIMIT %0d do not fit", ENTRIES, LIMIT);
  end
  if (HOLD_CYCLES < 16 || HOLD_CYCLES > 256) begin : g_bad_hold_cycles
    $error("sp_dcache_lp_hold: HOLD_CYCLES %0d is outside 16 to 256", HOLD_CYCLES);
  end

  // One entry per line, and every hold ends within its counter
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_hold_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        entry_r[e].valid |-> 32'(entry_r[e].count) < HOLD_CYCLES);

    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_pair
      a_one_entry_per_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          entry_r[e].valid && entry_r[f].valid |-> entry_r[e].line != entry_r[f].line);
    end
  end

  // An install brings in a line the cache did not hold, so no entry names it
  logic install_held;

  always_comb begin
    install_held = 1'b0;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      install_held = install_held || (entry_r[e].valid && entry_r[e].line == i_install_line);
    end
  end

  // The limit is passed only in the cycle the atomic hold opens on top of
  // a full set
  a_hold_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) over |-> $rose(
      i_atomic_hold
  ) && int'(open_count) == int'(LIMIT) + 1);

  a_open_new_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open |-> !install_held);
`endif

endmodule
