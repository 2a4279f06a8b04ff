// Store queue completions, two a cycle, with a fence's ahead of the stores'
module sp_store_queue_cmpl
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SQ_ENTRIES = 56
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entries that may complete, and what they report
    input logic   [SQ_ENTRIES-1:0] i_ready,
    input age_t                    i_age  [SQ_ENTRIES],
    input logic   [SQ_ENTRIES-1:0] i_fault,
    input cause_e                  i_cause[SQ_ENTRIES],
    input va_t                     i_tval [SQ_ENTRIES],

    input  cmpl_t                  i_bar_cmpl,
    output logic  [SQ_ENTRIES-1:0] o_pick,
    output cmpl_t [           1:0] o_cmpl
);

  localparam int unsigned IDX_W = $clog2(SQ_ENTRIES);

  logic [SQ_ENTRIES-1:0] grant0;
  logic [SQ_ENTRIES-1:0] grant1;
  logic any0;
  logic any1;
  logic [IDX_W-1:0] entry0;
  logic [IDX_W-1:0] entry1;
  cmpl_t [1:0] cmpl_nxt;
  cmpl_t [1:0] cmpl_r;

  sp_prio_pick #(
      .N(SQ_ENTRIES)
  ) u_pick0 (
      .i_req  (i_ready),
      .o_grant(grant0),
      .o_valid(any0)
  );

  sp_prio_pick #(
      .N(SQ_ENTRIES)
  ) u_pick1 (
      .i_req  (i_ready & ~grant0),
      .o_grant(grant1),
      .o_valid(any1)
  );

  sp_onehot_enc #(
      .N(SQ_ENTRIES)
  ) u_enc0 (
      .i_onehot(grant0),
      .o_index (entry0)
  );

  sp_onehot_enc #(
      .N(SQ_ENTRIES)
  ) u_enc1 (
      .i_onehot(grant1),
      .o_index (entry1)
  );

  // A fence completion takes the first slot and pushes the second store back
  assign o_pick = grant0 | (i_bar_cmpl.valid ? '0 : grant1);

  always_comb begin
    cmpl_nxt[0].valid = any0;
    cmpl_nxt[0].age   = i_age[entry0];
    cmpl_nxt[0].fault = i_fault[entry0];
    cmpl_nxt[0].cause = i_cause[entry0];
    cmpl_nxt[0].tval  = i_tval[entry0];
    cmpl_nxt[1].valid = any1;
    cmpl_nxt[1].age   = i_age[entry1];
    cmpl_nxt[1].fault = i_fault[entry1];
    cmpl_nxt[1].cause = i_cause[entry1];
    cmpl_nxt[1].tval  = i_tval[entry1];
    if (i_bar_cmpl.valid) begin
      cmpl_nxt[1] = cmpl_nxt[0];
      cmpl_nxt[0] = i_bar_cmpl;
    end
  end

  // Only the valids are reset, because the ports gate the payload. This keeps
  // the reset off the D path of the payload, which ends the pick from every
  // entry.
  always_ff @(posedge i_clk) begin
    cmpl_r <= cmpl_nxt;
    if (!i_rst_n) begin
      cmpl_r[0].valid <= 1'b0;
      cmpl_r[1].valid <= 1'b0;
    end
  end

  // Nothing is reported in the first cycle of a reset, before the registers
  // clear. The register loads an unused entry's fields whenever a slot is
  // empty, so the ports gate the payload with valid, and cause and tval with
  // the fault as well.
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      o_cmpl[j] = '0;
      o_cmpl[j].valid = cmpl_r[j].valid && i_rst_n;
      if (o_cmpl[j].valid) begin
        o_cmpl[j].age   = cmpl_r[j].age;
        o_cmpl[j].fault = cmpl_r[j].fault;
      end
      if (o_cmpl[j].valid && cmpl_r[j].fault) begin
        o_cmpl[j].cause = cmpl_r[j].cause;
        o_cmpl[j].tval  = cmpl_r[j].tval;
      end
    end
  end

`ifndef SYNTHESIS
  a_bar_cmpl_not_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bar_cmpl.valid |-> !i_bar_cmpl.fault);
  a_cmpl_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmpl[1].valid |-> o_cmpl[0].valid && o_cmpl[0].age != o_cmpl[1].age);

  // The picked entries are read unconditionally, so they must stay inside
  // the queue also when no entry is ready
  a_pick_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(entry0) < SQ_ENTRIES && 32'(entry1) < SQ_ENTRIES);
`endif

endmodule
