// Write-back buffer of the miss unit
//
// Every dirty victim takes an entry and leaves as a two-beat PutM. The entry
// keeps its line until PutAck, so that the miss unit holds back any Get for
// that line. A snoop that finds an entry takes its data once and makes the
// PutM stale; the stale entry still sends its PutM and waits for PutAck.
module sp_miss_unit_wb
  import sp_lsu_pkg::*;
#(
    parameter int unsigned WB_ENTRIES = 4,
    localparam int unsigned COUNT_W = $clog2(WB_MAX + 1),
    localparam int unsigned ENTRY_W = (WB_ENTRIES > 1) ? $clog2(WB_ENTRIES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Victims from the line pipe
    input evict_t i_evict,

    // Lines held until PutAck
    output logic       [WB_ENTRIES-1:0] o_held,
    output line_addr_t [WB_ENTRIES-1:0] o_line,
    output logic       [   COUNT_W-1:0] o_free_count,

    // PutM to the request channel
    output logic                o_put_valid,
    output logic  [ENTRY_W-1:0] o_put_id,
    input  logic                i_put_take,
    input  logic  [ENTRY_W-1:0] i_rd_id,
    input  logic                i_rd_high,
    output beat_t               o_rd_data,

    // PutAck from the response channel
    input logic               i_put_ack_valid,
    input logic [ENTRY_W-1:0] i_put_ack_id,

    // Snoop lookup, in the cycle of the line pipe's answer
    input  logic       i_snoop_valid,
    input  line_addr_t i_snoop_line,
    output logic       o_snoop_hit,
    output line_data_t o_snoop_data
);

  typedef enum logic [2:0] {
    WB_FREE       = 3'd0,
    WB_PUT        = 3'd1,
    WB_WAIT       = 3'd2,
    WB_PUT_STALE  = 3'd3,
    WB_WAIT_STALE = 3'd4
  } wb_state_e;

  typedef logic [ENTRY_W-1:0] entry_t;

  wb_state_e  [WB_ENTRIES-1:0] state_r;
  wb_state_e  [WB_ENTRIES-1:0] state_nxt;
  line_addr_t [WB_ENTRIES-1:0] line_r;
  line_addr_t [WB_ENTRIES-1:0] line_nxt;
  line_data_t [WB_ENTRIES-1:0] data_r;
  line_data_t [WB_ENTRIES-1:0] data_nxt;

  logic                        alloc;
  entry_t                      alloc_id;
  logic                        alloc_found;
  entry_t                      put_id;
  logic       [WB_ENTRIES-1:0] snoop_match;
  logic       [WB_ENTRIES-1:0] snoop_take;

  // Free entry and next PutM, lowest index first
  always_comb begin
    alloc_id    = '0;
    alloc_found = 1'b0;
    put_id      = '0;
    o_put_valid = 1'b0;
    for (int e = WB_ENTRIES - 1; e >= 0; e--) begin
      if (state_r[e] == WB_FREE) begin
        alloc_id    = ENTRY_W'(e);
        alloc_found = 1'b1;
      end
      if (state_r[e] == WB_PUT || state_r[e] == WB_PUT_STALE) begin
        put_id      = ENTRY_W'(e);
        o_put_valid = 1'b1;
      end
    end
  end

  assign alloc    = i_evict.valid && i_evict.dirty;
  assign o_put_id = put_id;

  // Snoop lookup: an entry that a snoop has not yet answered from
  always_comb begin
    o_snoop_data = '0;
    for (int unsigned e = 0; e < WB_ENTRIES; e++) begin
      snoop_match[e] = (state_r[e] == WB_PUT || state_r[e] == WB_WAIT) && line_r[e] == i_snoop_line;
      if (snoop_match[e]) begin
        o_snoop_data = data_r[e];
      end
    end
  end

  assign o_snoop_hit = snoop_match != '0;
  assign snoop_take  = i_snoop_valid ? snoop_match : '0;

  // Entry states
  always_comb begin
    state_nxt = state_r;

    if (i_put_take) begin
      state_nxt[put_id] = (state_r[put_id] == WB_PUT_STALE) ? WB_WAIT_STALE : WB_WAIT;
    end

    for (int unsigned e = 0; e < WB_ENTRIES; e++) begin
      if (snoop_take[e]) begin
        state_nxt[e] = (state_nxt[e] == WB_WAIT) ? WB_WAIT_STALE : WB_PUT_STALE;
      end
    end

    if (i_put_ack_valid) begin
      state_nxt[i_put_ack_id] = WB_FREE;
    end

    if (alloc) begin
      state_nxt[alloc_id] = WB_PUT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned e = 0; e < WB_ENTRIES; e++) begin
        state_r[e] <= WB_FREE;
      end
    end else begin
      state_r <= state_nxt;
    end
  end

  always_comb begin
    line_nxt = line_r;
    data_nxt = data_r;
    if (alloc) begin
      line_nxt[alloc_id] = i_evict.line;
      data_nxt[alloc_id] = i_evict.data;
    end
  end

  always_ff @(posedge i_clk) begin
    line_r <= line_nxt;
    data_r <= data_nxt;
  end

  // Outputs
  always_comb begin
    o_free_count = '0;
    for (int unsigned e = 0; e < WB_ENTRIES; e++) begin
      o_held[e]    = state_r[e] != WB_FREE;
      o_free_count = o_free_count + COUNT_W'(state_r[e] == WB_FREE);
    end
  end

  assign o_line    = line_r;
  assign o_rd_data = i_rd_high ? data_r[i_rd_id][LINE_W-1:BEAT_W]
                               : data_r[i_rd_id][BEAT_W-1:0];

`ifndef SYNTHESIS
  if (WB_ENTRIES < 2 || WB_ENTRIES > WB_MAX) begin : g_bad_entries
    $error("sp_miss_unit_wb: WB_ENTRIES %0d outside 2..%0d", WB_ENTRIES, WB_MAX);
  end

  // A dirty victim always finds a free entry
  a_victim_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> alloc_found);

  // A snoop finds one entry at most, and a PutAck never meets it
  a_snoop_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(snoop_match));

  a_snoop_not_acked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snoop_valid && i_put_ack_valid |-> !snoop_take[i_put_ack_id]);

  a_take_has_put :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_put_take |-> o_put_valid);

  a_put_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_put_ack_valid |-> int'(i_put_ack_id) < int'(WB_ENTRIES) &&
      (state_r[i_put_ack_id] == WB_WAIT ||
       state_r[i_put_ack_id] == WB_WAIT_STALE));

  // A line is in one entry at most
  for (genvar i = 0; i < WB_ENTRIES; i++) begin : g_unique
    for (genvar j = i + 1; j < WB_ENTRIES; j++) begin : g_pair
      a_line_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(o_held[i] && o_held[j] && line_r[i] == line_r[j]));
    end
  end
`endif

endmodule
