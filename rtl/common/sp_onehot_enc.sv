// One-hot to binary encoder, an OR tree per index bit
module sp_onehot_enc #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0] i_onehot,
    output logic [INDEX_W-1:0] o_index
);

  always_comb begin
    o_index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      o_index |= i_onehot[i] ? INDEX_W'(i) : '0;
    end
  end

endmodule
