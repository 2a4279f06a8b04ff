// Victim choice for an install at the line pipe's P0
//
// An upgrade keeps the way its drain reported. Any other install takes an
// open invalid way, else the pseudo-LRU way if it is open, else the lowest
// open way. A way is closed while a fill buffer's Upgrade, the line pipe's
// own upgrade pin or the atomics' pins hold it.
module sp_dcache_lp_victim
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SETS = 256,
    parameter int unsigned WAYS = 4,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned WAY_BITS = $clog2(WAYS)
) (
    input install_req_t                            i_install,
    input mesi_e        [  WAYS-1:0]               i_state,
    input logic         [  WAYS-2:0]               i_plru,
    input pin_t         [FB_MAX-1:0]               i_pin,
    input logic         [WC_MAX-1:0]               i_upin_valid,
    input logic         [WC_MAX-1:0][SET_BITS-1:0] i_upin_set,
    input logic         [WC_MAX-1:0][WAY_BITS-1:0] i_upin_way,
    input logic         [  WAYS-1:0]               i_atomic_pin,

    output logic [WAY_BITS-1:0] o_way,
    output logic                o_found,
    output logic [    WAYS-1:0] o_pinned
);

  logic [SET_BITS-1:0] install_set;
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

  // Pins
  always_comb begin
    pinned = i_atomic_pin;
    for (int f = 0; f < int'(FB_MAX); f++) begin
      if (i_pin[f].valid && i_pin[f].set[SET_BITS-1:0] == install_set) begin
        pinned[i_pin[f].way[WAY_BITS-1:0]] = 1'b1;
      end
    end
    for (int c = 0; c < int'(WC_MAX); c++) begin
      if (i_upin_valid[c] && i_upin_set[c] == install_set) begin
        pinned[i_upin_way[c]] = 1'b1;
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
`endif

endmodule
