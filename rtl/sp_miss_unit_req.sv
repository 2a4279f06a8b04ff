// Request channel of the miss unit
//
// One register carries a Get or Upgrade of a fill buffer, or a two-beat PutM
// of the write-back buffer, chosen round robin. Its fields are read from the
// buffer the register names.
module sp_miss_unit_req
  import sp_lsu_pkg::*;
#(
    parameter int unsigned FILL_BUFFERS = 16,
    parameter int unsigned WB_ENTRIES = 4,
    localparam int unsigned FB_W = $clog2(FILL_BUFFERS),
    localparam int unsigned WB_W = (WB_ENTRIES > 1) ? $clog2(WB_ENTRIES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Senders: the fill buffers, then the write-back buffer
    input  logic [FILL_BUFFERS:0] i_cand,
    output logic                  o_load,
    output logic [FILL_BUFFERS:0] o_grant,

    // Fill buffers
    input l2_req_op_e [FILL_BUFFERS-1:0] i_fb_op,
    input line_addr_t [FILL_BUFFERS-1:0] i_fb_line,

    // Write-back buffer
    input  logic       [      WB_W-1:0] i_put_id,
    input  line_addr_t [WB_ENTRIES-1:0] i_wb_line,
    output logic       [      WB_W-1:0] o_rd_id,
    output logic                        o_rd_high,
    input  beat_t                       i_rd_data,

    // L2 request
    output logic                     o_l2_req_valid,
    input  logic                     i_l2_req_ready,
    output l2_req_op_e               o_l2_req_op,
    output line_addr_t               o_l2_req_line,
    output logic       [L2_ID_W-1:0] o_l2_req_id,
    output beat_t                    o_l2_req_data,
    output logic                     o_l2_req_last
);

  // PutM ids sit above the fill buffer ids
  localparam logic [L2_ID_W-1:0] WB_ID_BASE = L2_ID_W'(FB_MAX);

  logic                              req_valid_r;
  logic                              req_valid_nxt;
  logic                              req_put_r;
  logic                              req_put_nxt;
  logic                              req_high_r;
  logic                              req_high_nxt;
  logic [                  FB_W-1:0] req_fb_r;
  logic [                  FB_W-1:0] req_fb_nxt;
  logic [                  WB_W-1:0] req_wb_r;
  logic [                  WB_W-1:0] req_wb_nxt;
  logic                              req_done;
  logic                              req_load;
  logic                              req_pick_valid;
  logic [            FILL_BUFFERS:0] req_grant;
  // The top bit of the index only names the write-back buffer, which
  // req_grant already gives.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FILL_BUFFERS+1)-1:0] req_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_done = req_valid_r && i_l2_req_ready && (!req_put_r || req_high_r);
  assign req_load = (!req_valid_r || req_done) && req_pick_valid;

  sp_rr_arb #(
      .N(FILL_BUFFERS + 1)
  ) u_req_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_cand),
      .i_accept     (req_load),
      .o_grant      (req_grant),
      .o_grant_index(req_grant_index),
      .o_valid      (req_pick_valid)
  );

  assign o_load  = req_load;
  assign o_grant = req_grant;

  always_comb begin
    req_valid_nxt = req_valid_r;
    req_put_nxt   = req_put_r;
    req_high_nxt  = req_high_r;
    req_fb_nxt    = req_fb_r;
    req_wb_nxt    = req_wb_r;
    if (req_load) begin
      req_valid_nxt = 1'b1;
      req_put_nxt   = req_grant[FILL_BUFFERS];
      req_high_nxt  = 1'b0;
      req_fb_nxt    = req_grant_index[FB_W-1:0];
      req_wb_nxt    = i_put_id;
    end else if (req_done) begin
      req_valid_nxt = 1'b0;
    end else if (req_valid_r && i_l2_req_ready) begin
      req_high_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_put_r   <= 1'b0;
      req_high_r  <= 1'b0;
      req_fb_r    <= '0;
      req_wb_r    <= '0;
    end else begin
      req_valid_r <= req_valid_nxt;
      req_put_r   <= req_put_nxt;
      req_high_r  <= req_high_nxt;
      req_fb_r    <= req_fb_nxt;
      req_wb_r    <= req_wb_nxt;
    end
  end

  assign o_rd_id        = req_wb_r;
  assign o_rd_high      = req_high_r;

  assign o_l2_req_valid = req_valid_r;
  assign o_l2_req_op    = req_put_r ? L2_PUTM : i_fb_op[req_fb_r];
  assign o_l2_req_line  = req_put_r ? i_wb_line[req_wb_r] : i_fb_line[req_fb_r];
  assign o_l2_req_id    = req_put_r ? WB_ID_BASE + L2_ID_W'(req_wb_r) : L2_ID_W'(req_fb_r);
  assign o_l2_req_data  = req_put_r ? i_rd_data : '0;
  assign o_l2_req_last  = !req_put_r || req_high_r;

`ifndef SYNTHESIS
  // The channel holds its payload
  logic req_stall;

  assign req_stall = o_l2_req_valid && !i_l2_req_ready;

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_stall |=> o_l2_req_valid);

  a_req_id_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_stall |=> $stable(o_l2_req_id));

  a_req_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_stall |=> $stable(o_l2_req_op));

  a_req_line_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_stall |=> $stable(o_l2_req_line));

  a_req_last_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_stall |=> $stable(o_l2_req_last));
`endif

endmodule
