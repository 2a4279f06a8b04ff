// Drain completion and upgrade pins of the line pipe
//
// A drain is done once its P3 answer said written and every bank word it
// queued at P0 has reached its bank. A drain that P3 sends off for an Upgrade
// pins its way until the drain comes back, because the miss unit pins the
// line only from a later cycle. When the miss unit refuses the request, no
// Upgrade is sent and the way stays open.
module sp_dcache_lp_drain_done
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SETS = 256,
    parameter int unsigned WAYS = 4,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned WAY_BITS = $clog2(WAYS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Drain taken at P0
    input logic               i_take_valid,
    input wc_id_t             i_take_wc,
    input logic   [BANKS-1:0] i_take_banks,

    // Bank words resolved at P2 and written by the queues
    input logic               i_resolve_valid,
    input wc_id_t             i_resolve_wc,
    input logic               i_resolve_confirm,
    input logic   [BANKS-1:0] i_wrote_valid,
    input wc_id_t [BANKS-1:0] i_wrote_wc,

    // Answer at P3, and whether the miss unit took its ownership request
    input drain_rsp_t                i_rsp,
    input logic       [SET_BITS-1:0] i_rsp_set,
    input logic                      i_own_ack,

    output logic   o_done_valid,
    output wc_id_t o_done_id,

    // Upgrade pins
    output logic [WC_MAX-1:0]               o_upin_valid,
    output logic [WC_MAX-1:0][SET_BITS-1:0] o_upin_set,
    output logic [WC_MAX-1:0][WAY_BITS-1:0] o_upin_way,

    // Entries still busy, for the handshake check at P0
    output logic [WC_MAX-1:0] o_busy
);

  logic [WC_MAX-1:0]               upin_valid_r;
  logic [WC_MAX-1:0]               upin_valid_nxt;
  logic [WC_MAX-1:0][SET_BITS-1:0] upin_set_r;
  logic [WC_MAX-1:0][SET_BITS-1:0] upin_set_nxt;
  logic [WC_MAX-1:0][WAY_BITS-1:0] upin_way_r;
  logic [WC_MAX-1:0][WAY_BITS-1:0] upin_way_nxt;

  logic [WC_MAX-1:0][   BANKS-1:0] pending_r;
  logic [WC_MAX-1:0][   BANKS-1:0] pending_nxt;
  logic [WC_MAX-1:0]               armed_r;
  logic [WC_MAX-1:0]               armed_nxt;
  logic [WC_MAX-1:0]               done_ready;
  logic [WC_MAX-1:0]               done_pick;

  // Upgrade pins. A refused drain comes back for a new lookup, and a pin
  // held over that retry could, with every way of a set pinned this way,
  // keep out the installs that would free a fill buffer for it.
  always_comb begin
    upin_valid_nxt = upin_valid_r;
    upin_set_nxt   = upin_set_r;
    upin_way_nxt   = upin_way_r;
    if (i_take_valid) begin
      upin_valid_nxt[i_take_wc] = 1'b0;
    end
    if (i_rsp.valid && i_rsp.result == DRAIN_NEED_UPGRADE && i_own_ack) begin
      upin_valid_nxt[i_rsp.wc_id] = 1'b1;
      upin_set_nxt[i_rsp.wc_id]   = i_rsp_set;
      upin_way_nxt[i_rsp.wc_id]   = i_rsp.way[WAY_BITS-1:0];
    end
  end

  // Completion
  always_comb begin
    pending_nxt = pending_r;
    armed_nxt   = armed_r & ~done_pick;
    for (int b = 0; b < int'(BANKS); b++) begin
      if (i_wrote_valid[b]) begin
        pending_nxt[i_wrote_wc[b]][b] = 1'b0;
      end
    end
    if (i_resolve_valid && !i_resolve_confirm) begin
      pending_nxt[i_resolve_wc] = '0;
    end
    if (i_rsp.valid && i_rsp.result == DRAIN_WRITTEN) begin
      armed_nxt[i_rsp.wc_id] = 1'b1;
    end
    if (i_take_valid) begin
      pending_nxt[i_take_wc] = i_take_banks;
    end
  end

  for (genvar c = 0; c < WC_MAX; c++) begin : g_done_ready
    assign done_ready[c] = armed_r[c] && pending_r[c] == '0;
    assign o_busy[c]     = armed_r[c] || pending_r[c] != '0;
  end

  sp_prio_pick #(
      .N(WC_MAX)
  ) u_done_pick (
      .i_req  (done_ready),
      .o_grant(done_pick),
      .o_valid(o_done_valid)
  );

  always_comb begin
    o_done_id = '0;
    for (int c = 0; c < int'(WC_MAX); c++) begin
      if (done_pick[c]) begin
        o_done_id = WC_ID_W'(c);
      end
    end
  end

  assign o_upin_valid = upin_valid_r;
  assign o_upin_set   = upin_set_r;
  assign o_upin_way   = upin_way_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upin_valid_r <= '0;
      upin_set_r   <= '0;
      upin_way_r   <= '0;
      pending_r    <= '0;
      armed_r      <= '0;
    end else begin
      upin_valid_r <= upin_valid_nxt;
      upin_set_r   <= upin_set_nxt;
      upin_way_r   <= upin_way_nxt;
      pending_r    <= pending_nxt;
      armed_r      <= armed_nxt;
    end
  end

`ifndef SYNTHESIS
  // A new drain finds its entry idle
  a_take_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take_valid |-> !o_busy[i_take_wc]);

  // A written answer comes only for a drain with queued words or none left
  a_armed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp.valid && i_rsp.result == DRAIN_WRITTEN |-> !armed_r[i_rsp.wc_id]);
`endif

endmodule
