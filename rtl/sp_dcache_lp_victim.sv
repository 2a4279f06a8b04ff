// Victim choice for an install at the line pipe's P0
//
// An upgrade keeps the way its drain reported. Any other install takes an
// open invalid way, else the pseudo-LRU way if it is open, else the lowest
// open way. A way is closed while a fill buffer's Upgrade, the line pipe's
// own upgrade pin or the atomics' pins hold it. We also keep the lines of
// the load queue's head load: each half's line gets its way when its tag is
// written, and that way stays closed while another way of the set is open.
module sp_dcache_lp_victim
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SETS = 256,
    parameter int unsigned WAYS = 4,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned WAY_BITS = $clog2(WAYS),
    localparam int unsigned TAG_BITS = LINE_ADDR_W - SET_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    input install_req_t                            i_install,
    input mesi_e        [  WAYS-1:0]               i_state,
    input logic         [  WAYS-2:0]               i_plru,
    input pin_t         [FB_MAX-1:0]               i_pin,
    input logic         [WC_MAX-1:0]               i_upin_valid,
    input logic         [WC_MAX-1:0][SET_BITS-1:0] i_upin_set,
    input logic         [WC_MAX-1:0][WAY_BITS-1:0] i_upin_way,
    input logic         [  WAYS-1:0]               i_atomic_pin,

    // Head load's lines, and the P4 writes that place or drop them
    input head_pin_t [         1:0] i_head_pin,
    input logic                     i_tag_wr_valid,
    input logic      [SET_BITS-1:0] i_tag_wr_set,
    input logic      [WAY_BITS-1:0] i_tag_wr_way,
    input logic      [TAG_BITS-1:0] i_tag_wr_tag,
    input logic                     i_state_wr_valid,
    input logic      [SET_BITS-1:0] i_state_wr_set,
    input logic      [WAY_BITS-1:0] i_state_wr_way,
    input mesi_e                    i_state_wr_state,

    output logic [WAY_BITS-1:0] o_way,
    output logic                o_found,
    output logic [    WAYS-1:0] o_pinned
);

  localparam int unsigned HALVES = 2;

  logic [SET_BITS-1:0] install_set;
  logic [    WAYS-1:0] hard_pinned;
  logic [    WAYS-1:0] head_pinned;
  logic [    WAYS-1:0] pinned;
  logic [    WAYS-1:0] invalid_ways;
  logic [    WAYS-1:0] open_invalid;
  logic [    WAYS-1:0] open_pick;
  logic [    WAYS-1:0] invalid_pick;
  logic [WAY_BITS-1:0] plru_way;

  function automatic logic [WAY_BITS-1:0] plru_victim(logic [WAYS-2:0] bits);
    int unsigned node;
    node = 0;
    for (int level = 0; level < int'(WAY_BITS); level++) begin
      node = 2 * node + 1 + int'(bits[node]);
    end
    return WAY_BITS'(node - (WAYS - 1));
  endfunction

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

  assign install_set = i_install.line[SET_BITS-1:0];

  // Head line ways
  logic       [HALVES-1:0]               head_valid_r;
  logic       [HALVES-1:0]               head_valid_nxt;
  logic       [HALVES-1:0][SET_BITS-1:0] head_set;
  logic       [HALVES-1:0][WAY_BITS-1:0] head_way_r;
  logic       [HALVES-1:0][WAY_BITS-1:0] head_way_nxt;
  line_addr_t [HALVES-1:0]               head_line_r;
  line_addr_t [HALVES-1:0]               head_line_nxt;

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      head_set[h] = head_line_r[h][SET_BITS-1:0];
    end
  end

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      head_line_nxt[h] = i_head_pin[h].line;
      head_way_nxt[h] = head_way_r[h];
      head_valid_nxt[h] = head_valid_r[h] && i_head_pin[h].valid
          && i_head_pin[h].line == head_line_r[h];

      // A snoop that invalidates the line frees its way
      if (i_state_wr_valid && i_state_wr_state == MESI_I && head_set[h] == i_state_wr_set
          && head_way_r[h] == i_state_wr_way) begin
        head_valid_nxt[h] = 1'b0;
      end

      if (i_tag_wr_valid && head_set[h] == i_tag_wr_set && head_way_r[h] == i_tag_wr_way) begin
        head_valid_nxt[h] = 1'b0;
      end

      if (i_tag_wr_valid && i_head_pin[h].valid
          && i_head_pin[h].line == {i_tag_wr_tag, i_tag_wr_set}) begin
        head_valid_nxt[h] = 1'b1;
        head_way_nxt[h]   = i_tag_wr_way;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
    end else begin
      head_valid_r <= head_valid_nxt;
    end
    head_way_r  <= head_way_nxt;
    head_line_r <= head_line_nxt;
  end

  // Pins
  always_comb begin
    head_pinned = '0;
    for (int h = 0; h < HALVES; h++) begin
      if (head_valid_r[h] && head_set[h] == install_set) begin
        head_pinned[head_way_r[h]] = 1'b1;
      end
    end
  end

  // The head pin yields when it would close the last open way, so it never
  // makes an install wait on the head load.
  assign pinned = (hard_pinned | head_pinned) == '1 ? hard_pinned : hard_pinned | head_pinned;

  always_comb begin
    hard_pinned = i_atomic_pin;
    for (int f = 0; f < int'(FB_MAX); f++) begin
      if (i_pin[f].valid && i_pin[f].set[SET_BITS-1:0] == install_set) begin
        hard_pinned[i_pin[f].way[WAY_BITS-1:0]] = 1'b1;
      end
    end
    for (int c = 0; c < int'(WC_MAX); c++) begin
      if (i_upin_valid[c] && i_upin_set[c] == install_set) begin
        hard_pinned[i_upin_way[c]] = 1'b1;
      end
    end
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_invalid
    assign invalid_ways[w] = i_state[w] == MESI_I;
  end

  assign open_invalid = invalid_ways & ~pinned;
  assign plru_way     = plru_victim(i_plru);

  sp_prio_pick #(
      .N(WAYS)
  ) u_invalid_pick (
      .i_req  (open_invalid),
      .o_grant(invalid_pick),
      .o_valid()
  );

  sp_prio_pick #(
      .N(WAYS)
  ) u_open_pick (
      .i_req  (~pinned),
      .o_grant(open_pick),
      .o_valid(o_found)
  );

  always_comb begin
    if (i_install.upgrade) begin
      o_way = i_install.way[WAY_BITS-1:0];
    end else if (open_invalid != '0) begin
      o_way = way_index(invalid_pick);
    end else if (!pinned[plru_way]) begin
      o_way = plru_way;
    end else begin
      o_way = way_index(open_pick);
    end
  end

  assign o_pinned = pinned;

`ifndef SYNTHESIS
  // A found victim is open
  always_comb begin
    a_victim_open :
    assert final ($isunknown(
        {i_install, pinned}
    ) || !i_install.valid || i_install.upgrade || !o_found || !pinned[o_way]);
  end

  // The head load's way is taken only when every other way is closed
  a_head_way_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_install.valid && !i_install.upgrade && o_found && head_pinned[o_way]
      |-> (hard_pinned | head_pinned) == '1);

  // A way is tracked only for the line the load queue pinned
  for (genvar h = 0; h < HALVES; h++) begin : g_head_check
    a_head_tracked_pinned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r[h] |-> $past(
        i_head_pin[h].valid
    ));
  end
`endif

endmodule
