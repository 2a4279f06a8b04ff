// Tag lookup of the line pipe's P2
//
// We compare the tag copy with the op's tag and work out the fields that P3
// carries on: the hit way and state, a snoop's new state, an atomic's write,
// a drain's answer and an install's victim. The victim comes from the
// whole-line read of P1.
module sp_dcache_lp_lookup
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

    // Op in P2
    input logic                 i_valid,
    input logic                 i_install,
    input logic                 i_snoop,
    input logic                 i_atomic,
    input logic                 i_invalidate,
    input logic  [SET_BITS-1:0] i_set,
    input logic  [TAG_BITS-1:0] i_tag,
    input logic  [WAY_BITS-1:0] i_way,
    input logic                 i_victim_valid,
    input logic                 i_victim_dirty,
    input logic                 i_line_write,
    input mesi_e                i_new_state,
    input logic                 i_atomic_write,

    // Arrays
    input mesi_e  [ WAYS-1:0]               i_state,
    input logic   [ WAYS-1:0][TAG_BITS-1:0] i_tag_rdata,
    input xdata_t [BANKS-1:0][    WAYS-1:0] i_bank_rdata,

    // Lookup
    output logic  [    WAYS-1:0] o_hit_ways,
    output logic                 o_hit,
    output logic  [WAY_BITS-1:0] o_hit_way,
    output mesi_e                o_hit_state,

    // Fields for P3
    output logic          [TAG_BITS-1:0] o_victim_tag,
    output logic          [WAY_BITS-1:0] o_way,
    output logic                         o_op_hit,
    output mesi_e                        o_old_state,
    output mesi_e                        o_new_state,
    output logic                         o_line_write,
    output drain_result_e                o_result,

    // Victim in P3
    output evict_t o_evict
);

  logic                      drain;
  logic                      hit;
  logic       [WAY_BITS-1:0] hit_way;
  mesi_e                     hit_state;
  evict_t                    evict_nxt;
  evict_t                    evict_r;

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

  // Tag compare
  for (genvar w = 0; w < WAYS; w++) begin : g_compare
    assign o_hit_ways[w] = i_state[w] != MESI_I && i_tag_rdata[w] == i_tag;
  end

  assign hit         = o_hit_ways != '0;
  assign hit_way     = way_index(o_hit_ways);
  assign hit_state   = i_state[hit_way];
  assign o_hit       = hit;
  assign o_hit_way   = hit_way;
  assign o_hit_state = hit_state;

  assign drain       = i_valid && !i_install && !i_snoop && !i_atomic;

  // Fields for P3. An op that does not look up keeps its own.
  always_comb begin
    o_victim_tag = '0;
    o_way        = i_way;
    o_op_hit     = 1'b0;
    o_old_state  = MESI_I;
    o_new_state  = i_new_state;
    o_line_write = i_line_write;
    o_result     = DRAIN_WRITTEN;
    if (i_install) begin
      o_victim_tag = i_tag_rdata[i_way];
    end
    if (i_snoop) begin
      o_way       = hit_way;
      o_op_hit    = hit;
      o_old_state = hit ? hit_state : MESI_I;
      if (i_invalidate || !hit) begin
        o_new_state = MESI_I;
      end else begin
        o_new_state = MESI_S;
      end
    end
    if (i_valid && i_atomic) begin
      o_way        = hit_way;
      o_op_hit     = hit;
      o_line_write = i_atomic_write;
      o_new_state  = MESI_M;
    end
    if (drain) begin
      o_way = hit_way;
      if (!hit) begin
        o_result = DRAIN_NEED_GETM;
      end else if (hit_state == MESI_S) begin
        o_result = DRAIN_NEED_UPGRADE;
      end else begin
        o_result = DRAIN_WRITTEN;
      end
    end
  end

  // Victim capture, presented in P3
  always_comb begin
    evict_nxt = '0;
    if (i_valid && i_victim_valid) begin
      evict_nxt.valid = 1'b1;
      evict_nxt.line  = {i_tag_rdata[i_way], i_set};
      evict_nxt.dirty = i_victim_dirty;
      for (int b = 0; b < int'(BANKS); b++) begin
        evict_nxt.data[b*XLEN+:XLEN] = i_victim_dirty ? i_bank_rdata[b][i_way] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evict_r <= '0;
    end else begin
      evict_r <= evict_nxt;
    end
  end

  assign o_evict = evict_r;

`ifndef SYNTHESIS
  // A line is in one way at most
  a_hit_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(o_hit_ways));
`endif

endmodule
