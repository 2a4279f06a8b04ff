// Fixed-priority pick: the lowest set request wins, one-hot grant
module sp_prio_pick #(
    parameter int unsigned N = 4
) (
    input  logic [N-1:0] i_req,
    output logic [N-1:0] o_grant,
    output logic         o_valid
);

  // Isolate the lowest set bit
  assign o_grant = i_req & (~i_req + 1'b1);
  assign o_valid = |i_req;

`ifndef SYNTHESIS
  always_comb begin
    a_grant_legal :
    assert final ($isunknown(
        i_req
    ) || ($onehot0(
        o_grant
    ) && (o_grant & ~i_req) == '0 && o_valid == |o_grant));
  end
`endif

endmodule
