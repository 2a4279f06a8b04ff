// Prefetch frontier window: whether a trained load keeps its entry's frontier
//
// The distance is the frontier minus the load's address, in the stride's
// direction. The load keeps the frontier when it lies within PF_DEPTH steps
// behind the last line sent, and the steps ahead are then the whole steps
// between the two. When the entry advanced in the same cycle, the frontier
// is one step further on, so every threshold moves down by one step.
module sp_prefetch_window #(
    parameter int unsigned PF_DEPTH = 8,
    parameter int unsigned LEAD_W = 24,
    localparam int unsigned AHEAD_W = $clog2(PF_DEPTH + 1)
) (
    input  logic signed [ LEAD_W-1:0] i_dist,
    input  logic        [ LEAD_W-1:0] i_step,
    input  logic                      i_advanced,
    output logic                      o_within,
    output logic        [AHEAD_W-1:0] o_ahead
);

  typedef logic [AHEAD_W-1:0] ahead_t;

  // above[j]: distance beyond j-1 steps, for j-1 from -1 to PF_DEPTH+1
  logic [PF_DEPTH+2:0] above;

  always_comb begin
    for (int unsigned j = 0; j <= PF_DEPTH + 2; j++) begin
      above[j] = i_dist > $signed(LEAD_W'(j) - LEAD_W'(1)) * $signed(i_step);
    end
  end

  // Steps ahead: the top of the thermometer, found by its top bit rather than
  // by counting, for both frontiers, so that the advance picks late
  logic [PF_DEPTH+2:0] top_bit;
  ahead_t ahead_moved;
  ahead_t ahead_kept;

  always_comb begin
    top_bit = above & ~(above >> 1);
    ahead_moved = '0;
    ahead_kept = '0;
    for (int unsigned k = 1; k <= PF_DEPTH; k++) begin
      if (top_bit[k]) ahead_moved |= AHEAD_W'(k);
      if (top_bit[k+1]) ahead_kept |= AHEAD_W'(k);
    end
    if (above[PF_DEPTH+1]) ahead_moved = AHEAD_W'(PF_DEPTH);
    if (above[PF_DEPTH+2]) ahead_kept = AHEAD_W'(PF_DEPTH);
  end

  always_comb begin
    if (i_advanced) begin
      o_within = above[0] && !above[PF_DEPTH+1];
      o_ahead  = ahead_moved;
    end else begin
      o_within = above[1] && !above[PF_DEPTH+2];
      o_ahead  = ahead_kept;
    end
  end

`ifndef SYNTHESIS
  // A positive step gives a thermometer
  always_comb begin
    a_thermometer :
    assert final ($isunknown({i_dist, i_step}) || i_step == '0 || ((above + 1'b1) & above) == '0);
  end
`endif

endmodule
