// Acknowledge channel of the miss unit
//
// CompAcks of installed fill buffers and the snoop answers share one
// register towards the L2 and take turns in it. A snoop answer with data
// takes two beats, everything else one.
module sp_miss_unit_ack
  import sp_lsu_pkg::*;
#(
    parameter int unsigned FILL_BUFFERS = 16,
    localparam int unsigned FB_W = $clog2(FILL_BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Installed buffers waiting for their CompAck, and the one just sent
    input  logic [FILL_BUFFERS-1:0] i_comp_ready,
    output logic [FILL_BUFFERS-1:0] o_comp_sent,

    // Snoop answers
    input  logic                      i_answer_valid,
    input  logic                      i_answer_next,
    input  logic                      i_answer_data,
    input  logic       [SNP_ID_W-1:0] i_answer_id,
    input  line_data_t                i_answer_line,
    output logic                      o_answer_done,

    // L2 acknowledge
    output logic                     o_l2_ack_valid,
    input  logic                     i_l2_ack_ready,
    output l2_ack_op_e               o_l2_ack_op,
    output logic       [L2_ID_W-1:0] o_l2_ack_id,
    output beat_t                    o_l2_ack_data,
    output logic                     o_l2_ack_last
);

  // The CompAck leaves from a register, so a buffer stays matchable for two
  // cycles after its install and a load that read the tags just before the
  // install merges instead of sending a second Get.
  logic                    ack_valid_r;
  logic                    ack_valid_nxt;
  logic                    ack_snoop_r;
  logic                    ack_snoop_nxt;
  logic                    ack_high_r;
  logic                    ack_high_nxt;
  logic [        FB_W-1:0] ack_fb_r;
  logic [        FB_W-1:0] ack_fb_nxt;
  logic                    ack_done;
  logic                    ack_comp_load;
  logic                    ack_snoop_load;
  logic                    ack_load;
  logic                    ack_answer_ready;
  logic                    ack_comp_turn_r;
  logic                    ack_comp_turn_nxt;
  logic                    ack_pick_valid;
  logic [FILL_BUFFERS-1:0] ack_cand;
  logic [FILL_BUFFERS-1:0] ack_grant;
  logic [FILL_BUFFERS-1:0] ack_onehot_r;
  logic [FILL_BUFFERS-1:0] ack_onehot_nxt;
  logic [        FB_W-1:0] ack_grant_index;

  assign ack_cand = i_comp_ready & ~ack_onehot_r;

  // Snoop answers and CompAcks take turns, and SnoopAckData takes two beats
  assign ack_done = ack_valid_r && i_l2_ack_ready && (!ack_snoop_r || !i_answer_data || ack_high_r);
  assign o_answer_done = ack_done && ack_snoop_r;

  // The grant is kept with the register, so that its sent vector needs no decode

  always_comb begin
    ack_onehot_nxt = ack_onehot_r;
    if (ack_comp_load) begin
      ack_onehot_nxt = ack_grant;
    end else if (ack_done) begin
      ack_onehot_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_onehot_r <= '0;
    end else begin
      ack_onehot_r <= ack_onehot_nxt;
    end
  end

  // The answer behind a snoop answer that is leaving goes next. A waiting
  // CompAck goes after at most one snoop answer, because the L2 can keep the
  // answer slots busy with snoops to other lines for as long as it likes.
  assign o_comp_sent = ack_done ? ack_onehot_r : '0;
  assign ack_answer_ready = ack_snoop_r ? i_answer_next : i_answer_valid;
  assign ack_snoop_load = (!ack_valid_r || ack_done) && ack_answer_ready &&
      !(ack_comp_turn_r && ack_pick_valid);
  assign ack_comp_load = (!ack_valid_r || ack_done) && ack_pick_valid && !ack_snoop_load;
  assign ack_load = ack_snoop_load || ack_comp_load;

  // Turn: a CompAck after each snoop answer, a snoop answer after each CompAck
  always_comb begin
    ack_comp_turn_nxt = ack_comp_turn_r;
    if (ack_load) begin
      ack_comp_turn_nxt = ack_snoop_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_comp_turn_r <= 1'b0;
    end else begin
      ack_comp_turn_r <= ack_comp_turn_nxt;
    end
  end

  sp_rr_arb #(
      .N(FILL_BUFFERS)
  ) u_ack_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (ack_cand),
      .i_accept     (ack_comp_load),
      .o_grant      (ack_grant),
      .o_grant_index(ack_grant_index),
      .o_valid      (ack_pick_valid)
  );

  always_comb begin
    ack_valid_nxt = ack_valid_r;
    ack_snoop_nxt = ack_snoop_r;
    ack_high_nxt  = ack_high_r;
    ack_fb_nxt    = ack_fb_r;
    if (ack_load) begin
      ack_valid_nxt = 1'b1;
      ack_snoop_nxt = ack_snoop_load;
      ack_high_nxt  = 1'b0;
      ack_fb_nxt    = ack_grant_index;
    end else if (ack_done) begin
      ack_valid_nxt = 1'b0;
      ack_snoop_nxt = 1'b0;
      ack_high_nxt  = 1'b0;
    end else if (ack_valid_r && i_l2_ack_ready) begin
      ack_high_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_valid_r <= 1'b0;
      ack_snoop_r <= 1'b0;
      ack_high_r  <= 1'b0;
      ack_fb_r    <= '0;
    end else begin
      ack_valid_r <= ack_valid_nxt;
      ack_snoop_r <= ack_snoop_nxt;
      ack_high_r  <= ack_high_nxt;
      ack_fb_r    <= ack_fb_nxt;
    end
  end

  assign o_l2_ack_valid = ack_valid_r;

  always_comb begin
    o_l2_ack_op   = L2_COMP_ACK;
    o_l2_ack_id   = L2_ID_W'(ack_fb_r);
    o_l2_ack_data = '0;
    o_l2_ack_last = 1'b1;
    if (ack_snoop_r) begin
      o_l2_ack_id = L2_ID_W'(i_answer_id);
      if (i_answer_data) begin
        o_l2_ack_op   = L2_SNOOP_ACK_DATA;
        o_l2_ack_data = ack_high_r ? i_answer_line[LINE_W-1:BEAT_W] : i_answer_line[BEAT_W-1:0];
        o_l2_ack_last = ack_high_r;
      end else begin
        o_l2_ack_op = L2_SNOOP_ACK;
      end
    end
  end

