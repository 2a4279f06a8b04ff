// Install channel of the miss unit
//
// A complete fill buffer goes to the line pipe only while every install in
// flight can still find a free write-back entry for its victim. The request
// leaves from a register that names the buffer, and its fields are read from
// that buffer.
module sp_miss_unit_install
  import sp_lsu_pkg::*;
#(
    parameter int unsigned FILL_BUFFERS = 16,
    localparam int unsigned FB_W = $clog2(FILL_BUFFERS),
    localparam int unsigned FB_COUNT_W = $clog2(FILL_BUFFERS + 1),
    localparam int unsigned WB_COUNT_W = $clog2(WB_MAX + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Buffers
    input logic       [FILL_BUFFERS-1:0] i_ready,
    input logic       [  FB_COUNT_W-1:0] i_installs_out,
    input logic       [  WB_COUNT_W-1:0] i_wb_free_count,
    input line_addr_t [FILL_BUFFERS-1:0] i_line,
    input mesi_e      [FILL_BUFFERS-1:0] i_grant,
    input l2_req_op_e [FILL_BUFFERS-1:0] i_op,
    input logic       [FILL_BUFFERS-1:0] i_has_data,
    input logic       [FILL_BUFFERS-1:0] i_drain_own,
    input logic       [FILL_BUFFERS-1:0] i_prefetch,
    input way_t       [FILL_BUFFERS-1:0] i_way,
    input line_data_t [FILL_BUFFERS-1:0] i_data,

    // Choice, for the buffer states
    output logic                    o_load,
    output logic [FILL_BUFFERS-1:0] o_grant,
    output logic                    o_switch,
    output logic                    o_valid,
    output logic [        FB_W-1:0] o_fb,

    // Line pipe
    output install_req_t o_install,
    input  logic         i_install_ready,
    input  logic         i_install_no_way
);

  logic            valid_r;
  logic            valid_nxt;
  logic [FB_W-1:0] fb_r;
  logic [FB_W-1:0] fb_nxt;
  logic            load;
  logic            pick_valid;
  logic [FB_W-1:0] grant_index;
  logic            room;
  logic            switch_fb;

  assign room = int'(i_installs_out) < int'(i_wb_free_count);

  // An install that finds no open way (every way of its set pinned by an
  // Upgrade or held) is swapped for another ready buffer, because the install
  // that would release the pins may be waiting behind it. An install refused
  // for any other reason keeps its place, or a busy set would let later
  // fills of that set go first.
  assign switch_fb = valid_r && !i_install_ready && i_install_no_way && pick_valid;
  assign load = (((!valid_r || i_install_ready) && room) || switch_fb) && pick_valid;

  sp_rr_arb #(
      .N(FILL_BUFFERS)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_ready),
      .i_accept     (load),
      .o_grant      (o_grant),
      .o_grant_index(grant_index),
      .o_valid      (pick_valid)
  );

  always_comb begin
    valid_nxt = valid_r;
    fb_nxt    = fb_r;
    if (load) begin
      valid_nxt = 1'b1;
      fb_nxt    = grant_index;
    end else if (i_install_ready) begin
      valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      fb_r    <= '0;
    end else begin
      valid_r <= valid_nxt;
      fb_r    <= fb_nxt;
    end
  end

  assign o_load             = load;
  assign o_switch           = switch_fb;
  assign o_valid            = valid_r;
  assign o_fb               = fb_r;

  assign o_install.valid    = valid_r;
  assign o_install.fb_id    = FB_ID_W'(fb_r);
  assign o_install.line     = i_line[fb_r];
  assign o_install.state    = i_grant[fb_r];
  assign o_install.upgrade  = i_op[fb_r] == L2_UPGRADE;
  assign o_install.has_data = i_has_data[fb_r];
  assign o_install.hold     = i_drain_own[fb_r];
  assign o_install.way      = i_way[fb_r];
  assign o_install.prefetch = i_prefetch[fb_r];
  assign o_install.data     = i_data[fb_r];

`ifndef SYNTHESIS
  logic stall;

  assign stall = valid_r && !i_install_ready;

  a_install_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall |=> valid_r);

  // A refused install keeps its buffer unless another ready buffer takes its
  // place, and only an install without an open way gives it up
  a_install_id_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall && !switch_fb |=> $stable(fb_r));

  a_install_kept_with_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall && !i_install_no_way |=> $stable(
      fb_r
  ));

  a_ready_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> (o_grant & i_ready) != '0);
`endif

endmodule
