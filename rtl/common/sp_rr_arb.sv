// Round-robin arbiter with a one-hot grant
//
// Requests above the last accepted grant win first, then the lowest request
// from the bottom, so two fixed-priority picks share the work. The priority
// moves only when the grant is accepted, so a stalled winner keeps its grant.
module sp_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [      N-1:0] i_req,
    input  logic               i_accept,
    output logic [      N-1:0] o_grant,
    output logic [INDEX_W-1:0] o_grant_index,
    output logic               o_valid
);

  logic [N-1:0] above_r;
  logic [N-1:0] above_nxt;
  logic [N-1:0] grant_above;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic masked_valid;

  // Two picks
  sp_prio_pick #(
      .N(N)
  ) u_masked_pick (
      .i_req  (i_req & above_r),
      .o_grant(masked_grant),
      .o_valid(masked_valid)
  );

  sp_prio_pick #(
      .N(N)
  ) u_plain_pick (
      .i_req  (i_req),
      .o_grant(plain_grant),
      .o_valid(o_valid)
  );

  assign o_grant = masked_valid ? masked_grant : plain_grant;

  sp_onehot_enc #(
      .N(N)
  ) u_enc (
      .i_onehot(o_grant),
      .o_index (o_grant_index)
  );

  // Priority mask: every position above the accepted grant
  assign grant_above = ~((o_grant << 1) - 1'b1);

  always_comb begin
    above_nxt = above_r;

    if (i_accept && o_valid) begin
      above_nxt = grant_above;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '0;
    end else begin
      above_r <= above_nxt;
    end
  end

`ifndef SYNTHESIS
  // Grant legality
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_req, i_accept}));

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) == o_valid);

  // Fairness: a waiting request sees fewer than N accepted grants go elsewhere
  logic [N-1:0][INDEX_W:0] passed_r;
  logic [N-1:0][INDEX_W:0] passed_nxt;

  always_comb begin
    passed_nxt = passed_r;

    for (int unsigned i = 0; i < N; i++) begin
      if (!i_req[i] || (i_accept && o_grant[i])) begin
        passed_nxt[i] = '0;
      end else if (i_accept && o_valid) begin
        passed_nxt[i] = passed_r[i] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      passed_r <= passed_nxt;
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_fair
    a_no_starvation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r[i] < (INDEX_W + 1)'(N));
  end
`endif

endmodule
