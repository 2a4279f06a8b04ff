// Snoop handling of the miss unit
//
// Snoops wait in the snoop queue and go down the line pipe back to back. Their
// ids follow them down a four-stage delay line, because the line pipe takes
// exactly four cycles from P0 to its P4 answer. A line the cache no longer
// holds is looked up in the write-back buffer at P4, and the answer then waits
// in a small buffer until the acknowledge channel has sent it.
module sp_miss_unit_snoop
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SNOOP_ENTRIES = 4,
    parameter int unsigned HOLDS         = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rst_done,

    // L2 snoop
    input  logic                      i_l2_snp_valid,
    output logic                      o_l2_snp_ready,
    input  l2_snp_op_e                i_l2_snp_op,
    input  line_addr_t                i_l2_snp_line,
    input  logic       [SNP_ID_W-1:0] i_l2_snp_id,

    // Lines under a hold
    input snp_hold_t [HOLDS-1:0] i_holds,

    // Line pipe
    output snoop_req_t o_snoop,
    input  logic       i_snoop_ready,
    input  snoop_rsp_t i_snoop_rsp,

    // Write-back buffer lookup
    output logic       o_wb_lookup_valid,
    output line_addr_t o_wb_lookup_line,
    input  logic       i_wb_hit,
    input  line_data_t i_wb_data,

    // Answers for the acknowledge channel, oldest first
    output logic                      o_answer_valid,
    output logic                      o_answer_next,
    output logic                      o_answer_data,
    output logic       [SNP_ID_W-1:0] o_answer_id,
    output line_data_t                o_answer_line,
    input  logic                      i_answer_done
);

  // Every snoop that the line pipe takes has an answer slot until its answer
  // has left, one slot for each of P1 to P4
  localparam int unsigned ANSWERS = 4;
  localparam int unsigned ANSWER_W = $clog2(ANSWERS);
  localparam int unsigned COUNT_W = $clog2(ANSWERS + 1);
  localparam int unsigned PIPE_STAGES = 4;

  logic                                       room;
  logic                                       take;
  logic       [   SNP_ID_W-1:0]               take_id;
  logic       [    COUNT_W-1:0]               pending_r;
  logic       [    COUNT_W-1:0]               pending_nxt;

  // Delay line of the ids in P1 to P4
  logic       [PIPE_STAGES-1:0]               stage_valid_r;
  logic       [PIPE_STAGES-1:0]               stage_valid_nxt;
  logic       [PIPE_STAGES-1:0][SNP_ID_W-1:0] stage_id_r;
  logic       [PIPE_STAGES-1:0][SNP_ID_W-1:0] stage_id_nxt;
  line_addr_t [PIPE_STAGES-1:0]               stage_line_r;
  line_addr_t [PIPE_STAGES-1:0]               stage_line_nxt;

  // Answer buffer
  logic       [    COUNT_W-1:0]               answer_count_r;
  logic       [    COUNT_W-1:0]               answer_count_nxt;
  logic       [   ANSWER_W-1:0]               head_r;
  logic       [   ANSWER_W-1:0]               head_nxt;
  logic       [   ANSWER_W-1:0]               tail_r;
  logic       [   ANSWER_W-1:0]               tail_nxt;
  logic       [    ANSWERS-1:0]               answer_data_r;
  logic       [    ANSWERS-1:0]               answer_data_nxt;
  logic       [    ANSWERS-1:0][SNP_ID_W-1:0] answer_id_r;
  logic       [    ANSWERS-1:0][SNP_ID_W-1:0] answer_id_nxt;
  line_data_t [    ANSWERS-1:0]               answer_line_r;
  line_data_t [    ANSWERS-1:0]               answer_line_nxt;
  logic                                       answer_load;

  sp_miss_unit_snoop_queue #(
      .ENTRIES(SNOOP_ENTRIES),
      .HOLDS  (HOLDS)
  ) u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rst_done    (i_rst_done),
      .i_l2_snp_valid(i_l2_snp_valid),
      .o_l2_snp_ready(o_l2_snp_ready),
      .i_l2_snp_op   (i_l2_snp_op),
      .i_l2_snp_line (i_l2_snp_line),
      .i_l2_snp_id   (i_l2_snp_id),
      .i_holds       (i_holds),
      .i_room        (room),
      .o_snoop       (o_snoop),
      .i_snoop_ready (i_snoop_ready),
      .o_take        (take),
      .o_take_id     (take_id)
  );

  // Answer slots
  assign room = int'(pending_r) < int'(ANSWERS);

  assign pending_nxt = pending_r + COUNT_W'(take) - COUNT_W'(i_answer_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_nxt;
    end
  end

  // Ids down the pipe
  assign stage_valid_nxt = {stage_valid_r[PIPE_STAGES-2:0], take};
  assign stage_id_nxt    = {stage_id_r[PIPE_STAGES-2:0], take_id};
  assign stage_line_nxt  = {stage_line_r[PIPE_STAGES-2:0], o_snoop.line};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= stage_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_id_r   <= stage_id_nxt;
    stage_line_r <= stage_line_nxt;
  end

  // Only a line the cache did not hold can be in the write-back buffer
  assign answer_load       = i_snoop_rsp.valid;
  assign o_wb_lookup_valid = answer_load && !i_snoop_rsp.hit;
  assign o_wb_lookup_line  = stage_line_r[PIPE_STAGES-1];

  always_comb begin
    answer_count_nxt = answer_count_r + COUNT_W'(answer_load) - COUNT_W'(i_answer_done);
    head_nxt         = head_r;
    tail_nxt         = tail_r;
    if (answer_load) begin
      tail_nxt = (int'(tail_r) == int'(ANSWERS) - 1) ? '0 : tail_r + 1'b1;
    end
    if (i_answer_done) begin
      head_nxt = (int'(head_r) == int'(ANSWERS) - 1) ? '0 : head_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_count_r <= '0;
      head_r         <= '0;
      tail_r         <= '0;
    end else begin
      answer_count_r <= answer_count_nxt;
      head_r         <= head_nxt;
      tail_r         <= tail_nxt;
    end
  end

  always_comb begin
    answer_data_nxt = answer_data_r;
    answer_id_nxt   = answer_id_r;
    answer_line_nxt = answer_line_r;
    if (answer_load) begin
      answer_data_nxt[tail_r] = i_snoop_rsp.dirty || (!i_snoop_rsp.hit && i_wb_hit);
      answer_id_nxt[tail_r]   = stage_id_r[PIPE_STAGES-1];
      answer_line_nxt[tail_r] = i_snoop_rsp.dirty ? i_snoop_rsp.data : i_wb_data;
    end
  end

  always_ff @(posedge i_clk) begin
    answer_data_r <= answer_data_nxt;
    answer_id_r   <= answer_id_nxt;
    answer_line_r <= answer_line_nxt;
  end

  // An answer that arrives from P4 counts in its own cycle, so that the
  // acknowledge register can take it at once
  assign o_answer_valid = answer_count_r != '0 || answer_load;
  assign o_answer_next  = int'(answer_count_r) > 1 || (answer_count_r != '0 && answer_load);
  assign o_answer_data  = answer_data_r[head_r];
  assign o_answer_id    = answer_id_r[head_r];
  assign o_answer_line  = answer_line_r[head_r];

`ifndef SYNTHESIS
  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_l2_snp_ready && !o_snoop.valid);

  // The line pipe answers every snoop exactly four cycles after taking it
  a_snoop_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snoop_rsp.valid == stage_valid_r[PIPE_STAGES-1]);

  a_answer_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_answer_done |-> o_answer_valid);

  a_answer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(pending_r) <= int'(ANSWERS) && answer_count_r <= pending_r);

  // Data comes from the cache or the write-back buffer, never both
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      answer_load && i_snoop_rsp.hit |-> !i_wb_hit);

  a_dirty_is_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snoop_rsp.valid && i_snoop_rsp.dirty |-> i_snoop_rsp.hit);
`endif

endmodule