`ifndef SYNTHESIS
  // No snoop answer without a snoop
  a_snoop_ack_has_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_l2_ack_valid && o_l2_ack_op != L2_COMP_ACK |-> i_answer_valid);

  // The channel holds its payload
  logic ack_stall;

  assign ack_stall = o_l2_ack_valid && !i_l2_ack_ready;

  a_ack_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_stall |=> o_l2_ack_valid);

  a_ack_id_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_stall |=> $stable(o_l2_ack_id));

  a_ack_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_stall |=> $stable(o_l2_ack_op));

  a_ack_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_stall |=> $stable(
      o_l2_ack_data
  ) && $stable(
      o_l2_ack_last
  ));

  // A waiting CompAck sees at most F - 1 other CompAcks and F snoop answers
  // loaded ahead of it
  localparam int unsigned ACK_PASS_LIMIT = 2 * FILL_BUFFERS - 1;
  localparam int unsigned ACK_PASS_W = $clog2(2 * FILL_BUFFERS + 1);

  logic [FILL_BUFFERS-1:0][ACK_PASS_W-1:0] ack_passed_r;
  logic [FILL_BUFFERS-1:0][ACK_PASS_W-1:0] ack_passed_nxt;

  always_comb begin
    ack_passed_nxt = ack_passed_r;
    for (int unsigned f = 0; f < FILL_BUFFERS; f++) begin
      if (!ack_cand[f] || (ack_comp_load && ack_grant[f])) begin
        ack_passed_nxt[f] = '0;
      end else if (ack_load && ack_passed_r[f] <= ACK_PASS_W'(ACK_PASS_LIMIT)) begin
        ack_passed_nxt[f] = ack_passed_r[f] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_passed_r <= '0;
    end else begin
      ack_passed_r <= ack_passed_nxt;
    end
  end

  for (genvar f = 0; f < FILL_BUFFERS; f++) begin : g_ack_fair
    a_compack_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(ack_passed_r[f]) <= int'(ACK_PASS_LIMIT));
  end
`endif

endmodule
