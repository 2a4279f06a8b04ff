// Snoop handling of the miss unit
//
// We take one snoop at a time into a register and send it down the line
// pipe. Its P4 answer says whether the cache held the line and gives the
// data of a dirty line. A line the cache no longer holds is looked up in the
// write-back buffer in that same cycle, and the answer then waits here until
// the acknowledge channel has sent it.
module sp_miss_unit_snoop
  import sp_lsu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rst_done,

    // L2 snoop
    input  logic                      i_l2_snp_valid,
    output logic                      o_l2_snp_ready,
    input  l2_snp_op_e                i_l2_snp_op,
    input  line_addr_t                i_l2_snp_line,
    input  logic       [SNP_ID_W-1:0] i_l2_snp_id,

    // Line pipe
    output snoop_req_t o_snoop,
    input  logic       i_snoop_ready,
    input  snoop_rsp_t i_snoop_rsp,

    // Write-back buffer lookup
    output logic       o_wb_lookup_valid,
    output line_addr_t o_wb_lookup_line,
    input  logic       i_wb_hit,
    input  line_data_t i_wb_data,

    // Answer for the acknowledge channel
    output logic                      o_answer_valid,
    output logic                      o_answer_data,
    output logic       [SNP_ID_W-1:0] o_answer_id,
    output line_data_t                o_answer_line,
    input  logic                      i_answer_done
);

  typedef enum logic [1:0] {
    SNP_IDLE   = 2'd0,
    SNP_PIPE   = 2'd1,
    SNP_LOOKUP = 2'd2,
    SNP_ANSWER = 2'd3
  } snp_state_e;

  snp_state_e                state_r;
  snp_state_e                state_nxt;
  logic                      take;
  logic                      answer_load;
  logic       [SNP_ID_W-1:0] id_r;
  line_addr_t                line_r;
  logic                      unique_r;
  logic                      data_r;
  line_data_t                line_data_r;

  assign o_l2_snp_ready     = i_rst_done && state_r == SNP_IDLE;
  assign take               = i_l2_snp_valid && o_l2_snp_ready;

  assign o_snoop.valid      = state_r == SNP_PIPE;
  assign o_snoop.line       = line_r;
  assign o_snoop.invalidate = unique_r;

  // Only a line the cache did not hold can be in the write-back buffer
  assign answer_load        = state_r == SNP_LOOKUP && i_snoop_rsp.valid;
  assign o_wb_lookup_valid  = answer_load && !i_snoop_rsp.hit;
  assign o_wb_lookup_line   = line_r;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      SNP_IDLE: begin
        if (take) begin
          state_nxt = SNP_PIPE;
        end
      end
      SNP_PIPE: begin
        if (i_snoop_ready) begin
          state_nxt = SNP_LOOKUP;
        end
      end
      SNP_LOOKUP: begin
        if (i_snoop_rsp.valid) begin
          state_nxt = SNP_ANSWER;
        end
      end
      SNP_ANSWER: begin
        if (i_answer_done) begin
          state_nxt = SNP_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SNP_IDLE;
      data_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (answer_load) begin
        data_r <= i_snoop_rsp.dirty || (!i_snoop_rsp.hit && i_wb_hit);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      id_r     <= i_l2_snp_id;
      line_r   <= i_l2_snp_line;
      unique_r <= i_l2_snp_op == L2_SNP_UNIQUE;
    end
    if (answer_load) begin
      line_data_r <= i_snoop_rsp.dirty ? i_snoop_rsp.data : i_wb_data;
    end
  end

  assign o_answer_valid = state_r == SNP_ANSWER;
  assign o_answer_data  = data_r;
  assign o_answer_id    = id_r;
  assign o_answer_line  = line_data_r;

`ifndef SYNTHESIS
  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_l2_snp_ready && !o_snoop.valid);

  a_ready_after_reset :
  assert property (@(posedge i_clk) !i_rst_done |-> !o_l2_snp_ready);

  a_snoop_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snoop_rsp.valid |-> state_r == SNP_LOOKUP);

  a_answer_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_answer_done |-> o_answer_valid);

  a_pipe_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_snoop.valid && !i_snoop_ready |=> o_snoop.valid && $stable(
      o_snoop.line
  ));

  // Data comes from the cache or the write-back buffer, never both
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      answer_load && i_snoop_rsp.hit |-> !i_wb_hit);

  a_dirty_is_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snoop_rsp.valid && i_snoop_rsp.dirty |-> i_snoop_rsp.hit);
`endif

endmodule
