// MESI state, tree pseudo-LRU bits and prefetched bit of every line, in flops
//
// All reset to invalid and zero, so the cache is empty in the cycle after
// reset. Reads are combinational. The line pipe is the only state writer,
// and load hits and line-pipe writes touch the replacement bits. The
// prefetched bit is written by the line pipe with the state, and cleared by
// the first demand hit of each load pipe one cycle after that hit.
module sp_dcache_state
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SETS = 256,
    parameter int unsigned WAYS = 4,
    parameter int unsigned RD_PORTS = 3,
    parameter int unsigned TOUCH_PORTS = 3,
    parameter int unsigned PF_PORTS = 2,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned WAY_BITS = $clog2(WAYS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read ports, of which the first PF_PORTS also read the prefetched bits
    input  logic  [RD_PORTS-1:0][SET_BITS-1:0] i_rd_set,
    output mesi_e [RD_PORTS-1:0][    WAYS-1:0] o_rd_state,
    output logic  [RD_PORTS-1:0][    WAYS-2:0] o_rd_plru,
    output logic  [PF_PORTS-1:0][    WAYS-1:0] o_rd_pf,

    // State write, with the prefetched bit when i_wr_pf_valid is set
    input logic                 i_wr_valid,
    input logic  [SET_BITS-1:0] i_wr_set,
    input logic  [WAY_BITS-1:0] i_wr_way,
    input mesi_e                i_wr_state,
    input logic                 i_wr_pf_valid,
    input logic                 i_wr_pf,

    // Replacement touches, applied in port order
    input logic [TOUCH_PORTS-1:0]               i_touch_valid,
    input logic [TOUCH_PORTS-1:0][SET_BITS-1:0] i_touch_set,
    input logic [TOUCH_PORTS-1:0][WAY_BITS-1:0] i_touch_way,

    // Prefetched-bit clears of demand hits, below the state write
    input logic [PF_PORTS-1:0]               i_pf_clear_valid,
    input logic [PF_PORTS-1:0][SET_BITS-1:0] i_pf_clear_set,
    input logic [PF_PORTS-1:0][WAY_BITS-1:0] i_pf_clear_way
);

  mesi_e [SETS-1:0][WAYS-1:0] state_r;
  mesi_e [SETS-1:0][WAYS-1:0] state_nxt;
  logic  [SETS-1:0][WAYS-2:0] plru_r;
  logic  [SETS-1:0][WAYS-2:0] plru_nxt;
  logic  [SETS-1:0][WAYS-1:0] pf_r;
  logic  [SETS-1:0][WAYS-1:0] pf_nxt;

  // Point every node on the path away from the touched way
  function automatic logic [WAYS-2:0] plru_touch(logic [WAYS-2:0] bits, logic [WAY_BITS-1:0] way);
    logic [WAYS-2:0] result;
    int unsigned node;
    logic dir;
    result = bits;
    node   = 0;
    for (int level = 0; level < int'(WAY_BITS); level++) begin
      dir = way[WAY_BITS-1-level];
      result[node] = ~dir;
      node = 2 * node + 1 + int'(dir);
    end
    return result;
  endfunction

  // Reads
  for (genvar port = 0; port < RD_PORTS; port++) begin : g_read
    assign o_rd_state[port] = state_r[i_rd_set[port]];
    assign o_rd_plru[port]  = plru_r[i_rd_set[port]];
  end

  for (genvar port = 0; port < PF_PORTS; port++) begin : g_read_pf
    assign o_rd_pf[port] = pf_r[i_rd_set[port]];
  end

  // Updates
  always_comb begin
    state_nxt = state_r;
    if (i_wr_valid) begin
      state_nxt[i_wr_set][i_wr_way] = i_wr_state;
    end

    plru_nxt = plru_r;
    for (int port = 0; port < int'(TOUCH_PORTS); port++) begin
      if (i_touch_valid[port]) begin
        plru_nxt[i_touch_set[port]] = plru_touch(plru_nxt[i_touch_set[port]], i_touch_way[port]);
      end
    end

    // A line-pipe write of the bit wins over a clear, because it belongs to
    // the line that is in the way from the next cycle on
    pf_nxt = pf_r;
    for (int port = 0; port < int'(PF_PORTS); port++) begin
      if (i_pf_clear_valid[port]) begin
        pf_nxt[i_pf_clear_set[port]][i_pf_clear_way[port]] = 1'b0;
      end
    end
    if (i_wr_valid && i_wr_pf_valid) begin
      pf_nxt[i_wr_set][i_wr_way] = i_wr_pf;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {(SETS * WAYS) {MESI_I}};
      plru_r  <= '0;
      pf_r    <= '0;
    end else begin
      state_r <= state_nxt;
      plru_r  <= plru_nxt;
      pf_r    <= pf_nxt;
    end
  end

`ifndef SYNTHESIS
  // The prefetched bit is never set on an invalid line
  logic pf_on_invalid;

  always_comb begin
    pf_on_invalid = 1'b0;
    for (int s = 0; s < int'(SETS); s++) begin
      for (int w = 0; w < int'(WAYS); w++) begin
        if (pf_r[s][w] && state_r[s][w] == MESI_I) begin
          pf_on_invalid = 1'b1;
        end
      end
    end
  end

  a_pf_valid_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pf_on_invalid);

  a_pf_write_with_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_pf_valid |-> i_wr_valid);

  // A prefetched line is written valid
  a_pf_write_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && i_wr_pf_valid && i_wr_pf |-> i_wr_state != MESI_I);
`endif

endmodule
